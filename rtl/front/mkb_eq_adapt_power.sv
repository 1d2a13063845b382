`include "mkb_assert.svh"

module mkb_eq_adapt_power
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
#(
    localparam int unsigned TERMS = 4 * GRAD_LANES,
    localparam int unsigned TREE_LEVELS = $clog2(TERMS)
) (
    input  logic                          clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          srst_i,
    input  logic                          valid_i,
    input  logic                          first_i,
    input  logic                          last_i,
    input  error_beat_t                   error_i,
    output logic        [POWER_OUT_W-1:0] power_o
);

  localparam int unsigned DELAY = TREE_LEVELS + 1;
  localparam int unsigned MEAN_SHIFT = $clog2(2 * GRAD_PER_BLOCK);
  localparam int unsigned PART_W = ERROR_W - POWER_DROP;
  localparam logic [POWER_W-1:0] POWER_MAX = (1 << POWER_OUT_W) - 1;

  typedef logic signed [PART_W-1:0] part_t;

  logic [DELAY-1:0] valid_q;
  logic [DELAY-1:0] first_q;
  logic [DELAY-1:0] last_q;
  logic open_q;
  logic done_q;
  logic block_valid;
  logic block_first;
  logic block_last;
  logic [TERMS-1:0][POWER_W-1:0] square_q;
  logic signed [POWER_W-1:0] beat_sum;
  logic [POWER_W-1:0] block_sum_q;
  logic [POWER_W-1:0] mean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      open_q  <= 1'b0;
      done_q  <= 1'b0;
      power_o <= '0;
    end else if (srst_i) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      open_q  <= 1'b0;
      done_q  <= 1'b0;
      power_o <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], valid_i};
      first_q <= {first_q[DELAY-2:0], first_i};
      last_q  <= {last_q[DELAY-2:0], last_i};
      open_q  <= block_valid && !block_last && (block_first || open_q);
      done_q  <= block_valid && block_last && (block_first || open_q);
      if (done_q) begin
        power_o <= (mean > POWER_MAX) ? POWER_MAX[POWER_OUT_W-1:0] : mean[POWER_OUT_W-1:0];
      end
    end
  end

  assign block_valid = valid_q[DELAY-1];
  assign block_first = first_q[DELAY-1];
  assign block_last  = last_q[DELAY-1];

  // squares of the shortened error components
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < GRAD_LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        square_q[4*lane+2*pol] <= POWER_W'(part_t'(error_i[lane][pol].re >>> POWER_DROP) *
                                           part_t'(error_i[lane][pol].re >>> POWER_DROP));
        square_q[4*lane+2*pol+1] <= POWER_W'(part_t'(error_i[lane][pol].im >>> POWER_DROP) *
                                             part_t'(error_i[lane][pol].im >>> POWER_DROP));
      end
    end
  end

  mkb_adder_tree #(
      .INPUTS(TERMS),
      .WIDTH (POWER_W)
  ) u_tree (
      .clk_i (clk_i),
      .term_i(square_q),
      .sum_o (beat_sum)
  );

  always_ff @(posedge clk_i) begin
    if (block_valid) begin
      block_sum_q <= (block_first ? '0 : block_sum_q) + beat_sum;
    end
  end

  assign mean = block_sum_q >> MEAN_SHIFT;

  `MKB_ASSERT_INIT(delay_has_two_stages, DELAY >= 2)
  `MKB_ASSERT_KNOWN(valid_known, valid_i, clk_i, rst_ni)

endmodule
