`include "mkb_assert.svh"

module mkb_acq
  import mkb_pkg::*;
#(
    parameter int unsigned SWAP_HOLD = 3,
    parameter int unsigned DD_SETTLE = 0
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            srst_i,
    input  acq_cfg_t        cfg_i,
    input  modulation_e     modulation_i,
    input  logic            block_i,
    input  ingress_status_t ingress_status_i,
    input  ted_status_t     ted_status_i,
    input  adapt_status_t   adapt_status_i,
    input  foe_status_t     foe_status_i,
    input  cpr_status_t     cpr_status_i,
    input  frame_status_t   frame_status_i,
    input  slip_status_t    slip_status_i,
    output acq_cmd_t        cmd_o,
    output acq_status_t     status_o
);

  localparam int unsigned TIMER_W = 20;
  localparam int unsigned DD_BLOCKS_W = $bits(cfg_i.dd_blocks);
  localparam int unsigned BLOCKS_W = DD_BLOCKS_W + 1;
  localparam int unsigned PILOT_COUNT_W = 16;
  localparam int unsigned ERROR_SUM_W = 20;
  localparam int unsigned BIT_ERRORS_W = 3;
  localparam int unsigned GUARD_COUNT_W = $bits(cfg_i.guard_restarts);
  localparam int unsigned RETURN_COUNT_W = $bits(cfg_i.frame_returns);
  localparam int unsigned SEARCH_HOLD_CLOCKS = 3;
  localparam int unsigned HOLD_MAX = (SWAP_HOLD > SEARCH_HOLD_CLOCKS) ? SWAP_HOLD : SEARCH_HOLD_CLOCKS;
  localparam int unsigned HOLD_W = $clog2(HOLD_MAX + 1);
  localparam logic [HOLD_W-1:0] SEARCH_HOLD = HOLD_W'(SEARCH_HOLD_CLOCKS);
  localparam logic [HOLD_W-1:0] SWAP_SEARCH_HOLD = HOLD_W'(SWAP_HOLD);

  acq_state_e state_q;
  acq_state_e state_d;
  logic [TIMER_W-1:0] timer_q;
  logic [BLOCKS_W-1:0] blocks_q;
  logic swap_wait_q;
  logic swap_wait_d;
  logic [HOLD_W-1:0] hold_q;
  logic [HOLD_W-1:0] hold_d;
  logic lost_q;
  logic lost_d;
  logic reseed_q;
  logic reseed_d;
  logic swap_q;
  logic swap_d;
  logic timeout_q;
  logic timeout_d;
  logic lock_lost_q;
  logic lock_lost_d;
  logic relock_q;
  logic relock_d;
  logic ted_restart_q;
  logic ted_restart_d;
  logic foe_entry_q;
  logic seed_restart_q;
  logic shift_seed_q;
  logic [GUARD_COUNT_W-1:0] guard_count_q;
  logic [GUARD_COUNT_W-1:0] guard_count_d;
  logic [GUARD_COUNT_W-1:0] guard_count_next;
  logic guard_refused_q;
  logic guard_refused_d;
  logic guard_limit_q;
  logic guard_limit_d;
  logic [RETURN_COUNT_W-1:0] return_count_q;
  logic [RETURN_COUNT_W-1:0] return_count_d;
  logic return_limit_q;
  logic return_limit_d;
  logic early_loss;
  logic early_loss_q;
  logic window_passed_q;
  logic guard_open;
  logic joint_withdrawn_q;
  seed_orientation_e orientation_q;
  seed_orientation_e orientation_d;

  // timeout of the current state, 0 turns it off
  logic [TIMER_W-1:0] timeout_limit;
  logic [BLOCKS_W-1:0] block_limit;
  logic [BLOCKS_W-1:0] dd_limit;

  // DD counts its blocks once its first updates have reached the carrier
  // recovery output
  assign dd_limit = BLOCKS_W'(DD_SETTLE) + BLOCKS_W'(cfg_i.dd_blocks);

  always_comb begin
    timeout_limit = '0;
    block_limit   = '0;
    case (state_q)
      ACQ_TIMING: timeout_limit = cfg_i.timeout_timing;
      ACQ_CMA: begin
        timeout_limit = cfg_i.timeout_cma;
        block_limit   = BLOCKS_W'(cfg_i.cma_blocks);
      end
      ACQ_FOE: begin
        timeout_limit = cfg_i.timeout_foe;
        block_limit   = BLOCKS_W'(cfg_i.foe_settle_blocks);
      end
      ACQ_RDE: begin
        timeout_limit = cfg_i.timeout_rde;
        block_limit   = BLOCKS_W'(cfg_i.rde_blocks);
      end
      ACQ_FRAME: timeout_limit = cfg_i.timeout_frame;
      ACQ_DD: begin
        timeout_limit = cfg_i.timeout_dd;
        block_limit   = dd_limit;
      end
      default: ;
    endcase
  end

  logic timed_out;
  logic blocks_done;
  logic guard_event;
  logic guard_restart;
  logic guard_refused;
  logic attempt_start;
  logic dd_used;
  logic pilot_failed;
  logic lock_held;
  logic frame_return;
  logic return_refused;
  logic frame_returned;

  assign timed_out = timeout_limit != '0 && timer_q >= timeout_limit;
  assign blocks_done = blocks_q >= block_limit;
  assign dd_used = cfg_i.dd_blocks != '0;

  // Events that reach LOS or TIMING come from blocks adapted before the
  // freeze, so they are ignored, also in the clock that leaves LOS.
  assign guard_open = state_q != ACQ_LOS && state_q != ACQ_TIMING;

  // guard events, accepted while the attempt has restarts left
  assign guard_event = adapt_status_i.singular_event && !cfg_i.manual && !ingress_status_i.los &&
      !timed_out && guard_open;
  assign guard_restart = guard_event && guard_count_q < cfg_i.guard_restarts;
  assign guard_refused = guard_event && !guard_restart;

  // returns from DD to FRAME, accepted while the attempt has returns left
  assign frame_return = state_q == ACQ_DD && !frame_status_i.locked &&
      return_count_q < cfg_i.frame_returns;
  assign return_refused = state_q == ACQ_DD && !frame_status_i.locked && !frame_return;

  // pilot error rate over a window of pilots
  logic [PILOT_COUNT_W-1:0] pilot_count_q;
  logic [PILOT_COUNT_W-1:0] pilot_count_next;
  logic [ERROR_SUM_W-1:0] error_sum_q;
  logic check_q;
  logic [BIT_ERRORS_W:0] beat_errors;
  logic [PILOT_COUNT_W-1:0] window_size;
  logic counting;

  assign counting = state_q == ACQ_LOCKED || state_q == ACQ_DD;
  assign beat_errors = {1'b0, slip_status_i.pilot_bit_errors[0]} +
      {1'b0, slip_status_i.pilot_bit_errors[1]};
  assign pilot_count_next = pilot_count_q + PILOT_COUNT_W'(slip_status_i.pilot_count);
  assign window_size = PILOT_COUNT_W'(32'd1 << cfg_i.pilot_window_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_count_q <= '0;
      error_sum_q <= '0;
      check_q <= 1'b0;
    end else if (srst_i || !counting || state_d != state_q || check_q) begin
      pilot_count_q <= '0;
      error_sum_q <= '0;
      check_q <= 1'b0;
    end else if (slip_status_i.pilot_count != '0) begin
      pilot_count_q <= pilot_count_next;
      error_sum_q <= error_sum_q + ERROR_SUM_W'(beat_errors);
      check_q <= pilot_count_next >= window_size;
    end
  end

  assign pilot_failed = check_q && error_sum_q > ERROR_SUM_W'(cfg_i.pilot_error_limit);
  assign lock_held = frame_status_i.locked && !pilot_failed;

  // A visit to LOCKED whose first pilot window fails never delivered data,
  // so it ends the attempt and the next one starts from another seed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_passed_q <= 1'b0;
    end else if (srst_i || state_q != ACQ_LOCKED || state_d != ACQ_LOCKED) begin
      window_passed_q <= 1'b0;
    end else if (check_q && !pilot_failed) begin
      window_passed_q <= 1'b1;
    end
  end

  // state sequence
  always_comb begin
    state_d = state_q;
    swap_wait_d = swap_wait_q;
    hold_d = hold_q == '0 ? '0 : hold_q - 1'b1;
    lost_d = lost_q;
    reseed_d = 1'b0;
    swap_d = 1'b0;
    timeout_d = 1'b0;
    lock_lost_d = 1'b0;
    relock_d = 1'b0;
    ted_restart_d = 1'b0;
    return_limit_d = 1'b0;
    early_loss = 1'b0;
    frame_returned = 1'b0;

    if (cfg_i.manual) begin
      state_d = cfg_i.manual_state;
      swap_wait_d = 1'b0;
    end else if (ingress_status_i.los) begin
      state_d = ACQ_LOS;
      swap_wait_d = 1'b0;
      if (state_q == ACQ_LOCKED) begin
        lock_lost_d = 1'b1;
        lost_d = 1'b1;
      end
    end else if (timed_out) begin
      state_d = ACQ_TIMING;
      swap_wait_d = 1'b0;
      reseed_d = 1'b1;
      timeout_d = 1'b1;
      // A loop out of lock may hold a word outside its pull-in range, and
      // only a new acquisition brings it back. It can still show short
      // spells of lock that pass TIMING, so every timeout restarts it.
      ted_restart_d = !ted_status_i.locked;
    end else if (guard_restart) begin
      // the re-seeded Y row has no source yet, and only CMA converges it blind
      state_d = ACQ_CMA;
      swap_wait_d = 1'b0;
      if (state_q == ACQ_LOCKED) begin
        lock_lost_d = 1'b1;
        lost_d = 1'b1;
      end
    end else begin
      case (state_q)
        ACQ_LOS: begin
          state_d  = ACQ_TIMING;
          reseed_d = 1'b1;
        end
        ACQ_TIMING: begin
          if (ted_status_i.locked) state_d = ACQ_CMA;
        end
        ACQ_CMA: begin
          if (blocks_done) state_d = ACQ_FOE;
        end
        ACQ_FOE: begin
          if (blocks_done) state_d = modulation_i == MOD_QAM16 ? ACQ_RDE : ACQ_FRAME;
        end
        ACQ_RDE: begin
          if (blocks_done) state_d = ACQ_FRAME;
        end
        ACQ_FRAME: begin
          // the swap flag is watched during the hold, so the search starts
          // again in the clock after the hold when the flag has fallen
          if (swap_wait_q) begin
            swap_wait_d = frame_status_i.swap_detected;
          end

          if (hold_q != '0 || swap_wait_q) begin
            state_d = ACQ_FRAME;
          end else if (frame_status_i.swap_detected) begin
            swap_d = 1'b1;
            swap_wait_d = 1'b1;
            hold_d = SWAP_SEARCH_HOLD;
          end else if (frame_status_i.locked) begin
            state_d = dd_used ? ACQ_DD : ACQ_LOCKED;
          end
        end
        ACQ_DD: begin
          if (frame_return) begin
            state_d = ACQ_FRAME;
            frame_returned = 1'b1;
          end else if (return_refused) begin
            // the attempt ends as on a timeout, so FRAME and DD cannot alternate for ever
            state_d = ACQ_TIMING;
            reseed_d = 1'b1;
            return_limit_d = 1'b1;
          end else if (blocks_done) begin
            state_d = ACQ_LOCKED;
          end
        end
        ACQ_LOCKED: begin
          if (frame_status_i.locked && pilot_failed && !window_passed_q) begin
            state_d = ACQ_TIMING;
            reseed_d = 1'b1;
            early_loss = 1'b1;
            lock_lost_d = 1'b1;
            lost_d = 1'b1;
          end else if (!lock_held) begin
            state_d = ACQ_FRAME;
            lock_lost_d = 1'b1;
            lost_d = 1'b1;
            // the frame unit still holds its lock, so its search is restarted
            if (frame_status_i.locked) begin
              hold_d = SEARCH_HOLD;
            end
          end
        end
        default: state_d = ACQ_LOS;
      endcase
      if (state_d == ACQ_LOCKED && state_q != ACQ_LOCKED && lost_q) begin
        relock_d = 1'b1;
        lost_d   = 1'b0;
      end
    end

    // the swap hold ends when FRAME is left
    if (state_q == ACQ_FRAME && state_d != ACQ_FRAME) begin
      hold_d = '0;
    end
  end

  // A guard event in LOCKED withdraws joint mode until the next entry to
  // LOCKED, refused or not, because the adaptation has re-seeded the Y row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joint_withdrawn_q <= 1'b0;
    end else if (srst_i || state_q != ACQ_LOCKED) begin
      joint_withdrawn_q <= 1'b0;
    end else if (adapt_status_i.singular_event) begin
      joint_withdrawn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_loss_q <= 1'b0;
    end else if (srst_i) begin
      early_loss_q <= 1'b0;
    end else begin
      early_loss_q <= early_loss;
    end
  end

  // seed orientation, turned by every reseed that ends a failed attempt
  always_comb begin
    orientation_d = orientation_q;
    if (state_d == ACQ_LOS) begin
      orientation_d = SEED_DIAGONAL;
    end else if (reseed_d && state_q != ACQ_LOS) begin
      case (orientation_q)
        SEED_DIAGONAL: orientation_d = SEED_REAL;
        SEED_REAL: orientation_d = SEED_COMPLEX;
        default: orientation_d = SEED_DIAGONAL;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orientation_q <= SEED_DIAGONAL;
    end else if (srst_i) begin
      orientation_q <= SEED_DIAGONAL;
    end else begin
      orientation_q <= orientation_d;
    end
  end

  // guard restart and frame return counts of the attempt
  assign guard_count_next = guard_count_q + 1'b1;

  always_comb begin
    attempt_start = (state_d == ACQ_TIMING || state_d == ACQ_LOCKED) &&
        (state_d != state_q || timeout_d);
    guard_count_d = guard_count_q;
    guard_refused_d = guard_refused_q;
    guard_limit_d = guard_refused && !guard_refused_q;
    return_count_d = return_count_q;
    if (attempt_start) begin
      guard_count_d   = '0;
      guard_refused_d = 1'b0;
      return_count_d  = '0;
    end else if (guard_restart) begin
      guard_count_d = guard_count_next;
    end else if (guard_refused) begin
      guard_refused_d = 1'b1;
    end
    if (frame_returned) begin
      return_count_d = return_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ACQ_LOS;
      timer_q <= '0;
      blocks_q <= '0;
      swap_wait_q <= 1'b0;
      hold_q <= '0;
      lost_q <= 1'b0;
      reseed_q <= 1'b0;
      swap_q <= 1'b0;
      timeout_q <= 1'b0;
      lock_lost_q <= 1'b0;
      relock_q <= 1'b0;
      ted_restart_q <= 1'b0;
      foe_entry_q <= 1'b0;
      guard_count_q <= '0;
      guard_refused_q <= 1'b0;
      guard_limit_q <= 1'b0;
      return_count_q <= '0;
      return_limit_q <= 1'b0;
    end else if (srst_i) begin
      state_q <= ACQ_LOS;
      timer_q <= '0;
      blocks_q <= '0;
      swap_wait_q <= 1'b0;
      hold_q <= '0;
      lost_q <= 1'b0;
      reseed_q <= 1'b0;
      swap_q <= 1'b0;
      timeout_q <= 1'b0;
      lock_lost_q <= 1'b0;
      relock_q <= 1'b0;
      ted_restart_q <= 1'b0;
      foe_entry_q <= 1'b0;
      guard_count_q <= '0;
      guard_refused_q <= 1'b0;
      guard_limit_q <= 1'b0;
      return_count_q <= '0;
      return_limit_q <= 1'b0;
    end else begin
      state_q <= state_d;
      swap_wait_q <= swap_wait_d;
      hold_q <= hold_d;
      lost_q <= lost_d;
      reseed_q <= reseed_d;
      swap_q <= swap_d;
      timeout_q <= timeout_d;
      lock_lost_q <= lock_lost_d;
      relock_q <= relock_d;
      ted_restart_q <= ted_restart_d;
      foe_entry_q <= state_d == ACQ_FOE && state_q != ACQ_FOE;
      guard_count_q <= guard_count_d;
      guard_refused_q <= guard_refused_d;
      guard_limit_q <= guard_limit_d;
      return_count_q <= return_count_d;
      return_limit_q <= return_limit_d;

      if (state_d != state_q || reseed_d || guard_restart) begin
        timer_q  <= '0;
        blocks_q <= '0;
      end else begin
        if (timer_q != '1) timer_q <= timer_q + 1'b1;
        if (block_i && blocks_q != '1) blocks_q <= blocks_q + 1'b1;
      end
    end
  end

  // The offset estimate restarts only on leaving LOS, because a timeout
  // usually passes TIMING in one clock and its sum would hold a single beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_restart_q <= 1'b0;
      shift_seed_q   <= 1'b0;
    end else if (srst_i) begin
      seed_restart_q <= 1'b0;
      shift_seed_q   <= 1'b0;
    end else begin
      seed_restart_q <= state_d == ACQ_TIMING && state_q == ACQ_LOS;
      shift_seed_q   <= state_d == ACQ_CMA && state_q == ACQ_TIMING;
    end
  end

  // commands follow the state register
  logic adapt_running;

  always_comb begin
    adapt_running = state_q != ACQ_LOS && state_q != ACQ_TIMING;

    cmd_o = '0;
    cmd_o.ted_enable = state_q != ACQ_LOS && !ted_restart_q;
    cmd_o.dc_freeze = state_q == ACQ_LOS;
    cmd_o.iq_freeze = state_q == ACQ_LOS;
    cmd_o.agc_freeze = state_q == ACQ_LOS;
    cmd_o.ingress_restart = state_q == ACQ_LOS;
    cmd_o.adapt_freeze = !adapt_running;
    cmd_o.foe_freeze = !adapt_running || state_q == ACQ_CMA;
    cmd_o.frame_search = (state_q == ACQ_FRAME || state_q == ACQ_DD || state_q == ACQ_LOCKED) &&
        !swap_wait_q && hold_q == '0;
    cmd_o.cpr_joint_allowed = state_q == ACQ_LOCKED && !joint_withdrawn_q;
    cmd_o.locked = state_q == ACQ_LOCKED;
    cmd_o.adapt_reseed = reseed_q;
    cmd_o.adapt_swap_rows = swap_q;
    cmd_o.foe_restart = foe_entry_q;
    cmd_o.seed_estimate = state_q == ACQ_TIMING;
    cmd_o.seed_restart = seed_restart_q;
    cmd_o.adapt_shift_seed = shift_seed_q;
    cmd_o.seed_orientation = orientation_q;

    case (state_q)
      ACQ_RDE: cmd_o.adapt_mode = ADAPT_RDE;
      ACQ_DD: cmd_o.adapt_mode = ADAPT_DD;
      ACQ_FRAME: cmd_o.adapt_mode = modulation_i == MOD_QAM16 ? ADAPT_RDE : ADAPT_CMA;
      ACQ_LOCKED: begin
        if (dd_used) begin
          cmd_o.adapt_mode = ADAPT_DD;
        end else begin
          cmd_o.adapt_mode = modulation_i == MOD_QAM16 ? ADAPT_RDE : ADAPT_CMA;
        end
      end
      default: cmd_o.adapt_mode = ADAPT_CMA;
    endcase
  end

  assign status_o.state = state_q;
  assign status_o.lock_lost = lock_lost_q;
  assign status_o.relock = relock_q;
  assign status_o.timeout = timeout_q;
  assign status_o.guard_limit = guard_limit_q;
  assign status_o.return_limit = return_limit_q;
  assign status_o.early_loss = early_loss_q;

  logic unused_status;
  assign unused_status = ^{adapt_status_i, foe_status_i, cpr_status_i, frame_status_i.preamble_miss,
                           frame_status_i.sf_boundary, frame_status_i.quadrant,
                           slip_status_i.slip_event, slip_status_i.pilot_seen,
                           ingress_status_i.power_x, ingress_status_i.power_y,
                           ted_status_i.freq_word};

  `MKB_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MKB_ASSERT(joint_only_locked, cmd_o.cpr_joint_allowed |-> state_q == ACQ_LOCKED, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(joint_with_reseed, cmd_o.cpr_joint_allowed && (reseed_q || swap_q), clk_i,
                    rst_ni)
  `MKB_ASSERT_NEVER(reseed_twice, reseed_q && reseed_d && !srst_i, clk_i, rst_ni)
  `MKB_ASSERT(los_freezes, ingress_status_i.los && !cfg_i.manual |-> state_d == ACQ_LOS, clk_i,
              rst_ni)
  `MKB_ASSERT(swap_in_frame, swap_d |-> state_q == ACQ_FRAME && !cfg_i.manual, clk_i, rst_ni)
  `MKB_ASSERT(swap_stays_in_frame, swap_d |-> state_d == ACQ_FRAME, clk_i, rst_ni)
  `MKB_ASSERT(swap_hold_ends_with_frame,
              state_q == ACQ_FRAME && state_d != ACQ_FRAME && !srst_i |=> hold_q == '0 && !swap_wait_q,
              clk_i, rst_ni)
  `MKB_ASSERT_NEVER(guard_in_los_or_timing,
                    guard_restart && (state_q == ACQ_LOS || state_q == ACQ_TIMING), clk_i, rst_ni)
  `MKB_ASSERT(swap_holds_search, swap_q |-> hold_q == SWAP_SEARCH_HOLD && !cmd_o.frame_search,
              clk_i, rst_ni)
  `MKB_ASSERT(seed_restart_enters_timing, seed_restart_q |-> state_q == ACQ_TIMING, clk_i, rst_ni)
  `MKB_ASSERT(shift_seed_enters_cma, shift_seed_q |-> state_q == ACQ_CMA, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(shift_seed_with_reseed, shift_seed_q && reseed_q, clk_i, rst_ni)
  `MKB_ASSERT(relock_enters_locked, relock_d |-> state_d == ACQ_LOCKED, clk_i, rst_ni)
  `MKB_ASSERT(lock_lost_leaves_locked,
              lock_lost_d |-> state_q == ACQ_LOCKED && state_d != ACQ_LOCKED, clk_i, rst_ni)
  `MKB_ASSERT(relock_after_loss, relock_d |-> lost_q, clk_i, rst_ni)
  `MKB_ASSERT(
      locked_left_with_pulse,
      state_q == ACQ_LOCKED && state_d != ACQ_LOCKED && !cfg_i.manual && !srst_i |-> lock_lost_d,
      clk_i, rst_ni)
  `MKB_ASSERT(guard_returns_to_cma, guard_restart |-> state_d == ACQ_CMA, clk_i, rst_ni)
  `MKB_ASSERT(guard_restart_bounded, guard_restart |-> guard_count_q < cfg_i.guard_restarts, clk_i,
              rst_ni)
  `MKB_ASSERT(guard_counted, guard_restart && !srst_i |=> guard_count_q == $past(guard_count_next),
              clk_i, rst_ni)
  `MKB_ASSERT(guard_count_cleared,
              attempt_start && !srst_i |=> guard_count_q == '0 && !guard_refused_q, clk_i, rst_ni)
  `MKB_ASSERT(guard_refused_keeps_state,
              guard_refused |-> state_d != ACQ_CMA || state_q == ACQ_CMA || state_q == ACQ_TIMING,
              clk_i, rst_ni)
  `MKB_ASSERT(guard_refused_keeps_timer,
              guard_refused && state_d == state_q && !srst_i |=> timer_q != '0, clk_i, rst_ni)
  `MKB_ASSERT(guard_refused_keeps_lock,
              guard_refused && state_q == ACQ_LOCKED && lock_held |-> state_d == ACQ_LOCKED, clk_i,
              rst_ni)
  `MKB_ASSERT(guard_limit_once, guard_limit_d |-> guard_refused && !guard_refused_q, clk_i, rst_ni)
  `MKB_ASSERT(guard_limit_after_restarts, guard_limit_d |-> guard_count_q >= cfg_i.guard_restarts,
              clk_i, rst_ni)
  `MKB_ASSERT(
      return_bounded,
      state_q == ACQ_DD && state_d == ACQ_FRAME && !cfg_i.manual |-> frame_returned && return_count_q < cfg_i.frame_returns,
      clk_i, rst_ni)
  `MKB_ASSERT(return_counted, frame_returned && !srst_i |=> return_count_q == $past(return_count_q)
                              + 1'b1, clk_i, rst_ni)
  `MKB_ASSERT(return_count_cleared, attempt_start && !srst_i |=> return_count_q == '0, clk_i,
              rst_ni)
  `MKB_ASSERT(return_limit_restarts, return_limit_d |-> state_d == ACQ_TIMING && reseed_d, clk_i,
              rst_ni)
  `MKB_ASSERT(early_loss_restarts,
              early_loss |-> state_q == ACQ_LOCKED && state_d == ACQ_TIMING && reseed_d, clk_i,
              rst_ni)
  `MKB_ASSERT_NEVER(early_loss_after_clean_window, early_loss && window_passed_q, clk_i, rst_ni)
  `MKB_ASSERT(early_loss_judged_on_window, early_loss |-> pilot_failed, clk_i, rst_ni)
  `MKB_ASSERT(orientation_diagonal_in_los, state_q == ACQ_LOS |-> orientation_q == SEED_DIAGONAL,
              clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(orientation_known, orientation_q, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(orientation_unused, orientation_q == seed_orientation_e'(2'd3), clk_i, rst_ni)
  `MKB_ASSERT(ted_restart_on_timeout, ted_restart_d |-> timeout_d && !ted_status_i.locked, clk_i,
              rst_ni)
  `MKB_ASSERT(ted_restart_with_reseed, ted_restart_q |-> reseed_q && status_o.timeout, clk_i,
              rst_ni)
  `MKB_ASSERT(ted_enabled_outside_los, !cmd_o.ted_enable |-> state_q == ACQ_LOS || ted_restart_q,
              clk_i, rst_ni)
  `MKB_ASSERT(dd_waits_for_updates,
              state_q == ACQ_DD && state_d == ACQ_LOCKED && !cfg_i.manual |-> blocks_q >= dd_limit,
              clk_i, rst_ni)
  `MKB_ASSERT(return_limit_at_bound,
              return_limit_d |-> state_q == ACQ_DD && return_count_q >= cfg_i.frame_returns, clk_i,
              rst_ni)

endmodule
