module skid_props
  import mkb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic [TDATA_W-1:0] push_data_i,
    input logic               push_last_i,
    input logic [TUSER_W-1:0] push_user_i,
    input logic               push_close_i,
    input logic               full_i,
    input logic               reserve_free_i,
    input logic [TDATA_W-1:0] tdata_i,
    input logic               tvalid_i,
    input logic               tready_i,
    input logic               tlast_i,
    input logic [TUSER_W-1:0] tuser_i,
    input logic               track_i
);

  localparam int unsigned ENTRIES = SKID_DEPTH + 1;
  localparam int unsigned OCCUPANCY_W = $clog2(ENTRIES + 1);

  typedef logic [OCCUPANCY_W-1:0] count_t;

  typedef struct packed {
    logic [TDATA_W-1:0] data;
    logic last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  logic  handshake;
  beat_t pushed;
  beat_t presented;

  assign handshake = tvalid_i && tready_i;
  assign pushed = '{data: push_data_i, last: push_last_i, user: push_user_i};
  assign presented = '{data: tdata_i, last: tlast_i, user: tuser_i};

  // occupancy counted from the ports
  count_t outstanding_q;
  count_t ordinary_q;
  logic   closing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      ordinary_q <= '0;
      closing_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(push_i) - count_t'(handshake);
      ordinary_q <= ordinary_q + count_t'(push_i && !push_close_i) -
                    count_t'(handshake && !tuser_i[TUSER_ABORT]);
      if (push_i && push_close_i) begin
        closing_q <= 1'b1;
      end else if (handshake && tuser_i[TUSER_ABORT]) begin
        closing_q <= 1'b0;
      end
    end
  end

  // previous cycle of the stream
  logic  previous_waiting_q;
  beat_t previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_waiting_q <= 1'b0;
    end else begin
      previous_waiting_q <= tvalid_i && !tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    previous_q <= presented;
  end

  // one tracked beat: it must be presented when every beat ahead of it has
  // left, and it must leave within SKID_DEPTH + 1 cycles with tready high
  logic   tracking_q;
  beat_t  tracked_q;
  count_t ahead_q;
  count_t ready_cycles_q;
  logic   track_start;
  logic   tracked_leaves;

  assign track_start = push_i && track_i && !tracking_q;
  assign tracked_leaves = tracking_q && handshake && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      ready_cycles_q <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      ahead_q <= outstanding_q - count_t'(handshake);
      ready_cycles_q <= '0;
    end else if (tracking_q) begin
      tracking_q <= !tracked_leaves;
      if (handshake && (ahead_q != '0)) begin
        ahead_q <= ahead_q - count_t'(1);
      end
      if (tready_i && !tracked_leaves) begin
        ready_cycles_q <= ready_cycles_q + count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      tracked_q <= pushed;
    end
  end

  // properties
  logic check_valid_held;
  logic check_payload_held;
  logic check_valid_follows_queue;
  logic check_full_flag;
  logic check_reserve_flag;
  logic check_tracked_in_turn;
  logic check_progress;

  assign check_valid_held = !previous_waiting_q || tvalid_i;
  assign check_payload_held = !previous_waiting_q || (presented == previous_q);
  assign check_valid_follows_queue = (tvalid_i == (outstanding_q != '0)) &&
                                     (outstanding_q <= count_t'(ENTRIES));
  assign check_full_flag = full_i == (ordinary_q == count_t'(SKID_DEPTH));
  assign check_reserve_flag = reserve_free_i == !closing_q;
  assign check_tracked_in_turn = !(tracking_q && (ahead_q == '0)) ||
                                 (tvalid_i && (presented == tracked_q));
  assign check_progress = !tracking_q || (ready_cycles_q <= count_t'(SKID_DEPTH));

`ifdef FORMAL

  always @(posedge clk_i) begin
    if (rst_ni) begin
      valid_held : assert (check_valid_held);
      payload_held : assert (check_payload_held);
      valid_follows_queue : assert (check_valid_follows_queue);
      full_flag : assert (check_full_flag);
      reserve_flag : assert (check_reserve_flag);
      tracked_in_turn : assert (check_tracked_in_turn);
      progress : assert (check_progress);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_all_entries : cover (outstanding_q == count_t'(ENTRIES));
      cover_longest_wait : cover (tracking_q && (ready_cycles_q == count_t'(SKID_DEPTH)));
    end
  end

`else

  valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> tvalid_i);
  payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> $stable(
      presented
  ));
  valid_follows_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_follows_queue);
  full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   full_i == (ordinary_q == count_t'(SKID_DEPTH)));
  reserve_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_free_i == !closing_q);
  tracked_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracking_q && ahead_q == '0 |-> tvalid_i && presented == tracked_q);
  progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracking_q |-> ready_cycles_q <= count_t'(SKID_DEPTH));

`endif

endmodule
