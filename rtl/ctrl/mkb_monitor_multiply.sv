`include "mkb_assert.svh"

module mkb_monitor_multiply #(
    parameter  int unsigned A_W     = 32,
    parameter  int unsigned B_W     = 24,
    localparam int unsigned COUNT_W = $clog2(B_W + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               abort_i,
    input  logic               start_i,
    input  logic [    A_W-1:0] a_i,
    input  logic [    B_W-1:0] b_i,
    output logic               busy_o,
    output logic               done_o,
    output logic [A_W+B_W-1:0] product_o
);

  logic running_q;
  logic done_q;
  logic [COUNT_W-1:0] count_q;
  logic [A_W-1:0] multiplicand_q;
  logic [A_W:0] high_q;
  logic [B_W-1:0] low_q;
  logic [A_W:0] partial;

  // one multiplier bit per clock, lsb first
  assign partial = low_q[0] ? high_q + (A_W + 1)'(multiplicand_q) : high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      done_q    <= 1'b0;
      count_q   <= '0;
    end else if (abort_i) begin
      running_q <= 1'b0;
      done_q    <= 1'b0;
      count_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        count_q   <= COUNT_W'(B_W);
      end else if (running_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          running_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end
    end
  end

  // operands are only read while running
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      multiplicand_q <= a_i;
      high_q         <= '0;
      low_q          <= b_i;
    end else if (running_q) begin
      {high_q, low_q} <= {1'b0, partial, low_q[B_W-1:1]};
    end
  end

  assign busy_o    = running_q || done_q;
  assign done_o    = done_q;
  assign product_o = {high_q[A_W-1:0], low_q};

  `MKB_ASSERT_NEVER(a_start_while_busy, start_i && busy_o, clk_i, rst_ni)
  `MKB_ASSERT(a_done_one_cycle, done_o |=> !done_o, clk_i, rst_ni)
  `MKB_ASSERT(a_start_busy, start_i && !abort_i |=> busy_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_running_known, running_q, clk_i, rst_ni)

endmodule
