`include "mkb_assert.svh"

module mkb_regs
  import mkb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [3:0]                     pstrb_i,
    input  logic [2:0]                     pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,
    output logic                           irq_o,
    output logic                           srst_o,
    input  logic                           boundary_i,
    output cfg_t                  cfg_o,
    output capture_cfg_t          capture_cfg_o,
    output logic                           capture_arm_o,
    output logic                           capture_trigger_o,
    output logic                           capture_read_o,
    output logic [11:0]                    capture_read_addr_o,
    input  logic [31:0]                    capture_read_data_i,
    input  logic                           capture_armed_i,
    input  logic                           capture_filling_i,
    input  logic                           capture_done_i,
    input  ingress_status_t       ingress_status_i,
    input  ted_status_t           ted_status_i,
    input  adapt_status_t         adapt_status_i,
    input  foe_status_t           foe_status_i,
    input  cpr_status_t           cpr_status_i,
    input  frame_status_t         frame_status_i,
    input  slip_status_t          slip_status_i,
    input  output_status_t        output_status_i,
    input  monitor_status_t       monitor_status_i,
    input  acq_status_t           acq_status_i
);

  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign irq_o = '0;
  assign srst_o = '0;
  assign cfg_o = '0;
  assign capture_cfg_o = '0;
  assign capture_arm_o = '0;
  assign capture_trigger_o = '0;
  assign capture_read_o = '0;
  assign capture_read_addr_o = '0;

endmodule
