module mkb_eq_fir
  import mkb_pkg::*;
(
    input  logic                            clk_i,
    input  sample_t   [POLS-1:0][NTAPS-1:0] window_i,
    input  coef_row_t [POLS-1:0]            coef_i,
    output sym_t                            sym_o
);

  // Stand-in for the filters in the bank proof, which follows the bank that
  // the filters are given and not their products.
  assign sym_o = '0;

  logic unused;
  assign unused = ^{clk_i, window_i, coef_i};

endmodule
