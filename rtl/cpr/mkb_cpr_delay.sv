`include "mkb_assert.svh"

module mkb_cpr_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b0,
    localparam int unsigned RAM_MIN_BITS = 4096,
    localparam int unsigned RAM_MAX_DEPTH = 64,
    localparam bit USE_RAM = !RESET && DEPTH >= 4 && DEPTH <= RAM_MAX_DEPTH
        && WIDTH * DEPTH > RAM_MIN_BITS
) (
    input  logic             clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             clear_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  if (DEPTH == 0) begin : g_wire
    assign data_o = data_i;

  end else if (USE_RAM) begin : g_ram
    // The read address runs one entry ahead of the write address, so the
    // word read at a cycle was written DEPTH - 1 cycles earlier and never
    // collides with the write of the same cycle.
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

    logic [ADDR_W-1:0] write_q;
    logic [ADDR_W-1:0] read_addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= '0;
      end else if (write_q == LAST) begin
        write_q <= '0;
      end else begin
        write_q <= write_q + 1'b1;
      end
    end

    assign read_addr = (write_q == LAST) ? '0 : write_q + 1'b1;

    mkb_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (1'b1),
        .waddr_i(write_q),
        .wdata_i(data_i),
        .re_i   (1'b1),
        .raddr_i(read_addr),
        .rdata_o(data_o)
    );

    logic unused;
    assign unused = clear_i;

    // the wrapper has no reset, so the address range is checked here
    `MKB_ASSERT(write_in_range, 32'(write_q) < DEPTH, clk_i, rst_ni)

  end else if (RESET) begin : g_control
    logic [WIDTH-1:0] stage_q[DEPTH];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < DEPTH; i++) begin
          stage_q[i] <= '0;
        end
      end else if (clear_i) begin
        for (int i = 0; i < DEPTH; i++) begin
          stage_q[i] <= '0;
        end
      end else begin
        stage_q[0] <= data_i;
        for (int i = 1; i < DEPTH; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[DEPTH-1];

  end else begin : g_data
    logic [WIDTH-1:0] stage_q[DEPTH];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int i = 1; i < DEPTH; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign data_o = stage_q[DEPTH-1];

    logic unused;
    assign unused = clear_i ^ rst_ni;
  end

  `MKB_ASSERT_INIT(ram_depth_fits, !USE_RAM || DEPTH <= RAM_MAX_DEPTH)

endmodule
