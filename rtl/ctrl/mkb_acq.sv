`include "mkb_assert.svh"

module mkb_acq
  import mkb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     srst_i,
    input  acq_cfg_t        cfg_i,
    input  modulation_e     modulation_i,
    input  logic                     block_i,
    input  ingress_status_t ingress_status_i,
    input  ted_status_t     ted_status_i,
    input  adapt_status_t   adapt_status_i,
    input  foe_status_t     foe_status_i,
    input  cpr_status_t     cpr_status_i,
    input  frame_status_t   frame_status_i,
    input  slip_status_t    slip_status_i,
    output acq_cmd_t        cmd_o,
    output acq_status_t     status_o
);

  assign cmd_o = '0;
  assign status_o = '0;

endmodule
