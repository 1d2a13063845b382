module formal_acq
  import mkb_pkg::*;
#(
    parameter int unsigned SWAP_HOLD = 134,
    parameter int unsigned DD_SETTLE = 11
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input acq_cfg_t        cfg_i,
    input modulation_e     modulation_i,
    input logic            block_i,
    input ingress_status_t ingress_status_i,
    input ted_status_t     ted_status_i,
    input adapt_status_t   adapt_status_i,
    input foe_status_t     foe_status_i,
    input cpr_status_t     cpr_status_i,
    input frame_status_t   frame_status_i,
    input slip_status_t    slip_status_i
);

  acq_cmd_t cmd;
  acq_status_t status;

  mkb_acq #(
      .SWAP_HOLD(SWAP_HOLD),
      .DD_SETTLE(DD_SETTLE)
  ) u_acq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .srst_i          (srst_i),
      .cfg_i           (cfg_i),
      .modulation_i    (modulation_i),
      .block_i         (block_i),
      .ingress_status_i(ingress_status_i),
      .ted_status_i    (ted_status_i),
      .adapt_status_i  (adapt_status_i),
      .foe_status_i    (foe_status_i),
      .cpr_status_i    (cpr_status_i),
      .frame_status_i  (frame_status_i),
      .slip_status_i   (slip_status_i),
      .cmd_o           (cmd),
      .status_o        (status)
  );

  acq_props u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .srst_i          (srst_i),
      .cfg_i           (cfg_i),
      .los_i           (ingress_status_i.los),
      .singular_event_i(adapt_status_i.singular_event),
      .frame_locked_i  (frame_status_i.locked),
      .state_i         (status.state),
      .timeout_i       (status.timeout),
      .guard_limit_i   (status.guard_limit),
      .return_limit_i  (status.return_limit)
  );

  // reset first, then any inputs and settings
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // The checker's dwell, restart and return counts equal the unit's registers, which
  // makes the bound inductive.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      timer_is_dwell : assert (u_acq.timer_q == u_props.dwell);
      count_is_restarts : assert (u_acq.guard_count_q == u_props.restarts);
      refused_is_seen : assert (u_acq.guard_refused_q == u_props.refused_seen);
      count_is_returns : assert (u_acq.return_count_q == u_props.returns);
    end
  end

  // seed commands against the state of the clock before, LOS after either reset
  acq_state_e state_before_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || srst_i) begin
      state_before_q <= ACQ_LOS;
    end else begin
      state_before_q <= status.state;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      estimate_in_timing : assert (cmd.seed_estimate == (status.state == ACQ_TIMING));
      restart_leaving_los :
      assert (cmd.seed_restart == (status.state == ACQ_TIMING && state_before_q == ACQ_LOS));
      shift_entering_cma :
      assert (cmd.adapt_shift_seed == (status.state == ACQ_CMA && state_before_q == ACQ_TIMING));
      cover_seed_restart : cover (cmd.seed_restart && !cfg_i.manual);
      cover_shift_seed : cover (cmd.adapt_shift_seed && !cfg_i.manual);
      cover_timing_again : cover (cmd.seed_estimate && status.timeout);
    end
  end

  // TED enabled outside LOS but for the clock after a timeout taken out of lock
  logic ted_locked_before_q;

  always_ff @(posedge clk_i) begin
    ted_locked_before_q <= ted_status_i.locked;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ted_restart_rule :
      assert (cmd.ted_enable == (status.state != ACQ_LOS && !(status.timeout && !ted_locked_before_q)));
      cover_ted_restart : cover (status.state == ACQ_TIMING && !cmd.ted_enable && !cfg_i.manual);
      cover_later_restart : cover (!cmd.ted_enable && status.timeout && state_before_q == ACQ_FRAME);
      cover_timeout_kept_ted :
      cover (status.timeout && state_before_q == ACQ_CMA && cmd.ted_enable);
      ingress_restart_in_los : assert (cmd.ingress_restart == (status.state == ACQ_LOS));
    end
  end

  // seed orientation, turned by a reseed that does not leave LOS
  seed_orientation_e orientation_q;
  seed_orientation_e orientation;

  always_comb begin
    orientation = orientation_q;
    if (cmd.adapt_reseed && state_before_q != ACQ_LOS) begin
      case (orientation_q)
        SEED_DIAGONAL: orientation = SEED_REAL;
        SEED_REAL: orientation = SEED_COMPLEX;
        default: orientation = SEED_DIAGONAL;
      endcase
    end else if (status.state == ACQ_LOS) begin
      orientation = SEED_DIAGONAL;
    end
  end

  logic complex_seen_q;
  logic manual_before_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || srst_i) begin
      orientation_q   <= SEED_DIAGONAL;
      complex_seen_q  <= 1'b0;
      manual_before_q <= 1'b0;
    end else begin
      orientation_q <= orientation;
      manual_before_q <= cfg_i.manual;
      complex_seen_q <= (complex_seen_q || cmd.seed_orientation == SEED_COMPLEX) &&
          status.state != ACQ_LOS;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      orientation_turned : assert (cmd.seed_orientation == orientation);
      locked_to_timing_reseeds :
      assert (!(state_before_q == ACQ_LOCKED && status.state == ACQ_TIMING && !manual_before_q) ||
              (cmd.adapt_reseed && status.lock_lost && !status.timeout));
      cover_early_loss :
      cover (state_before_q == ACQ_LOCKED && status.state == ACQ_TIMING && !manual_before_q);
      cover_complex_seed : cover (cmd.adapt_shift_seed && cmd.seed_orientation == SEED_COMPLEX);
      cover_diagonal_again :
      cover (cmd.adapt_shift_seed && cmd.seed_orientation == SEED_DIAGONAL && complex_seen_q);
    end
  end

  // joint mode withdrawn by a guard event in LOCKED until LOCKED is entered again
  logic joint_withdrawn_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || srst_i) begin
      joint_withdrawn_q <= 1'b0;
    end else begin
      joint_withdrawn_q <= status.state == ACQ_LOCKED &&
          (joint_withdrawn_q || adapt_status_i.singular_event);
    end
  end

  // row swap below the general rules, its hold ended with FRAME
  always @(posedge clk_i) begin
    if (rst_ni) begin
      joint_rule :
      assert (cmd.cpr_joint_allowed == (status.state == ACQ_LOCKED && !joint_withdrawn_q));
      swap_keeps_frame :
      assert (!cmd.adapt_swap_rows || (status.state == ACQ_FRAME && state_before_q == ACQ_FRAME));
      swap_hold_left_with_frame :
      assert (!(state_before_q == ACQ_FRAME && status.state != ACQ_FRAME) ||
              (u_acq.hold_q == '0 && !u_acq.swap_wait_q));
      early_loss_pulse :
      assert (status.early_loss == (state_before_q == ACQ_LOCKED && status.state == ACQ_TIMING &&
                                    !manual_before_q));
      cover_joint_withdrawn :
      cover (joint_withdrawn_q && status.state == ACQ_LOCKED && !cfg_i.manual);
    end
  end

endmodule
