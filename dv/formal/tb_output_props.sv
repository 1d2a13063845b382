module tb_output_props;

  import mkb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // short superframe: 8 preamble symbols, then 8 groups of a pilot and 8 payload symbols
  localparam int unsigned PAYLOAD_SYMBOLS = 64;
  localparam int unsigned NUMBER_W = 9;
  localparam int unsigned SHORT_PREAMBLE = 8;
  localparam int unsigned SHORT_PERIOD = 9;
  localparam int unsigned SHORT_LEN = SHORT_PREAMBLE + 8 * SHORT_PERIOD;
  localparam int unsigned CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // stimulus
  logic srst;
  logic valid;
  logic stop;
  logic framed;
  logic lock_lost;
  logic locked;
  modulation_e modulation = MOD_QAM16;
  modulation_e next_modulation;
  logic [LANES-1:0] sf_start;
  logic [LANES-1:0] preamble;
  logic [LANES-1:0] pilot;
  logic tready;
  logic track;
  logic [NUMBER_W-1:0] marked;

  meta_t meta;
  llr_beat_t llr;
  logic [LANES-1:0] payload;
  logic [NUMBER_W-1:0] number;
  logic [NUMBER_W-1:0] unit_count;

  payload_source #(
      .NUMBER_W(NUMBER_W)
  ) u_source (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .srst_i      (srst),
      .valid_i     (valid),
      .stop_i      (stop),
      .framed_i    (framed),
      .lock_lost_i (lock_lost),
      .modulation_i(modulation),
      .sf_start_i  (sf_start),
      .preamble_i  (preamble),
      .pilot_i     (pilot),
      .marked_i    (marked),
      .meta_o      (meta),
      .llr_o       (llr),
      .payload_o   (payload),
      .number_o    (number),
      .units_o     (unit_count)
  );

  logic push;
  logic [TDATA_W-1:0] push_data;
  logic push_last;
  logic [TUSER_W-1:0] push_user;
  logic push_close;
  logic skid_full;
  logic skid_reserve_free;
  output_status_t status;
  logic [TDATA_W-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TUSER_W-1:0] tuser;

  mkb_gearbox #(
      .PAYLOAD_SYMBOLS(PAYLOAD_SYMBOLS)
  ) u_gearbox (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .srst_i             (srst),
      .meta_i             (meta),
      .llr_i              (llr),
      .locked_i           (locked),
      .skid_full_i        (skid_full),
      .skid_reserve_free_i(skid_reserve_free),
      .push_o             (push),
      .push_data_o        (push_data),
      .push_last_o        (push_last),
      .push_user_o        (push_user),
      .push_close_o       (push_close),
      .status_o           (status)
  );

  mkb_skid u_skid (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_data_i    (push_data),
      .push_last_i    (push_last),
      .push_user_i    (push_user),
      .push_close_i   (push_close),
      .full_o         (skid_full),
      .reserve_free_o (skid_reserve_free),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser)
  );

  // properties
  compact_contract #(
      .ASSUME  (1'b0),
      .NUMBER_W(NUMBER_W)
  ) u_contract (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .srst_i         (srst),
      .valid_i        (valid),
      .stop_i         (stop),
      .framed_i       (framed),
      .lock_lost_i    (lock_lost),
      .sf_start_i     (sf_start != '0),
      .locked_i       (locked),
      .modulation_i   (meta.modulation),
      .tag_i          (meta.tag),
      .number_i       (number),
      .units_i        (unit_count),
      .marked_i       (marked),
      .in_valid_i     (u_gearbox.in_valid),
      .in_stop_i      (u_gearbox.in_stop),
      .in_framed_i    (u_gearbox.in_framed),
      .in_lock_lost_i (u_gearbox.in_lock_lost),
      .in_sf_start_i  (u_gearbox.in_sf_start),
      .in_locked_i    (u_gearbox.in_locked),
      .in_modulation_i(u_gearbox.in_modulation),
      .in_tag_high_i  (u_gearbox.in_tag_high),
      .in_count_i     (u_gearbox.in_count),
      .in_units_i     (u_gearbox.in_units),
      .in_lane_index_i(u_gearbox.in_lane_index)
  );

  gearbox_props #(
      .PAYLOAD_SYMBOLS(PAYLOAD_SYMBOLS),
      .NUMBER_W       (NUMBER_W)
  ) u_gearbox_props (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .srst_i             (srst),
      .valid_i            (valid),
      .stop_i             (stop),
      .framed_i           (framed),
      .sf_start_i         (sf_start != '0),
      .locked_i           (locked),
      .modulation_i       (meta.modulation),
      .push_i             (push),
      .push_data_i        (push_data),
      .push_last_i        (push_last),
      .push_user_i        (push_user),
      .push_close_i       (push_close),
      .skid_full_i        (skid_full),
      .skid_reserve_free_i(skid_reserve_free),
      .marked_i           (marked)
  );

  skid_props u_skid_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_i        (push),
      .push_data_i   (push_data),
      .push_last_i   (push_last),
      .push_user_i   (push_user),
      .push_close_i  (push_close),
      .full_i        (skid_full),
      .reserve_free_i(skid_reserve_free),
      .tdata_i       (tdata),
      .tvalid_i      (tvalid),
      .tready_i      (tready),
      .tlast_i       (tlast),
      .tuser_i       (tuser),
      .track_i       (track)
  );

  // short frame generator with occasional disorder
  tag_t symbol_q;
  int unsigned shift;
  int unsigned ready_percent;
  bit glitch;
  bit previous_valid;
  bit boundary_q;

  // the modulation changes only on the valid beat after a start or a beat that is not framed
  always @(posedge clk) begin
    if (!rst_n) begin
      boundary_q <= 1'b1;
    end else if (valid) begin
      boundary_q <= (sf_start != '0) || !framed;
    end
  end

  function automatic int unsigned position(tag_t symbol);
    return (int'(symbol % SHORT_LEN) + int'(shift)) % SHORT_LEN;
  endfunction

  always @(negedge clk) begin
    logic next_valid;
    next_valid = rst_n && !srst &&
        ($urandom_range(199) != 0 ? previous_valid || ($urandom_range(9) == 0) : 1'b0);
    valid <= next_valid;
    stop <= rst_n && !srst && previous_valid && !next_valid;
    previous_valid <= next_valid;
    begin
      logic [LANES-1:0] next_start;
      logic [LANES-1:0] next_preamble;
      logic [LANES-1:0] next_pilot;
      next_start = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned pos;
        pos = position(symbol_q + tag_t'(lane));
        if (glitch) begin
          next_pilot[lane] = ($urandom_range(3) == 0);
          next_preamble[lane] = ($urandom_range(7) == 0);
        end else begin
          next_preamble[lane] = (pos < SHORT_PREAMBLE);
          next_pilot[lane] = (pos >= SHORT_PREAMBLE) && ((pos - SHORT_PREAMBLE) % SHORT_PERIOD == 0);
        end
        next_start[lane] = (pos == 0);
      end
      // a superframe start is followed by preamble to the end of its beat
      for (int lane = 0; lane < LANES; lane++) begin
        if ((next_start & ((LANES'(1) << (lane + 1)) - 1'b1)) != '0) next_preamble[lane] = 1'b1;
      end
      sf_start <= next_start;
      preamble <= next_preamble;
      pilot <= next_pilot;
    end
    if (!rst_n || srst) begin
      symbol_q <= '0;
    end else if (next_valid) begin
      symbol_q <= symbol_q + tag_t'(LANES);
    end
    if (boundary_q) modulation <= next_modulation;
    tready <= ($urandom_range(99) < ready_percent);
    track  <= ($urandom_range(3) == 0);
  end

  // coverage of the interesting cases
  int unsigned finished = 0;
  int unsigned closing = 0;
  int unsigned overflows = 0;
  int unsigned dropped = 0;
  int unsigned reset_closes = 0;
  int unsigned tracked = 0;
  int unsigned changes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tvalid && tready && tlast && !tuser[TUSER_ABORT]) finished++;
      if (tvalid && tready && tuser[TUSER_ABORT]) closing++;
      if (status.overflow_event) overflows++;
      if (status.sf_dropped) dropped++;
      if (srst && push_close) reset_closes++;
      if (u_skid_props.tracked_leaves) tracked++;
      if (u_gearbox_props.data_push && push_last && u_gearbox_props.finished_q &&
          (u_gearbox_props.superframe_modulation != u_gearbox_props.finished_modulation_q)) begin
        changes++;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    srst = 0;
    framed = 0;
    locked = 1;
    lock_lost = 0;
    next_modulation = MOD_QAM16;
    marked = NUMBER_W'($urandom_range(2 * PAYLOAD_SYMBOLS - 1));
    shift = 0;
    ready_percent = 90;
    glitch = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int cycle = 0; cycle < CYCLES; cycle += 100) begin
      case ($urandom_range(
          19
      ))
        0: begin
          srst = 1;
          if ($urandom_range(1) == 0) next_modulation = modulation_e'($urandom_range(1));
          repeat ($urandom_range(3, 1)) @(negedge clk);
          srst = 0;
        end
        1: framed = !framed;
        2: shift = $urandom_range(SHORT_LEN - 1);
        3: locked = ($urandom_range(3) != 0);
        4: lock_lost = !lock_lost;
        5: ready_percent = $urandom_range(100, 20);
        6: glitch = ($urandom_range(4) == 0);
        7: begin
          rst_n = 0;
          @(negedge clk);
          marked = NUMBER_W'($urandom_range($urandom_range(1) == 0 ? 2 * PAYLOAD_SYMBOLS - 1 :
                                            PAYLOAD_SYMBOLS - 1));
          rst_n = 1;
        end
        8: next_modulation = modulation_e'($urandom_range(1));
        default: framed = 1;
      endcase
      repeat (100) @(negedge clk);
    end
    if (finished == 0 || closing == 0 || overflows == 0 || dropped == 0 || reset_closes == 0 ||
        tracked == 0 || changes == 0) begin
      $display("FAIL tb_output_props: a case was not reached (%0d %0d %0d %0d %0d %0d %0d)",
               finished, closing, overflows, dropped, reset_closes, tracked, changes);
      $fatal(1);
    end
    $display(
        "PASS tb_output_props seed %0d: %0d superframes finished, %0d closing beats, %0d overflow beats, %0d dropped, %0d closed by reset, %0d tracked beats, %0d modulation changes",
        seed, finished, closing, overflows, dropped, reset_closes, tracked, changes);
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
