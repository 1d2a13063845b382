`include "mkb_assert.svh"

module mkb_cpr_fourth
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                    clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    valid_i,
    input  modulation_e             modulation_i,
    input  sym_lanes_t              sym_i,
    input  sym_lanes_t              sym_cross_i,
    output fourth_t     [LANES-1:0] fourth_o
);

  localparam int unsigned PRODUCT_W = 2 * SYM_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned SQ_PRODUCT_W = 2 * SQUARE_W;
  localparam int unsigned SQ_SUM_W = SQ_PRODUCT_W + 2;
  localparam int unsigned SQUARE_PAIR_W = SQUARE_W + 1;
  localparam logic signed [SQUARE_W-1:0] SQUARE_MAX = {1'b0, {(SQUARE_W - 1) {1'b1}}};
  localparam logic signed [SQUARE_W-1:0] SQUARE_MIN = {1'b1, {(SQUARE_W - 1) {1'b0}}};
  localparam logic signed [FOURTH_W-1:0] FOURTH_MAX = {1'b0, {(FOURTH_W - 1) {1'b1}}};
  localparam logic signed [FOURTH_W-1:0] FOURTH_MIN = {1'b1, {(FOURTH_W - 1) {1'b0}}};

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SQ_PRODUCT_W-1:0] sq_product_t;
  typedef logic signed [SQ_SUM_W-1:0] sq_sum_t;
  typedef logic signed [SQUARE_PAIR_W-1:0] square_pair_t;

  function automatic logic signed [SQUARE_W-1:0] square_round(sum_t value);
    sum_t rounded;
    rounded = (value + sum_t'(1 << (SQUARE_SHIFT - 1))) >>> SQUARE_SHIFT;
    if (rounded > sum_t'(SQUARE_MAX)) begin
      return SQUARE_MAX;
    end else if (rounded < sum_t'(SQUARE_MIN)) begin
      return SQUARE_MIN;
    end
    return SQUARE_W'(rounded);
  endfunction

  function automatic logic signed [FOURTH_W-1:0] fourth_round(sq_sum_t value);
    sq_sum_t rounded;
    rounded = (value + sq_sum_t'(1 << (FOURTH_SHIFT - 1))) >>> FOURTH_SHIFT;
    if (rounded > sq_sum_t'(FOURTH_MAX)) begin
      return FOURTH_MAX;
    end else if (rounded < sq_sum_t'(FOURTH_MIN)) begin
      return FOURTH_MIN;
    end
    return FOURTH_W'(rounded);
  endfunction

  // valid and ring flags
  logic [2:0] valid_q;
  modulation_e [1:0] modulation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      modulation_q <= {MOD_QPSK, MOD_QPSK};
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      modulation_q <= {modulation_q[0], modulation_i};
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // squares of the components
    product_t re_sq_q;
    product_t im_sq_q;
    product_t cross_q;

    always_ff @(posedge clk_i) begin
      re_sq_q <= sym_i[lane].re * sym_i[lane].re;
      im_sq_q <= sym_i[lane].im * sym_i[lane].im;
      cross_q <= sym_cross_i[lane].re * sym_cross_i[lane].im;
    end

    // second power and ring
    logic [POWER_W-1:0] power;
    logic ring;
    logic ring_q;
    logic signed [SQUARE_W-1:0] square_re;
    logic signed [SQUARE_W-1:0] square_im;
    logic signed [SQUARE_W-1:0] square_re_q;
    logic signed [SQUARE_W-1:0] square_im_q;
    square_pair_t square_sum_q;
    square_pair_t square_difference_q;

    assign power = POWER_W'(re_sq_q) + POWER_W'(im_sq_q);
    assign ring = (modulation_q[0] == MOD_QPSK) || (power < RING_INNER_LIMIT)
        || (power > RING_OUTER_LIMIT);
    assign square_re = square_round(sum_t'(re_sq_q) - sum_t'(im_sq_q));
    assign square_im = square_round(sum_t'(cross_q) <<< 1);

    // The sum and difference of the components go with them, so that the
    // real part of the fourth power takes one product.
    always_ff @(posedge clk_i) begin
      ring_q <= ring;
      square_re_q <= square_re;
      square_im_q <= square_im;
      square_sum_q <= square_pair_t'(square_re) + square_pair_t'(square_im);
      square_difference_q <= square_pair_t'(square_re) - square_pair_t'(square_im);
    end

    // second power squared, re^2 - im^2 as (re + im)(re - im)
    sq_product_t sq_real_q;
    sq_product_t sq_cross_q;
    logic ring_2_q;

    always_ff @(posedge clk_i) begin
      sq_real_q  <= square_sum_q * square_difference_q;
      sq_cross_q <= square_re_q * square_im_q;
      ring_2_q   <= ring_q;
    end

    // fourth power, ring symbols of valid beats only
    fourth_t fourth_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[2] && ring_2_q) begin
        fourth_q.re <= fourth_round(sq_sum_t'(sq_real_q));
        fourth_q.im <= fourth_round(sq_sum_t'(sq_cross_q) <<< 1);
      end else begin
        fourth_q <= '0;
      end
    end

    assign fourth_o[lane] = fourth_q;
  end

  logic unused;
  assign unused = ^modulation_q[1];

  `MKB_ASSERT_KNOWN(valid_known, valid_q, clk_i, rst_ni)

endmodule
