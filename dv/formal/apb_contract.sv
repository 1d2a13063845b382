module apb_contract
  import mkb_pkg::*;
#(
    parameter bit ASSUME = 1'b1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_i
);

  // request of the transfer in flight, taken in its setup phase
  logic setup;
  logic in_transfer_q;
  logic write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [3:0] strb_q;

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_transfer_q <= 1'b0;
    end else begin
      in_transfer_q <= setup || (psel_i && penable_i && !pready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup) begin
      write_q <= pwrite_i;
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
    end
  end

  // an access phase follows its setup phase, with the request held
  logic check_access;
  logic check_enable;

  assign check_access = !in_transfer_q || (psel_i && penable_i && (pwrite_i == write_q) &&
                                           (paddr_i == addr_q) && (pwdata_i == wdata_q) &&
                                           (pstrb_i == strb_q));
  assign check_enable = !penable_i || in_transfer_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (ASSUME) begin
        assume (check_access);
        assume (check_enable);
      end else begin
        apb_access : assert (check_access);
        apb_enable : assert (check_enable);
      end
    end
  end
`else
  apb_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_access);
  apb_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_enable);
`endif

endmodule
