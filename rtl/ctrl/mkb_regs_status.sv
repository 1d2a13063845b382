`include "mkb_assert.svh"

module mkb_regs_status
  import mkb_pkg::*;
  import mkb_regs_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic   [STATUS_BITS-1:0]                   event_i,
    input  logic                                       clear_i,
    input  logic   [STATUS_BITS-1:0]                   clear_mask_i,
    input  logic   [   COUNTERS-1:0][COUNT_STEP_W-1:0] count_step_i,
    input  logic   [   COUNTERS-1:0]                   count_clear_i,
    output logic   [STATUS_BITS-1:0]                   sticky_o,
    output count_t [   COUNTERS-1:0]                   count_o
);

  logic [STATUS_BITS-1:0] sticky_d;
  logic [STATUS_BITS-1:0] sticky_q;

  // sticky bits, an event in the clearing cycle wins
  always_comb begin
    sticky_d = sticky_q;
    if (clear_i) begin
      sticky_d = sticky_d & ~clear_mask_i;
    end
    sticky_d = sticky_d | event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= sticky_d;
    end
  end

  assign sticky_o = sticky_q;

  // saturating counters, a clear restarts from the step of the same cycle
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    count_t             count_q;
    logic   [COUNT_W:0] sum;
    count_t             count_d;

    assign sum = {1'b0, count_q} + (COUNT_W + 1)'(count_step_i[index]);

    always_comb begin
      if (count_clear_i[index]) begin
        count_d = COUNT_W'(count_step_i[index]);
      end else if (sum[COUNT_W]) begin
        count_d = '1;
      end else begin
        count_d = sum[COUNT_W-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_d;
      end
    end

    assign count_o[index] = count_q;

    `MKB_ASSERT(count_never_wraps, !count_clear_i[index] |-> count_d >= count_q, clk_i, rst_ni)
  end

  `MKB_ASSERT(event_sets_sticky, (sticky_d & event_i) == event_i, clk_i, rst_ni)

endmodule
