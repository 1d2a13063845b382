`include "mkb_assert.svh"

module mkb_cpr
  import mkb_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   srst_i,
    input  meta_t                         meta_i,
    input  sym_beat_t                     sym_i,
    input  quadrant_t [POLS-1:0] quadrant_i,
    input  logic [LANES-1:0]              sf_start_i,
    input  logic                                   framed_i,
    input  cpr_cfg_t                      cfg_i,
    input  modulation_e                   modulation_i,
    input  logic                                   joint_allowed_i,
    output meta_t                         meta_o,
    output sym_beat_t                     z_o,
    output decision_beat_t                decision_o,
    output decision_beat_t                tentative_o,
    output phasor_beat_t                  phasor_o,
    output cpr_status_t                   status_o
);

  assign meta_o = '0;
  assign z_o = '0;
  assign decision_o = '0;
  assign tentative_o = '0;
  assign phasor_o = '0;
  assign status_o = '0;

endmodule
