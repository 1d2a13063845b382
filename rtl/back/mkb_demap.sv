`include "mkb_assert.svh"

module mkb_demap
  import mkb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    srst_i,
    input  meta_t          meta_i,
    input  sym_beat_t      z_i,
    input  decision_beat_t decision_i,
    input  modulation_e    modulation_i,
    input  demap_cfg_t     cfg_i,
    input  logic [15:0]             scale_x_i,
    input  logic [15:0]             scale_y_i,
    output meta_t          meta_o,
    output llr_beat_t      llr_o
);

  assign meta_o = '0;
  assign llr_o = '0;

endmodule
