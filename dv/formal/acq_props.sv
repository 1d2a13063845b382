module acq_props
  import mkb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       srst_i,
    input acq_cfg_t   cfg_i,
    input logic       los_i,
    input logic       singular_event_i,
    input logic       frame_locked_i,
    input acq_state_e state_i,
    input logic       timeout_i,
    input logic       guard_limit_i,
    input logic       return_limit_i
);

  localparam int unsigned DWELL_W = 20;
  localparam int unsigned RESTARTS_W = $bits(cfg_i.guard_restarts);
  localparam int unsigned RETURNS_W = $bits(cfg_i.frame_returns);
  localparam int unsigned ELAPSED_W = 34;
  localparam int unsigned PASS_W = 23;

  typedef logic [DWELL_W-1:0] dwell_t;
  typedef logic [RESTARTS_W-1:0] restarts_t;
  typedef logic [RETURNS_W-1:0] returns_t;
  typedef logic [ELAPSED_W-1:0] elapsed_t;

  // timeout of each state, 0 for none
  dwell_t limit;

  always_comb begin
    case (state_i)
      ACQ_TIMING: limit = cfg_i.timeout_timing;
      ACQ_CMA: limit = cfg_i.timeout_cma;
      ACQ_FOE: limit = cfg_i.timeout_foe;
      ACQ_RDE: limit = cfg_i.timeout_rde;
      ACQ_FRAME: limit = cfg_i.timeout_frame;
      ACQ_DD: limit = cfg_i.timeout_dd;
      default: limit = '0;
    endcase
  end

  // Clocks spent in the state since it was entered or restarted by an
  // accepted guard event. A timeout out of TIMING lands in TIMING again and
  // counts as leaving it.
  acq_state_e previous_state_q;
  logic restart_q;
  dwell_t dwell_q;
  dwell_t dwell;
  logic entered;
  logic left;

  assign left = (state_i != previous_state_q) || timeout_i;
  assign entered = left || restart_q;
  assign dwell = entered ? '0 : ((dwell_q == '1) ? dwell_q : dwell_q + dwell_t'(1));

  // states due to leave in the next clock
  logic expired;
  logic los_clear;
  logic expired_q;
  logic los_clear_q;

  assign expired   = !cfg_i.manual && (limit != '0) && (dwell >= limit);
  assign los_clear = !cfg_i.manual && !srst_i && (state_i == ACQ_LOS) && !los_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q   <= 1'b0;
      los_clear_q <= 1'b0;
    end else begin
      expired_q   <= expired;
      los_clear_q <= los_clear;
    end
  end

  // Guard events accepted in the current attempt, which begins at every
  // entry to TIMING or LOCKED and at a software reset.
  logic srst_q;
  logic attempt_start;
  restarts_t restarts_q;
  restarts_t restarts;
  logic refused_seen_q;
  logic refused_seen;
  logic guard_event;
  logic guard_accepted;
  logic guard_refused;
  logic guard_limit_expected_q;

  // returns from DD to FRAME in the current attempt
  returns_t returns_q;
  returns_t returns;
  logic return_event;
  logic return_accepted;
  logic return_refused;
  logic return_accepted_q;
  logic return_refused_q;
  logic manual_q;

  assign attempt_start = srst_q || (left && (state_i == ACQ_TIMING || state_i == ACQ_LOCKED));
  assign restarts = attempt_start ? '0 : restarts_q;
  assign refused_seen = attempt_start ? 1'b0 : refused_seen_q;
  assign guard_event = singular_event_i && !cfg_i.manual && !los_i && !srst_i && !expired &&
      state_i != ACQ_LOS && state_i != ACQ_TIMING;
  assign guard_accepted = guard_event && (restarts < cfg_i.guard_restarts);
  assign guard_refused = guard_event && !guard_accepted;
  assign returns = attempt_start ? '0 : returns_q;
  assign return_event = !cfg_i.manual && !los_i && !srst_i && !expired && !guard_accepted &&
      state_i == ACQ_DD && !frame_locked_i;
  assign return_accepted = return_event && (returns < cfg_i.frame_returns);
  assign return_refused = return_event && !return_accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_state_q <= ACQ_LOS;
      restart_q <= 1'b1;
      dwell_q <= '0;
      srst_q <= 1'b1;
      restarts_q <= '0;
      refused_seen_q <= 1'b0;
      guard_limit_expected_q <= 1'b0;
      returns_q <= '0;
      return_accepted_q <= 1'b0;
      return_refused_q <= 1'b0;
      manual_q <= 1'b0;
    end else begin
      previous_state_q <= state_i;
      restart_q <= srst_i || guard_accepted;
      dwell_q <= dwell;
      srst_q <= srst_i;
      restarts_q <= guard_accepted ? restarts + restarts_t'(1) : restarts;
      refused_seen_q <= refused_seen || guard_refused;
      guard_limit_expected_q <= guard_refused && !refused_seen;
      returns_q <= return_accepted ? returns + returns_t'(1) : returns;
      return_accepted_q <= return_accepted;
      return_refused_q <= return_refused;
      manual_q <= cfg_i.manual;
    end
  end

  // Clocks of the attempt in the timed states, counted from its start or
  // from leaving LOCKED or LOS, while every setting keeps its value of the
  // attempt's first clock. The bound needs every timeout in use.
  acq_cfg_t cfg_q;
  logic held_q;
  logic held;
  logic bounded;
  logic bounded_q;
  logic in_attempt;
  elapsed_t elapsed_q;
  elapsed_t elapsed;

  assign held = attempt_start || (held_q && cfg_i == cfg_q);
  assign bounded = held && !cfg_i.manual && cfg_i.timeout_timing != '0 &&
      cfg_i.timeout_cma != '0 && cfg_i.timeout_foe != '0 && cfg_i.timeout_rde != '0 &&
      cfg_i.timeout_frame != '0 && cfg_i.timeout_dd != '0;
  assign in_attempt = state_i inside {ACQ_TIMING, ACQ_CMA, ACQ_FOE, ACQ_RDE, ACQ_FRAME, ACQ_DD};
  assign elapsed = (attempt_start || !in_attempt) ? '0 :
      ((elapsed_q == '1) ? elapsed_q : elapsed_q + elapsed_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      held_q <= 1'b0;
      bounded_q <= 1'b0;
      elapsed_q <= '0;
    end else begin
      cfg_q <= cfg_i;
      held_q <= held;
      bounded_q <= bounded && in_attempt;
      elapsed_q <= elapsed;
    end
  end

  // One pass is a visit of every state from CMA to DD and ends with a guard
  // restart. A visit left before its timeout lasts at most the timeout, and
  // the attempt's last visit one clock more. The budget adds one pass for
  // every accepted restart and one visit of FRAME and DD for every accepted
  // return, so it stays linear in the settings.
  elapsed_t pass_clocks;
  elapsed_t return_clocks;
  elapsed_t before_cma;
  elapsed_t before_state;
  elapsed_t budget_q;
  elapsed_t budget;
  elapsed_t state_allowance;
  elapsed_t attempt_allowance;

  assign pass_clocks = elapsed_t'(cfg_i.timeout_cma) + elapsed_t'(cfg_i.timeout_foe) +
      elapsed_t'(cfg_i.timeout_rde) + elapsed_t'(cfg_i.timeout_frame) +
      elapsed_t'(cfg_i.timeout_dd);
  assign return_clocks = elapsed_t'(cfg_i.timeout_frame) + elapsed_t'(cfg_i.timeout_dd);
  assign before_cma = elapsed_t'(cfg_i.timeout_timing);

  always_comb begin
    case (state_i)
      ACQ_CMA: before_state = before_cma;
      ACQ_FOE: before_state = before_cma + elapsed_t'(cfg_i.timeout_cma);
      ACQ_RDE:
      before_state = before_cma + elapsed_t'(cfg_i.timeout_cma) + elapsed_t'(cfg_i.timeout_foe);
      ACQ_FRAME:
      before_state = before_cma + elapsed_t'(cfg_i.timeout_cma) + elapsed_t'(cfg_i.timeout_foe) +
          elapsed_t'(cfg_i.timeout_rde);
      ACQ_DD: before_state = before_cma + pass_clocks - elapsed_t'(cfg_i.timeout_dd);
      default: before_state = '0;
    endcase
  end

  assign budget = attempt_start ? '0 : budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else if (guard_accepted) begin
      budget_q <= budget + pass_clocks;
    end else if (return_accepted) begin
      budget_q <= budget + return_clocks;
    end else begin
      budget_q <= budget;
    end
  end

  // every pass and return visit is shorter than 2^PASS_W clocks, which keeps
  // the sums below from wrapping
  elapsed_t budget_cap;

  assign budget_cap = (elapsed_t'(restarts) + elapsed_t'(returns)) << PASS_W;
  assign state_allowance = before_state + budget + elapsed_t'(dwell);
  assign attempt_allowance = before_cma + budget + pass_clocks;

  // Visits of the timed states in the current attempt. Each visit of a
  // state comes from one visit of the state before it in the sequence, so
  // the counts are bounded by the restart and return counts.
  typedef logic [RESTARTS_W+1:0] visits_t;

  visits_t timing_visits_q;
  visits_t cma_visits_q;
  visits_t foe_visits_q;
  visits_t rde_visits_q;
  visits_t fresh_frames_q;
  visits_t dd_visits_q;
  logic locked_start_q;
  visits_t timing_visits;
  visits_t cma_visits;
  visits_t foe_visits;
  visits_t rde_visits;
  visits_t fresh_frames;
  visits_t dd_visits;
  visits_t frame_visits;
  logic locked_start;
  logic fresh_frame;

  assign fresh_frame = left && state_i == ACQ_FRAME &&
      (previous_state_q == ACQ_FOE || previous_state_q == ACQ_RDE);
  assign timing_visits = (attempt_start ? '0 : timing_visits_q) +
      visits_t'(left && state_i == ACQ_TIMING);
  assign cma_visits = (attempt_start ? '0 : cma_visits_q) +
      visits_t'(entered && state_i == ACQ_CMA);
  assign foe_visits = (attempt_start ? '0 : foe_visits_q) + visits_t'(left && state_i == ACQ_FOE);
  assign rde_visits = (attempt_start ? '0 : rde_visits_q) + visits_t'(left && state_i == ACQ_RDE);
  assign fresh_frames = (attempt_start ? '0 : fresh_frames_q) + visits_t'(fresh_frame);
  assign dd_visits = (attempt_start ? '0 : dd_visits_q) + visits_t'(left && state_i == ACQ_DD);
  assign locked_start = attempt_start ? state_i == ACQ_LOCKED : locked_start_q;
  assign frame_visits = fresh_frames + visits_t'(returns) + visits_t'(locked_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_visits_q <= '0;
      cma_visits_q <= '0;
      foe_visits_q <= '0;
      rde_visits_q <= '0;
      fresh_frames_q <= '0;
      dd_visits_q <= '0;
      locked_start_q <= 1'b0;
    end else begin
      timing_visits_q <= timing_visits;
      cma_visits_q <= cma_visits;
      foe_visits_q <= foe_visits;
      rde_visits_q <= rde_visits;
      fresh_frames_q <= fresh_frames;
      dd_visits_q <= dd_visits;
      locked_start_q <= locked_start;
    end
  end

  // properties
  logic check_left_in_time;
  logic check_los_left;
  logic check_guard_limit;
  logic check_return_limit;
  logic check_return_taken;
  logic check_return_accepted;
  logic check_return_refused;
  logic check_dwell_within;
  logic check_counts_within;
  logic check_state_allowance;
  logic check_attempt_allowance;
  logic check_budget_within;
  logic structured;
  logic check_visits;

  assign check_left_in_time = !expired_q || left;
  assign check_los_left = !los_clear_q || (state_i != ACQ_LOS);
  assign check_guard_limit = guard_limit_i == guard_limit_expected_q;
  assign check_return_limit = return_limit_i == return_refused_q;
  assign check_return_taken = !(previous_state_q == ACQ_DD && state_i == ACQ_FRAME && !manual_q) ||
      return_accepted_q;
  assign check_return_accepted = !return_accepted_q || state_i == ACQ_FRAME;
  assign check_return_refused = !return_refused_q || (state_i == ACQ_TIMING && !timeout_i);
  assign check_dwell_within = !(bounded && in_attempt) || (dwell <= limit);
  assign check_counts_within = !bounded ||
      (restarts <= cfg_i.guard_restarts && returns <= cfg_i.frame_returns);
  assign check_state_allowance = !(bounded && in_attempt) || (elapsed <= state_allowance);
  assign structured = held && !cfg_i.manual;
  assign check_visits = !structured || (
      timing_visits <= visits_t'(1) &&
      cma_visits <= visits_t'(restarts) + timing_visits &&
      foe_visits <= cma_visits && rde_visits <= foe_visits && fresh_frames <= foe_visits &&
      dd_visits <= frame_visits &&
      (state_i != ACQ_TIMING || (timing_visits == visits_t'(1) && cma_visits == '0 && foe_visits == '0 && frame_visits == '0 &&
       dd_visits == '0 && returns == '0)) &&
      (state_i != ACQ_LOCKED || (locked_start && dd_visits == '0 && fresh_frames == '0 && returns == '0 &&
       timing_visits == '0)) &&
      (state_i != ACQ_CMA || foe_visits < cma_visits) &&
      (state_i != ACQ_FOE || (rde_visits < foe_visits && fresh_frames < foe_visits)) &&
      (state_i != ACQ_RDE || fresh_frames < foe_visits) &&
      (state_i != ACQ_FRAME || dd_visits < frame_visits));
  assign check_budget_within = !bounded || (budget <= budget_cap);
  assign check_attempt_allowance = !(bounded && in_attempt) || (elapsed <= attempt_allowance);

`ifdef FORMAL

  // the covers reach each timeout through the sequence, not by manual mode
  logic manual_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_seen_q <= 1'b0;
    end else if (cfg_i.manual) begin
      manual_seen_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      left_in_time : assert (check_left_in_time);
      los_left : assert (check_los_left);
      guard_limit_pulse : assert (check_guard_limit);
      return_limit_pulse : assert (check_return_limit);
      return_taken : assert (check_return_taken);
      return_accepted_to_frame : assert (check_return_accepted);
      return_refused_to_timing : assert (check_return_refused);
      dwell_within : assert (check_dwell_within);
      counts_within : assert (check_counts_within);
      visits_bounded : assert (check_visits);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_timing_timeout :
      cover (!manual_seen_q && expired_q && timeout_i && previous_state_q == ACQ_TIMING &&
             dwell_q > dwell_t'(1));
      cover_cma_timeout :
      cover (!manual_seen_q && expired_q && previous_state_q == ACQ_CMA && dwell_q > dwell_t'(1));
      cover_foe_timeout : cover (!manual_seen_q && expired_q && previous_state_q == ACQ_FOE);
      cover_rde_timeout : cover (!manual_seen_q && expired_q && previous_state_q == ACQ_RDE);
      cover_frame_timeout : cover (!manual_seen_q && expired_q && previous_state_q == ACQ_FRAME);
      cover_dd_timeout : cover (!manual_seen_q && expired_q && previous_state_q == ACQ_DD);
      cover_guard_restart :
      cover (!manual_seen_q && restart_q && state_i == ACQ_CMA && previous_state_q == ACQ_CMA);
      cover_guard_limit : cover (!manual_seen_q && guard_limit_i && restarts_q > restarts_t'(1));
      cover_cma_timeout_after_limit :
      cover (!manual_seen_q && expired_q && previous_state_q == ACQ_CMA && refused_seen_q &&
             restarts_q > restarts_t'(1));
      cover_guard_refused_locked :
      cover (!manual_seen_q && guard_limit_i && state_i == ACQ_LOCKED &&
             previous_state_q == ACQ_LOCKED);
      cover_left_before_timeout :
      cover (!manual_seen_q && left && !expired_q && previous_state_q == ACQ_FRAME &&
             state_i == ACQ_DD);
      cover_los_left : cover (!manual_seen_q && los_clear_q && state_i == ACQ_TIMING);
      cover_after_manual : cover (manual_seen_q && expired_q && previous_state_q == ACQ_DD);
      cover_frame_return : cover (!manual_seen_q && return_accepted_q && returns_q > returns_t'(1));
      cover_return_limit :
      cover (!manual_seen_q && return_limit_i && returns_q > returns_t'(0) && held_q);
      cover_attempt_allowance_reached :
      cover (!manual_seen_q && bounded && in_attempt && elapsed == attempt_allowance &&
             restarts_q == restarts_t'(1) && cfg_i.guard_restarts == restarts_t'(1));
    end
  end

`else

  left_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expired |=> left);
  los_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) los_clear |=> state_i != ACQ_LOS);
  guard_limit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_guard_limit);
  return_limit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_return_limit);
  return_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_return_taken);
  return_accepted_to_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_return_accepted);
  return_refused_to_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_return_refused);
  dwell_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_dwell_within);
  counts_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_counts_within);
  state_allowance_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_state_allowance);
  attempt_allowance_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_attempt_allowance);
  budget_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_budget_within);
  visits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_visits);

  // the closed form of the attempt bound, too wide a product for the proof
  elapsed_t attempt_bound;

  assign attempt_bound = before_cma + (elapsed_t'(cfg_i.guard_restarts) + elapsed_t'(1)) *
      pass_clocks + elapsed_t'(cfg_i.frame_returns) * return_clocks;

  attempt_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(bounded && in_attempt) || (elapsed <= attempt_bound));

`endif

endmodule
