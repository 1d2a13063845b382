`include "mkb_assert.svh"

module mkb_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef MKB_ASAP7_MACROS

  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [PADDED_W-1:0] wdata_padded;
  logic [PADDED_W-1:0] rdata_padded;

  assign wdata_padded = PADDED_W'(wdata_i);

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    fakeregfile_64x64 u_macro (
        .wclk(clk_i),
        .wen_in(we_i),
        .waddr_in(MACRO_ADDR_W'(waddr_i)),
        .wdata_in(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in({MACRO_WIDTH{1'b1}}),
        .rclk(clk_i),
        .ren_in(re_i),
        .raddr_in(MACRO_ADDR_W'(raddr_i)),
        .rdata_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
    );
  end

  assign rdata_o = rdata_padded[WIDTH-1:0];

  `MKB_ASSERT_INIT(macro_shape, DEPTH <= MACRO_DEPTH)

`else

  logic [WIDTH-1:0] mem_q[DEPTH];

  // A depth that is not a power of two leaves addresses past the end, which
  // read entry 0 so that the read is defined.
  function automatic logic [ADDR_W-1:0] read_index(input logic [ADDR_W-1:0] address);
    return ((ADDR_W + 1)'(address) < (ADDR_W + 1)'(DEPTH)) ? address : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // read returns the old word when a write hits the same address
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[read_index(raddr_i)];
    end
  end

`endif

  `MKB_ASSERT_KNOWN(write_enable_known, we_i, clk_i, 1'b1)
  `MKB_ASSERT_KNOWN(read_enable_known, re_i, clk_i, 1'b1)

endmodule
