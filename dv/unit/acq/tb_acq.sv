module tb_acq;

  import mkb_pkg::*;

  logic clk;
  logic rst_n;
  logic srst;
  initial clk = 1'b0;
  always #5 clk = !clk;

  acq_cfg_t cfg;
  modulation_e modulation;
  logic block;
  ingress_status_t ingress_status;
  ted_status_t ted_status;
  frame_status_t frame_status;
  slip_status_t slip_status;
  acq_cmd_t cmd;
  acq_status_t status;
  adapt_status_t adapt_status;

  // longer than the swap flag's own fall, as at the top level
  localparam int unsigned SWAP_HOLD = 40;
  localparam int unsigned DD_SETTLE = 3;

  mkb_acq #(
      .SWAP_HOLD(SWAP_HOLD),
      .DD_SETTLE(DD_SETTLE)
  ) u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .srst_i          (srst),
      .cfg_i           (cfg),
      .modulation_i    (modulation),
      .block_i         (block),
      .ingress_status_i(ingress_status),
      .ted_status_i    (ted_status),
      .adapt_status_i  (adapt_status),
      .foe_status_i    ('0),
      .cpr_status_i    ('0),
      .frame_status_i  (frame_status),
      .slip_status_i   (slip_status),
      .cmd_o           (cmd),
      .status_o        (status)
  );

  // second unit behind the equalizer's block mark, with no tap load at all
  localparam int unsigned BLOCK_BEATS = BLOCK_LEN / LANES;

  acq_cfg_t bypass_cfg;
  ted_status_t bypass_ted_status;
  frame_status_t bypass_frame_status;
  acq_cmd_t bypass_cmd;
  acq_status_t bypass_status;
  meta_t eq_meta;
  meta_t eq_meta_out;
  sym_beat_t eq_sym;
  logic eq_swap;
  logic eq_block;

  mkb_mimo_eq u_mimo_eq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .srst_i     (1'b0),
      .meta_i     (eq_meta),
      .sample_i   ('0),
      .coef_load_i(1'b0),
      .coef_i     ('0),
      .bank_swap_o(eq_swap),
      .block_o    (eq_block),
      .meta_o     (eq_meta_out),
      .sym_o      (eq_sym)
  );

  mkb_acq u_acq_bypass (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .srst_i          (1'b0),
      .cfg_i           (bypass_cfg),
      .modulation_i    (MOD_QPSK),
      .block_i         (eq_block),
      .ingress_status_i('0),
      .ted_status_i    (bypass_ted_status),
      .adapt_status_i  ('0),
      .foe_status_i    ('0),
      .cpr_status_i    ('0),
      .frame_status_i  (bypass_frame_status),
      .slip_status_i   ('0),
      .cmd_o           (bypass_cmd),
      .status_o        (bypass_status)
  );

  int   errors = 0;
  int   checks = 0;
  int   reseeds = 0;
  int   swaps = 0;
  int   timeouts = 0;
  int   lock_losses = 0;
  int   relocks = 0;
  int   unlocked_starts = 0;
  int   guard_limits = 0;
  logic guard_limit_last = 1'b0;
  int   return_limits = 0;
  logic return_limit_last = 1'b0;
  int   early_losses = 0;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("error at %0t: %s (state %s)", $time, what, status.state.name());
    end
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic blocks(int count);
    repeat (count) begin
      block = 1'b1;
      step();
      block = 1'b0;
      step(3);
    end
  endtask

  // beats of pilots on both polarizations, with a quiet clock after each when gap is set
  task automatic pilot_beats(int beats, int errors_x, int errors_y, bit gap);
    repeat (beats) begin
      slip_status.pilot_seen = 2'b11;
      slip_status.pilot_count = PILOTS_PER_BEAT_W'(PILOTS_PER_BEAT);
      slip_status.pilot_bit_errors[0] = 3'(errors_x);
      slip_status.pilot_bit_errors[1] = 3'(errors_y);
      step();
      slip_status = '0;
      if (gap) step();
    end
  endtask

  // pulse counters and the joint rule, checked every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      reseeds <= reseeds + int'(cmd.adapt_reseed);
      swaps <= swaps + int'(cmd.adapt_swap_rows);
      timeouts <= timeouts + int'(status.timeout);
      lock_losses <= lock_losses + int'(status.lock_lost);
      relocks <= relocks + int'(status.relock);
      guard_limits <= guard_limits + int'(status.guard_limit);
      guard_limit_last <= status.guard_limit;
      if (status.guard_limit && guard_limit_last) begin
        errors++;
        $display("error at %0t: guard_limit longer than one clock", $time);
      end
      return_limits <= return_limits + int'(status.return_limit);
      early_losses <= early_losses + int'(status.early_loss);
      if (status.early_loss && !(status.lock_lost && status.state == ACQ_TIMING && cmd.adapt_reseed)) begin
        errors++;
        $display("error at %0t: early_loss without lock_lost, reseed and TIMING", $time);
      end
      return_limit_last <= status.return_limit;
      if (status.return_limit && return_limit_last) begin
        errors++;
        $display("error at %0t: return_limit longer than one clock", $time);
      end
      if (status.lock_lost && cmd.locked) begin
        errors++;
        $display("error at %0t: lock_lost pulse while locked is still commanded", $time);
      end
      if (status.relock && !cmd.locked) begin
        errors++;
        $display("error at %0t: relock pulse without the locked command", $time);
      end
      if (cmd.ingress_restart != (status.state == ACQ_LOS)) begin
        errors++;
        $display("error at %0t: ingress restart outside LOS or missing in LOS", $time);
      end
      if (cmd.cpr_joint_allowed && (status.state != ACQ_LOCKED || cmd.adapt_reseed ||
                                    cmd.adapt_swap_rows)) begin
        errors++;
        $display("error at %0t: joint allowed outside LOCKED", $time);
      end
    end
  end

  // FOE average restart in exactly the first clock of each FOE state
  acq_state_e state_before;
  acq_state_e bypass_state_before;
  int foe_entries = 0;
  int foe_restarts = 0;
  int bypass_foe_restarts = 0;
  int seed_restarts = 0;
  int shift_seeds = 0;
  int timing_cma_entries = 0;

  // ted_enable low in LOS and in the clock after a timeout taken with the TED out of lock
  logic ted_locked_before;
  int ted_restarts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_before <= ACQ_LOS;
      bypass_state_before <= ACQ_LOS;
      ted_locked_before <= 1'b0;
    end else begin
      // A software reset sends the state to LOS at the edge, so the clock
      // with srst high is left out and the state before is taken as LOS.
      if (!srst) begin
        if (cmd.foe_restart != (status.state == ACQ_FOE && state_before != ACQ_FOE)) begin
          errors++;
          $display("error at %0t: foe_restart %0d with state %s after %s", $time, cmd.foe_restart,
                   status.state.name(), state_before.name());
        end
        foe_entries <= foe_entries + int'(status.state == ACQ_FOE && state_before != ACQ_FOE);

        // offset estimate over TIMING, restarted on leaving LOS, shifted seed on entering CMA
        if (cmd.seed_estimate != (status.state == ACQ_TIMING)) begin
          errors++;
          $display("error at %0t: seed_estimate %0d in state %s", $time, cmd.seed_estimate,
                   status.state.name());
        end
        if (cmd.seed_restart != (status.state == ACQ_TIMING && state_before == ACQ_LOS)) begin
          errors++;
          $display("error at %0t: seed_restart %0d with state %s after %s", $time,
                   cmd.seed_restart, status.state.name(), state_before.name());
        end
        if (cmd.adapt_shift_seed != (status.state == ACQ_CMA && state_before == ACQ_TIMING)) begin
          errors++;
          $display("error at %0t: adapt_shift_seed %0d with state %s after %s", $time,
                   cmd.adapt_shift_seed, status.state.name(), state_before.name());
        end
        if (cmd.ted_enable != (status.state != ACQ_LOS && !(status.timeout && !ted_locked_before))) begin
          errors++;
          $display("error at %0t: ted_enable %0d in state %s after %s, timeout %0d, TED locked before %0d",
                   $time, cmd.ted_enable, status.state.name(), state_before.name(), status.timeout,
                   ted_locked_before);
        end
        ted_restarts <= ted_restarts + int'(status.state == ACQ_TIMING && !cmd.ted_enable);
        seed_restarts <= seed_restarts + int'(cmd.seed_restart);
        shift_seeds <= shift_seeds + int'(cmd.adapt_shift_seed);
        timing_cma_entries <= timing_cma_entries +
            int'(status.state == ACQ_CMA && state_before == ACQ_TIMING);
      end
      foe_restarts <= foe_restarts + int'(cmd.foe_restart);
      state_before <= srst ? ACQ_LOS : status.state;
      ted_locked_before <= ted_status.locked;
      if (bypass_cmd.foe_restart != (bypass_status.state == ACQ_FOE &&
                                     bypass_state_before != ACQ_FOE)) begin
        errors++;
        $display("error at %0t: bypass foe_restart %0d with state %s after %s", $time,
                 bypass_cmd.foe_restart, bypass_status.state.name(), bypass_state_before.name());
      end
      bypass_foe_restarts <= bypass_foe_restarts + int'(bypass_cmd.foe_restart);
      bypass_state_before <= bypass_status.state;
    end
  end

  // seed orientation, turned by every reseed that does not leave LOS
  seed_orientation_e orientation_expected = SEED_DIAGONAL;
  int turns = 0;
  int shifted_orientations[3] = '{0, 0, 0};

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      orientation_expected = SEED_DIAGONAL;
    end else begin
      if (cmd.adapt_reseed && state_before != ACQ_LOS) begin
        orientation_expected = orientation_expected == SEED_DIAGONAL ? SEED_REAL :
            orientation_expected == SEED_REAL ? SEED_COMPLEX : SEED_DIAGONAL;
        turns++;
      end else if (status.state == ACQ_LOS) begin
        orientation_expected = SEED_DIAGONAL;
      end
      if (cmd.seed_orientation != orientation_expected) begin
        errors++;
        $display("error at %0t: seed orientation %s, expected %s", $time,
                 cmd.seed_orientation.name(), orientation_expected.name());
      end
      if (cmd.adapt_shift_seed && cmd.seed_orientation <= SEED_COMPLEX) begin
        shifted_orientations[int'(cmd.seed_orientation)]++;
      end
    end
  end

  // one contiguous run of equalizer input beats, the first one a restart
  logic eq_enable = 1'b0;
  int unsigned eq_beats = 0;
  int eq_swaps = 0;
  int eq_ticks = 0;
  int eq_out_beats = 0;
  int tick_spacing_errors = 0;

  always @(negedge clk) begin
    eq_meta = META_IDLE;
    if (eq_enable) begin
      eq_meta.valid = 1'b1;
      eq_meta.restart = eq_beats == 0;
      eq_meta.tag = 32'(eq_beats * LANES);
      eq_beats++;
    end
  end

  // one tick per block of valid beats at the equalizer output
  always @(posedge clk) begin
    if (rst_n) begin
      eq_swaps <= eq_swaps + int'(eq_swap);
      eq_ticks <= eq_ticks + int'(eq_block);
      if (eq_meta_out.valid) eq_out_beats <= eq_out_beats + 1;
      if (eq_block && eq_out_beats != eq_ticks * int'(BLOCK_BEATS)) begin
        tick_spacing_errors <= tick_spacing_errors + 1;
      end
    end
  end

  task automatic expect_state(acq_state_e state, string what);
    check(status.state == state, $sformatf("%s: expected %s", what, state.name()));
  endtask

  // one superframe boundary with a failed preamble check
  task automatic preamble_missed();
    frame_status.sf_boundary   = 1'b1;
    frame_status.preamble_miss = 1'b1;
    step();
    frame_status.sf_boundary   = 1'b0;
    frame_status.preamble_miss = 1'b0;
    step(3);
  endtask

  // one guard event, with or without the guard_limit pulse in the next clock
  task automatic guard_event(bit pulse, string what);
    int limits_before;
    limits_before = guard_limits;
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    check(status.guard_limit == pulse, $sformatf(
          "%s: guard_limit %0s", what, pulse ? "pulse" : "low"));
    step();
    check(guard_limits == limits_before + int'(pulse), $sformatf("%s: guard_limit count", what));
  endtask

  // one loss of frame lock in DD, back to FRAME or, refused, to TIMING
  task automatic dd_lock_lost(bit refused, string what);
    int limits_before;
    int reseeds_before;
    int timeouts_before;
    limits_before   = return_limits;
    reseeds_before  = reseeds;
    timeouts_before = timeouts;
    expect_state(ACQ_DD, $sformatf("%s: in DD", what));
    frame_status.locked = 1'b0;
    step();
    check(status.return_limit == refused, $sformatf(
          "%s: return_limit %0s", what, refused ? "pulse" : "low"));
    expect_state(refused ? ACQ_TIMING : ACQ_FRAME, what);
    step();
    check(
        return_limits == limits_before + int'(refused) &&
              reseeds == reseeds_before + int'(refused) && timeouts == timeouts_before,
        $sformatf("%s: return_limit and reseed counts, no timeout", what));
  endtask

  // frame lock found again in FRAME
  task automatic frame_relock(string what);
    expect_state(ACQ_FRAME, $sformatf("%s: in FRAME", what));
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_DD, $sformatf("%s: DD again", what));
  endtask

  // acquisition from TIMING to LOCKED in QPSK without DD
  task automatic acquire();
    ted_status.locked = 1'b1;
    step(2);
    blocks(3);
    blocks(2);
    frame_status.locked = 1'b1;
    step(2);
  endtask

  initial begin
    int reseeds_before;
    int losses_before;
    int lock_losses_before;
    int relocks_before;
    int timeouts_before;
    int restarts_before;
    int early_before;
    int limits_before;
    int shifts_before;
    int swaps_before;
    int ted_restarts_before;
    seed_orientation_e orientation_before;

    cfg = '0;
    cfg.timeout_timing = 20'd200;
    cfg.timeout_cma = 20'd200;
    cfg.timeout_foe = 20'd200;
    cfg.timeout_rde = 20'd200;
    cfg.timeout_frame = 20'd100;
    cfg.timeout_dd = 20'd200;
    cfg.cma_blocks = 16'd3;
    cfg.foe_settle_blocks = 16'd2;
    cfg.rde_blocks = 16'd2;
    cfg.dd_blocks = 16'd0;
    cfg.pilot_error_limit = 16'd5;
    cfg.pilot_window_log2 = 4'd2;
    cfg.guard_restarts = 8'd8;
    cfg.frame_returns = 8'd4;
    modulation = MOD_QAM16;
    block = 1'b0;
    ingress_status = '0;
    ingress_status.los = 1'b1;
    ted_status = '0;
    frame_status = '0;
    slip_status = '0;
    bypass_cfg = '0;
    bypass_cfg.cma_blocks = 16'd3;
    bypass_cfg.foe_settle_blocks = 16'd2;
    bypass_ted_status = '0;
    bypass_ted_status.locked = 1'b1;
    bypass_frame_status = '0;
    eq_meta = META_IDLE;
    adapt_status = '0;
    srst = 1'b0;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(3);

    // loss of signal after reset
    expect_state(ACQ_LOS, "after reset");
    check(
        !cmd.ted_enable && cmd.dc_freeze && cmd.iq_freeze && cmd.agc_freeze &&
          cmd.ingress_restart && cmd.adapt_freeze && cmd.foe_freeze && !cmd.frame_search,
        "LOS freezes every loop and restarts the ingress loops");

    // signal returns
    ingress_status.los = 1'b0;
    step(2);
    expect_state(ACQ_TIMING, "signal present");
    check(reseeds == 1, "taps reseeded on leaving LOS");
    check(cmd.ted_enable && !cmd.dc_freeze && !cmd.ingress_restart && cmd.adapt_freeze &&
          cmd.foe_freeze, "TIMING commands");

    ted_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_CMA, "timing locked");
    check(!cmd.adapt_freeze && cmd.foe_freeze && cmd.adapt_mode == ADAPT_CMA, "CMA commands");
    blocks(2);
    expect_state(ACQ_CMA, "two of three CMA blocks");
    blocks(1);
    expect_state(ACQ_FOE, "CMA blocks done");
    check(!cmd.foe_freeze && cmd.adapt_mode == ADAPT_CMA, "FOE commands");
    check(foe_restarts == 1 && !cmd.foe_restart, "one FOE restart pulse on entry");
    blocks(2);
    expect_state(ACQ_RDE, "FOE settled in 16-QAM");
    check(cmd.adapt_mode == ADAPT_RDE, "RDE mode");
    blocks(2);
    expect_state(ACQ_FRAME, "RDE blocks done");
    check(cmd.frame_search && !cmd.locked, "frame search");

    // swap: rows swapped once, search held off for the hold after the flag clears
    frame_status.swap_detected = 1'b1;
    step(2);
    check(swaps == 1, "rows swapped once");
    check(!cmd.frame_search, "search lowered after a swap");
    step();
    frame_status.swap_detected = 1'b0;
    step(SWAP_HOLD - 3);
    check(swaps == 1, "one swap per detection");
    check(!cmd.frame_search, "search held for the swap hold");
    step();
    check(cmd.frame_search, "search raised after the swap hold");
    expect_state(ACQ_FRAME, "still searching");

    // frame lock with no DD stage
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_LOCKED, "frame locked");
    check(cmd.locked && cmd.cpr_joint_allowed && cmd.frame_search, "LOCKED commands");
    check(cmd.adapt_mode == ADAPT_RDE, "16-QAM keeps RDE without DD");

    // frame lock lost, relock from FRAME
    frame_status.locked = 1'b0;
    step(2);
    expect_state(ACQ_FRAME, "frame lock lost");
    check(lock_losses == 1 && !cmd.cpr_joint_allowed, "lock lost reported, joint withdrawn");
    reseeds_before = reseeds;
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_LOCKED, "relocked");
    check(relocks == 1 && reseeds == reseeds_before, "relock counted without reseed");

    // pilot errors: window of four pilots, limit 5
    pilot_beats(4 / PILOTS_PER_BEAT, PILOTS_PER_BEAT, 0, 1'b1);
    step(2);
    expect_state(ACQ_LOCKED, "4 errors are within the limit");
    pilot_beats(4 / PILOTS_PER_BEAT, PILOTS_PER_BEAT, PILOTS_PER_BEAT, 1'b1);
    step(2);
    expect_state(ACQ_FRAME, "8 pilot errors in the window");
    check(lock_losses == 2, "pilot error rate loses lock");
    check(!cmd.frame_search, "frame search restarted");
    step(3);
    expect_state(ACQ_LOCKED, "relocked on the new search");
    check(relocks == 2, "second relock");

    // timeout in FRAME restarts from TIMING with reseeded taps
    frame_status.locked = 1'b0;
    reseeds_before = reseeds;
    step(95);
    expect_state(ACQ_FRAME, "before the timeout");
    step(10);
    expect_state(ACQ_CMA, "timeout passed TIMING with the TED locked");
    check(timeouts == 1 && reseeds == reseeds_before + 1, "timeout with reseed");

    // loss of signal in CMA
    ingress_status.los = 1'b1;
    step(2);
    expect_state(ACQ_LOS, "loss of signal");
    check(cmd.adapt_freeze && cmd.foe_freeze && cmd.dc_freeze && cmd.agc_freeze, "LOS freezes");
    step(20);
    expect_state(ACQ_LOS, "LOS held");
    ingress_status.los = 1'b0;
    step(2);
    check(reseeds == reseeds_before + 2, "reseed before relock");

    // DD stage and QPSK path
    modulation = MOD_QPSK;
    cfg.dd_blocks = 16'd2;
    step(2);
    blocks(3);
    expect_state(ACQ_FOE, "second run in FOE");
    blocks(2);
    expect_state(ACQ_FRAME, "QPSK skips RDE");
    check(cmd.adapt_mode == ADAPT_CMA, "QPSK frame search on CMA");
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_DD, "DD after frame lock");
    check(cmd.adapt_mode == ADAPT_DD && !cmd.cpr_joint_allowed, "DD commands");
    blocks(DD_SETTLE + 1);
    expect_state(ACQ_DD, "DD holds for DD_SETTLE + dd_blocks blocks");
    blocks(1);
    expect_state(ACQ_LOCKED, "DD blocks done");
    check(cmd.adapt_mode == ADAPT_DD, "locked in DD");

    // manual mode
    cfg.manual = 1'b1;
    cfg.manual_state = ACQ_FOE;
    restarts_before = foe_restarts;
    step(2);
    expect_state(ACQ_FOE, "manual FOE");
    check(foe_restarts == restarts_before + 1, "FOE restart pulse on manual entry");
    check(!cmd.cpr_joint_allowed && !cmd.foe_freeze, "manual FOE commands");
    ingress_status.los = 1'b1;
    step(2);
    expect_state(ACQ_FOE, "manual ignores LOS");
    ingress_status.los = 1'b0;
    step(400);
    expect_state(ACQ_FOE, "manual has no timeout");
    cfg.manual_state = ACQ_LOCKED;
    step(2);
    check(cmd.cpr_joint_allowed, "manual LOCKED allows joint");
    cfg.manual = 1'b0;
    step(2);
    expect_state(ACQ_LOCKED, "automatic again from LOCKED");

    // loss case 1: pilot errors at the full error rate, as after a polarization jump
    cfg.dd_blocks  = 16'd0;
    reseeds_before = reseeds;
    losses_before  = lock_losses;
    relocks_before = relocks;
    step(2);
    expect_state(ACQ_LOCKED, "locked before the polarization jump");
    pilot_beats(4 / PILOTS_PER_BEAT, 0, 0, 1'b1);
    step(2);
    expect_state(ACQ_LOCKED, "a clean window before the polarization jump");
    pilot_beats(4, 2, 2, 1'b0);
    step();
    check(status.lock_lost && !cmd.locked, "pilot errors: lock_lost, locked withdrawn");
    step();
    check(lock_losses == losses_before + 1 && status.state == ACQ_FRAME,
          "pilot errors: back to FRAME");
    check(!cmd.frame_search, "pilot errors: frame search held low");
    frame_status.locked = 1'b0;
    step(2);
    check(cmd.frame_search && !cmd.locked, "pilot errors: searching, not locked");
    step(20);
    check(!cmd.locked && relocks == relocks_before, "pilot errors: no lock without a frame");
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_LOCKED, "pilot errors: relocked");
    check(relocks == relocks_before + 1 && reseeds == reseeds_before,
          "pilot errors: relock counted without reseed");

    // loss case 2: repeated preamble misses end the frame lock
    repeat (3) preamble_missed();
    expect_state(ACQ_LOCKED, "misses below the frame unit's limit keep the lock");
    check(lock_losses == losses_before + 1, "no loss on misses alone");
    preamble_missed();
    frame_status.locked = 1'b0;
    step();
    check(status.lock_lost && !cmd.locked, "misses: lock_lost pulse");
    step();
    check(lock_losses == losses_before + 2 && status.state == ACQ_FRAME, "misses: back to FRAME");
    check(cmd.frame_search, "misses: search stays up, the frame unit searches on its own");
    step(10);
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_LOCKED, "misses: relocked");
    check(relocks == relocks_before + 2 && reseeds == reseeds_before,
          "misses: relock without reseed");

    // loss case 3: all-zero input, loss of signal from LOCKED
    ingress_status.los = 1'b1;
    step();
    check(status.lock_lost, "loss of signal: lock_lost pulse");
    expect_state(ACQ_LOS, "loss of signal from LOCKED");
    check(!cmd.locked && !cmd.frame_search && !cmd.ted_enable, "loss of signal: locked withdrawn");
    frame_status.locked = 1'b0;
    ted_status.locked   = 1'b0;
    step(50);
    check(lock_losses == losses_before + 3 && relocks == relocks_before + 2,
          "loss of signal counted once");
    expect_state(ACQ_LOS, "LOS held while the input is zero");
    ingress_status.los = 1'b0;
    step(2);
    expect_state(ACQ_TIMING, "signal back: TIMING");
    check(reseeds == reseeds_before + 1, "signal back: reseeded");
    acquire();
    expect_state(ACQ_LOCKED, "signal back: relocked");
    check(relocks == relocks_before + 3 && lock_losses == losses_before + 3,
          "loss of signal: one relock");
    // singularity guard re-seeds Y, acquisition goes back to CMA
    cfg.dd_blocks = 16'd2;
    reseeds_before = reseeds;
    lock_losses_before = lock_losses;
    relocks_before = relocks;
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    step();
    expect_state(ACQ_CMA, "guard event leaves LOCKED for CMA");
    check(lock_losses == lock_losses_before + 1 && !cmd.locked && !cmd.cpr_joint_allowed,
          "guard event loses lock");
    check(reseeds == reseeds_before, "guard event sends no centre-spike reseed");
    check(!cmd.adapt_freeze && cmd.adapt_mode == ADAPT_CMA, "CMA commands after guard event");
    blocks(2);
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    blocks(2);
    expect_state(ACQ_CMA, "second guard event restarts the CMA blocks");
    blocks(1);
    expect_state(ACQ_FOE, "CMA blocks done after guard event");
    blocks(2);
    expect_state(ACQ_DD, "frame still locked, DD after guard event");
    blocks(DD_SETTLE + 2);
    expect_state(ACQ_LOCKED, "locked again after guard event");
    check(relocks == relocks_before + 1, "relock after guard event");
    check(guard_limits == 0, "two guard events are within the bound");

    // bound of three restarts, the count cleared on entry to LOCKED
    cfg.guard_restarts = 8'd3;
    lock_losses_before = lock_losses;
    relocks_before = relocks;
    reseeds_before = reseeds;
    guard_event(1'b0, "bound: first event from LOCKED");
    expect_state(ACQ_CMA, "bound: first event accepted");
    check(lock_losses == lock_losses_before + 1, "bound: first event loses lock");
    blocks(2);
    guard_event(1'b0, "bound: second event");
    blocks(2);
    expect_state(ACQ_CMA, "bound: second event restarts the CMA blocks");
    guard_event(1'b0, "bound: third event");
    blocks(2);
    expect_state(ACQ_CMA, "bound: third event restarts the CMA blocks");
    guard_event(1'b1, "bound: fourth event refused");
    expect_state(ACQ_CMA, "bound: refused event stays in CMA");
    blocks(1);
    expect_state(ACQ_FOE, "bound: refused event left the CMA block count running");
    guard_event(1'b0, "bound: second refusal of the attempt");
    expect_state(ACQ_FOE, "bound: refused event in FOE keeps FOE");
    check(status.state != ACQ_CMA && reseeds == reseeds_before, "bound: no restart, no reseed");
    blocks(2);
    expect_state(ACQ_DD, "bound: FOE settled after the refusal");
    blocks(DD_SETTLE + 2);
    expect_state(ACQ_LOCKED, "bound: locked");
    check(relocks == relocks_before + 1, "bound: relock");

    // a new attempt from LOCKED, a refused event, then the CMA timeout
    lock_losses_before = lock_losses;
    timeouts_before = timeouts;
    guard_event(1'b0, "timeout: first event of the new attempt");
    expect_state(ACQ_CMA, "timeout: count cleared on entry to LOCKED");
    check(lock_losses == lock_losses_before + 1, "timeout: lock lost");
    guard_event(1'b0, "timeout: second event");
    guard_event(1'b0, "timeout: third event");
    step(100);
    guard_event(1'b1, "timeout: refused event, one pulse in the new attempt");
    step(88);
    expect_state(ACQ_CMA, "timeout: CMA before its timeout");
    check(timeouts == timeouts_before, "timeout: no timeout within 190 clocks of the last restart");
    step(20);
    check(timeouts == timeouts_before + 1, "timeout: CMA timed out on the last accepted restart");
    check(reseeds == reseeds_before + 1, "timeout: reseed with the timeout");
    expect_state(ACQ_CMA, "timeout: TIMING passed with the TED locked");

    // the entry to TIMING cleared the count
    guard_event(1'b0, "TIMING: first event of the attempt");
    blocks(2);
    guard_event(1'b0, "TIMING: second event");
    blocks(2);
    guard_event(1'b0, "TIMING: third event");
    blocks(2);
    expect_state(ACQ_CMA, "TIMING: three restarts accepted");
    guard_event(1'b1, "TIMING: fourth event refused");
    blocks(1);
    expect_state(ACQ_FOE, "TIMING: CMA ends on its blocks");
    blocks(2);
    expect_state(ACQ_DD, "TIMING: DD");
    blocks(DD_SETTLE + 2);
    expect_state(ACQ_LOCKED, "TIMING: locked");

    // no restarts at all, a refused event keeps the lock
    cfg.guard_restarts = 8'd0;
    lock_losses_before = lock_losses;
    check(cmd.cpr_joint_allowed, "none: joint allowed before the event");
    guard_event(1'b1, "none: event in LOCKED refused");
    expect_state(ACQ_LOCKED, "none: lock kept");
    check(cmd.locked && lock_losses == lock_losses_before, "none: no lock loss");
    check(!cmd.cpr_joint_allowed, "none: joint withdrawn by the refused event");
    guard_event(1'b0, "none: one pulse per attempt");
    expect_state(ACQ_LOCKED, "none: still locked");
    step(200);
    check(!cmd.cpr_joint_allowed, "none: joint withdrawn until LOCKED is entered again");
    cfg.guard_restarts = 8'd8;

    // two returns from DD to FRAME per attempt, the third loss in DD restarts
    cfg.frame_returns = 8'd2;
    timeouts_before = timeouts;
    frame_status.locked = 1'b0;
    step(2);
    expect_state(ACQ_FRAME, "returns: lock lost from LOCKED");
    frame_relock("returns: first");
    dd_lock_lost(1'b0, "returns: first return");
    frame_relock("returns: second");
    dd_lock_lost(1'b0, "returns: second return");
    frame_relock("returns: third");
    dd_lock_lost(1'b1, "returns: third loss refused");
    step();
    expect_state(ACQ_CMA, "returns: TIMING passed with the TED locked");

    // the entry to TIMING clears the count, a guard restart does not
    blocks(3);
    blocks(2);
    frame_relock("returns: new attempt");
    dd_lock_lost(1'b0, "returns: first return of the new attempt");
    guard_event(1'b0, "returns: guard event in FRAME");
    expect_state(ACQ_CMA, "returns: guard restart");
    frame_status.locked = 1'b1;
    blocks(3);
    blocks(2);
    expect_state(ACQ_DD, "returns: DD after the guard restart");
    dd_lock_lost(1'b0, "returns: second return after the guard restart");
    frame_relock("returns: after two returns");
    dd_lock_lost(1'b1, "returns: guard restart kept the count");
    check(timeouts == timeouts_before, "returns: no timeout on the way");

    // the entry to LOCKED clears the count
    frame_status.locked = 1'b1;
    blocks(3);
    blocks(2);
    expect_state(ACQ_DD, "returns: DD with the frame locked");
    dd_lock_lost(1'b0, "returns: a return before lock");
    frame_relock("returns: before lock");
    blocks(DD_SETTLE + 2);
    expect_state(ACQ_LOCKED, "returns: locked");
    check(cmd.cpr_joint_allowed, "returns: joint allowed again on entry to LOCKED");
    frame_status.locked = 1'b0;
    step(2);
    frame_relock("returns: lost from LOCKED");
    dd_lock_lost(1'b0, "returns: first return after LOCKED");
    frame_relock("returns: after LOCKED");
    dd_lock_lost(1'b0, "returns: second return after LOCKED");

    // no returns at all
    cfg.frame_returns = 8'd0;
    frame_relock("none: DD");
    dd_lock_lost(1'b1, "none: first loss in DD refused");
    step();

    // the top of the field, 255 returns and a refusal
    cfg.frame_returns   = 8'd255;
    frame_status.locked = 1'b1;
    blocks(3);
    blocks(2);
    expect_state(ACQ_DD, "all: in DD");
    for (int count = 0; count < 255; count++) begin
      dd_lock_lost(1'b0, $sformatf("all: return %0d", count + 1));
      frame_relock($sformatf("all: after return %0d", count + 1));
    end
    dd_lock_lost(1'b1, "all: loss after 255 returns refused");
    check(timeouts == timeouts_before, "all: no timeout on the way");
    cfg.frame_returns = 8'd4;

    // pilot errors in the first window of a visit to LOCKED end the attempt
    cfg.dd_blocks = 16'd0;
    frame_status.locked = 1'b1;
    blocks(3);
    blocks(2);
    expect_state(ACQ_LOCKED, "early: locked");
    for (int visit = 0; visit < 4; visit++) begin
      seed_orientation_e orientation_before;
      orientation_before = cmd.seed_orientation;
      reseeds_before = reseeds;
      lock_losses_before = lock_losses;
      timeouts_before = timeouts;
      pilot_beats(4, 2, 2, 1'b0);
      step();
      check(status.lock_lost && status.early_loss && !cmd.locked, $sformatf(
            "early %0d: lock_lost and early_loss pulses", visit));
      step();
      check(
          status.state == ACQ_CMA && reseeds == reseeds_before + 1 &&
                lock_losses == lock_losses_before + 1 && timeouts == timeouts_before,
          $sformatf("early %0d: TIMING with a reseed, no timeout, CMA with the TED locked", visit));
      check(cmd.seed_orientation != orientation_before, $sformatf("early %0d: seed turned", visit));
      blocks(3);
      blocks(2);
      expect_state(ACQ_LOCKED, $sformatf("early %0d: locked again", visit));
    end

    // a clean first window keeps the later loss of the visit on FRAME
    pilot_beats(4 / PILOTS_PER_BEAT, 0, 0, 1'b1);
    step(2);
    reseeds_before = reseeds;
    pilot_beats(4, 2, 2, 1'b0);
    step(2);
    check(status.state == ACQ_FRAME && reseeds == reseeds_before,
          "late: back to FRAME without a reseed");
    step(5);
    expect_state(ACQ_LOCKED, "late: relocked");

    // slips in the first window of a visit
    early_before   = early_losses;
    reseeds_before = reseeds;
    repeat (8) begin
      slip_status.slip_event = 2'b11;
      step();
      slip_status = '0;
    end
    pilot_beats(4 / PILOTS_PER_BEAT, 0, 0, 1'b1);
    step(2);
    expect_state(ACQ_LOCKED, "slips: sixteen slips in the first window keep the lock");
    check(early_losses == early_before && reseeds == reseeds_before,
          "slips: no early loss and no reseed");

    // guard events in LOS, in the clock that leaves LOS and in TIMING are ignored
    limits_before = guard_limits;
    shifts_before = shift_seeds;
    reseeds_before = reseeds;
    ingress_status.los = 1'b1;
    step(2);
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    step();
    expect_state(ACQ_LOS, "ignored: event in LOS");
    ted_status.locked = 1'b0;
    ingress_status.los = 1'b0;
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    expect_state(ACQ_TIMING, "ignored: event in the clock that leaves LOS");
    step();
    check(reseeds == reseeds_before + 1, "ignored: LOS left with a reseed");
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    step(3);
    expect_state(ACQ_TIMING, "ignored: event in TIMING");
    cfg.guard_restarts = 8'd0;
    adapt_status.singular_event = 1'b1;
    step();
    adapt_status.singular_event = 1'b0;
    step(3);
    expect_state(ACQ_TIMING, "ignored: event in TIMING with no restarts left");
    check(guard_limits == limits_before, "ignored: no guard_limit pulse");
    cfg.guard_restarts = 8'd8;
    ted_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_CMA, "ignored: TIMING locked");
    check(shift_seeds == shifts_before + 1, "ignored: CMA starts from the shifted seed");

    // a guard restart in FRAME ends the swap hold
    frame_status.locked = 1'b0;
    blocks(3);
    blocks(2);
    expect_state(ACQ_FRAME, "hold: in FRAME");
    swaps_before = swaps;
    frame_status.swap_detected = 1'b1;
    step();
    frame_status.swap_detected = 1'b0;
    step();
    check(swaps == swaps_before + 1 && !cmd.frame_search, "hold: swap hold running");
    guard_event(1'b0, "hold: guard event during the swap hold");
    expect_state(ACQ_CMA, "hold: guard restart leaves FRAME");
    blocks(3);
    blocks(2);
    expect_state(ACQ_FRAME, "hold: FRAME again within the old hold");
    check(cmd.frame_search, "hold: searching at once in the new visit");

    // swap and an accepted guard event in one clock, the guard event wins
    frame_status.swap_detected = 1'b1;
    adapt_status.singular_event = 1'b1;
    step();
    frame_status.swap_detected = 1'b0;
    adapt_status.singular_event = 1'b0;
    expect_state(ACQ_CMA, "priority: guard event before the swap");
    step();
    check(swaps == swaps_before + 1, "priority: no row swap with the guard event");
    blocks(3);
    blocks(2);
    frame_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_LOCKED, "priority: locked");

    // manual entry to TIMING keeps the orientation and gives no reseed
    orientation_before = cmd.seed_orientation;
    reseeds_before = reseeds;
    cfg.manual = 1'b1;
    cfg.manual_state = ACQ_TIMING;
    step(2);
    expect_state(ACQ_TIMING, "manual TIMING");
    cfg.manual_state = ACQ_CMA;
    step(2);
    check(cmd.seed_orientation == orientation_before && reseeds == reseeds_before,
          "manual TIMING: orientation kept, no reseed");
    cfg.manual = 1'b0;
    blocks(3);
    blocks(2);
    expect_state(ACQ_LOCKED, "manual TIMING: locked");

    // loss of signal turns the seed back to diagonal
    ingress_status.los = 1'b1;
    step(2);
    check(cmd.seed_orientation == SEED_DIAGONAL, "LOS: diagonal seed");
    ingress_status.los = 1'b0;
    step(2);
    check(cmd.seed_orientation == SEED_DIAGONAL, "LOS left: diagonal seed");

    // every timeout taken with the TED out of lock restarts it, one with the TED locked does not
    ted_status.locked = 1'b0;
    ingress_status.los = 1'b1;
    step(2);
    ingress_status.los = 1'b0;
    step(2);
    expect_state(ACQ_TIMING, "restart: TIMING");
    timeouts_before = timeouts;
    ted_restarts_before = ted_restarts;
    step(int'(cfg.timeout_timing) + 2);
    expect_state(ACQ_TIMING, "restart: TIMING again after its timeout");
    check(timeouts == timeouts_before + 1 && ted_restarts == ted_restarts_before + 1 && cmd.ted_enable,
          "restart: one clock of ted_enable low for the timeout");
    step(int'(cfg.timeout_timing));
    check(timeouts == timeouts_before + 2 && ted_restarts == ted_restarts_before + 2,
          "restart: the next TIMING timeout restarts the TED again");
    ted_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_CMA, "restart: TED locked");
    step(int'(cfg.timeout_cma) + 4);
    check(timeouts == timeouts_before + 3 && ted_restarts == ted_restarts_before + 2,
          "restart: a CMA timeout with the TED locked keeps ted_enable high");
    expect_state(ACQ_CMA, "restart: TIMING passed with the TED locked");
    step(2);
    ted_status.locked = 1'b0;
    step(int'(cfg.timeout_cma));
    check(timeouts == timeouts_before + 4 && ted_restarts == ted_restarts_before + 3,
          "restart: a CMA timeout with the TED out of lock restarts it");
    expect_state(ACQ_TIMING, "restart: TIMING after the CMA timeout");
    ted_status.locked = 1'b1;
    step(2);
    expect_state(ACQ_CMA, "restart: TED locked again");
    check(turns >= 6, $sformatf("%0d seed turns", turns));
    check(shifted_orientations[0] > 0 && shifted_orientations[1] > 0 && shifted_orientations[2] > 0,
          $sformatf(
          "shifted seeds of each orientation %0d/%0d/%0d",
          shifted_orientations[0],
          shifted_orientations[1],
          shifted_orientations[2]
          ));

    // software reset
    srst = 1'b1;
    step(2);
    srst = 1'b0;
    step(1);
    check(status.state inside {ACQ_LOS, ACQ_TIMING}, "software reset restarts");
    check(foe_restarts == foe_entries && foe_entries >= 4, $sformatf(
          "%0d FOE restart pulses for %0d entries to FOE", foe_restarts, foe_entries));
    check(shift_seeds == timing_cma_entries && shift_seeds >= 4, $sformatf(
          "%0d shifted seeds for %0d entries to CMA from TIMING", shift_seeds, timing_cma_entries));
    check(seed_restarts >= 2, $sformatf("%0d offset estimate restarts", seed_restarts));

    // Block ticks are counted at the equalizer output whether or not the
    // taps load, so the sequence goes on with the adaptation bypassed.
    check(bypass_status.state == ACQ_CMA && eq_ticks == 0, "bypass: CMA waits for blocks");
    eq_enable = 1'b1;
    wait (eq_ticks == 2);
    step(2);
    check(bypass_status.state == ACQ_CMA, "bypass: two of three CMA blocks");
    wait (eq_ticks == 3);
    step(2);
    check(bypass_status.state == ACQ_FOE, "bypass: third block ends CMA");
    wait (eq_ticks == 4);
    step(2);
    check(bypass_status.state == ACQ_FOE, "bypass: one of two FOE blocks");
    wait (eq_ticks == 5);
    step(2);
    check(bypass_status.state == ACQ_FRAME, "bypass: FOE settled, QPSK goes to FRAME");
    bypass_frame_status.locked = 1'b1;
    step(2);
    check(bypass_status.state == ACQ_LOCKED && bypass_cmd.locked, "bypass: locked");
    eq_enable = 1'b0;
    step(20);
    check(eq_ticks == int'((eq_beats + BLOCK_BEATS - 1) / BLOCK_BEATS), $sformatf(
          "bypass: %0d ticks for %0d beats", eq_ticks, eq_beats));
    check(tick_spacing_errors == 0, "bypass: ticks one block apart at the equalizer output");
    check(eq_swaps == 0, "bypass: no bank swap on the way");
    check(bypass_foe_restarts == 1, "bypass: one FOE restart pulse");

    if (errors == 0) begin
      $display("PASS tb_acq: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL tb_acq: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
