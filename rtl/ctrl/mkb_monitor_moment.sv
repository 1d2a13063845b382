`include "mkb_assert.svh"

module mkb_monitor_moment #(
    parameter int unsigned MOMENT_W = 16,
    parameter int unsigned SUM_W    = 32,
    parameter int unsigned SQUARE_W = 44,
    parameter int unsigned COUNT_W  = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       srst_i,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic                       keep_i,
    input  logic signed [MOMENT_W-1:0] sample_i,
    output logic signed [   SUM_W-1:0] sum_o,
    output logic        [SQUARE_W-1:0] square_sum_o,
    output logic        [ COUNT_W-1:0] count_o
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned HIGH_W = SQUARE_W - 2 * HALF_W;
  localparam int unsigned PRODUCT_W = 2 * MOMENT_W - 1;

  // square, zero for a sample that is left out
  logic valid_q;
  logic first_q;
  logic keep_q;
  logic signed [MOMENT_W-1:0] sample_q;
  logic [PRODUCT_W-1:0] square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      keep_q  <= 1'b0;
    end else if (srst_i) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      keep_q  <= 1'b0;
    end else begin
      valid_q <= valid_i;
      first_q <= valid_i && first_i;
      keep_q  <= valid_i && keep_i;
    end
  end

  logic signed [MOMENT_W-1:0] kept;

  assign kept = keep_i ? sample_i : '0;

  always_ff @(posedge clk_i) begin
    sample_q <= kept;
    square_q <= PRODUCT_W'(kept * kept);
  end

  // Sums. The square sum is kept in three parts, and each part takes the
  // carry of the part below one cycle later, so that the running sums need
  // no adder wider than 17 bits. The carries still in flight are added back
  // at the output.
  logic signed [SUM_W-1:0] sum_q;
  logic [COUNT_W-1:0] count_q;
  logic [HALF_W-1:0] low_q;
  logic carry_low_q;
  logic [HALF_W-1:0] middle_q;
  logic carry_middle_q;
  logic [HIGH_W-1:0] high_q;
  logic [PRODUCT_W-HALF_W-1:0] square_upper;

  assign square_upper = valid_q ? square_q[PRODUCT_W-1:HALF_W] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q          <= '0;
      count_q        <= '0;
      low_q          <= '0;
      carry_low_q    <= 1'b0;
      middle_q       <= '0;
      carry_middle_q <= 1'b0;
      high_q         <= '0;
    end else if (srst_i) begin
      sum_q          <= '0;
      count_q        <= '0;
      low_q          <= '0;
      carry_low_q    <= 1'b0;
      middle_q       <= '0;
      carry_middle_q <= 1'b0;
      high_q         <= '0;
    end else if (first_q) begin
      sum_q          <= SUM_W'(sample_q);
      count_q        <= COUNT_W'(keep_q);
      low_q          <= square_q[HALF_W-1:0];
      carry_low_q    <= 1'b0;
      middle_q       <= HALF_W'(square_q[PRODUCT_W-1:HALF_W]);
      carry_middle_q <= 1'b0;
      high_q         <= '0;
    end else begin
      if (valid_q) begin
        sum_q <= sum_q + SUM_W'(sample_q);
        count_q <= count_q + COUNT_W'(keep_q);
        {carry_low_q, low_q} <= (HALF_W + 1)'(low_q) + (HALF_W + 1)'(square_q[HALF_W-1:0]);
      end else begin
        carry_low_q <= 1'b0;
      end
      {carry_middle_q, middle_q} <= (HALF_W + 1)'(middle_q) + (HALF_W + 1)'(square_upper) +
          (HALF_W + 1)'(carry_low_q);
      high_q <= high_q + HIGH_W'(carry_middle_q);
    end
  end

  assign sum_o = sum_q;
  assign count_o = count_q;
  assign square_sum_o = {
    {high_q, middle_q} + {(HIGH_W - 1)'(0), carry_middle_q, (HALF_W - 1)'(0), carry_low_q}, low_q
  };

  `MKB_ASSERT_INIT(a_widths, PRODUCT_W > HALF_W && PRODUCT_W < 2 * HALF_W && HIGH_W >= 1)
  `MKB_ASSERT(a_first_valid, first_q |-> valid_q, clk_i, rst_ni)
  `MKB_ASSERT(a_keep_valid, keep_q |-> valid_q, clk_i, rst_ni)
  `MKB_ASSERT(a_low_carry_idle, !valid_q |=> !carry_low_q, clk_i, rst_ni)

endmodule
