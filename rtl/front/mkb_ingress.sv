`include "mkb_assert.svh"

module mkb_ingress
  import mkb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     srst_i,
    input  logic                     adc_valid_i,
    input  adc_rail_t       adc_xi_i,
    input  adc_rail_t       adc_xq_i,
    input  adc_rail_t       adc_yi_i,
    input  adc_rail_t       adc_yq_i,
    input  ingress_cfg_t    cfg_i,
    input  acq_cmd_t        cmd_i,
    output meta_t           meta_o,
    output sample_beat_t    sample_o,
    output ingress_status_t status_o
);

  assign meta_o = '0;
  assign sample_o = '0;
  assign status_o = '0;

endmodule
