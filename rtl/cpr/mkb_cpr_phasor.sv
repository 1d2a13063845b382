`include "mkb_assert.svh"

module mkb_cpr_phasor
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                  clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  clear_i,
    input  beat_ctrl_t            ctrl_i,
    input  phase_t                relative_early_i,
    input  vsum_beat_t            v_i,
    input  sym_beat_t             sym_i,
    input  logic           [15:0] floor_i,
    output vsum_beat_t            v_o,
    output vsum_lanes_t           v_joint_o,
    output sym_beat_t             z_o,
    output decision_beat_t        decision_o,
    output phasor_beat_t          phasor_o,
    output logic                  held_o
);

  localparam int unsigned AT_JOINT = JOINT_V_LATENCY;
  localparam int unsigned AT_HOLD_X = AT_JOINT + NORMALIZE_LATENCY;
  localparam int unsigned AT_JOINT_Y = AT_HOLD_X + HOLD_LATENCY;
  localparam int unsigned AT_HOLD_Y = AT_JOINT_Y + JOINT_Y_LATENCY;
  localparam int unsigned AT_FINAL = AT_HOLD_Y + HOLD_LATENCY;
  localparam int unsigned AT_OUT = AT_FINAL + FINAL_LATENCY;
  localparam int unsigned X_WAIT = JOINT_Y_LATENCY + HOLD_LATENCY;
  localparam int unsigned PHASOR_SHIFT_W = 10;
  localparam int unsigned LANES_PER_Y_COPY = 4;
  localparam int unsigned RELATIVE_Y_COPIES = (LANES + LANES_PER_Y_COPY - 1) / LANES_PER_Y_COPY;
  localparam int unsigned HALF_W = PHASOR_W / 2;
  localparam int unsigned HALF_PRODUCT_W = V_W + HALF_W;
  localparam int unsigned JOINT_SUM_W = V_W + PHASOR_SHIFT_W;
  localparam int unsigned PRODUCT_W = 2 * PHASOR_W + 1;
  localparam int unsigned Z_PRODUCT_W = SYM_W + PHASOR_W + 1;
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  typedef logic signed [HALF_W-1:0] high_t;
  typedef logic signed [HALF_W-1:0] low_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic signed [JOINT_SUM_W-1:0] joint_sum_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [Z_PRODUCT_W-1:0] z_product_t;

  // A phasor component e is split as 64 * high + low, both parts signed and
  // the lower one in [-32, 31], so that each product of V_Y has a multiplier
  // of six bits. A table entry lies within [-1024, 1024], and the upper part
  // within [-16, 16].
  function automatic high_t high_part(logic signed [PHASOR_W-1:0] value);
    return high_t'(value >>> HALF_W) + high_t'(value[HALF_W-1]);
  endfunction

  function automatic low_t low_part(logic [HALF_W-1:0] value);
    return low_t'(value);
  endfunction

  function automatic logic within_unit(phasor_t value);
    return value.re >= -PHASOR_W'(PHASOR_ONE) && value.re <= PHASOR_W'(PHASOR_ONE)
        && value.im >= -PHASOR_W'(PHASOR_ONE) && value.im <= PHASOR_W'(PHASOR_ONE);
  endfunction

  `MKB_ASSERT_INIT(phasor_unit_shift, (1 << PHASOR_SHIFT_W) == PHASOR_ONE)
  `MKB_ASSERT_INIT(stages_match, AT_OUT == STAGE_GATE - STAGE_V)
  `MKB_ASSERT_INIT(x_wait_long_enough, X_WAIT >= 2)

  // beat control along the step
  beat_ctrl_t ctrl_stage[AT_OUT+1];

  assign ctrl_stage[0] = ctrl_i;

  for (genvar stage = 1; stage <= AT_OUT; stage++) begin : g_ctrl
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

  // relative phasor, looked up twice
  phasor_t relative_read;
  phasor_t relative_y_read;

  mkb_phasor_rom #(
      .PHASE_W(PHASE_W),
      .LATENCY(ROM_LATENCY)
  ) u_relative_rom (
      .clk_i   (clk_i),
      .phase_i (relative_early_i),
      .phasor_o(relative_read)
  );

  mkb_phasor_rom #(
      .PHASE_W(PHASE_W),
      .LATENCY(ROM_LATENCY)
  ) u_relative_y_rom (
      .clk_i   (clk_i),
      .phase_i (ctrl_stage[AT_JOINT_Y-ROM_LATENCY-1].relative),
      .phasor_o(relative_y_read)
  );

  // The joint sum reads the parts of e one clock after the table, from one
  // copy per lane and component of V_Y, so that each bit drives one product
  // of 24 x 6 bits. Y reads one copy per four lanes, so each bit drives eight
  // products of 12 x 12 bits. The copies are kept because synthesis merges
  // registers that hold equal values.
  phasor_t relative_early_q;
  (* keep *) high_t relative_high_q[2*LANES][2];
  (* keep *) low_t relative_low_q[2*LANES][2];
  (* keep *) phasor_t relative_y_q[RELATIVE_Y_COPIES];

  always_ff @(posedge clk_i) begin
    relative_early_q <= relative_read;
    for (int copy = 0; copy < 2 * LANES; copy++) begin
      relative_high_q[copy][0] <= high_part(relative_early_q.re);
      relative_high_q[copy][1] <= high_part(relative_early_q.im);
      relative_low_q[copy][0]  <= low_part(relative_early_q.re[HALF_W-1:0]);
      relative_low_q[copy][1]  <= low_part(relative_early_q.im[HALF_W-1:0]);
    end
    for (int copy = 0; copy < RELATIVE_Y_COPIES; copy++) begin
      relative_y_q[copy] <= relative_y_read;
    end
  end

  for (genvar copy = 1; copy < 2 * LANES; copy++) begin : g_copy_check
    `MKB_ASSERT(
        relative_copies_equal,
        relative_high_q[copy] === relative_high_q[0] && relative_low_q[copy] === relative_low_q[0],
        clk_i, rst_ni)
  end

  `MKB_ASSERT(relative_in_range, $isunknown(relative_early_q) || within_unit(relative_early_q),
              clk_i, rst_ni)

  for (genvar copy = 1; copy < RELATIVE_Y_COPIES; copy++) begin : g_y_copy_check
    `MKB_ASSERT(relative_y_copies_equal, relative_y_q[copy] === relative_y_q[0], clk_i, rst_ni)
  end

  // joint sum V_J = V_X + e * V_Y
  // V_Y is registered before its products, so that no port drives them, in
  // one copy for the upper and one for the lower halves of the products. The
  // products are split at bit 6 of e, so that a stage holds 24 x 6 bit
  // products. The next stage adds the halves, V_X and the rounding constant
  // in one sum, kept to the bits that V_J reads.
  vsum_beat_t  v_1_q;
  vsum_beat_t  v_2_q;
  (* keep *)vsum_lanes_t v_y_high_q;
  (* keep *)vsum_lanes_t v_y_low_q;

  // The ports take copies of their own of the last stages, so that the
  // normalization does not load the outputs of the part. keep stops
  // synthesis from joining the copies.
  (* keep *)vsum_beat_t  v_3_q;
  (* keep *)vsum_beat_t  v_out_q;
  (* keep *)vsum_lanes_t joint_q;
  (* keep *)vsum_lanes_t joint_out_q;

  always_ff @(posedge clk_i) begin
    v_1_q      <= v_i;
    v_y_high_q <= v_i[1];
    v_y_low_q  <= v_i[1];
    v_2_q      <= v_1_q;
    v_3_q      <= v_2_q;
    v_out_q    <= v_2_q;
  end

  `MKB_ASSERT(v_y_copies_equal, v_y_high_q === v_1_q[1] && v_y_low_q === v_1_q[1], clk_i, rst_ni)

  for (genvar lane = 0; lane < LANES; lane++) begin : g_joint
    half_product_t re_re_high_q;
    half_product_t re_re_low_q;
    half_product_t im_im_high_q;
    half_product_t im_im_low_q;
    half_product_t re_im_high_q;
    half_product_t re_im_low_q;
    half_product_t im_re_high_q;
    half_product_t im_re_low_q;
    joint_sum_t sum_re;
    joint_sum_t sum_im;

    // Copy 2 * lane serves the products of the real part of V_Y, and the
    // next copy those of the imaginary part. Index 0 holds the parts of e.re.
    always_ff @(posedge clk_i) begin
      re_re_high_q <= v_y_high_q[lane].re * relative_high_q[2*lane][0];
      re_re_low_q  <= v_y_low_q[lane].re * relative_low_q[2*lane][0];
      re_im_high_q <= v_y_high_q[lane].re * relative_high_q[2*lane][1];
      re_im_low_q  <= v_y_low_q[lane].re * relative_low_q[2*lane][1];
      im_im_high_q <= v_y_high_q[lane].im * relative_high_q[2*lane+1][1];
      im_im_low_q  <= v_y_low_q[lane].im * relative_low_q[2*lane+1][1];
      im_re_high_q <= v_y_high_q[lane].im * relative_high_q[2*lane+1][0];
      im_re_low_q  <= v_y_low_q[lane].im * relative_low_q[2*lane+1][0];
    end

    assign sum_re = (joint_sum_t'(v_2_q[0][lane].re) <<< PHASOR_SHIFT_W)
        + (joint_sum_t'(re_re_high_q) <<< HALF_W) + joint_sum_t'(re_re_low_q)
        - (joint_sum_t'(im_im_high_q) <<< HALF_W) - joint_sum_t'(im_im_low_q)
        + joint_sum_t'(1 << (PHASOR_SHIFT_W - 1));
    assign sum_im = (joint_sum_t'(v_2_q[0][lane].im) <<< PHASOR_SHIFT_W)
        + (joint_sum_t'(re_im_high_q) <<< HALF_W) + joint_sum_t'(re_im_low_q)
        + (joint_sum_t'(im_re_high_q) <<< HALF_W) + joint_sum_t'(im_re_low_q)
        + joint_sum_t'(1 << (PHASOR_SHIFT_W - 1));

    always_ff @(posedge clk_i) begin
      joint_q[lane].re     <= V_W'(sum_re >>> PHASOR_SHIFT_W);
      joint_q[lane].im     <= V_W'(sum_im >>> PHASOR_SHIFT_W);
      joint_out_q[lane].re <= V_W'(sum_re >>> PHASOR_SHIFT_W);
      joint_out_q[lane].im <= V_W'(sum_im >>> PHASOR_SHIFT_W);
    end
  end

  `MKB_ASSERT(joint_copies_equal, joint_out_q === joint_q, clk_i, rst_ni)

  assign v_o = v_out_q;
  assign v_joint_o = joint_out_q;

  // normalization, X chain on V_J in joint lanes
  phasor_beat_t normal;
  logic [POLS-1:0][LANES-1:0] normal_hold;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_normalize
    mkb_cpr_normalize u_normalize_x (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (ctrl_stage[AT_JOINT].valid),
        .v_i     (ctrl_stage[AT_JOINT].joint[lane] ? joint_q[lane] : v_3_q[0][lane]),
        .floor_i (floor_i),
        .phasor_o(normal[0][lane]),
        .hold_o  (normal_hold[0][lane])
    );

    mkb_cpr_normalize u_normalize_y (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (ctrl_stage[AT_JOINT].valid),
        .v_i     (v_3_q[1][lane]),
        .floor_i (floor_i),
        .phasor_o(normal[1][lane]),
        .hold_o  (normal_hold[1][lane])
    );
  end

  // held phasors of X
  phasor_lanes_t [1:0] phasor_x;
  logic held_x;

  mkb_cpr_hold #(
      .COPIES(2)
  ) u_hold_x (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .valid_i  (ctrl_stage[AT_HOLD_X].valid),
      .restart_i(ctrl_stage[AT_HOLD_X].valid && ctrl_stage[AT_HOLD_X].restart),
      .phasor_i (normal[0]),
      .hold_i   (normal_hold[0]),
      .phasor_o (phasor_x),
      .held_o   (held_x)
  );

  // Y in joint lanes: V_J * conj(e)
  phasor_lanes_t joint_y_q;
  phasor_lanes_t normal_y_d[JOINT_Y_LATENCY+1];
  logic [LANES-1:0] normal_hold_y_d[JOINT_Y_LATENCY+1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_joint_y
    localparam int unsigned COPY = lane / LANES_PER_Y_COPY;

    product_t re_re_q;
    product_t im_im_q;
    product_t im_re_q;
    product_t re_im_q;
    phasor_t  relative_y;
    phasor_t  rotated;

    assign relative_y = relative_y_q[COPY];

    always_ff @(posedge clk_i) begin
      re_re_q <= phasor_x[0][lane].re * relative_y.re;
      im_im_q <= phasor_x[0][lane].im * relative_y.im;
      im_re_q <= phasor_x[1][lane].im * relative_y.re;
      re_im_q <= phasor_x[1][lane].re * relative_y.im;
    end

    assign rotated.re = PHASOR_W'((re_re_q + im_im_q + product_t'(1 << (PHASOR_SHIFT_W - 1)))
                                  >>> PHASOR_SHIFT_W);
    assign rotated.im = PHASOR_W'((im_re_q - re_im_q + product_t'(1 << (PHASOR_SHIFT_W - 1)))
                                  >>> PHASOR_SHIFT_W);

    always_ff @(posedge clk_i) begin
      joint_y_q[lane] <= rotated;
    end
  end

  always_ff @(posedge clk_i) begin
    normal_y_d[0] <= normal[1];
    normal_hold_y_d[0] <= normal_hold[1];
    for (int stage = 1; stage <= JOINT_Y_LATENCY; stage++) begin
      normal_y_d[stage] <= normal_y_d[stage-1];
      normal_hold_y_d[stage] <= normal_hold_y_d[stage-1];
    end
  end

  // held phasors of Y, never held in joint lanes
  phasor_lanes_t input_y;
  logic [LANES-1:0] hold_y;
  phasor_lanes_t [1:0] phasor_y;
  logic held_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_input_y
    assign input_y[lane] = ctrl_stage[AT_HOLD_Y].joint[lane] ? joint_y_q[lane]
        : normal_y_d[JOINT_Y_LATENCY][lane];
    assign hold_y[lane] = !ctrl_stage[AT_HOLD_Y].joint[lane]
        && normal_hold_y_d[JOINT_Y_LATENCY][lane];
  end

  mkb_cpr_hold #(
      .COPIES(2)
  ) u_hold_y (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .valid_i  (ctrl_stage[AT_HOLD_Y].valid),
      .restart_i(ctrl_stage[AT_HOLD_Y].valid && ctrl_stage[AT_HOLD_Y].restart),
      .phasor_i (input_y),
      .hold_i   (hold_y),
      .phasor_o (phasor_y),
      .held_o   (held_y)
  );

  // X waits for Y, with its last stage in two copies as the output of the
  // hold of Y has them
  phasor_lanes_t phasor_x_d[X_WAIT-1];
  (* keep *) phasor_lanes_t [1:0] phasor_x_last_q;
  logic held_x_d[X_WAIT];
  phasor_lanes_t [1:0] phasor_final[POLS];

  always_ff @(posedge clk_i) begin
    phasor_x_d[0] <= phasor_x[0];
    for (int stage = 1; stage < X_WAIT - 1; stage++) begin
      phasor_x_d[stage] <= phasor_x_d[stage-1];
    end
    for (int copy = 0; copy < 2; copy++) begin
      phasor_x_last_q[copy] <= phasor_x_d[X_WAIT-2];
    end
  end

  `MKB_ASSERT(x_copies_equal, phasor_x_last_q[1] === phasor_x_last_q[0], clk_i, rst_ni)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < X_WAIT; stage++) begin
        held_x_d[stage] <= 1'b0;
      end
    end else begin
      held_x_d[0] <= held_x;
      for (int stage = 1; stage < X_WAIT; stage++) begin
        held_x_d[stage] <= held_x_d[stage-1];
      end
    end
  end

  // copy 0 for the products by the same component of r, copy 1 for the others
  assign phasor_final[0] = phasor_x_last_q;
  assign phasor_final[1] = phasor_y;

  // z = r * conj(V^), saturated, and the final decision
  phasor_beat_t phasor_1_q;
  phasor_beat_t phasor_2_q;
  phasor_beat_t phasor_3_q;
  sym_beat_t z_q;

  logic [FINAL_LATENCY-2:0] held_q;
  logic held_out_q;

  // Some decision bits equal a sign of z, so both output registers are kept,
  // or synthesis would join them and one register would drive two ports.
  (* keep *) decision_beat_t decision_q;
  (* keep *) sym_beat_t z_3_q;

  function automatic logic signed [SYM_W-1:0] sym_saturate(z_product_t value);
    if (value > z_product_t'(SYM_MAX)) begin
      return SYM_MAX;
    end else if (value < z_product_t'(SYM_MIN)) begin
      return SYM_MIN;
    end
    return SYM_W'(value);
  endfunction

  // symbols from the RAM macros of the delay, registered
  sym_beat_t sym_q;

  always_ff @(posedge clk_i) begin
    sym_q <= sym_i;
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_final_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_final
      z_product_t re_re_q;
      z_product_t im_im_q;
      z_product_t im_re_q;
      z_product_t re_im_q;
      z_product_t corrected_re;
      z_product_t corrected_im;

      always_ff @(posedge clk_i) begin
        re_re_q <= sym_q[pol][lane].re * phasor_final[pol][0][lane].re;
        im_im_q <= sym_q[pol][lane].im * phasor_final[pol][0][lane].im;
        im_re_q <= sym_q[pol][lane].im * phasor_final[pol][1][lane].re;
        re_im_q <= sym_q[pol][lane].re * phasor_final[pol][1][lane].im;
      end

      assign corrected_re = (re_re_q + im_im_q + z_product_t'(1 << (PHASOR_SHIFT_W - 1))) >>> PHASOR_SHIFT_W;
      assign corrected_im = (im_re_q - re_im_q + z_product_t'(1 << (PHASOR_SHIFT_W - 1))) >>> PHASOR_SHIFT_W;

      always_ff @(posedge clk_i) begin
        z_q[pol][lane].re <= sym_saturate(corrected_re);
        z_q[pol][lane].im <= sym_saturate(corrected_im);
      end

      always_ff @(posedge clk_i) begin
        decision_q[pol][lane] <= slice(16'(z_q[pol][lane].re), 16'(z_q[pol][lane].im),
                                       ctrl_stage[AT_FINAL+2].modulation);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      phasor_1_q[pol] <= phasor_final[pol][0];
    end
    phasor_2_q <= phasor_1_q;
    phasor_3_q <= phasor_2_q;
    z_3_q <= z_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else begin
      held_q <= (FINAL_LATENCY - 1)'({held_q, held_y || held_x_d[X_WAIT-1]});
    end
  end

  // The output stage of the flag has no asynchronous reset, because a
  // register with one leaves too late for the output budget of this part.
  // The glue holds clear_i high throughout a reset, which zeroes it.
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      held_out_q <= 1'b0;
    end else begin
      held_out_q <= held_q[FINAL_LATENCY-2];
    end
  end

  assign z_o = z_3_q;
  assign decision_o = decision_q;
  assign phasor_o = phasor_3_q;
  assign held_o = held_out_q;

  `MKB_ASSERT_KNOWN(held_known, held_o, clk_i, rst_ni)

endmodule
