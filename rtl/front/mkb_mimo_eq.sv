`include "mkb_assert.svh"

module mkb_mimo_eq
  import mkb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  srst_i,
    input  meta_t        meta_i,
    input  sample_beat_t sample_i,
    input  logic                  coef_load_i,
    input  coef_bank_t   coef_i,
    output logic                  bank_swap_o,
    output meta_t        meta_o,
    output sym_beat_t    sym_o
);

  assign bank_swap_o = '0;
  assign meta_o = '0;
  assign sym_o = '0;

endmodule
