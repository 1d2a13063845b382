`include "mkb_assert.svh"

module mkb_skid
  import mkb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_i,
    input  logic [TDATA_W-1:0] push_data_i,
    input  logic                        push_last_i,
    input  logic [TUSER_W-1:0] push_user_i,
    input  logic                        push_close_i,
    output logic                        full_o,
    output logic                        reserve_free_o,
    output logic [TDATA_W-1:0] m_axis_tdata_o,
    output logic                        m_axis_tvalid_o,
    input  logic                        m_axis_tready_i,
    output logic                        m_axis_tlast_o,
    output logic [TUSER_W-1:0] m_axis_tuser_o
);

  assign full_o = '0;
  assign reserve_free_o = '0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tvalid_o = '0;
  assign m_axis_tlast_o = '0;
  assign m_axis_tuser_o = '0;

endmodule
