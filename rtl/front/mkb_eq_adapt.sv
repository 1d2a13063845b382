`include "mkb_assert.svh"

module mkb_eq_adapt
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
(
    input  logic           clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           srst_i,
    // only some fields of the metadata are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_t          eq_in_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sample_beat_t   eq_in_sample_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_t          eq_out_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_beat_t      eq_out_sym_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_t          cpr_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_beat_t      cpr_z_i,
    input  decision_beat_t cpr_decision_i,
    input  phasor_beat_t   cpr_phasor_i,
    input  logic           bank_swap_i,
    input  adapt_cfg_t     cfg_i,
    // the command word also carries the commands of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_cmd_t       cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           coef_load_o,
    output coef_bank_t     coef_o,
    output adapt_status_t  status_o
);

  // stages in clocks after the beat is on eq_out_meta_i or cpr_meta_i
  localparam int unsigned CMA_ERROR_LATENCY = 7;
  localparam int unsigned DD_ERROR_LATENCY = 9;
  localparam int unsigned CMA_MERGE_STAGE = CMA_ERROR_LATENCY - 1;
  localparam int unsigned DD_MERGE_STAGE = DD_ERROR_LATENCY - 1;
  localparam int unsigned GRAD_TREE_LEVELS = (GRAD_LANES > 1) ? $clog2(GRAD_LANES) : 0;

  // stages in clocks after the merge
  localparam int unsigned ERROR_STAGE = 2;
  localparam int unsigned UPDATE_STAGE = ERROR_STAGE + GRAD_TREE_LEVELS + 3;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned PRIME_BEATS = (HISTORY + SAMPLES - 1) / SAMPLES;
  localparam int unsigned PRIME_W = $clog2(PRIME_BEATS + 1);
  localparam int unsigned SETTLE_CLOCKS = 2 + EQ_LATENCY;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  typedef logic [POSITION_W-1:0] position_t;

  typedef struct packed {
    logic valid;
    logic restart;
    logic first;
    logic last;
    tag_t tag;
    logic freeze;
    logic [MU_W-1:0] mu;
    logic [LEAK_W-1:0] leak_shift;
  } beat_ctl_t;

  function automatic beat_ctl_t beat_ctl(logic valid, logic restart, tag_t tag, position_t position,
                                         logic freeze, logic [MU_W-1:0] mu,
                                         logic [LEAK_W-1:0] leak_shift);
    beat_ctl_t ctl;
    ctl = '0;
    ctl.valid = valid;
    ctl.restart = restart;
    ctl.first = valid && (restart || position == '0);
    ctl.last = valid && ((restart ? '0 : position) == position_t'(BLOCK_BEATS - 1));
    ctl.tag = tag;
    ctl.freeze = freeze;
    ctl.mu = mu;
    ctl.leak_shift = leak_shift;
    return ctl;
  endfunction

  function automatic beat_ctl_t dropped(beat_ctl_t ctl, logic drop);
    beat_ctl_t kept;
    kept = ctl;
    kept.freeze = ctl.freeze || drop;
    return kept;
  endfunction

  position_t cma_position_q;
  position_t dd_position_q;
  beat_ctl_t [CMA_MERGE_STAGE:1] cma_ctl_q;
  beat_ctl_t [DD_MERGE_STAGE:1] dd_ctl_q;
  logic dd_select_q;
  logic dd_select_prev_q;
  logic dd_selected_q;
  logic [PRIME_W-1:0] prime_q;
  logic priming;
  beat_ctl_t read;
  beat_ctl_t merged;
  beat_ctl_t [UPDATE_STAGE:1] merged_q;
  grad_sym_t sym_q;
  radii_t radii;
  radii_t radii_q;
  error_beat_t cma_error;
  error_beat_t dd_error;
  (* keep *) error_beat_t error_q[ERROR_COPIES];
  window_beat_t window;
  logic gradient_done;
  gradient_bank_t gradient;
  logic reseed_q;
  logic swap_rows_q;
  logic reseed_prev_q;
  logic swap_rows_prev_q;
  logic bypass_q;
  logic bypass_prev_q;
  logic seed;
  logic shift_seed_q;
  logic shift_seed_prev_q;
  logic shift_seed;
  seed_orientation_e orientation_q;
  seed_orientation_e best_orientation;
  tap_bank_t shifted_bank;
  tap_bank_t seed_bank;
  logic swap_rows;
  logic [POWER_OUT_W-1:0] error_power;
  logic bank_swap_q;
  logic guard_singular;
  coef_bank_t guard_coef;
  logic rewrite;
  logic update_due;
  logic update_frozen;
  logic guard_pending;
  logic rewrite_q;
  logic reseeded;
  logic settling_q;
  logic [SETTLE_W-1:0] settle_count_q;
  logic settling;
  logic port_drop;
  logic seed_next;

  // block positions of the two error streams
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cma_position_q <= '0;
      dd_position_q  <= '0;
    end else if (srst_i) begin
      cma_position_q <= '0;
      dd_position_q  <= '0;
    end else begin
      if (eq_out_meta_i.valid) begin
        if (BLOCK_BEATS == 1) begin
          cma_position_q <= '0;
        end else begin
          cma_position_q <= (eq_out_meta_i.restart ? '0 : cma_position_q) + 1'b1;
        end
      end
      if (cpr_meta_i.valid) begin
        if (BLOCK_BEATS == 1) begin
          dd_position_q <= '0;
        end else begin
          dd_position_q <= (cpr_meta_i.restart ? '0 : dd_position_q) + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cma_ctl_q <= '0;
      dd_ctl_q  <= '0;
    end else if (srst_i) begin
      cma_ctl_q <= '0;
      dd_ctl_q  <= '0;
    end else begin
      cma_ctl_q[1] <= beat_ctl(
          eq_out_meta_i.valid,
          eq_out_meta_i.restart,
          eq_out_meta_i.tag,
          cma_position_q,
          cmd_i.adapt_freeze || port_drop,
          cfg_i.mu,
          cfg_i.leak_shift
      );
      for (int stage = 2; stage <= CMA_MERGE_STAGE; stage++) begin
        cma_ctl_q[stage] <= dropped(cma_ctl_q[stage-1], rewrite);
      end
      dd_ctl_q[1] <= beat_ctl(
          cpr_meta_i.valid,
          cpr_meta_i.restart,
          cpr_meta_i.tag,
          dd_position_q,
          cmd_i.adapt_freeze || port_drop,
          cfg_i.mu_dd,
          cfg_i.leak_shift
      );
      for (int stage = 2; stage <= DD_MERGE_STAGE; stage++) begin
        dd_ctl_q[stage] <= dropped(dd_ctl_q[stage-1], rewrite);
      end
    end
  end

  // A rewrite drops the blocks in flight, and the unit then settles until the
  // equalizer output shows a swap that can carry the rewritten bank, because
  // the updates of blocks filtered by an earlier bank do not belong to the
  // new taps.
  assign settling  = settling_q && !(bank_swap_i && settle_count_q == '0);
  assign port_drop = settling || rewrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settling_q <= 1'b0;
      settle_count_q <= '0;
    end else if (srst_i) begin
      settling_q <= 1'b0;
      settle_count_q <= '0;
    end else if (rewrite) begin
      settling_q <= 1'b1;
      settle_count_q <= SETTLE_W'(SETTLE_CLOCKS);
    end else begin
      settling_q <= settling;
      if (settle_count_q != '0) begin
        settle_count_q <= settle_count_q - 1'b1;
      end
    end
  end

  // constant-modulus and radius-directed errors
  always_comb begin
    radii = '0;
    radii.radius_directed = cmd_i.adapt_mode == ADAPT_RDE && eq_out_meta_i.modulation == MOD_QAM16;
    radii.cma = cfg_i.cma_radius;
    radii.inner = cfg_i.rde_radius_inner;
    radii.middle = cfg_i.rde_radius_middle;
    radii.outer = cfg_i.rde_radius_outer;
    radii.inner_threshold =
        radius_t'(({1'b0, cfg_i.rde_radius_inner} + {1'b0, cfg_i.rde_radius_middle}) >> 1);
    radii.outer_threshold =
        radius_t'(({1'b0, cfg_i.rde_radius_middle} + {1'b0, cfg_i.rde_radius_outer}) >> 1);
  end

  always_ff @(posedge clk_i) begin
    radii_q <= radii;
    for (int lane = 0; lane < GRAD_LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        sym_q[lane][pol] <= eq_out_sym_i[pol][GRAD_FIRST_LANE+lane];
      end
    end
  end

  mkb_eq_adapt_error u_error (
      .clk_i  (clk_i),
      .sym_i  (sym_q),
      .radii_i(radii_q),
      .error_o(cma_error)
  );

  // decision-directed error
  mkb_eq_adapt_dd u_dd (
      .clk_i       (clk_i),
      .z_i         (cpr_z_i),
      .decision_i  (cpr_decision_i),
      .phasor_i    (cpr_phasor_i),
      .quadrant_i  (cpr_meta_i.quadrant),
      .nco_phase_i (cpr_meta_i.nco_phase),
      .nco_step_i  (cpr_meta_i.nco_step),
      .modulation_i(cpr_meta_i.modulation),
      .error_o     (dd_error)
  );

  // one stream enters the gradient
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dd_select_q <= 1'b0;
      dd_select_prev_q <= 1'b0;
      dd_selected_q <= 1'b0;
      prime_q <= '0;
      merged_q <= '0;
    end else if (srst_i) begin
      dd_select_q <= 1'b0;
      dd_select_prev_q <= 1'b0;
      dd_selected_q <= 1'b0;
      prime_q <= '0;
      merged_q <= '0;
    end else begin
      dd_select_q <= cmd_i.adapt_mode == ADAPT_DD;
      dd_select_prev_q <= dd_select_q;
      if (dd_select_q != dd_select_prev_q) begin
        prime_q <= PRIME_W'(PRIME_BEATS - 1);
      end else if (prime_q != '0) begin
        prime_q <= prime_q - 1'b1;
      end
      dd_selected_q <= dd_select_q;
      merged_q[1]   <= dropped(merged, rewrite);
      for (int stage = 2; stage <= UPDATE_STAGE; stage++) begin
        merged_q[stage] <= dropped(merged_q[stage-1], rewrite);
      end
    end
  end

  // After a switch the delay line reads the new stream's first beats only to
  // rebuild its history, because the history it holds belongs to the other
  // stream.
  assign priming = dd_select_q != dd_select_prev_q || prime_q != '0;

  always_comb begin
    read   = dd_select_q ? dd_ctl_q[DD_MERGE_STAGE] : cma_ctl_q[CMA_MERGE_STAGE];
    merged = read;
    if (priming) begin
      merged.valid = 1'b0;
      merged.first = 1'b0;
      merged.last  = 1'b0;
    end
  end

  // Every group of gradient products reads a copy of the error of its own,
  // marked keep because synthesis would otherwise join the equal copies into
  // one register whose fan-out reaches every product.
  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < ERROR_COPIES; copy++) begin
      error_q[copy] <= dd_selected_q ? dd_error : cma_error;
    end
  end

  // equalizer input kept until its errors are known
  mkb_eq_delay_line #(
      .DEPTH(DEPTH)
  ) u_delay_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .srst_i        (srst_i),
      .write_valid_i (eq_in_meta_i.valid),
      .write_tag_i   (eq_in_meta_i.tag),
      .write_sample_i(eq_in_sample_i),
      .read_valid_i  (read.valid),
      .read_restart_i(read.restart),
      .read_tag_i    (read.tag),
      .window_o      (window)
  );

  mkb_eq_adapt_grad u_grad (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .srst_i    (srst_i),
      .valid_i   (merged_q[ERROR_STAGE].valid),
      .first_i   (merged_q[ERROR_STAGE].first),
      .last_i    (merged_q[ERROR_STAGE].last),
      .error_i   (error_q),
      .window_i  (window),
      .done_o    (gradient_done),
      .gradient_o(gradient)
  );

  // commands act on their rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reseed_q <= 1'b0;
      swap_rows_q <= 1'b0;
      reseed_prev_q <= 1'b0;
      swap_rows_prev_q <= 1'b0;
      bypass_q <= 1'b0;
      bypass_prev_q <= 1'b0;
    end else if (srst_i) begin
      reseed_q <= 1'b0;
      swap_rows_q <= 1'b0;
      reseed_prev_q <= 1'b0;
      swap_rows_prev_q <= 1'b0;
      bypass_q <= 1'b0;
      bypass_prev_q <= 1'b0;
    end else begin
      reseed_q <= cmd_i.adapt_reseed;
      swap_rows_q <= cmd_i.adapt_swap_rows;
      reseed_prev_q <= reseed_q;
      swap_rows_prev_q <= swap_rows_q;
      bypass_q <= cfg_i.bypass;
      bypass_prev_q <= bypass_q;
    end
  end

  assign seed = (bypass_q && !bypass_prev_q) || (reseed_q && !reseed_prev_q) || shift_seed;
  assign swap_rows = swap_rows_q && !swap_rows_prev_q;

  // a seed command that rises in the next clock
  assign seed_next = (cmd_i.adapt_reseed && !reseed_q) || (cmd_i.adapt_shift_seed && !shift_seed_q);

  // half-band seed moved to the carrier offset
  mkb_eq_seed u_seed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .srst_i       (srst_i),
      .valid_i      (eq_in_meta_i.valid),
      .sample_i     (eq_in_sample_i),
      .estimate_i   (cmd_i.seed_estimate),
      .restart_i    (cmd_i.seed_restart),
      .orientation_i(orientation_q),
      .seed_o       (shifted_bank),
      .best_o       (best_orientation)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_seed_q <= 1'b0;
      shift_seed_prev_q <= 1'b0;
      orientation_q <= SEED_DIAGONAL;
    end else if (srst_i) begin
      shift_seed_q <= 1'b0;
      shift_seed_prev_q <= 1'b0;
      orientation_q <= SEED_DIAGONAL;
    end else begin
      shift_seed_q <= cmd_i.adapt_shift_seed;
      shift_seed_prev_q <= shift_seed_q;
      orientation_q <= cmd_i.seed_orientation;
    end
  end

  // a plain reseed in the same clock wins
  assign shift_seed = shift_seed_q && !shift_seed_prev_q;
  assign seed_bank  = reseed_q && !reseed_prev_q ? lowpass_seed() : shifted_bank;

  // rewrite of the accumulators, decoded as the update part selects its write
  assign rewrite = seed || (!bypass_q && (swap_rows ||
      (update_due && !update_frozen && (guard_pending || guard_singular))));

  // the update registers the step size one clock ahead of the gradient
  mkb_eq_adapt_update u_update (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srst_i      (srst_i),
      .done_i      (gradient_done),
      .gradient_i  (gradient),
      .mu_i        (merged_q[UPDATE_STAGE-1].mu),
      .leak_shift_i(merged_q[UPDATE_STAGE].leak_shift),
      .freeze_i    (merged_q[UPDATE_STAGE].freeze),
      .seed_i      (seed),
      .seed_bank_i (seed_bank),
      .swap_rows_i (swap_rows),
      .hold_i      (bypass_q),
      .guard_i     (guard_singular),
      .seed_next_i (seed_next),
      .rewrite_i   (rewrite),
      .update_due_o   (update_due),
      .update_frozen_o(update_frozen),
      .guard_pending_o(guard_pending),
      .coef_load_o (coef_load_o),
      .coef_o      (coef_o),
      .guard_coef_o(guard_coef),
      .reseeded_o  (reseeded)
  );

  // singularity guard on every loaded bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_q <= 1'b0;
    end else if (srst_i) begin
      rewrite_q <= 1'b0;
    end else begin
      rewrite_q <= rewrite;
    end
  end

  // A rewrite of the accumulators makes every evaluation in flight stale, and
  // so does the load in the clock after it, which still carries the old bank.
  mkb_eq_guard u_guard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .srst_i     (srst_i),
      .flush_i    (rewrite || rewrite_q),
      .load_i     (coef_load_o),
      .coef_i     (guard_coef),
      .enable_i   (cfg_i.singular_enable),
      .threshold_i(cfg_i.singular_threshold),
      .singular_o (guard_singular)
  );

  // status
  mkb_eq_adapt_power u_power (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .srst_i (srst_i),
      .valid_i(merged_q[ERROR_STAGE].valid),
      .first_i(merged_q[ERROR_STAGE].first),
      .last_i (merged_q[ERROR_STAGE].last),
      .error_i(error_q[0]),
      .power_o(error_power)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_swap_q <= 1'b0;
    end else if (srst_i) begin
      bank_swap_q <= 1'b0;
    end else begin
      bank_swap_q <= bank_swap_i;
    end
  end

  assign status_o = '{
          singular_event: reseeded,
          bank_swap: bank_swap_q,
          error_power: error_power
      };

  `MKB_ASSERT_INIT(lanes_divide, LANES % GRAD_LANES == 0)
  `MKB_ASSERT(gradient_done_aligned, gradient_done |-> merged_q[UPDATE_STAGE].last, clk_i, rst_ni)
  `MKB_ASSERT(first_out_beat_restarts, eq_out_meta_i.valid && !$past(eq_out_meta_i.valid)
                                       |-> eq_out_meta_i.restart, clk_i, rst_ni)
  `MKB_ASSERT(first_cpr_beat_restarts, cpr_meta_i.valid && !$past(cpr_meta_i.valid)
                                       |-> cpr_meta_i.restart, clk_i, rst_ni)
  `MKB_ASSERT(cpr_tag_steps_by_lanes,
              cpr_meta_i.valid && !cpr_meta_i.restart |-> cpr_meta_i.tag == $past(cpr_meta_i.tag)
              + LANES, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(gradient_while_priming, priming && merged.valid, clk_i, rst_ni)
  `MKB_ASSERT(rewrite_starts_settling,
              rewrite && !srst_i |=> settling_q && settle_count_q == SETTLE_W'(SETTLE_CLOCKS),
              clk_i, rst_ni)
  `MKB_ASSERT(settling_drops_port_beats,
              settling && !srst_i |=> cma_ctl_q[1].freeze && dd_ctl_q[1].freeze, clk_i, rst_ni)
  `MKB_ASSERT(rewrite_drops_merged, rewrite && !srst_i |=> merged_q[UPDATE_STAGE].freeze, clk_i,
              rst_ni)
  `MKB_ASSERT_KNOWN(out_valid_known, eq_out_meta_i.valid, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(cpr_valid_known, cpr_meta_i.valid, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(command_known, cmd_i, clk_i, rst_ni)

endmodule
