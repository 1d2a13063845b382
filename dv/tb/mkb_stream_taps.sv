module mkb_stream_taps
  import mkb_pkg::*;
(
    input logic               clk_i,
    input logic [TDATA_W-1:0] m_axis_tdata_o,
    input logic               m_axis_tvalid_o,
    input logic               m_axis_tready_i,
    input logic               m_axis_tlast_o,
    input logic [TUSER_W-1:0] m_axis_tuser_o
);

  import "DPI-C" function void mkb_stream_tap(
    input bit               tvalid,
    input bit               tready,
    input bit [TDATA_W-1:0] tdata,
    input bit               tlast,
    input bit [TUSER_W-1:0] tuser
  );

  always @(posedge clk_i) begin
    mkb_stream_tap(m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o, m_axis_tlast_o,
                   m_axis_tuser_o);
  end

endmodule

bind mkb_top mkb_stream_taps u_stream_taps (.*);
