`include "mkb_assert.svh"

module mkb_eq_adapt_error
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
(
    input  logic        clk_i,
    input  grad_sym_t   sym_i,
    input  radii_t      radii_i,
    output error_beat_t error_o
);

  localparam int unsigned SQUARE_W = 2 * SYM_W;
  localparam int unsigned SUM_W = SQUARE_W + 1;
  localparam int unsigned MODULUS_SHIFT = $clog2(SYM_ONE);
  localparam int unsigned DEVIATION_W = RADIUS_W + 1;
  localparam int unsigned PRODUCT_W = SYM_W + DEVIATION_W;
  localparam int unsigned ERROR_SHIFT = 2 * $clog2(SYM_ONE) - $clog2(ERROR_ONE);
  localparam int unsigned SCALED_W = PRODUCT_W - ERROR_SHIFT;
  localparam logic signed [SCALED_W-1:0] ERROR_MAX = SCALED_W'((1 << (ERROR_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] ERROR_MIN = -SCALED_W'(1 << (ERROR_W - 1));

  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [SUM_W-1:0] square_sum_t;
  typedef logic signed [DEVIATION_W-1:0] deviation_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  function automatic logic signed [ERROR_W-1:0] saturate(scaled_t value);
    if (value > ERROR_MAX) begin
      return ERROR_MAX[ERROR_W-1:0];
    end else if (value < ERROR_MIN) begin
      return ERROR_MIN[ERROR_W-1:0];
    end
    return value[ERROR_W-1:0];
  endfunction

  radii_t radii_2_q;
  radii_t radii_3_q;
  grad_sym_t sym_2_q;
  grad_sym_t sym_3_q;
  grad_sym_t sym_4_q;
  grad_sym_t sym_5_q;

  always_ff @(posedge clk_i) begin
    radii_2_q <= radii_i;
    radii_3_q <= radii_2_q;
    sym_2_q   <= sym_i;
    sym_3_q   <= sym_2_q;
    sym_4_q   <= sym_3_q;
    sym_5_q   <= sym_4_q;
  end

  for (genvar lane = 0; lane < GRAD_LANES; lane++) begin : g_lane
    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      square_t square_re_q;
      square_t square_im_q;
      radius_t modulus_q;
      radius_t modulus_4_q;
      radius_t radius_q;
      deviation_t deviation_q;
      product_t product_re_q;
      product_t product_im_q;

      // squared modulus
      always_ff @(posedge clk_i) begin
        square_re_q <= sym_i[lane][pol].re * sym_i[lane][pol].re;
        square_im_q <= sym_i[lane][pol].im * sym_i[lane][pol].im;
        modulus_q <= radius_t'((square_sum_t'(square_re_q) + square_sum_t'(square_im_q)) >>> MODULUS_SHIFT);
      end

      // ring radius
      always_ff @(posedge clk_i) begin
        modulus_4_q <= modulus_q;
        if (!radii_3_q.radius_directed) begin
          radius_q <= radii_3_q.cma;
        end else if (modulus_q < radii_3_q.inner_threshold) begin
          radius_q <= radii_3_q.inner;
        end else if (modulus_q < radii_3_q.outer_threshold) begin
          radius_q <= radii_3_q.middle;
        end else begin
          radius_q <= radii_3_q.outer;
        end
      end

      // deviation from the ring and error
      always_ff @(posedge clk_i) begin
        deviation_q <= deviation_t'({1'b0, modulus_4_q}) - deviation_t'({1'b0, radius_q});
        product_re_q <= sym_5_q[lane][pol].re * deviation_q;
        product_im_q <= sym_5_q[lane][pol].im * deviation_q;
        error_o[lane][pol].re <= saturate(scaled_t'(product_re_q >>> ERROR_SHIFT));
        error_o[lane][pol].im <= saturate(scaled_t'(product_im_q >>> ERROR_SHIFT));
      end
    end
  end

  `MKB_ASSERT_INIT(modulus_fits, SUM_W - MODULUS_SHIFT <= RADIUS_W + 1)

endmodule
