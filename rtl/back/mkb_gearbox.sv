`include "mkb_assert.svh"

module mkb_gearbox
  import mkb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        srst_i,
    input  meta_t              meta_i,
    input  llr_beat_t          llr_i,
    input  modulation_e        modulation_i,
    input  logic                        locked_i,
    input  logic                        skid_full_i,
    input  logic                        skid_reserve_free_i,
    output logic                        push_o,
    output logic [TDATA_W-1:0] push_data_o,
    output logic                        push_last_o,
    output logic [TUSER_W-1:0] push_user_o,
    output logic                        push_close_o,
    output output_status_t     status_o
);

  assign push_o = '0;
  assign push_data_o = '0;
  assign push_last_o = '0;
  assign push_user_o = '0;
  assign push_close_o = '0;
  assign status_o = '0;

endmodule
