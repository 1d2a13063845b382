module gearbox_props
  import mkb_pkg::*;
#(
    parameter int unsigned PAYLOAD_SYMBOLS = PAYLOAD_LEN,
    parameter int unsigned NUMBER_W = 8,
    localparam int unsigned UNIT_W = 4 * LLR_W,
    localparam int unsigned TAG_FIELD_W = UNIT_W / 2,
    localparam int unsigned UNITS = 2 * LANES
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       srst_i,
    input logic                       valid_i,
    input logic                       stop_i,
    input logic                       framed_i,
    input logic                       sf_start_i,
    input logic                       locked_i,
    input modulation_e                modulation_i,
    input logic                       push_i,
    input logic        [ TDATA_W-1:0] push_data_i,
    input logic                       push_last_i,
    input logic        [ TUSER_W-1:0] push_user_i,
    input logic                       push_close_i,
    input logic                       skid_full_i,
    input logic                       skid_reserve_free_i,
    input logic        [NUMBER_W-1:0] marked_i
);

  localparam int unsigned PIPE = 2;

  typedef logic [TAG_FIELD_W-1:0] tag_field_t;
  typedef logic [NUMBER_W-1:0] number_t;

  // markers and tag fields of the pushed beat
  logic [UNITS-1:0] marker;
  tag_field_t [UNITS-1:0] tag_field;
  tag_t tag;
  logic abort;
  logic data_push;
  logic close_push;
  number_t beats_per_superframe;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      marker[unit] = push_data_i[unit*UNIT_W];
      tag_field[unit] = push_data_i[unit*UNIT_W+UNIT_W-TAG_FIELD_W+:TAG_FIELD_W];
    end
  end

  assign tag = push_user_i[TAG_W-1:0];
  assign abort = push_user_i[TUSER_ABORT];
  assign data_push = push_i && !push_close_i;
  assign close_push = push_i && push_close_i;

  // input events as they reach the output stage
  logic [PIPE-1:0] start_pipe_q;
  logic [PIPE-1:0] locked_start_pipe_q;
  logic [PIPE-1:0] end_pipe_q;
  modulation_e [PIPE-1:0] modulation_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
      locked_start_pipe_q <= '0;
      end_pipe_q <= '0;
      modulation_pipe_q <= {PIPE{MOD_QPSK}};
    end else if (srst_i) begin
      start_pipe_q <= '0;
      locked_start_pipe_q <= '0;
      end_pipe_q <= '0;
      modulation_pipe_q <= {PIPE{MOD_QPSK}};
    end else begin
      start_pipe_q <= {start_pipe_q[PIPE-2:0], valid_i && sf_start_i};
      locked_start_pipe_q <= {
        locked_start_pipe_q[PIPE-2:0], valid_i && sf_start_i && framed_i && locked_i
      };
      end_pipe_q <= {end_pipe_q[PIPE-2:0], stop_i || (valid_i && !framed_i)};
      modulation_pipe_q <= {modulation_pipe_q[PIPE-2:0], modulation_i};
    end
  end

  // A beat is completed only by a beat with payload, and every payload beat
  // of a superframe carries its modulation, so the beat at the output stage
  // gives the length of the superframe that a data push belongs to.
  modulation_e superframe_modulation;

  assign superframe_modulation = modulation_pipe_q[PIPE-1];
  assign beats_per_superframe = (superframe_modulation == MOD_QAM16) ?
      number_t'(PAYLOAD_SYMBOLS / LANES) : number_t'(PAYLOAD_SYMBOLS / (2 * LANES));

  // superframes the output stage must carry: a locked start that finds the
  // reserved entry free while no closing beat is being queued
  logic start_now;
  logic accept;
  logic ends_now;
  logic superframe_open_q;

  assign start_now = start_pipe_q[PIPE-1] && !srst_i;
  assign accept = locked_start_pipe_q[PIPE-1] && !srst_i && skid_reserve_free_i && !close_push;
  assign ends_now = srst_i || end_pipe_q[PIPE-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      superframe_open_q <= 1'b0;
    end else begin
      superframe_open_q <= (superframe_open_q && !(push_i && push_last_i)) || accept;
    end
  end

  // pushed stream of the open superframe
  logic stream_open_q;
  number_t beat_index_q;
  tag_t last_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
      beat_index_q <= '0;
      last_tag_q <= '0;
    end else if (push_i) begin
      stream_open_q <= !push_last_i;
      beat_index_q <= push_last_i ? '0 : beat_index_q + number_t'(1);
      last_tag_q <= tag;
    end
  end

  // modulation of the last superframe finished
  logic finished_q;
  modulation_e finished_modulation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= 1'b0;
      finished_modulation_q <= MOD_QPSK;
    end else if (data_push && push_last_i) begin
      finished_q <= 1'b1;
      finished_modulation_q <= superframe_modulation;
    end
  end

  // where the marked unit belongs
  logic [UNITS-1:0] marker_expected;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      marker_expected[unit] = ((beat_index_q << $clog2(UNITS)) + number_t'(unit)) == marked_i;
    end
  end

  // properties
  logic check_push_in_superframe;
  logic check_start_closes;
  logic check_end_closes;
  logic check_closing_form;
  logic check_marker_in_place;
  logic check_last_at_end;
  logic check_first_tag;
  logic check_tag_order;
  logic check_ordinary_room;
  logic check_reserve_room;

  assign check_push_in_superframe = !push_i || superframe_open_q;
  assign check_start_closes = !(start_now && superframe_open_q) || (push_i && push_last_i);
  assign check_end_closes = !(ends_now && superframe_open_q) || (close_push && push_last_i);
  assign check_closing_form = !push_i || ((abort == push_close_i) && (!close_push ||
      (push_last_i && (push_data_i == '0) && (tag == '0))));
  assign check_marker_in_place = !data_push || (marker == marker_expected);
  assign check_last_at_end = !data_push ||
      (push_last_i == (beat_index_q == beats_per_superframe - number_t'(1)));
  assign check_first_tag = !(data_push && marker[0]) || (tag_field_t'(tag) == tag_field[0]);
  assign check_tag_order = !(data_push && stream_open_q) || (tag > last_tag_q);
  assign check_ordinary_room = !data_push || !skid_full_i;
  assign check_reserve_room = !close_push || skid_reserve_free_i;

`ifdef FORMAL

  always @(posedge clk_i) begin
    if (rst_ni) begin
      push_in_superframe : assert (check_push_in_superframe);
      start_closes : assert (check_start_closes);
      end_closes : assert (check_end_closes);
      closing_form : assert (check_closing_form);
      marker_in_place : assert (check_marker_in_place);
      last_at_end : assert (check_last_at_end);
      first_tag : assert (check_first_tag);
      tag_order : assert (check_tag_order);
      ordinary_room : assert (check_ordinary_room);
      reserve_room : assert (check_reserve_room);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_finished : cover (data_push && push_last_i);
      cover_modulation_changed :
      cover (data_push && push_last_i && finished_q &&
             (superframe_modulation != finished_modulation_q));
      cover_marked_first : cover (data_push && marker[0] && stream_open_q);
      cover_overflow : cover (close_push && !srst_i && !ends_now && !start_now);
      cover_dropped : cover (locked_start_pipe_q[PIPE-1] && !srst_i && !accept);
      cover_closed_by_reset : cover (srst_i && close_push);
    end
  end

`else

  push_in_superframe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> superframe_open_q);
  start_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_now && superframe_open_q |-> push_i && push_last_i);
  end_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ends_now && superframe_open_q |-> close_push && push_last_i);
  abort_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> abort == push_close_i);
  closing_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   close_push |-> push_last_i && push_data_i == '0 && tag == '0);
  marker_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_push |-> marker == marker_expected);
  last_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_push |-> push_last_i == (beat_index_q == beats_per_superframe - 1'b1));
  first_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_push && marker[0] |-> tag_field_t'(tag) == tag_field[0]);
  tag_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_push && stream_open_q |-> tag > last_tag_q);
  ordinary_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_push |-> !skid_full_i);
  reserve_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_push |-> skid_reserve_free_i);

`endif

endmodule
