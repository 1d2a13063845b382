`include "mkb_assert.svh"

module mkb_cpr_tentative
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic           clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           clear_i,
    input  beat_ctrl_t     ctrl_i,
    input  sym_beat_t      sym_i,
    input  sym_beat_t      sym_cross_i,
    input  sym_beat_t      sym_late_i,
    output sym_beat_t      sym_late_o,
    output decision_beat_t tentative_o,
    output quadrant_t      turn_o
);

  localparam int unsigned SPAN = 2 * SIDE_BEATS + 1;
  localparam int unsigned QUADS = EXT_LEN / SUB_LEN;
  localparam int unsigned QUAD_W = FOURTH_W + 2;
  localparam int unsigned HALF_W = FOURTH_W + 3;
  localparam int unsigned STAGE_WINDOW = FOURTH_LATENCY + SIDE_BEATS;
  localparam int unsigned STAGE_JOINT = STAGE_WINDOW + WINSUM_LATENCY;
  localparam int unsigned STAGE_CORDIC = STAGE_JOINT + JOINT_SUM_LATENCY;
  localparam int unsigned STAGE_UNWRAP = STAGE_CORDIC + CORDIC_LATENCY;
  localparam int unsigned STAGE_ROM = STAGE_UNWRAP + UNWRAP_LATENCY;
  localparam int unsigned STAGE_DEROTATE = STAGE_ROM + ROM_LATENCY;
  localparam int unsigned ROTATE_PRODUCT_W = SYM_W + PHASOR_W;
  localparam int unsigned ROTATE_SUM_W = ROTATE_PRODUCT_W + 1;
  localparam int unsigned JOINT_PRODUCT_W = WINSUM_W + PHASOR_W;
  localparam int unsigned JOINT_SUM_W = JOINT_PRODUCT_W + 1;
  localparam int unsigned PHASOR_SHIFT_W = 10;
  localparam int unsigned SUBS_PER_COPY = 4;
  localparam int unsigned RELATIVE4_COPIES = (SUBS + SUBS_PER_COPY - 1) / SUBS_PER_COPY;
  localparam int unsigned SLICE_W = 16;
  localparam logic signed [WINSUM_W-1:0] WINSUM_MAX = {1'b0, {(WINSUM_W - 1) {1'b1}}};
  localparam logic signed [WINSUM_W-1:0] WINSUM_MIN = {1'b1, {(WINSUM_W - 1) {1'b0}}};

  typedef logic signed [QUAD_W-1:0] quad_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [JOINT_SUM_W-1:0] joint_sum_t;
  typedef logic signed [ROTATE_SUM_W-1:0] rotate_sum_t;
  typedef winsum_t [SUBS-1:0] winsum_subs_t;

  localparam joint_sum_t JOINT_ROUND = joint_sum_t'(1 << (PHASOR_SHIFT_W - 1));

  `MKB_ASSERT_INIT(phasor_unit_shift, (1 << PHASOR_SHIFT_W) == PHASOR_ONE)
  `MKB_ASSERT_INIT(lanes_in_sub_blocks, LANES % SUB_LEN == 0)

  // beat control along the pass
  beat_ctrl_t ctrl_stage[STAGE_DEROTATE+DEROTATE_LATENCY+1];

  assign ctrl_stage[0] = ctrl_i;

  for (genvar stage = 1; stage <= STAGE_DEROTATE + DEROTATE_LATENCY; stage++) begin : g_ctrl
    beat_ctrl_t ctrl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else if (clear_i) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_stage[stage-1];
      end
    end

    assign ctrl_stage[stage] = ctrl_q;
  end

  // fourth powers
  fourth_t [POLS-1:0][LANES-1:0] fourth;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_fourth
    mkb_cpr_fourth u_fourth (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (ctrl_i.valid),
        .modulation_i(ctrl_i.modulation),
        .sym_i       (sym_i[pol]),
        .sym_cross_i (sym_cross_i[pol]),
        .fourth_o    (fourth[pol])
    );
  end

  // look-ahead: beats around the centre beat, index 0 the newest
  fourth_t [POLS-1:0][LANES-1:0] span_fourth[SPAN];
  logic span_restart[SPAN];

  assign span_fourth[0]  = fourth;
  assign span_restart[0] = ctrl_stage[FOURTH_LATENCY].valid && ctrl_stage[FOURTH_LATENCY].restart;

  for (genvar beat = 1; beat < SPAN; beat++) begin : g_span
    fourth_t [POLS-1:0][LANES-1:0] fourth_q;
    logic restart_q;

    always_ff @(posedge clk_i) begin
      fourth_q <= span_fourth[beat-1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restart_q <= 1'b0;
      end else if (clear_i) begin
        restart_q <= 1'b0;
      end else begin
        restart_q <= span_restart[beat-1];
      end
    end

    assign span_fourth[beat]  = fourth_q;
    assign span_restart[beat] = restart_q;
  end

  // extended row of the centre beat, cut at restart beats
  fourth_t [POLS-1:0][EXT_LEN-1:0] extended;

  for (genvar index = 0; index < EXT_LEN; index++) begin : g_extended
    localparam int POSITION = index - int'(WINDOW_BEFORE);
    localparam int OFFSET = (POSITION >= 0) ? POSITION / int'(LANES)
        : -((-POSITION + int'(LANES) - 1) / int'(LANES));
    localparam int unsigned LANE = unsigned'(POSITION - OFFSET * int'(LANES));
    localparam int unsigned BEAT = unsigned'(int'(SIDE_BEATS) - OFFSET);

    logic keep;

    always_comb begin
      keep = 1'b1;
      if (OFFSET < 0) begin
        for (int between = OFFSET + 1; between <= 0; between++) begin
          if (span_restart[int'(SIDE_BEATS)-between]) begin
            keep = 1'b0;
          end
        end
      end else if (OFFSET > 0) begin
        for (int between = 1; between <= OFFSET; between++) begin
          if (span_restart[int'(SIDE_BEATS)-between]) begin
            keep = 1'b0;
          end
        end
      end
    end

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign extended[pol][index] = keep ? span_fourth[BEAT][pol][LANE] : '0;
    end
  end

  // window sums: quads, halves, sub-block windows
  winsum_subs_t window_q[POLS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_window
    quad_t quad_re_q[QUADS];
    quad_t quad_im_q[QUADS];

    for (genvar quad = 0; quad < QUADS; quad++) begin : g_quad
      always_ff @(posedge clk_i) begin
        quad_re_q[quad] <= quad_t'(extended[pol][4*quad].re) + quad_t'(extended[pol][4*quad+1].re)
            + quad_t'(extended[pol][4*quad+2].re) + quad_t'(extended[pol][4*quad+3].re);
        quad_im_q[quad] <= quad_t'(extended[pol][4*quad].im) + quad_t'(extended[pol][4*quad+1].im)
            + quad_t'(extended[pol][4*quad+2].im) + quad_t'(extended[pol][4*quad+3].im);
      end
    end

    half_t half_re_q[QUADS-1];
    half_t half_im_q[QUADS-1];

    for (genvar half = 0; half + 1 < QUADS; half++) begin : g_half
      always_ff @(posedge clk_i) begin
        half_re_q[half] <= half_t'(quad_re_q[half]) + half_t'(quad_re_q[half+1]);
        half_im_q[half] <= half_t'(quad_im_q[half]) + half_t'(quad_im_q[half+1]);
      end
    end

    for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
      always_ff @(posedge clk_i) begin
        window_q[pol][sub].re <= WINSUM_W'(half_re_q[sub]) + WINSUM_W'(half_re_q[sub+2]);
        window_q[pol][sub].im <= WINSUM_W'(half_im_q[sub]) + WINSUM_W'(half_im_q[sub+2]);
      end
    end
  end

  // fourth power of the relative phasor
  phasor_t relative4;
  phasor_t relative4_delayed;
  phase_t  relative4_phase;

  assign relative4_phase = phase_t'({ctrl_i.relative, 2'b00});

  mkb_phasor_rom #(
      .PHASE_W(PHASE_W),
      .LATENCY(ROM_LATENCY)
  ) u_relative4_rom (
      .clk_i   (clk_i),
      .phase_i (relative4_phase),
      .phasor_o(relative4)
  );

  mkb_cpr_delay #(
      .WIDTH($bits(phasor_t)),
      .DEPTH(STAGE_JOINT - ROM_LATENCY - 1)
  ) u_relative4_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (relative4),
      .data_o (relative4_delayed)
  );

  // One copy of the last delay register per four sub-blocks, so that each
  // bit drives eight multipliers. The copies are kept because synthesis
  // merges registers that hold equal values.
  (* keep *) phasor_t relative4_joint_q[RELATIVE4_COPIES];

  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < RELATIVE4_COPIES; copy++) begin
      relative4_joint_q[copy] <= relative4_delayed;
    end
  end

  // joint sum: X plus Y turned by the relative phase, four times over
  winsum_subs_t window_x_q;
  winsum_subs_t window_y_q;
  winsum_subs_t channel_q[POLS];
  joint_sum_t joint_re_re_q[SUBS];
  joint_sum_t joint_im_im_q[SUBS];
  joint_sum_t joint_re_im_q[SUBS];
  joint_sum_t joint_im_re_q[SUBS];

  always_ff @(posedge clk_i) begin
    window_x_q <= window_q[0];
    window_y_q <= window_q[1];
  end

  function automatic logic signed [WINSUM_W-1:0] winsum_saturate(joint_sum_t value);
    if (value > joint_sum_t'(WINSUM_MAX)) begin
      return WINSUM_MAX;
    end else if (value < joint_sum_t'(WINSUM_MIN)) begin
      return WINSUM_MIN;
    end
    return WINSUM_W'(value);
  endfunction

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_joint
    localparam int unsigned COPY = sub / SUBS_PER_COPY;

    logic joint;
    joint_sum_t joint_re;
    joint_sum_t joint_im;
    phasor_t relative4_joint;

    assign relative4_joint = relative4_joint_q[COPY];

    always_ff @(posedge clk_i) begin
      joint_re_re_q[sub] <= joint_sum_t'(window_q[1][sub].re * relative4_joint.re);
      joint_im_im_q[sub] <= joint_sum_t'(window_q[1][sub].im * relative4_joint.im);
      joint_re_im_q[sub] <= joint_sum_t'(window_q[1][sub].re * relative4_joint.im);
      joint_im_re_q[sub] <= joint_sum_t'(window_q[1][sub].im * relative4_joint.re);
    end

    // X goes in above the rounding point, so the products, the rounding
    // constant and X make one sum in this stage; the result is the same as
    // adding X after the shift
    assign joint = ctrl_stage[STAGE_JOINT+1].joint[SUB_LEN*sub];
    assign joint_re = ((joint_sum_t'(window_x_q[sub].re) <<< PHASOR_SHIFT_W)
        + joint_re_re_q[sub] - joint_im_im_q[sub] + JOINT_ROUND) >>> PHASOR_SHIFT_W;
    assign joint_im = ((joint_sum_t'(window_x_q[sub].im) <<< PHASOR_SHIFT_W)
        + joint_re_im_q[sub] + joint_im_re_q[sub] + JOINT_ROUND) >>> PHASOR_SHIFT_W;

    always_ff @(posedge clk_i) begin
      if (joint) begin
        channel_q[0][sub].re <= winsum_saturate(joint_re);
        channel_q[0][sub].im <= winsum_saturate(joint_im);
      end else begin
        channel_q[0][sub] <= window_x_q[sub];
      end
      channel_q[1][sub] <= window_y_q[sub];
    end
  end

  // angle of each sub-block sum
  logic [SUBS-1:0][ANGLE_W-1:0] angle[POLS];
  logic [SUBS-1:0] angle_valid[POLS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_cordic_pol
    for (genvar sub = 0; sub < SUBS; sub++) begin : g_cordic
      // Every instance is kept as a module. In the whole small build synthesis
      // built one of them flat, with ripple-carry adds, and missed the clock.
      (* keep_hierarchy *)
      mkb_cordic #(
          .IN_W   (WINSUM_W),
          .ANGLE_W(ANGLE_W),
          .LATENCY(CORDIC_LATENCY)
      ) u_cordic (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(ctrl_stage[STAGE_CORDIC].valid),
          .x_i    (channel_q[pol][sub].re),
          .y_i    (channel_q[pol][sub].im),
          .valid_o(angle_valid[pol][sub]),
          .angle_o(angle[pol][sub])
      );
    end
  end

  // Empty sums, flagged in the cycle after the CORDIC input and delayed to
  // meet its angle. The angle of a zero vector is never used.
  logic [SUBS-1:0] empty_q[POLS];
  logic [SUBS-1:0] empty  [POLS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_empty
    for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
      always_ff @(posedge clk_i) begin
        empty_q[pol][sub] <= channel_q[pol][sub] == '0;
      end
    end

    mkb_cpr_delay #(
        .WIDTH(SUBS),
        .DEPTH(CORDIC_LATENCY - 1)
    ) u_empty_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (empty_q[pol]),
        .data_o (empty[pol])
    );
  end

  // quarter-turn unwrap per channel
  phase_t [SUBS-1:0] phase[POLS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_unwrap
    mkb_cpr_unwrap u_unwrap (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear_i),
        .valid_i  (ctrl_stage[STAGE_UNWRAP].valid),
        .restart_i(ctrl_stage[STAGE_UNWRAP].restart),
        .angle_i  (angle[pol]),
        .empty_i  (empty[pol]),
        .phase_o  (phase[pol])
    );
  end

  // Quarter turns of the relative phase for joint sub-blocks. A
  // per-polarization sub-block takes them from its own two references, and
  // a joint sub-block keeps those of the last per-polarization one, so Y's
  // joint reference starts at the quadrant of its own reference.
  localparam int unsigned TURN_SHIFT = PHASE_W - 2;
  localparam phase_t TURN_HALF = phase_t'(1) << (TURN_SHIFT - 1);
  localparam int unsigned STAGE_REFERENCE = STAGE_UNWRAP + 2;

  quadrant_t turn_carry_q;
  quadrant_t turn_start;
  quadrant_t turn_used[SUBS];
  quadrant_t turn_joint;
  logic sub_joint[SUBS];

  assign turn_start = ctrl_stage[STAGE_REFERENCE].restart ? 2'd0 : turn_carry_q;

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub_joint
    assign sub_joint[sub] = ctrl_stage[STAGE_REFERENCE].joint[SUB_LEN*sub];
  end

  always_comb begin
    quadrant_t running;
    running = turn_start;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (!sub_joint[sub]) begin
        running = quadrant_t'((phase[0][sub] - phase[1][sub] - ctrl_stage[STAGE_REFERENCE].relative
                               + TURN_HALF) >> TURN_SHIFT);
      end
      turn_used[sub] = running;
    end
  end

  assign turn_joint = sub_joint[0] ? turn_start : turn_used[SUBS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_carry_q <= '0;
    end else if (clear_i) begin
      turn_carry_q <= '0;
    end else if (ctrl_stage[STAGE_REFERENCE].valid) begin
      turn_carry_q <= turn_used[SUBS-1];
    end
  end

  // reference phase; in joint mode Y follows X less the relative phase
  phase_t reference_q[POLS][SUBS];

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_reference
    always_ff @(posedge clk_i) begin
      reference_q[0][sub] <= phase[0][sub];
      reference_q[1][sub] <= sub_joint[sub]
          ? phase[0][sub] - ctrl_stage[STAGE_REFERENCE].relative - {turn_used[sub], TURN_SHIFT'(0)}
          : phase[1][sub];
    end
  end

  // Turns of the joint lanes leave one clock ahead of the tentative
  // decisions, because the glue adds them into its registered copies of the
  // beat control.
  quadrant_t turn_q[STAGE_DEROTATE+DEROTATE_LATENCY-STAGE_REFERENCE-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < $size(turn_q); stage++) begin
        turn_q[stage] <= '0;
      end
    end else begin
      turn_q[0] <= turn_joint;
      for (int stage = 1; stage < $size(turn_q); stage++) begin
        turn_q[stage] <= turn_q[stage-1];
      end
    end
  end

  assign turn_o = turn_q[$size(turn_q)-1];

  // reference phasors
  phasor_t reference_phasor[POLS][SUBS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_rom_pol
    for (genvar sub = 0; sub < SUBS; sub++) begin : g_rom
      mkb_phasor_rom #(
          .PHASE_W(PHASE_W),
          .LATENCY(ROM_LATENCY)
      ) u_rom (
          .clk_i   (clk_i),
          .phase_i (reference_q[pol][sub]),
          .phasor_o(reference_phasor[pol][sub])
      );
    end
  end

  // derotation and slicing, from symbols registered at the input
  sym_beat_t sym_late_q;

  // The port takes a copy of its own of the input register, so that the
  // products do not load the output of the part. keep stops synthesis from
  // joining the copies.
  (* keep *)sym_beat_t sym_late_out_q;

  always_ff @(posedge clk_i) begin
    sym_late_q     <= sym_late_i;
    sym_late_out_q <= sym_late_i;
  end

  assign sym_late_o = sym_late_out_q;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_derotate_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_derotate
      localparam int unsigned SUB = lane / SUB_LEN;

      rotate_sum_t re_re_q;
      rotate_sum_t im_im_q;
      rotate_sum_t im_re_q;
      rotate_sum_t re_im_q;
      logic signed [SLICE_W-1:0] rotated_re_q;
      logic signed [SLICE_W-1:0] rotated_im_q;
      logic signed [SLICE_W-1:0] rotated_re;
      logic signed [SLICE_W-1:0] rotated_im;
      decision_t decision_q;

      always_ff @(posedge clk_i) begin
        re_re_q <= rotate_sum_t'(sym_late_q[pol][lane].re * reference_phasor[pol][SUB].re);
        im_im_q <= rotate_sum_t'(sym_late_q[pol][lane].im * reference_phasor[pol][SUB].im);
        im_re_q <= rotate_sum_t'(sym_late_q[pol][lane].im * reference_phasor[pol][SUB].re);
        re_im_q <= rotate_sum_t'(sym_late_q[pol][lane].re * reference_phasor[pol][SUB].im);
      end

      assign rotated_re = SLICE_W'((re_re_q + im_im_q + rotate_sum_t'(1 << (PHASOR_SHIFT_W - 1)))
                                   >>> PHASOR_SHIFT_W);
      assign rotated_im = SLICE_W'((im_re_q - re_im_q + rotate_sum_t'(1 << (PHASOR_SHIFT_W - 1)))
                                   >>> PHASOR_SHIFT_W);

      always_ff @(posedge clk_i) begin
        rotated_re_q <= rotated_re;
        rotated_im_q <= rotated_im;
      end

      always_ff @(posedge clk_i) begin
        decision_q <= slice(rotated_re_q, rotated_im_q,
                            ctrl_stage[STAGE_DEROTATE+DEROTATE_LATENCY-1].modulation);
      end

      assign tentative_o[pol][lane] = decision_q;
    end
  end

  for (genvar copy = 1; copy < RELATIVE4_COPIES; copy++) begin : g_copy_check
    `MKB_ASSERT(relative4_copies_equal, relative4_joint_q[copy] === relative4_joint_q[0], clk_i,
                rst_ni)
  end

  `MKB_ASSERT(cordic_aligned, ctrl_stage[STAGE_UNWRAP].valid |-> angle_valid[0][0], clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(ctrl_valid_known, ctrl_stage[STAGE_DEROTATE+DEROTATE_LATENCY].valid, clk_i,
                    rst_ni)

  logic unused;
  assign unused = ^{angle_valid[0], angle_valid[1]};

endmodule
