`include "mkb_assert.svh"

module mkb_foe_term
  import mkb_pkg::*;
#(
    localparam int unsigned TERM_W = 19
) (
    input  logic                     clk_i,
    input  sym_t                     current_i,
    input  sym_t                     previous_i,
    output logic signed [TERM_W-1:0] term_re_o,
    output logic signed [TERM_W-1:0] term_im_o
);

  // widths of d = r(k) r*(k-1), d^2 and d^4 after each rounding
  localparam int unsigned PRODUCT_W = 2 * SYM_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned D1_W = 12;
  localparam int unsigned D1_SHIFT = 7;
  localparam int unsigned D2_W = 15;
  localparam int unsigned D2_SHIFT = 9;
  localparam int unsigned D1_SUM_W = D1_W + 1;
  localparam int unsigned SQUARE_W = 2 * D1_SUM_W;
  localparam int unsigned D2_SUM_W = D2_W + 1;
  localparam int unsigned SQUARE_D2_W = 2 * D2_SUM_W;
  localparam int unsigned TERM_SHIFT = 10;

  typedef logic signed [SYM_W:0] operand_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [D1_W-1:0] d1_t;
  typedef logic signed [D1_SUM_W-1:0] d1_sum_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [D2_W-1:0] d2_t;
  typedef logic signed [D2_SUM_W-1:0] d2_sum_t;
  typedef logic signed [SQUARE_D2_W-1:0] square_d2_t;

  localparam sum_t D1_ROUND = sum_t'(1) <<< (D1_SHIFT - 1);
  localparam square_t D2_RE_ROUND = square_t'(1) <<< (D2_SHIFT - 1);
  localparam square_t D2_IM_ROUND = square_t'(1) <<< (D2_SHIFT - 2);
  localparam square_d2_t TERM_ROUND = square_d2_t'(1) <<< (TERM_SHIFT - 1);
  localparam d1_t D1_MAX = d1_t'((1 << (D1_W - 1)) - 1);

  // the bounds of every stage assume 12-bit symbols
  `MKB_ASSERT_INIT(symbol_width, SYM_W == 12)

  function automatic d1_t saturate_d1(sum_t value);
    sum_t shifted = value >>> D1_SHIFT;
    if (shifted > sum_t'(D1_MAX)) begin
      return D1_MAX;
    end else if (shifted < -sum_t'(D1_MAX)) begin
      return -D1_MAX;
    end
    return d1_t'(shifted);
  endfunction

  // stage 1: operand sums for a three-product d
  operand_t current_sum_q;
  operand_t previous_sum_q;
  operand_t previous_difference_q;
  sym_t current_q;
  logic signed [SYM_W-1:0] previous_re_q;

  always_ff @(posedge clk_i) begin
    current_sum_q <= operand_t'(current_i.re) + operand_t'(current_i.im);
    previous_sum_q <= operand_t'(previous_i.re) + operand_t'(previous_i.im);
    previous_difference_q <= operand_t'(previous_i.re) - operand_t'(previous_i.im);
    current_q <= current_i;
    previous_re_q <= previous_i.re;
  end

  // stage 2: products of d, rounding constant folded in
  sum_t product_shared_q;
  sum_t product_re_q;
  sum_t product_im_q;

  always_ff @(posedge clk_i) begin
    product_shared_q <= sum_t'(previous_re_q) * sum_t'(current_sum_q) + D1_ROUND;
    product_re_q <= sum_t'(current_q.im) * sum_t'(previous_difference_q);
    product_im_q <= sum_t'(current_q.re) * sum_t'(previous_sum_q);
  end

  // stage 3: d rounded and saturated
  d1_t d1_re_q;
  d1_t d1_im_q;

  always_ff @(posedge clk_i) begin
    d1_re_q <= saturate_d1(product_shared_q - product_re_q);
    d1_im_q <= saturate_d1(product_shared_q - product_im_q);
  end

  // stage 4: factors of d^2
  d1_sum_t d1_plus_q;
  d1_sum_t d1_minus_q;
  d1_t d1_re_pass_q;
  d1_t d1_im_pass_q;

  always_ff @(posedge clk_i) begin
    d1_plus_q <= d1_sum_t'(d1_re_q) + d1_sum_t'(d1_im_q);
    d1_minus_q <= d1_sum_t'(d1_re_q) - d1_sum_t'(d1_im_q);
    d1_re_pass_q <= d1_re_q;
    d1_im_pass_q <= d1_im_q;
  end

  // stage 5: d^2 rounded
  square_t d2_re_full;
  square_t d2_im_full;
  d2_t d2_re_q;
  d2_t d2_im_q;

  assign d2_re_full = square_t'(d1_plus_q) * square_t'(d1_minus_q) + D2_RE_ROUND;
  assign d2_im_full = square_t'(d1_re_pass_q) * square_t'(d1_im_pass_q) + D2_IM_ROUND;

  always_ff @(posedge clk_i) begin
    d2_re_q <= d2_t'(d2_re_full >>> D2_SHIFT);
    d2_im_q <= d2_t'(d2_im_full >>> (D2_SHIFT - 1));
  end

  // stage 6: u + v
  // The imaginary part uv is formed as ((u + v)^2 - u^2 - v^2) / 2, so that
  // the stage of d^4 holds three squares, which are shallower than products.
  d2_sum_t d2_sum_q;
  d2_t d2_re_pass_q;
  d2_t d2_im_pass_q;

  always_ff @(posedge clk_i) begin
    d2_sum_q <= d2_sum_t'(d2_re_q) + d2_sum_t'(d2_im_q);
    d2_re_pass_q <= d2_re_q;
    d2_im_pass_q <= d2_im_q;
  end

  // stage 7: squares of u, v and u + v
  square_d2_t u_square_q;
  square_d2_t v_square_q;
  square_d2_t sum_square_q;

  always_ff @(posedge clk_i) begin
    u_square_q   <= square_d2_t'(d2_re_pass_q) * square_d2_t'(d2_re_pass_q);
    v_square_q   <= square_d2_t'(d2_im_pass_q) * square_d2_t'(d2_im_pass_q);
    sum_square_q <= square_d2_t'(d2_sum_q) * square_d2_t'(d2_sum_q);
  end

  // stage 8: d^4 rounded
  square_d2_t term_re_full;
  square_d2_t term_im_full;
  logic signed [TERM_W-1:0] term_re_q;
  logic signed [TERM_W-1:0] term_im_q;

  assign term_re_full = u_square_q - v_square_q + TERM_ROUND;
  assign term_im_full = sum_square_q - u_square_q - v_square_q + TERM_ROUND;

  always_ff @(posedge clk_i) begin
    term_re_q <= TERM_W'(term_re_full >>> TERM_SHIFT);
    term_im_q <= TERM_W'(term_im_full >>> TERM_SHIFT);
  end

  assign term_re_o = term_re_q;
  assign term_im_o = term_im_q;

endmodule
