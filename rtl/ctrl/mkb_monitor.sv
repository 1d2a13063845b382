`include "mkb_assert.svh"

module mkb_monitor
  import mkb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     srst_i,
    input  monitor_cfg_t    cfg_i,
    input  modulation_e     modulation_i,
    input  meta_t           cpr_meta_i,
    input  sym_beat_t       cpr_z_i,
    input  decision_beat_t  cpr_decision_i,
    input  phasor_beat_t    cpr_phasor_i,
    input  meta_t           slip_meta_i,
    input  sym_beat_t       slip_z_i,
    input  decision_beat_t  slip_decision_i,
    input  slip_status_t    slip_status_i,
    output monitor_status_t status_o
);

  assign status_o = '0;

endmodule
