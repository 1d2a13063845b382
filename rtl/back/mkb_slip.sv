`include "mkb_assert.svh"

module mkb_slip
  import mkb_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   srst_i,
    input  meta_t                         meta_i,
    input  sym_beat_t                     z_i,
    input  decision_beat_t                decision_i,
    input  logic                                   preamble_quadrant_valid_i,
    input  quadrant_t [POLS-1:0] preamble_quadrant_i,
    input  slip_cfg_t                     cfg_i,
    input  modulation_e                   modulation_i,
    output quadrant_t [POLS-1:0] quadrant_o,
    output meta_t                         meta_o,
    output sym_beat_t                     z_o,
    output decision_beat_t                decision_o,
    output slip_status_t                  status_o
);

  assign quadrant_o = '0;
  assign meta_o = '0;
  assign z_o = '0;
  assign decision_o = '0;
  assign status_o = '0;

endmodule
