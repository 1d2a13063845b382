`include "mkb_assert.svh"

module mkb_monitor_divide #(
    parameter  int unsigned DIVIDEND_W = 48,
    parameter  int unsigned DIVISOR_W  = 16,
    localparam int unsigned COUNT_W    = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  abort_i,
    input  logic                  start_i,
    input  logic [   COUNT_W-1:0] bits_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o
);

  logic running_q;
  logic done_q;
  logic [COUNT_W-1:0] count_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [DIVISOR_W-1:0] remainder_q;
  logic [DIVIDEND_W-1:0] quotient_q;

  // restoring division, one quotient bit per clock, msb first
  logic [DIVISOR_W:0] trial;
  logic [DIVISOR_W:0] difference;
  logic fits;

  assign trial = {remainder_q, quotient_q[DIVIDEND_W-1]};
  assign difference = trial - {1'b0, divisor_q};
  assign fits = !difference[DIVISOR_W];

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
        count_q   <= bits_i;
      end else if (running_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          running_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end
    end
  end

  // The quotient has bits_i bits, so the dividend bits above them start as
  // the remainder and the rest are shifted up to the top.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q   <= divisor_i;
      remainder_q <= DIVISOR_W'(dividend_i >> bits_i);
      quotient_q  <= dividend_i << (DIVIDEND_W - 32'(bits_i));
    end else if (running_q) begin
      remainder_q <= fits ? difference[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
      quotient_q  <= {quotient_q[DIVIDEND_W-2:0], fits};
    end
  end

  assign busy_o     = running_q || done_q;
  assign done_o     = done_q;
  assign quotient_o = quotient_q;

  `MKB_ASSERT_NEVER(a_start_while_busy, start_i && busy_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_divisor_zero, start_i && divisor_i == '0, clk_i, rst_ni)
  `MKB_ASSERT(
      a_quotient_fits,
      start_i |-> bits_i >= COUNT_W'(1) && bits_i <= COUNT_W'(DIVIDEND_W) && (dividend_i >> bits_i) < DIVIDEND_W'(divisor_i),
      clk_i, rst_ni)
  `MKB_ASSERT(a_done_one_cycle, done_o |=> !done_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_running_known, running_q, clk_i, rst_ni)

endmodule
