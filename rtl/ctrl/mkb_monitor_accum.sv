`include "mkb_assert.svh"

module mkb_monitor_accum
  import mkb_pkg::*;
#(
    parameter int unsigned ACC_W = 40
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        srst_i,
    input  logic                        valid_i,
    input  logic                        first_i,
    input  logic                        last_i,
    input  modulation_e                 modulation_i,
    input  sym_lanes_t                  z_i,
    input  decision_lanes_t             decision_i,
    output logic                        done_o,
    output logic            [ACC_W-1:0] error_sum_o,
    output logic            [ACC_W-1:0] reference_sum_o
);

  localparam int unsigned ERROR_W = SYM_W + 1;
  localparam int unsigned ERROR_POWER_W = 2 * ERROR_W - 1;
  localparam int unsigned REFERENCE_POWER_W = 18;
  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned ERROR_TREE_W = ERROR_POWER_W + LEVELS;
  localparam int unsigned REFERENCE_TREE_W = REFERENCE_POWER_W + LEVELS;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HALF_W = LOW_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned LATENCY = 3 + LEVELS;
  localparam int unsigned SPLIT_W = ERROR_POWER_W / 2;
  localparam int unsigned UPPER_W = ERROR_POWER_W - SPLIT_W;

  // |m|^2 per point class
  localparam logic [REFERENCE_POWER_W-1:0] POWER_QPSK = REFERENCE_POWER_W'(2 * QPSK_LEVEL * QPSK_LEVEL);
  localparam logic [REFERENCE_POWER_W-1:0] POWER_INNER = REFERENCE_POWER_W'(2 * QAM16_INNER * QAM16_INNER);
  localparam logic [REFERENCE_POWER_W-1:0] POWER_EDGE = REFERENCE_POWER_W'(
      QAM16_INNER * QAM16_INNER + QAM16_OUTER * QAM16_OUTER);
  localparam logic [REFERENCE_POWER_W-1:0] POWER_CORNER = REFERENCE_POWER_W'(2 * QAM16_OUTER * QAM16_OUTER);

  typedef logic signed [ERROR_W-1:0] error_t;

  logic [LANES-1:0][SPLIT_W:0] lower_terms;
  logic [LANES-1:0][UPPER_W:0] upper_terms;
  logic [LANES-1:0][REFERENCE_POWER_W:0] reference_terms;

  // error against the decided point
  error_t error_re_q[LANES];
  error_t error_im_q[LANES];
  logic [REFERENCE_POWER_W-1:0] reference_power_q[3][LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    error_t reference_re;
    error_t reference_im;
    logic [REFERENCE_POWER_W-1:0] reference_power;
    decision_t decision;

    assign decision = decision_i[lane];

    always_comb begin
      if (modulation_i == MOD_QAM16) begin
        reference_re = error_t'(decision.i_outer ? QAM16_OUTER : QAM16_INNER);
        reference_im = error_t'(decision.q_outer ? QAM16_OUTER : QAM16_INNER);
        case ({
          decision.i_outer, decision.q_outer
        })
          2'b00:   reference_power = POWER_INNER;
          2'b11:   reference_power = POWER_CORNER;
          default: reference_power = POWER_EDGE;
        endcase
      end else begin
        reference_re    = error_t'(QPSK_LEVEL);
        reference_im    = error_t'(QPSK_LEVEL);
        reference_power = POWER_QPSK;
      end
      if (decision.i_neg) begin
        reference_re = -reference_re;
      end
      if (decision.q_neg) begin
        reference_im = -reference_im;
      end
    end

    always_ff @(posedge clk_i) begin
      error_re_q[lane] <= error_t'(z_i[lane].re) - reference_re;
      error_im_q[lane] <= error_t'(z_i[lane].im) - reference_im;
      reference_power_q[0][lane] <= reference_power;
    end

    // Both 13 x 13 bit squares and their sum form one partial-product tree,
    // smaller than a 16 x 16 bit multiply, which frees a stage for the join
    // of the two lane sums below.
    logic [ERROR_POWER_W-1:0] error_power_q;

    always_ff @(posedge clk_i) begin
      error_power_q <= ERROR_POWER_W'(error_re_q[lane] * error_re_q[lane]) +
          ERROR_POWER_W'(error_im_q[lane] * error_im_q[lane]);
      reference_power_q[1][lane] <= reference_power_q[0][lane];
      reference_power_q[2][lane] <= reference_power_q[1][lane];
    end

    assign lower_terms[lane] = {1'b0, error_power_q[SPLIT_W-1:0]};
    assign upper_terms[lane] = {1'b0, error_power_q[ERROR_POWER_W-1:SPLIT_W]};
    assign reference_terms[lane] = {1'b0, reference_power_q[2][lane]};
  end

  // The error powers are summed in two narrow trees, split at bit SPLIT_W,
  // and joined by one add, because full-width adders in a single tree are
  // built as ripple-carry chains that miss the clock at 64 lanes.
  logic signed [SPLIT_W+LEVELS:0] lower_sum;
  logic signed [UPPER_W+LEVELS:0] upper_sum;
  logic signed [ERROR_TREE_W:0] error_beat_q;
  logic signed [REFERENCE_TREE_W:0] reference_beat;

  mkb_sum_tree #(
      .N   (LANES),
      .IN_W(SPLIT_W + 1)
  ) u_lower_tree (
      .clk_i (clk_i),
      .data_i(lower_terms),
      .sum_o (lower_sum)
  );

  mkb_sum_tree #(
      .N   (LANES),
      .IN_W(UPPER_W + 1)
  ) u_upper_tree (
      .clk_i (clk_i),
      .data_i(upper_terms),
      .sum_o (upper_sum)
  );

  always_ff @(posedge clk_i) begin
    error_beat_q <= ((ERROR_TREE_W + 1)'(upper_sum) <<< SPLIT_W) + (ERROR_TREE_W + 1)'(lower_sum);
  end

  mkb_sum_tree #(
      .N   (LANES),
      .IN_W(REFERENCE_POWER_W + 1)
  ) u_reference_tree (
      .clk_i (clk_i),
      .data_i(reference_terms),
      .sum_o (reference_beat)
  );

  // window flags follow the data
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] first_q;
  logic [LATENCY-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else if (srst_i) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
      first_q <= {first_q[LATENCY-2:0], valid_i && first_i};
      last_q  <= {last_q[LATENCY-2:0], valid_i && last_i};
    end
  end

  // The sums are kept in a low and a middle part of 16 bits and a high part.
  // Each part takes the carry of the part below one cycle later, so no
  // running adder is wider than 17 bits. The carries still in flight are
  // added when the totals are read, the cycle after the last beat.
  logic [HALF_W-1:0] error_low_q;
  logic error_low_carry_q;
  logic [HALF_W-1:0] error_middle_q;
  logic error_carry_q;
  logic [HIGH_W-1:0] error_high_q;
  logic [HALF_W-1:0] reference_low_q;
  logic reference_low_carry_q;
  logic [HALF_W-1:0] reference_middle_q;
  logic reference_carry_q;
  logic [HIGH_W-1:0] reference_high_q;
  logic beat_valid;
  logic beat_first;
  logic beat_last;

  // beat sums are never negative
  logic [LOW_W-1:0] error_term;
  logic [LOW_W-1:0] reference_term;
  logic [HALF_W-1:0] error_upper;
  logic [HALF_W-1:0] reference_upper;

  if (ERROR_TREE_W + 1 < LOW_W) begin : g_error_extend
    assign error_term = {{(LOW_W - ERROR_TREE_W - 1) {1'b0}}, error_beat_q};
  end else begin : g_error_full
    assign error_term = error_beat_q;
  end

  if (REFERENCE_TREE_W + 1 < LOW_W) begin : g_reference_extend
    assign reference_term = {{(LOW_W - REFERENCE_TREE_W - 1) {1'b0}}, reference_beat};
  end else begin : g_reference_full
    assign reference_term = reference_beat;
  end

  assign beat_valid = valid_q[LATENCY-1];
  assign beat_first = first_q[LATENCY-1];
  assign beat_last = last_q[LATENCY-1];
  assign error_upper = beat_valid ? error_term[LOW_W-1:HALF_W] : '0;
  assign reference_upper = beat_valid ? reference_term[LOW_W-1:HALF_W] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_low_q           <= '0;
      error_low_carry_q     <= 1'b0;
      error_middle_q        <= '0;
      error_carry_q         <= 1'b0;
      error_high_q          <= '0;
      reference_low_q       <= '0;
      reference_low_carry_q <= 1'b0;
      reference_middle_q    <= '0;
      reference_carry_q     <= 1'b0;
      reference_high_q      <= '0;
    end else if (srst_i) begin
      error_low_q           <= '0;
      error_low_carry_q     <= 1'b0;
      error_middle_q        <= '0;
      error_carry_q         <= 1'b0;
      error_high_q          <= '0;
      reference_low_q       <= '0;
      reference_low_carry_q <= 1'b0;
      reference_middle_q    <= '0;
      reference_carry_q     <= 1'b0;
      reference_high_q      <= '0;
    end else if (beat_valid && beat_first) begin
      error_low_q           <= error_term[HALF_W-1:0];
      error_low_carry_q     <= 1'b0;
      error_middle_q        <= error_upper;
      error_carry_q         <= 1'b0;
      error_high_q          <= '0;
      reference_low_q       <= reference_term[HALF_W-1:0];
      reference_low_carry_q <= 1'b0;
      reference_middle_q    <= reference_upper;
      reference_carry_q     <= 1'b0;
      reference_high_q      <= '0;
    end else begin
      if (beat_valid) begin
        {error_low_carry_q, error_low_q} <= (HALF_W + 1)'(error_low_q) +
            (HALF_W + 1)'(error_term[HALF_W-1:0]);
        {reference_low_carry_q, reference_low_q} <= (HALF_W + 1)'(reference_low_q) +
            (HALF_W + 1)'(reference_term[HALF_W-1:0]);
      end else begin
        error_low_carry_q     <= 1'b0;
        reference_low_carry_q <= 1'b0;
      end
      {error_carry_q, error_middle_q} <= (HALF_W + 1)'(error_middle_q) +
          (HALF_W + 1)'(error_upper) + (HALF_W + 1)'(error_low_carry_q);
      {reference_carry_q, reference_middle_q} <= (HALF_W + 1)'(reference_middle_q) +
          (HALF_W + 1)'(reference_upper) + (HALF_W + 1)'(reference_low_carry_q);
      error_high_q <= error_high_q + HIGH_W'(error_carry_q);
      reference_high_q <= reference_high_q + HIGH_W'(reference_carry_q);
    end
  end

  // window totals
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= beat_last && !srst_i;
    end
  end

  assign done_o = done_q;
  assign error_sum_o = {
    {error_high_q, error_middle_q} +
        {(HIGH_W - 1)'(0), error_carry_q, (HALF_W - 1)'(0), error_low_carry_q},
    error_low_q
  };
  assign reference_sum_o = {
    {reference_high_q, reference_middle_q} +
        {(HIGH_W - 1)'(0), reference_carry_q, (HALF_W - 1)'(0), reference_low_carry_q},
    reference_low_q
  };

  `MKB_ASSERT_INIT(a_widths, ERROR_TREE_W < LOW_W && REFERENCE_TREE_W < LOW_W && HIGH_W >= 1)
  `MKB_ASSERT(a_last_valid, beat_last |-> beat_valid, clk_i, rst_ni)
  `MKB_ASSERT(a_first_valid, beat_first |-> beat_valid, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_error_negative, beat_valid && error_beat_q < 0, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_reference_negative, beat_valid && reference_beat < 0, clk_i, rst_ni)

endmodule
