`include "mkb_assert.svh"

module mkb_foe
  import mkb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 srst_i,
    input  meta_t       meta_i,
    input  sym_beat_t   sym_i,
    input  foe_cfg_t    cfg_i,
    input  modulation_e modulation_i,
    input  logic                 freeze_i,
    output meta_t       meta_o,
    output sym_beat_t   sym_o,
    output foe_status_t status_o
);

  assign meta_o = '0;
  assign sym_o = '0;
  assign status_o = '0;

endmodule
