`include "mkb_assert.svh"

module mkb_serial_divide #(
    parameter  int unsigned OPERAND_W = 48,
    parameter  int unsigned RESULT_W  = 32,
    localparam int unsigned COUNT_W   = $clog2(RESULT_W + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 abort_i,
    input  logic                 start_i,
    input  logic                 sqrt_i,
    input  logic [  COUNT_W-1:0] bits_i,
    input  logic [OPERAND_W-1:0] dividend_i,
    input  logic [OPERAND_W-1:0] divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [ RESULT_W-1:0] result_o
);

  localparam int unsigned ROOT_W = RESULT_W / 2;
  localparam int unsigned DIFF_W = RESULT_W + 1;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_NORMALIZE,
    DIV_CHECK,
    DIV_ITERATE,
    DIV_DONE
  } divide_state_e;

  divide_state_e state_q;
  divide_state_e state_d;
  logic sqrt_q;
  logic sqrt_d;
  logic [COUNT_W-1:0] bits_q;
  logic [COUNT_W-1:0] bits_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [OPERAND_W-1:0] dividend_q;
  logic [OPERAND_W-1:0] dividend_d;
  logic [OPERAND_W-1:0] divisor_q;
  logic [OPERAND_W-1:0] divisor_d;
  logic [RESULT_W-1:0] remainder_q;
  logic [RESULT_W-1:0] remainder_d;
  logic [RESULT_W-1:0] quotient_q;
  logic [RESULT_W-1:0] quotient_d;

  // shared subtractor
  logic [RESULT_W-1:0] minuend;
  logic [RESULT_W-1:0] subtrahend;
  logic [DIFF_W-1:0] difference;
  logic fits;

  always_comb begin
    if (state_q == DIV_CHECK) begin
      minuend    = dividend_q[RESULT_W-1:0];
      subtrahend = divisor_q[RESULT_W-1:0];
    end else if (sqrt_q) begin
      minuend    = {remainder_q[RESULT_W-3:0], dividend_q[RESULT_W-1-:2]};
      subtrahend = {quotient_q[RESULT_W-3:0], 2'b01};
    end else begin
      minuend    = {remainder_q[RESULT_W-2:0], 1'b0};
      subtrahend = divisor_q[RESULT_W-1:0];
    end
  end

  assign difference = {1'b0, minuend} - {1'b0, subtrahend};
  assign fits = !difference[DIFF_W-1];

  // normalized operands are below 2^(RESULT_W-1)
  logic divisor_wide;
  logic dividend_wide;
  logic [RESULT_W-1:0] saturated;

  assign divisor_wide = |divisor_q[OPERAND_W-1:RESULT_W-1];
  assign dividend_wide = |dividend_q[OPERAND_W-1:RESULT_W-1];
  assign saturated = {RESULT_W{1'b1}} >> (RESULT_W - 32'(bits_q));

  always_comb begin
    state_d     = state_q;
    sqrt_d      = sqrt_q;
    bits_d      = bits_q;
    count_d     = count_q;
    dividend_d  = dividend_q;
    divisor_d   = divisor_q;
    remainder_d = remainder_q;
    quotient_d  = quotient_q;

    case (state_q)
      DIV_IDLE: begin
        if (start_i) begin
          sqrt_d      = sqrt_i;
          bits_d      = bits_i;
          dividend_d  = dividend_i;
          divisor_d   = divisor_i;
          remainder_d = '0;
          quotient_d  = '0;
          if (sqrt_i) begin
            count_d = COUNT_W'(ROOT_W);
            state_d = DIV_ITERATE;
          end else begin
            count_d = bits_i;
            state_d = DIV_NORMALIZE;
          end
        end
      end

      DIV_NORMALIZE: begin
        if (divisor_wide) begin
          dividend_d = dividend_q >> 1;
          divisor_d  = divisor_q >> 1;
        end else begin
          state_d = DIV_CHECK;
        end
      end

      DIV_CHECK: begin
        remainder_d = dividend_q[RESULT_W-1:0];
        if (divisor_q == '0 || dividend_wide || fits) begin
          quotient_d = saturated;
          state_d    = DIV_DONE;
        end else begin
          state_d = DIV_ITERATE;
        end
      end

      DIV_ITERATE: begin
        remainder_d = fits ? difference[RESULT_W-1:0] : minuend;
        quotient_d  = {quotient_q[RESULT_W-2:0], fits};
        if (sqrt_q) begin
          dividend_d = dividend_q << 2;
        end
        count_d = count_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          state_d = DIV_DONE;
        end
      end

      default: begin
        state_d = DIV_IDLE;
      end
    endcase

    if (abort_i) begin
      state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      sqrt_q  <= 1'b0;
      bits_q  <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      sqrt_q  <= sqrt_d;
      bits_q  <= bits_d;
      count_q <= count_d;
    end
  end

  // operands are only read while busy
  always_ff @(posedge clk_i) begin
    dividend_q  <= dividend_d;
    divisor_q   <= divisor_d;
    remainder_q <= remainder_d;
    quotient_q  <= quotient_d;
  end

  assign busy_o   = state_q != DIV_IDLE;
  assign done_o   = state_q == DIV_DONE;
  assign result_o = quotient_q;

  `MKB_ASSERT_INIT(a_result_even, RESULT_W % 2 == 0 && OPERAND_W >= RESULT_W)
  `MKB_ASSERT_NEVER(a_start_while_busy, start_i && busy_o, clk_i, rst_ni)
  `MKB_ASSERT(a_bits_legal,
              start_i && !sqrt_i |-> bits_i >= COUNT_W'(1) && bits_i <= COUNT_W'(RESULT_W), clk_i,
              rst_ni)
  `MKB_ASSERT(a_done_one_cycle, done_o |=> !done_o, clk_i, rst_ni)
  `MKB_ASSERT(a_start_busy, start_i && !abort_i |=> busy_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
