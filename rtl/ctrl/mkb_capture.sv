`include "mkb_assert.svh"

module mkb_capture
  import mkb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  srst_i,
    input  capture_cfg_t cfg_i,
    input  logic                  arm_i,
    input  logic                  trigger_software_i,
    input  logic                  trigger_slip_i,
    input  logic                  trigger_lock_loss_i,
    input  meta_t        eq_meta_i,
    input  sym_beat_t    eq_sym_i,
    input  meta_t        cpr_meta_i,
    input  sym_beat_t    cpr_z_i,
    input  logic                  read_i,
    input  logic [11:0]           read_addr_i,
    output logic [31:0]           read_data_o,
    output logic                  armed_o,
    output logic                  filling_o,
    output logic                  done_o
);

  assign read_data_o = '0;
  assign armed_o = '0;
  assign filling_o = '0;
  assign done_o = '0;

endmodule
