`include "mkb_assert.svh"

module mkb_ingress
  import mkb_pkg::*;
(
    input  logic            clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            srst_i,
    input  logic            adc_valid_i,
    input  adc_rail_t       adc_xi_i,
    input  adc_rail_t       adc_xq_i,
    input  adc_rail_t       adc_yi_i,
    input  adc_rail_t       adc_yq_i,
    input  ingress_cfg_t    cfg_i,
    input  acq_cmd_t        cmd_i,
    output meta_t           meta_o,
    output sample_beat_t    sample_o,
    output ingress_status_t status_o
);

  localparam int unsigned LATENCY = 14;

  localparam int unsigned RAILS = 4;
  localparam int unsigned WINDOW = SAMPLES + 3;
  localparam int unsigned Y_W = 13;
  localparam int unsigned D_W = 14;
  localparam int unsigned CROSS_W = 16;
  localparam int unsigned GAIN_W = 15;

  // pipeline stages of the data path
  localparam int unsigned STAGE_FARROW = 1;
  localparam int unsigned STAGE_DC = 8;
  localparam int unsigned STAGE_GAIN = 9;
  localparam int unsigned STAGE_OUT = LATENCY - 1;

  // clocks by which the dc leak and the threshold follow the settings register
  localparam int unsigned SETTING_DELAY = 3;

  // the loss-of-signal unit registers its settings once more
  localparam int unsigned LOS_SETTING_DELAY = SETTING_DELAY - 1;

  // taps of the per-beat loss-of-signal flag for the dc and loop updates
  localparam int unsigned WEAK_DC = 4;
  localparam int unsigned WEAK_LOOPS = 14;

  typedef enum logic [1:0] {
    RAIL_XI = 2'd0,
    RAIL_XQ = 2'd1,
    RAIL_YI = 2'd2,
    RAIL_YQ = 2'd3
  } rail_e;

  typedef struct packed {
    logic valid;
    logic restart;
    logic stop;
    tag_t tag;
  } mark_t;

  ingress_cfg_t cfg_q;
  logic [3:0] dc_leak_shift_q[SETTING_DELAY];
  los_cfg_t los_cfg_q[LOS_SETTING_DELAY];
  logic accept;
  logic accepted_q;
  tag_t tag_q;
  mark_t mark_in;
  mark_t mark_q[LATENCY];

  adc_rail_t [RAILS-1:0] rail_q;
  logic [RAILS-1:0][4:0] int_delay;
  logic [RAILS-1:0][7:0] frac;
  logic [RAILS-1:0][WINDOW-1:0][ADC_W-1:0] window;
  logic [RAILS-1:0][SAMPLES-1:0][Y_W-1:0] y;
  logic [RAILS-1:0][SAMPLES-1:0][D_W-1:0] d;

  logic signed [POLS-1:0][CROSS_W-1:0] cross_coef;
  logic [POLS-1:0][GAIN_W-1:0] gain;
  logic [POLS-1:0][GAIN_W-1:0] q_gain;
  logic [POLS-1:0][GAIN_W-1:0] beat_gain;
  sample_beat_t loop_sample;
  logic unused_cmd;
  logic weak_beat;
  logic [WEAK_LOOPS:0] weak_q;

  // accept, marks and tag
  assign accept = adc_valid_i && !srst_i;

  always_comb begin
    mark_in.valid   = accept;
    mark_in.restart = accept && !accepted_q;
    mark_in.stop    = !accept && accepted_q && !srst_i;
    mark_in.tag     = accept ? tag_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      tag_q      <= '0;
    end else if (srst_i) begin
      accepted_q <= 1'b0;
      tag_q      <= '0;
    end else begin
      accepted_q <= accept;
      if (accept) begin
        tag_q <= tag_q + LANES;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < LATENCY; k++) begin
        mark_q[k] <= '0;
      end
    end else if (srst_i) begin
      for (int k = 0; k < LATENCY; k++) begin
        mark_q[k] <= '0;
      end
    end else begin
      mark_q[0] <= mark_in;
      for (int k = 1; k < LATENCY; k++) begin
        mark_q[k] <= mark_q[k-1];
      end
    end
  end

  always_comb begin
    meta_o         = META_IDLE;
    meta_o.valid   = mark_q[STAGE_OUT].valid;
    meta_o.restart = mark_q[STAGE_OUT].restart;
    meta_o.stop    = mark_q[STAGE_OUT].stop;
    meta_o.tag     = mark_q[STAGE_OUT].tag;
  end

  // settings are registered once, away from the register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // The loop settings enter the gain loops three stages ahead of their
  // registers. The dc leak and the loss-of-signal settings, used right at
  // their registers, wait as long, so that every loop setting first acts at
  // the same edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SETTING_DELAY; k++) begin
        dc_leak_shift_q[k] <= '0;
      end
      for (int k = 0; k < LOS_SETTING_DELAY; k++) begin
        los_cfg_q[k] <= '0;
      end
    end else begin
      dc_leak_shift_q[0] <= cfg_q.dc_leak_shift;
      for (int k = 1; k < SETTING_DELAY; k++) begin
        dc_leak_shift_q[k] <= dc_leak_shift_q[k-1];
      end
      los_cfg_q[0] <= '{
          threshold: cfg_q.los_threshold,
          window_shift: cfg_q.los_window_shift,
          set_windows: cfg_q.los_set_windows,
          clear_windows: cfg_q.los_clear_windows
      };
      for (int k = 1; k < LOS_SETTING_DELAY; k++) begin
        los_cfg_q[k] <= los_cfg_q[k-1];
      end
    end
  end

  // input register
  always_ff @(posedge clk_i) begin
    rail_q[RAIL_XI] <= adc_xi_i;
    rail_q[RAIL_XQ] <= adc_xq_i;
    rail_q[RAIL_YI] <= adc_yi_i;
    rail_q[RAIL_YQ] <= adc_yq_i;
  end

  assign int_delay = {
    cfg_q.int_delay_yq, cfg_q.int_delay_yi, cfg_q.int_delay_xq, cfg_q.int_delay_xi
  };
  assign frac = {cfg_q.frac_yq, cfg_q.frac_yi, cfg_q.frac_xq, cfg_q.frac_xi};

  // deskew and dc per rail
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    mkb_ingress_deskew u_deskew (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (mark_q[0].valid),
        .restart_i  (mark_q[0].restart),
        .rail_i     (rail_q[r]),
        .int_delay_i(int_delay[r]),
        .window_o   (window[r])
    );

    mkb_farrow u_farrow (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .window_i(window[r]),
        .frac_i  (frac[r]),
        .valid_i (mark_q[STAGE_FARROW].valid),
        .y_o     (y[r])
    );

    mkb_ingress_dc u_dc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .srst_i      (srst_i),
        .valid_i     (mark_q[STAGE_DC].valid),
        .y_i         (y[r]),
        .leak_shift_i(dc_leak_shift_q[SETTING_DELAY-1]),
        .freeze_i    (cmd_i.dc_freeze),
        .restart_i   (cmd_i.ingress_restart),
        .weak_i      (weak_q[WEAK_DC]),
        .d_o         (d[r])
    );
  end

  // gram-schmidt, agc and their loops per polarization
  assign unused_cmd = ^cmd_i;

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    mkb_ingress_gain u_gain (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (mark_q[STAGE_GAIN].valid),
        .i_i          (d[2*p]),
        .q_i          (d[2*p+1]),
        .cross_i      (cross_coef[p]),
        .gain_i       (gain[p]),
        .q_gain_i     (q_gain[p]),
        .sample_o     (sample_o[p]),
        .loop_sample_o(loop_sample[p]),
        .gain_o       (beat_gain[p])
    );

    mkb_ingress_loops u_loops (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .srst_i          (srst_i),
        .valid_i         (mark_q[STAGE_OUT].valid),
        .sample_i        (loop_sample[p]),
        .gain_i          (beat_gain[p]),
        .iq_step_shift_i (cfg_q.iq_step_shift),
        .agc_step_shift_i(cfg_q.agc_step_shift),
        .agc_target_i    (cfg_q.agc_target),
        .iq_freeze_i     (cmd_i.iq_freeze),
        .agc_freeze_i    (cmd_i.agc_freeze),
        .restart_i       (cmd_i.ingress_restart),
        .weak_i          (weak_q[WEAK_LOOPS]),
        .cross_o         (cross_coef[p]),
        .gain_o          (gain[p]),
        .q_gain_o        (q_gain[p])
    );
  end

  // loss of signal
  mkb_ingress_los u_los (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .srst_i  (srst_i),
      .valid_i (mark_q[0].valid),
      .xi_i    (rail_q[RAIL_XI]),
      .xq_i    (rail_q[RAIL_XQ]),
      .yi_i    (rail_q[RAIL_YI]),
      .yq_i    (rail_q[RAIL_YQ]),
      .cfg_i   (los_cfg_q[LOS_SETTING_DELAY-1]),
      .weak_o  (weak_beat),
      .status_o(status_o)
  );

  // a beat below the loss-of-signal threshold makes no loop update; its flag
  // is out four plus log2(SAMPLES) clocks after the beat was accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weak_q <= '0;
    end else begin
      weak_q <= {weak_q[WEAK_LOOPS-1:0], weak_beat};
    end
  end

  // marks
  `MKB_ASSERT_NEVER(a_valid_and_stop, meta_o.valid && meta_o.stop, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_restart_without_valid, meta_o.restart && !meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT(a_stop_after_valid, mark_in.stop |-> $past(mark_in.valid), clk_i, rst_ni)
  `MKB_ASSERT(a_tag_step, mark_in.valid && accepted_q |-> mark_in.tag == $past(mark_in.tag) + LANES,
              clk_i, rst_ni)
  `MKB_ASSERT(a_restart_after_gap, mark_in.valid && !$past(mark_in.valid) |-> mark_in.restart,
              clk_i, rst_ni)
  `MKB_ASSERT(a_srst_clears, srst_i |=> !meta_o.valid && !meta_o.stop, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_meta_known, meta_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_sample_known, meta_o.valid ? sample_o : '0, clk_i, rst_ni)
  `MKB_COVER(c_restart_after_gap, meta_o.restart && meta_o.tag != '0, clk_i, rst_ni)

  // settings
  `MKB_ASSERT_KNOWN(a_delayed_settings_known, {dc_leak_shift_q[SETTING_DELAY-1],
                                               los_cfg_q[LOS_SETTING_DELAY-1]}, clk_i, rst_ni)
  `MKB_COVER(
      c_leak_change_under_traffic,
      mark_q[STAGE_DC].valid && dc_leak_shift_q[SETTING_DELAY-1] != dc_leak_shift_q[SETTING_DELAY-2],
      clk_i, rst_ni)

endmodule
