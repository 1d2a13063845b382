`include "mkb_assert.svh"

module mkb_eq_adapt_grad
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
#(
    localparam int unsigned TREE_LEVELS = (GRAD_LANES > 1) ? $clog2(GRAD_LANES) : 0,
    localparam int unsigned LATENCY = TREE_LEVELS + 3
) (
    input  logic           clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           srst_i,
    input  logic           valid_i,
    input  logic           first_i,
    input  logic           last_i,
    input  error_beat_t    error_i   [ERROR_COPIES],
    input  window_beat_t   window_i,
    output logic           done_o,
    output gradient_bank_t gradient_o
);

  localparam int unsigned SUM_W = GRAD_TERM_W + TREE_LEVELS;
  localparam int unsigned DELAY = LATENCY - 1;

  typedef logic signed [GRAD_PRODUCT_W-1:0] product_t;
  typedef logic signed [GRAD_TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [GRAD_W-1:0] grad_value_t;

  localparam int unsigned GRAD_LOW_W = GRAD_W / 2;

  // written as a carry-select adder, because a single ripple chain over the
  // gradient width misses the clock
  function automatic grad_value_t accumulate(grad_value_t total, sum_t term);
    grad_value_t addend;
    logic [GRAD_LOW_W:0] low;
    logic [GRAD_W-GRAD_LOW_W-1:0] high_carry_clear;
    logic [GRAD_W-GRAD_LOW_W-1:0] high_carry_set;
    addend = GRAD_W'(term);
    low = {1'b0, total[GRAD_LOW_W-1:0]} + {1'b0, addend[GRAD_LOW_W-1:0]};
    high_carry_clear = total[GRAD_W-1:GRAD_LOW_W] + addend[GRAD_W-1:GRAD_LOW_W];
    high_carry_set = total[GRAD_W-1:GRAD_LOW_W] + addend[GRAD_W-1:GRAD_LOW_W] + 1'b1;
    return {low[GRAD_LOW_W] ? high_carry_set : high_carry_clear, low[GRAD_LOW_W-1:0]};
  endfunction

  logic [DELAY-1:0] valid_q;
  logic [DELAY-1:0] first_q;
  logic [DELAY-1:0] last_q;
  logic open_q;
  logic block_valid;
  logic block_first;
  logic block_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      open_q  <= 1'b0;
      done_o  <= 1'b0;
    end else if (srst_i) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      open_q  <= 1'b0;
      done_o  <= 1'b0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], valid_i};
      first_q <= {first_q[DELAY-2:0], first_i};
      last_q  <= {last_q[DELAY-2:0], last_i};
      open_q  <= block_valid && !block_last && (block_first || open_q);
      done_o  <= block_valid && block_last && (block_first || open_q);
    end
  end

  assign block_valid = valid_q[DELAY-1];
  assign block_first = first_q[DELAY-1];
  assign block_last  = last_q[DELAY-1];

  for (genvar out = 0; out < POLS; out++) begin : g_out
    for (genvar in = 0; in < POLS; in++) begin : g_in
      for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
        localparam int unsigned COPY = in * ERROR_TAP_GROUPS + tap / ERROR_GROUP_TAPS;

        product_t [GRAD_LANES-1:0] product_rr_q;
        product_t [GRAD_LANES-1:0] product_ii_q;
        product_t [GRAD_LANES-1:0] product_ir_q;
        product_t [GRAD_LANES-1:0] product_ri_q;
        logic [GRAD_LANES-1:0][SUM_W-1:0] term_re_q;
        logic [GRAD_LANES-1:0][SUM_W-1:0] term_im_q;
        sum_t sum_re;
        sum_t sum_im;

        // error times conjugate sample
        always_ff @(posedge clk_i) begin
          for (int lane = 0; lane < GRAD_LANES; lane++) begin
            product_rr_q[lane] <= error_i[COPY][lane][out].re * window_i[lane][in][tap].re;
            product_ii_q[lane] <= error_i[COPY][lane][out].im * window_i[lane][in][tap].im;
            product_ir_q[lane] <= error_i[COPY][lane][out].im * window_i[lane][in][tap].re;
            product_ri_q[lane] <= error_i[COPY][lane][out].re * window_i[lane][in][tap].im;
          end
        end

        always_ff @(posedge clk_i) begin
          for (int lane = 0; lane < GRAD_LANES; lane++) begin
            term_re_q[lane] <= SUM_W'(term_t'(product_rr_q[lane]) + term_t'(product_ii_q[lane]));
            term_im_q[lane] <= SUM_W'(term_t'(product_ir_q[lane]) - term_t'(product_ri_q[lane]));
          end
        end

        // sum over the lanes of the beat
        mkb_adder_tree #(
            .INPUTS(GRAD_LANES),
            .WIDTH (SUM_W)
        ) u_tree_re (
            .clk_i (clk_i),
            .term_i(term_re_q),
            .sum_o (sum_re)
        );

        mkb_adder_tree #(
            .INPUTS(GRAD_LANES),
            .WIDTH (SUM_W)
        ) u_tree_im (
            .clk_i (clk_i),
            .term_i(term_im_q),
            .sum_o (sum_im)
        );

        // sum over the beats of the block
        always_ff @(posedge clk_i) begin
          if (block_valid) begin
            if (block_first) begin
              gradient_o[POLS*out+in][tap].re <= GRAD_W'(sum_re);
              gradient_o[POLS*out+in][tap].im <= GRAD_W'(sum_im);
            end else begin
              gradient_o[POLS*out+in][tap].re <= accumulate(
                  gradient_o[POLS*out+in][tap].re, sum_re
              );
              gradient_o[POLS*out+in][tap].im <= accumulate(
                  gradient_o[POLS*out+in][tap].im, sum_im
              );
            end
          end
        end
      end
    end
  end

  `MKB_ASSERT_INIT(delay_has_two_stages, DELAY >= 2)
  `MKB_ASSERT_INIT(gradient_holds_block, GRAD_W >= SUM_W)
  `MKB_ASSERT(first_is_valid, first_i |-> valid_i, clk_i, rst_ni)
  `MKB_ASSERT(last_is_valid, last_i |-> valid_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(valid_known, valid_i, clk_i, rst_ni)

endmodule
