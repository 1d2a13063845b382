`include "mkb_assert.svh"

module mkb_monitor_angles
  import mkb_pkg::*;
#(
    parameter int unsigned ANGLE_W  = 16,
    parameter int unsigned RADIAL_W = 16
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    srst_i,
    input  logic                                    valid_i,
    input  logic                                    restart_i,
    input  logic                                    first_i,
    input  logic                                    last_i,
    input  logic                                    residual_keep_i,
    input  modulation_e                             modulation_i,
    input  sym_t        [         1:0]              z_i,
    input  decision_t   [         1:0]              decision_i,
    input  sym_t                                    residual_z_i,
    input  decision_t                               residual_decision_i,
    input  phasor_t     [         1:0]              phasor_i,
    output logic                                    valid_o,
    output logic                                    restart_o,
    output logic                                    first_o,
    output logic                                    last_o,
    output logic                                    residual_keep_o,
    output logic        [         1:0][ANGLE_W-1:0] carrier_angle_o,
    output logic        [         1:0]              carrier_empty_o,
    output logic        [ ANGLE_W-1:0]              residual_angle_o,
    output logic signed [RADIAL_W-1:0]              radial_o
);

  localparam int unsigned POINT_W = 10;
  localparam int unsigned POWER_W = 18;
  localparam int unsigned ROTATED_W = 14;
  localparam int unsigned VECTOR_W = 24;

  // The carrier products stay within 22 bits and the residual products
  // within 21, because |z V| stays below 2^12 and a point component below
  // 2^8. The residual CORDIC takes those 21 bits. The carrier CORDIC takes
  // the products two bits down, 20 bits, to shorten the adders of its
  // stages, which were the latest paths of the monitor.
  localparam int unsigned CARRIER_SHIFT = 2;
  localparam int unsigned CARRIER_W = 22 - CARRIER_SHIFT;
  localparam int unsigned RESIDUAL_W = 21;
  localparam int unsigned DELAY = ANGLE_W + 1;
  localparam int unsigned RADIAL_SHIFT = 6;
  localparam logic signed [RADIAL_W-1:0] RADIAL_MAX = RADIAL_W'(3 * 2 ** (RADIAL_W - 3));
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRACTION = 13;
  localparam int unsigned PRODUCT_W = RADIAL_W + GAIN_W;

  // Scale the radial error by sqrt(mean power / |m|^2) of its point class, so
  // its variance is the same for every point. The pilots are corner points and
  // can all fall into the sampled lane. In 16-QAM the factors are sqrt(5), 1
  // and sqrt(5)/3 for no, one and two outer components.
  localparam logic signed [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(2 ** GAIN_FRACTION);
  localparam logic signed [GAIN_W-1:0] GAIN_INNER = GAIN_W'(18318);
  localparam logic signed [GAIN_W-1:0] GAIN_CORNER = GAIN_W'(6106);

  typedef logic signed [POINT_W-1:0] point_t;
  typedef logic signed [RADIAL_W-1:0] sample_t;

  function automatic sample_t clamp_sample(logic signed [VECTOR_W-1:0] value);
    if (value > VECTOR_W'(RADIAL_MAX)) return RADIAL_MAX;
    if (value < -VECTOR_W'(RADIAL_MAX)) return -RADIAL_MAX;
    return RADIAL_W'(value);
  endfunction

  function automatic sample_t clamp_scaled(logic signed [PRODUCT_W-1:0] value);
    if (value > PRODUCT_W'(RADIAL_MAX)) return RADIAL_MAX;
    if (value < -PRODUCT_W'(RADIAL_MAX)) return -RADIAL_MAX;
    return RADIAL_W'(value);
  endfunction

  // decided points, lanes 0 and 1 and the residual symbol
  point_t point_re[3];
  point_t point_im[3];
  decision_t point_decision[3];

  assign point_decision = '{decision_i[0], decision_i[1], residual_decision_i};
  logic [POWER_W-1:0] point_power;
  typedef enum logic [1:0] {
    CLASS_UNITY,
    CLASS_INNER,
    CLASS_CORNER
  } point_class_e;

  point_class_e point_class;

  for (genvar lane = 0; lane < 3; lane++) begin : g_point
    always_comb begin
      if (modulation_i == MOD_QAM16) begin
        point_re[lane] = point_t'(point_decision[lane].i_outer ? QAM16_OUTER : QAM16_INNER);
        point_im[lane] = point_t'(point_decision[lane].q_outer ? QAM16_OUTER : QAM16_INNER);
      end else begin
        point_re[lane] = point_t'(QPSK_LEVEL);
        point_im[lane] = point_t'(QPSK_LEVEL);
      end
      if (point_decision[lane].i_neg) begin
        point_re[lane] = -point_re[lane];
      end
      if (point_decision[lane].q_neg) begin
        point_im[lane] = -point_im[lane];
      end
    end
  end

  always_comb begin
    if (modulation_i == MOD_QAM16) begin
      case ({
        residual_decision_i.i_outer, residual_decision_i.q_outer
      })
        2'b00: begin
          point_power = POWER_W'(2 * QAM16_INNER * QAM16_INNER);
          point_class = CLASS_INNER;
        end
        2'b11: begin
          point_power = POWER_W'(2 * QAM16_OUTER * QAM16_OUTER);
          point_class = CLASS_CORNER;
        end
        default: begin
          point_power = POWER_W'(QAM16_INNER * QAM16_INNER + QAM16_OUTER * QAM16_OUTER);
          point_class = CLASS_UNITY;
        end
      endcase
    end else begin
      point_power = POWER_W'(2 * QPSK_LEVEL * QPSK_LEVEL);
      point_class = CLASS_UNITY;
    end
  end

  // flags through the front stages
  localparam int unsigned FRONT = 4;
  logic [FRONT-1:0] front_valid_q;
  logic [FRONT-1:0] front_restart_q;
  logic [FRONT-1:0] front_first_q;
  logic [FRONT-1:0] front_last_q;
  logic [FRONT-1:0] front_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q   <= '0;
      front_restart_q <= '0;
      front_first_q   <= '0;
      front_last_q    <= '0;
      front_keep_q    <= '0;
    end else if (srst_i) begin
      front_valid_q   <= '0;
      front_restart_q <= '0;
      front_first_q   <= '0;
      front_last_q    <= '0;
      front_keep_q    <= '0;
    end else begin
      front_valid_q   <= {front_valid_q[FRONT-2:0], valid_i};
      front_restart_q <= {front_restart_q[FRONT-2:0], valid_i && restart_i};
      front_first_q   <= {front_first_q[FRONT-2:0], valid_i && first_i};
      front_last_q    <= {front_last_q[FRONT-2:0], valid_i && last_i};
      front_keep_q    <= {front_keep_q[FRONT-2:0], valid_i && residual_keep_i};
    end
  end

  // undo the carrier phasor, r = z V
  logic signed [2*SYM_W-1:0] rotate_rr_q[2];
  logic signed [2*SYM_W-1:0] rotate_ii_q[2];
  logic signed [2*SYM_W-1:0] rotate_ri_q[2];
  logic signed [2*SYM_W-1:0] rotate_ir_q[2];
  point_t point_re_q[2][2];
  point_t point_im_q[2][2];
  logic [POWER_W-1:0] power_q[2];
  point_class_e class_q[3];
  logic signed [VECTOR_W-1:0] residual_rr_q;
  logic signed [VECTOR_W-1:0] residual_ii_q;
  logic signed [VECTOR_W-1:0] residual_ri_q;
  logic signed [VECTOR_W-1:0] residual_ir_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      rotate_rr_q[lane]   <= z_i[lane].re * phasor_i[lane].re;
      rotate_ii_q[lane]   <= z_i[lane].im * phasor_i[lane].im;
      rotate_ri_q[lane]   <= z_i[lane].re * phasor_i[lane].im;
      rotate_ir_q[lane]   <= z_i[lane].im * phasor_i[lane].re;
      point_re_q[0][lane] <= point_re[lane];
      point_im_q[0][lane] <= point_im[lane];
      point_re_q[1][lane] <= point_re_q[0][lane];
      point_im_q[1][lane] <= point_im_q[0][lane];
    end
    power_q[0] <= point_power;
    power_q[1] <= power_q[0];
    class_q[0] <= point_class;
    class_q[1] <= class_q[0];
    class_q[2] <= class_q[1];
    residual_rr_q <= VECTOR_W'(residual_z_i.re * point_re[2]);
    residual_ii_q <= VECTOR_W'(residual_z_i.im * point_im[2]);
    residual_ri_q <= VECTOR_W'(residual_z_i.re * point_im[2]);
    residual_ir_q <= VECTOR_W'(residual_z_i.im * point_re[2]);
  end

  logic signed [ROTATED_W-1:0] rotated_re_q [2];
  logic signed [ROTATED_W-1:0] rotated_im_q [2];
  logic signed [ VECTOR_W-1:0] residual_re_q[3];
  logic signed [ VECTOR_W-1:0] residual_im_q[3];

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      rotated_re_q[lane] <= ROTATED_W'((rotate_rr_q[lane] - rotate_ii_q[lane]) >>> $clog2(
          PHASOR_ONE
      ));
      rotated_im_q[lane] <= ROTATED_W'((rotate_ri_q[lane] + rotate_ir_q[lane]) >>> $clog2(
          PHASOR_ONE
      ));
    end
    residual_re_q[0] <= residual_rr_q + residual_ii_q;
    residual_im_q[0] <= residual_ir_q - residual_ri_q;
    residual_re_q[1] <= residual_re_q[0];
    residual_im_q[1] <= residual_im_q[0];
    residual_re_q[2] <= residual_re_q[1];
    residual_im_q[2] <= residual_im_q[1];
  end

  // against the decision, u = r m*
  logic signed [VECTOR_W-1:0] decided_rr_q[2];
  logic signed [VECTOR_W-1:0] decided_ii_q[2];
  logic signed [VECTOR_W-1:0] decided_ri_q[2];
  logic signed [VECTOR_W-1:0] decided_ir_q[2];
  logic signed [VECTOR_W-1:0] decided_re_q[2];
  logic signed [VECTOR_W-1:0] decided_im_q[2];
  sample_t radial_q;
  logic signed [PRODUCT_W-1:0] radial_scaled_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      decided_rr_q[lane] <= VECTOR_W'(rotated_re_q[lane] * point_re_q[1][lane]);
      decided_ii_q[lane] <= VECTOR_W'(rotated_im_q[lane] * point_im_q[1][lane]);
      decided_ri_q[lane] <= VECTOR_W'(rotated_re_q[lane] * point_im_q[1][lane]);
      decided_ir_q[lane] <= VECTOR_W'(rotated_im_q[lane] * point_re_q[1][lane]);
      decided_re_q[lane] <= decided_rr_q[lane] + decided_ii_q[lane];
      decided_im_q[lane] <= decided_ir_q[lane] - decided_ri_q[lane];
    end
    radial_q <= clamp_sample((residual_re_q[0] - signed'(VECTOR_W'(power_q[1]))) >>> RADIAL_SHIFT);
    // three constant products in place of one general product, for timing
    case (class_q[2])
      CLASS_INNER: radial_scaled_q <= radial_q * GAIN_INNER;
      CLASS_CORNER: radial_scaled_q <= radial_q * GAIN_CORNER;
      default: radial_scaled_q <= radial_q * GAIN_UNITY;
    endcase
  end

  // angles in turns
  logic [ANGLE_W-1:0] carrier_angle[2];
  logic [ANGLE_W-1:0] residual_angle;
  logic [1:0] carrier_angle_valid;
  logic residual_angle_valid;
  logic [1:0] carrier_zero;
  logic residual_zero;

  for (genvar lane = 0; lane < 2; lane++) begin : g_carrier_angle
    logic signed [CARRIER_W-1:0] carrier_re;
    logic signed [CARRIER_W-1:0] carrier_im;

    assign carrier_re = CARRIER_W'(decided_re_q[lane] >>> CARRIER_SHIFT);
    assign carrier_im = CARRIER_W'(decided_im_q[lane] >>> CARRIER_SHIFT);
    assign carrier_zero[lane] = carrier_re == '0 && carrier_im == '0;

    mkb_cordic #(
        .IN_W   (CARRIER_W),
        .ANGLE_W(ANGLE_W)
    ) u_cordic (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(front_valid_q[FRONT-1]),
        .x_i    (carrier_re),
        .y_i    (carrier_im),
        .valid_o(carrier_angle_valid[lane]),
        .angle_o(carrier_angle[lane])
    );
  end

  assign residual_zero = RESIDUAL_W'(residual_re_q[2]) == '0 && RESIDUAL_W'(residual_im_q[2]) == '0;

  mkb_cordic #(
      .IN_W   (RESIDUAL_W),
      .ANGLE_W(ANGLE_W)
  ) u_residual_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(front_valid_q[FRONT-1]),
      .x_i    (RESIDUAL_W'(residual_re_q[2])),
      .y_i    (RESIDUAL_W'(residual_im_q[2])),
      .valid_o(residual_angle_valid),
      .angle_o(residual_angle)
  );

  // flags and radial error alongside the angles
  logic [DELAY-1:0] angle_valid_q;
  logic [DELAY-1:0] angle_restart_q;
  logic [DELAY-1:0] angle_first_q;
  logic [DELAY-1:0] angle_last_q;
  logic [DELAY-1:0] angle_keep_q;
  logic [DELAY-1:0] angle_empty_q[2];
  sample_t radial_delay_q[DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_valid_q   <= '0;
      angle_restart_q <= '0;
      angle_first_q   <= '0;
      angle_last_q    <= '0;
      angle_keep_q    <= '0;
      angle_empty_q   <= '{default: '0};
    end else if (srst_i) begin
      angle_valid_q   <= '0;
      angle_restart_q <= '0;
      angle_first_q   <= '0;
      angle_last_q    <= '0;
      angle_keep_q    <= '0;
      angle_empty_q   <= '{default: '0};
    end else begin
      angle_valid_q   <= {angle_valid_q[DELAY-2:0], front_valid_q[FRONT-1]};
      angle_restart_q <= {angle_restart_q[DELAY-2:0], front_restart_q[FRONT-1]};
      angle_first_q   <= {angle_first_q[DELAY-2:0], front_first_q[FRONT-1]};
      angle_last_q    <= {angle_last_q[DELAY-2:0], front_last_q[FRONT-1]};
      angle_keep_q    <= {angle_keep_q[DELAY-2:0], front_keep_q[FRONT-1] && !residual_zero};
      for (int lane = 0; lane < 2; lane++) begin
        angle_empty_q[lane] <= {angle_empty_q[lane][DELAY-2:0], carrier_zero[lane]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    radial_delay_q[0] <= clamp_scaled(radial_scaled_q >>> GAIN_FRACTION);
    for (int stage = 1; stage < DELAY; stage++) begin
      radial_delay_q[stage] <= radial_delay_q[stage-1];
    end
  end

  logic angle_valid;
  logic angle_restart;
  logic angle_first;
  logic angle_last;

  assign angle_valid      = angle_valid_q[DELAY-1];
  assign angle_restart    = angle_restart_q[DELAY-1];
  assign angle_first      = angle_first_q[DELAY-1];
  assign angle_last       = angle_last_q[DELAY-1];

  assign valid_o          = angle_valid;
  assign restart_o        = angle_restart;
  assign first_o          = angle_first;
  assign last_o           = angle_last;
  assign residual_keep_o  = angle_keep_q[DELAY-1];
  assign carrier_angle_o  = {carrier_angle[1], carrier_angle[0]};
  assign carrier_empty_o  = {angle_empty_q[1][DELAY-1], angle_empty_q[0][DELAY-1]};
  assign residual_angle_o = residual_angle;
  assign radial_o         = radial_delay_q[DELAY-1];

  logic unused_valid;
  assign unused_valid = ^{carrier_angle_valid[1], residual_angle_valid};

  `MKB_ASSERT(a_angles_aligned, angle_valid |-> carrier_angle_valid[0], clk_i, rst_ni)
  `MKB_ASSERT(a_residual_aligned, angle_valid |-> residual_angle_valid, clk_i, rst_ni)
  `MKB_ASSERT(
      a_carrier_fits,
      front_valid_q[FRONT-1] |-> (decided_re_q[0] >>> CARRIER_SHIFT) == VECTOR_W'(CARRIER_W'(decided_re_q[0] >>> CARRIER_SHIFT)) && (decided_im_q[0] >>> CARRIER_SHIFT) == VECTOR_W'(CARRIER_W'(decided_im_q[0] >>> CARRIER_SHIFT)) && (decided_re_q[1] >>> CARRIER_SHIFT) == VECTOR_W'(CARRIER_W'(decided_re_q[1] >>> CARRIER_SHIFT)) && (decided_im_q[1] >>> CARRIER_SHIFT) == VECTOR_W'(CARRIER_W'(decided_im_q[1] >>> CARRIER_SHIFT)),
      clk_i, rst_ni)
  `MKB_ASSERT(
      a_residual_fits,
      front_valid_q[FRONT-1] |-> residual_re_q[2] == VECTOR_W'(RESIDUAL_W'(residual_re_q[2])) && residual_im_q[2] == VECTOR_W'(RESIDUAL_W'(residual_im_q[2])),
      clk_i, rst_ni)

endmodule
