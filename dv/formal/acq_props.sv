module acq_props
  import mkb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       srst_i,
    input acq_cfg_t   cfg_i,
    input logic       los_i,
    input logic       singular_event_i,
    input acq_state_e state_i,
    input logic       timeout_i,
    input logic       guard_limit_i
);

  localparam int unsigned DWELL_W = 20;
  localparam int unsigned RESTARTS_W = $bits(cfg_i.guard_restarts);

  typedef logic [DWELL_W-1:0] dwell_t;
  typedef logic [RESTARTS_W-1:0] restarts_t;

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

  assign attempt_start = srst_q || (left && (state_i == ACQ_TIMING || state_i == ACQ_LOCKED));
  assign restarts = attempt_start ? '0 : restarts_q;
  assign refused_seen = attempt_start ? 1'b0 : refused_seen_q;
  assign guard_event = singular_event_i && !cfg_i.manual && !los_i && !srst_i && !expired;
  assign guard_accepted = guard_event && (restarts < cfg_i.guard_restarts);
  assign guard_refused = guard_event && !guard_accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_state_q <= ACQ_LOS;
      restart_q <= 1'b1;
      dwell_q <= '0;
      srst_q <= 1'b1;
      restarts_q <= '0;
      refused_seen_q <= 1'b0;
      guard_limit_expected_q <= 1'b0;
    end else begin
      previous_state_q <= state_i;
      restart_q <= srst_i || guard_accepted;
      dwell_q <= dwell;
      srst_q <= srst_i;
      restarts_q <= guard_accepted ? restarts + restarts_t'(1) : restarts;
      refused_seen_q <= refused_seen || guard_refused;
      guard_limit_expected_q <= guard_refused && !refused_seen;
    end
  end

  // properties
  logic check_left_in_time;
  logic check_los_left;
  logic check_guard_limit;

  assign check_left_in_time = !expired_q || left;
  assign check_los_left = !los_clear_q || (state_i != ACQ_LOS);
  assign check_guard_limit = guard_limit_i == guard_limit_expected_q;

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
    end
  end

`else

  left_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expired |=> left);
  los_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) los_clear |=> state_i != ACQ_LOS);
  guard_limit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_guard_limit);

`endif

endmodule
