module mkb_eq_taps
  import mkb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         srst_i,
    input meta_t        meta_i,
    input sample_beat_t sample_i,
    input logic         coef_load_i,
    input coef_bank_t   coef_i,
    input logic         bank_swap_o,
    input logic         block_o,
    input meta_t        meta_o,
    input sym_beat_t    sym_o
);

  import "DPI-C" function void mkb_eq_tap(
    input bit                            in_reset,
    input bit                            in_srst,
    input bit [       $bits(meta_t)-1:0] in_meta,
    input bit [$bits(sample_beat_t)-1:0] in_sample,
    input bit                            coef_load,
    input bit [  $bits(coef_bank_t)-1:0] coef,
    input bit                            bank_swap,
    input bit                            block_start,
    input bit [       $bits(meta_t)-1:0] out_meta,
    input bit [   $bits(sym_beat_t)-1:0] out_sym
  );

  always @(posedge clk_i) begin
    mkb_eq_tap(!rst_ni, srst_i, meta_i, sample_i, coef_load_i, coef_i, bank_swap_o, block_o, meta_o,
               sym_o);
  end

endmodule

bind mkb_mimo_eq mkb_eq_taps u_eq_taps (.*);
