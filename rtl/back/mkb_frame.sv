`include "mkb_assert.svh"

module mkb_frame
  import mkb_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   srst_i,
    input  meta_t                         meta_i,
    input  sym_beat_t                     z_i,
    input  decision_beat_t                decision_i,
    input  meta_t                         cpr_in_meta_i,
    input  frame_cfg_t                    cfg_i,
    input  logic                                   search_i,
    output meta_t                         meta_o,
    output sym_beat_t                     z_o,
    output decision_beat_t                decision_o,
    output logic [LANES-1:0]              cpr_sf_start_o,
    output logic                                   cpr_framed_o,
    output logic                                   preamble_quadrant_valid_o,
    output quadrant_t [POLS-1:0] preamble_quadrant_o,
    output frame_status_t                 status_o
);

  assign meta_o = '0;
  assign z_o = '0;
  assign decision_o = '0;
  assign cpr_sf_start_o = '0;
  assign cpr_framed_o = '0;
  assign preamble_quadrant_valid_o = '0;
  assign preamble_quadrant_o = '0;
  assign status_o = '0;

endmodule
