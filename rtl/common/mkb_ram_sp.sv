`include "mkb_assert.svh"

module mkb_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4096,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef MKB_ASAP7_MACROS

  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = DEPTH / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic [BANKS-1:0][MACRO_WIDTH-1:0] bank_rdata;
  logic [BANK_W-1:0] bank_sel_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_hit;
    logic [MACRO_WIDTH-1:0] bank_wdata;

    assign bank_hit = (BANKS == 1) || (addr_i[ADDR_W-1:MACRO_ADDR_W] == bank);
    assign bank_wdata = MACRO_WIDTH'(wdata_i);

    fakeram7_2048x39 u_macro (
        .clk(clk_i),
        .ce_in(en_i && bank_hit),
        .we_in(we_i),
        .addr_in(addr_i[MACRO_ADDR_W-1:0]),
        .wd_in(bank_wdata),
        .rd_out(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      bank_sel_q <= BANK_W'(addr_i >> MACRO_ADDR_W);
    end
  end

  assign rdata_o = bank_rdata[bank_sel_q][WIDTH-1:0];

  `MKB_ASSERT_INIT(macro_shape, (WIDTH <= MACRO_WIDTH) && (DEPTH % MACRO_DEPTH == 0))

`else

  logic [WIDTH-1:0] mem_q[DEPTH];

  // read returns the old word when a write hits the same address
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

  `MKB_ASSERT_KNOWN(enable_known, en_i, clk_i, 1'b1)

endmodule
