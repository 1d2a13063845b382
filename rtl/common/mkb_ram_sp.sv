`include "mkb_assert.svh"

module mkb_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4096,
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

  // shallow arrays take the 64-word macro, deeper ones the 256-word macro
  localparam bit SHALLOW = DEPTH <= 64;
  localparam int unsigned MACRO_DEPTH = SHALLOW ? 64 : 256;
  localparam int unsigned MACRO_WIDTH = SHALLOW ? 256 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [PADDED_W-1:0] wdata_padded;
  logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] row_sel;
  logic [MACRO_ADDR_W-1:0] macro_addr;

  assign wdata_padded = PADDED_W'(wdata_i);
  assign macro_addr = MACRO_ADDR_W'(addr_i);
  assign row_sel = (ROWS > 1) ? ROW_W'(addr_i >> MACRO_ADDR_W) : '0;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_hit;

    assign row_hit = (ROWS == 1) || (row_sel == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (SHALLOW) begin : g_shallow
        fakeram7_64x256 u_macro (
            .clk(clk_i),
            .ce_in(en_i && row_hit),
            .we_in(we_i),
            .addr_in(macro_addr),
            .wd_in(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_deep
        fakeram7_256x32 u_macro (
            .clk(clk_i),
            .ce_in(en_i && row_hit),
            .we_in(we_i),
            .addr_in(macro_addr),
            .wd_in(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_q <= row_sel;
    end
  end

  assign rdata_o = row_rdata[row_q][WIDTH-1:0];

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
