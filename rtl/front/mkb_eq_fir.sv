`include "mkb_assert.svh"

module mkb_eq_fir
  import mkb_pkg::*;
#(
    localparam int unsigned TERMS = POLS * NTAPS + 1,
    localparam int unsigned TREE_LEVELS = $clog2(TERMS)
) (
    input  logic                            clk_i,
    input  sample_t   [POLS-1:0][NTAPS-1:0] window_i,
    input  coef_row_t [POLS-1:0]            coef_i,
    output sym_t                            sym_o
);

  localparam int unsigned PROD_W = SAMPLE_W + COEF_W;
  localparam int unsigned CPLX_W = PROD_W + 1;
  localparam int unsigned SUM_W = CPLX_W + TREE_LEVELS;
  localparam int unsigned SHIFT = $clog2(COEF_ONE);
  localparam int unsigned SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(COEF_ONE / 2);
  localparam logic signed [SHIFTED_W-1:0] SYM_MAX = SHIFTED_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SYM_MIN = -SHIFTED_W'(1 << (SYM_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CPLX_W-1:0] cplx_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  prod_t [POLS-1:0][NTAPS-1:0] prod_rr_q;
  prod_t [POLS-1:0][NTAPS-1:0] prod_ii_q;
  prod_t [POLS-1:0][NTAPS-1:0] prod_ri_q;
  prod_t [POLS-1:0][NTAPS-1:0] prod_ir_q;
  logic [TERMS-1:0][SUM_W-1:0] term_re_q;
  logic [TERMS-1:0][SUM_W-1:0] term_im_q;
  sum_t sum_re;
  sum_t sum_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  // real products
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int tap = 0; tap < NTAPS; tap++) begin
        prod_rr_q[pol][tap] <= coef_i[pol][tap].re * window_i[pol][tap].re;
        prod_ii_q[pol][tap] <= coef_i[pol][tap].im * window_i[pol][tap].im;
        prod_ri_q[pol][tap] <= coef_i[pol][tap].re * window_i[pol][tap].im;
        prod_ir_q[pol][tap] <= coef_i[pol][tap].im * window_i[pol][tap].re;
      end
    end
  end

  // complex products, rounding constant as the last term
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int tap = 0; tap < NTAPS; tap++) begin
        term_re_q[pol*NTAPS+tap] <= SUM_W'(cplx_t'(prod_rr_q[pol][tap]) -
                                           cplx_t'(prod_ii_q[pol][tap]));
        term_im_q[pol*NTAPS+tap] <= SUM_W'(cplx_t'(prod_ri_q[pol][tap]) +
                                           cplx_t'(prod_ir_q[pol][tap]));
      end
    end
    term_re_q[TERMS-1] <= ROUND;
    term_im_q[TERMS-1] <= ROUND;
  end

  mkb_adder_tree #(
      .INPUTS(TERMS),
      .WIDTH (SUM_W)
  ) u_tree_re (
      .clk_i (clk_i),
      .term_i(term_re_q),
      .sum_o (sum_re)
  );

  mkb_adder_tree #(
      .INPUTS(TERMS),
      .WIDTH (SUM_W)
  ) u_tree_im (
      .clk_i (clk_i),
      .term_i(term_im_q),
      .sum_o (sum_im)
  );

  // scale and saturate
  assign shifted_re = SHIFTED_W'(sum_re >>> SHIFT);
  assign shifted_im = SHIFTED_W'(sum_im >>> SHIFT);

  always_ff @(posedge clk_i) begin
    if (shifted_re > SYM_MAX) begin
      sym_o.re <= SYM_MAX[SYM_W-1:0];
    end else if (shifted_re < SYM_MIN) begin
      sym_o.re <= SYM_MIN[SYM_W-1:0];
    end else begin
      sym_o.re <= shifted_re[SYM_W-1:0];
    end
    if (shifted_im > SYM_MAX) begin
      sym_o.im <= SYM_MAX[SYM_W-1:0];
    end else if (shifted_im < SYM_MIN) begin
      sym_o.im <= SYM_MIN[SYM_W-1:0];
    end else begin
      sym_o.im <= shifted_im[SYM_W-1:0];
    end
  end

  `MKB_ASSERT_INIT(sum_holds_taps, SUM_W >= CPLX_W + $clog2(TERMS))

endmodule
