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

  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic signed [JOINT_SUM_W-1:0] joint_sum_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [Z_PRODUCT_W-1:0] z_product_t;

  // halves of a phasor component, the upper one signed and the lower one
  // taken as a positive number
  function automatic half_t high_half(logic signed [PHASOR_W-1:0] value);
    return half_t'(value >>> HALF_W);
  endfunction

  function automatic half_t low_half(logic [HALF_W-1:0] value);
    return half_t'({1'b0, value});
  endfunction

  `MKB_ASSERT_INIT(phasor_unit_shift, (1 << PHASOR_SHIFT_W) == PHASOR_ONE)
  `MKB_ASSERT_INIT(stages_match, AT_OUT == STAGE_GATE - STAGE_V)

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

  // The joint sum reads e one clock after the table, from one copy per lane,
  // so that each bit drives the two products of its own lane. Y reads one
  // copy per four lanes, so each bit drives eight products of 12 x 12 bits.
  // The copies are kept because synthesis merges registers that hold equal
  // values.
  phasor_t relative_early_q;
  (* keep *)phasor_t relative_q  [LANES];
  (* keep *)phasor_t relative_y_q[RELATIVE_Y_COPIES];

  always_ff @(posedge clk_i) begin
    relative_early_q <= relative_read;
    for (int copy = 0; copy < LANES; copy++) begin
      relative_q[copy] <= relative_early_q;
    end
    for (int copy = 0; copy < RELATIVE_Y_COPIES; copy++) begin
      relative_y_q[copy] <= relative_y_read;
    end
  end

  for (genvar copy = 1; copy < LANES; copy++) begin : g_copy_check
    `MKB_ASSERT(relative_copies_equal, relative_q[copy] === relative_q[0], clk_i, rst_ni)
  end

  for (genvar copy = 1; copy < RELATIVE_Y_COPIES; copy++) begin : g_y_copy_check
    `MKB_ASSERT(relative_y_copies_equal, relative_y_q[copy] === relative_y_q[0], clk_i, rst_ni)
  end

  // joint sum V_J = V_X + e * V_Y
  // V_Y is registered before its products, so that no port drives them. The
  // products are split at bit 6 of e, so that a stage holds 24 x 6 bit
  // products. The next stage adds the halves, V_X and the rounding constant
  // in one sum, kept to the bits that V_J reads.
  vsum_beat_t  v_1_q;
  vsum_beat_t  v_2_q;
  vsum_beat_t  v_3_q;
  vsum_lanes_t joint_q;

  // The port takes a copy of its own of the last stage, so that the
  // normalization does not load the output of the part. keep stops synthesis
  // from joining the copies.
  (* keep *)vsum_beat_t  v_out_q;

  always_ff @(posedge clk_i) begin
    v_1_q   <= v_i;
    v_2_q   <= v_1_q;
    v_3_q   <= v_2_q;
    v_out_q <= v_2_q;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_joint
    phasor_t relative;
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

    assign relative = relative_q[lane];

    always_ff @(posedge clk_i) begin
      re_re_high_q <= v_1_q[1][lane].re * high_half(relative.re);
      re_re_low_q  <= v_1_q[1][lane].re * low_half(relative.re[HALF_W-1:0]);
      im_im_high_q <= v_1_q[1][lane].im * high_half(relative.im);
      im_im_low_q  <= v_1_q[1][lane].im * low_half(relative.im[HALF_W-1:0]);
      re_im_high_q <= v_1_q[1][lane].re * high_half(relative.im);
      re_im_low_q  <= v_1_q[1][lane].re * low_half(relative.im[HALF_W-1:0]);
      im_re_high_q <= v_1_q[1][lane].im * high_half(relative.re);
      im_re_low_q  <= v_1_q[1][lane].im * low_half(relative.re[HALF_W-1:0]);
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
      joint_q[lane].re <= V_W'(sum_re >>> PHASOR_SHIFT_W);
      joint_q[lane].im <= V_W'(sum_im >>> PHASOR_SHIFT_W);
    end
  end

  assign v_o = v_out_q;
  assign v_joint_o = joint_q;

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
  phasor_lanes_t phasor_x;
  logic held_x;

  mkb_cpr_hold u_hold_x (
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
      re_re_q <= phasor_x[lane].re * relative_y.re;
      im_im_q <= phasor_x[lane].im * relative_y.im;
      im_re_q <= phasor_x[lane].im * relative_y.re;
      re_im_q <= phasor_x[lane].re * relative_y.im;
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
  phasor_lanes_t phasor_y;
  logic held_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_input_y
    assign input_y[lane] = ctrl_stage[AT_HOLD_Y].joint[lane] ? joint_y_q[lane]
        : normal_y_d[JOINT_Y_LATENCY][lane];
    assign hold_y[lane] = !ctrl_stage[AT_HOLD_Y].joint[lane]
        && normal_hold_y_d[JOINT_Y_LATENCY][lane];
  end

  mkb_cpr_hold u_hold_y (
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

  // X waits for Y
  phasor_lanes_t phasor_x_d[JOINT_Y_LATENCY+HOLD_LATENCY];
  logic held_x_d[JOINT_Y_LATENCY+HOLD_LATENCY];
  phasor_beat_t phasor_final;

  always_ff @(posedge clk_i) begin
    phasor_x_d[0] <= phasor_x;
    for (int stage = 1; stage < JOINT_Y_LATENCY + HOLD_LATENCY; stage++) begin
      phasor_x_d[stage] <= phasor_x_d[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < JOINT_Y_LATENCY + HOLD_LATENCY; stage++) begin
        held_x_d[stage] <= 1'b0;
      end
    end else begin
      held_x_d[0] <= held_x;
      for (int stage = 1; stage < JOINT_Y_LATENCY + HOLD_LATENCY; stage++) begin
        held_x_d[stage] <= held_x_d[stage-1];
      end
    end
  end

  assign phasor_final[0] = phasor_x_d[JOINT_Y_LATENCY+HOLD_LATENCY-1];
  assign phasor_final[1] = phasor_y;

  // z = r * conj(V^), saturated, and the final decision
  phasor_beat_t phasor_1_q;
  phasor_beat_t phasor_2_q;
  phasor_beat_t phasor_3_q;
  sym_beat_t z_q;
  decision_beat_t decision_q;
  logic [FINAL_LATENCY-1:0] held_q;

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
        re_re_q <= sym_q[pol][lane].re * phasor_final[pol][lane].re;
        im_im_q <= sym_q[pol][lane].im * phasor_final[pol][lane].im;
        im_re_q <= sym_q[pol][lane].im * phasor_final[pol][lane].re;
        re_im_q <= sym_q[pol][lane].re * phasor_final[pol][lane].im;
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

  sym_beat_t z_3_q;

  always_ff @(posedge clk_i) begin
    phasor_1_q <= phasor_final;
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
      held_q <= {held_q[FINAL_LATENCY-2:0], held_y || held_x_d[JOINT_Y_LATENCY+HOLD_LATENCY-1]};
    end
  end

  assign z_o = z_3_q;
  assign decision_o = decision_q;
  assign phasor_o = phasor_3_q;
  assign held_o = held_q[FINAL_LATENCY-1];

  `MKB_ASSERT_KNOWN(held_known, held_o, clk_i, rst_ni)

endmodule
