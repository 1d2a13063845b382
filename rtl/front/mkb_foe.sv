`include "mkb_assert.svh"

module mkb_foe
  import mkb_pkg::*;
#(
    localparam int unsigned LATENCY = 7
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        srst_i,
    input  meta_t       meta_i,
    input  sym_beat_t   sym_i,
    input  foe_cfg_t    cfg_i,
    input  logic        freeze_i,
    input  logic        average_restart_i,
    output meta_t       meta_o,
    output sym_beat_t   sym_o,
    output foe_status_t status_o
);

  localparam int unsigned NCO_TABLE_W = 10;
  localparam int unsigned NCO_LATENCY = 3;
  localparam int unsigned DEROTATE_LATENCY = 3;
  localparam int unsigned SYM_DELAY = NCO_LATENCY;
  localparam int unsigned LEAK_W = $bits(cfg_i.leak_shift);
  localparam int unsigned LEAK_COPIES = 3;

  `MKB_ASSERT_INIT(latency_matches, LATENCY == 1 + NCO_LATENCY + DEROTATE_LATENCY)

  // settings
  foe_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // The leak selects three variable shifts of 32 bits, two of them inside the
  // loops of the average. Each reads its own kept copy of the setting, loaded
  // alike, so that no bit of the settings register drives all three.
  (* keep *) logic [LEAK_COPIES-1:0][LEAK_W-1:0] leak_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_shift_q <= '0;
    end else begin
      leak_shift_q <= {LEAK_COPIES{cfg_i.leak_shift}};
    end
  end

  // metadata, every clock with a fixed delay
  meta_t meta_q[LATENCY];
  nco_t nco_phase;
  nco_t step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        meta_q[stage] <= META_IDLE;
      end
    end else if (srst_i) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        meta_q[stage] <= META_IDLE;
      end
    end else begin
      meta_q[0] <= meta_i;
      meta_q[1] <= meta_q[0];
      meta_q[1].nco_phase <= nco_phase;
      meta_q[1].nco_step <= step_q;
      for (int stage = 2; stage < LATENCY; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  assign meta_o = meta_q[LATENCY-1];

  // The ring selection meets the power of a beat two clocks after the
  // estimator takes it, so the beat's modulation follows it in a register of
  // its own that feeds every lane.
  modulation_e modulation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulation_q <= MOD_QPSK;
    end else begin
      modulation_q <= meta_q[1].modulation;
    end
  end

  // input symbols
  sym_beat_t sym_q[SYM_DELAY+1];

  always_ff @(posedge clk_i) begin
    sym_q[0] <= sym_i;
    for (int stage = 1; stage <= SYM_DELAY; stage++) begin
      sym_q[stage] <= sym_q[stage-1];
    end
  end

  // Most symbols of the estimator feed two pairs. The earlier symbol of each
  // pair comes from a second register, kept apart in synthesis, so that each
  // input bit still drives few loads.
  (* keep *) sym_t [POLS-1:0][FOE_PAIRS-1:0] earlier_q;

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      earlier_q[pol] <= sym_i[pol][FOE_PAIRS-1:0];
    end
  end

  // A restart command waits for the next valid beat, which then restarts the
  // average as a restart beat does. The step keeps its value until the first
  // estimate after it.
  logic restart_request_q;
  logic estimator_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_request_q <= 1'b0;
    end else if (srst_i) begin
      restart_request_q <= 1'b0;
    end else begin
      restart_request_q <= average_restart_i || (restart_request_q && !meta_q[0].valid);
    end
  end

  assign estimator_restart = meta_q[0].restart || (meta_q[0].valid && restart_request_q);

  // offset estimate
  logic estimate_valid;
  logic signed [NCO_W-1:0] estimate;

  mkb_foe_estimator u_estimator (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .srst_i           (srst_i),
      .valid_i          (meta_q[0].valid),
      .restart_i        (estimator_restart),
      .sym_i            (sym_q[0]),
      .earlier_i        (earlier_q),
      .leak_shift_i     (leak_shift_q),
      .ring_inner_low_i (cfg_q.ring_inner_low),
      .ring_inner_high_i(cfg_q.ring_inner_high),
      .ring_outer_low_i (cfg_q.ring_outer_low),
      .ring_outer_high_i(cfg_q.ring_outer_high),
      .modulation_i     (modulation_q),
      .estimate_valid_o (estimate_valid),
      .estimate_o       (estimate)
  );

  // step register
  // The status port reads a kept copy of the step, loaded alike, because the
  // step itself drives every lane of the NCO and would leave the port late.
  (* keep *) nco_t step_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      step_status_q <= '0;
    end else if (srst_i) begin
      step_q <= '0;
      step_status_q <= '0;
    end else if (cfg_q.step_override) begin
      step_q <= cfg_q.step_value;
      step_status_q <= cfg_q.step_value;
    end else if (estimate_valid && !freeze_i) begin
      step_q <= estimate;
      step_status_q <= estimate;
    end
  end

  assign status_o.step = step_status_q;

  // oscillator and derotation
  phasor_beat_t phasor;

  mkb_nco #(
      .TABLE_W(NCO_TABLE_W)
  ) u_nco (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .srst_i  (srst_i),
      .valid_i (meta_q[0].valid),
      .step_i  (step_q),
      .phase_o (nco_phase),
      .phasor_o(phasor)
  );

  // The join of the halves runs outside the products, so that the output
  // port follows a register of the unit's own.
  derotate_halves_beat_t halves;

  mkb_derotate u_derotate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sym_i   (sym_q[SYM_DELAY]),
      .phasor_i(phasor),
      .halves_o(halves)
  );

  mkb_derotate_join u_join (
      .clk_i   (clk_i),
      .halves_i(halves),
      .sym_o   (sym_o)
  );

  `MKB_ASSERT_KNOWN(meta_valid_known, meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(step_known, step_q, clk_i, rst_ni)
  `MKB_ASSERT(step_copy_equal, step_status_q == step_q, clk_i, rst_ni)
  `MKB_ASSERT(leak_copies_equal, leak_shift_q == {LEAK_COPIES{cfg_q.leak_shift}}, clk_i, rst_ni)
  `MKB_ASSERT(output_known, meta_o.valid |-> !$isunknown(sym_o), clk_i, rst_ni)
  `MKB_ASSERT(stop_passes, meta_i.stop |-> ##LATENCY meta_o.stop, clk_i, rst_ni && !srst_i)
  `MKB_ASSERT(tag_passes, meta_i.valid |-> ##LATENCY meta_o.valid && meta_o.tag == $past
                          (meta_i.tag, LATENCY), clk_i, rst_ni && !srst_i)

  for (genvar pol = 0; pol < POLS; pol++) begin : g_check
    `MKB_ASSERT(earlier_copied, meta_q[0].valid |-> earlier_q[pol] == sym_q[0][pol][FOE_PAIRS-1:0],
                clk_i, rst_ni)
  end

endmodule
