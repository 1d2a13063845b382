`include "mkb_assert.svh"

module mkb_ingress_gain
  import mkb_pkg::*;
#(
    localparam int unsigned D_W          = 14,
    localparam int unsigned CROSS_W      = 16,
    localparam int unsigned GAIN_W       = 15,
    localparam int unsigned QP_W         = 16,
    localparam int unsigned CROSS_PROD_W = D_W + CROSS_W,
    localparam int unsigned SCALED_W     = QP_W + GAIN_W + 1,
    localparam int unsigned CROSS_ROUND  = 14,
    localparam int unsigned GAIN_ROUND   = 14
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  logic          [SAMPLES-1:0][D_W-1:0] i_i,
    input  logic          [SAMPLES-1:0][D_W-1:0] q_i,
    input  logic signed   [CROSS_W-1:0]          cross_i,
    input  logic          [ GAIN_W-1:0]          gain_i,
    input  logic          [ GAIN_W-1:0]          q_gain_i,
    output sample_lanes_t                        sample_o,
    output sample_lanes_t                        loop_sample_o,
    output logic          [ GAIN_W-1:0]          gain_o
);

  localparam logic signed [SCALED_W-1:0] GAIN_HALF = 1 <<< (GAIN_ROUND - 1);
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  logic        [           12:10] valid_q;
  logic signed [CROSS_PROD_W-1:0] cross_s10[SAMPLES];
  logic signed [         D_W-1:0] i_s10    [SAMPLES];
  logic signed [         D_W-1:0] q_s10    [SAMPLES];
  logic signed [        QP_W-1:0] q_s11    [SAMPLES];
  logic signed [         D_W-1:0] i_s11    [SAMPLES];
  logic signed [    SCALED_W-1:0] i_s12    [SAMPLES];
  logic signed [    SCALED_W-1:0] q_s12    [SAMPLES];
  logic        [      GAIN_W-1:0] gain_s12;

  // one copy of each coefficient per group of samples keeps the multiplier
  // inputs off a wide fan-out; keep stops synthesis from joining the copies
  localparam int unsigned GROUP = 4;
  localparam int unsigned COPIES = (SAMPLES + GROUP - 1) / GROUP;

  (* keep *)logic signed   [          CROSS_W-1:0] cross_q  [ COPIES];
  (* keep *)logic          [           GAIN_W-1:0] gain_q   [ COPIES];
  (* keep *)logic          [           GAIN_W-1:0] q_gain_q [ COPIES];
  logic signed   [             QP_W+1:0] q_diff   [SAMPLES];
  logic signed   [SCALED_W-GAIN_ROUND:0] i_rounded[SAMPLES];
  logic signed   [SCALED_W-GAIN_ROUND:0] q_rounded[SAMPLES];
  sample_lanes_t                         sample_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[11:10], valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < COPIES; k++) begin
        cross_q[k]  <= '0;
        gain_q[k]   <= '0;
        q_gain_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < COPIES; k++) begin
        cross_q[k]  <= cross_i;
        gain_q[k]   <= gain_i;
        q_gain_q[k] <= q_gain_i;
      end
    end
  end

  // c * I
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      cross_s10[j] <= CROSS_PROD_W'(cross_q[j/GROUP]) * CROSS_PROD_W'($signed(i_i[j]));
      i_s10[j]     <= $signed(i_i[j]);
      q_s10[j]     <= $signed(q_i[j]);
    end
  end

  // Q' = Q - c * I
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      q_diff[j] = (QP_W + 2)'(q_s10[j])
                - (QP_W + 2)'((cross_s10[j] + CROSS_PROD_W'(1 << (CROSS_ROUND - 1))) >>> CROSS_ROUND);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      q_s11[j] <= QP_W'(q_diff[j]);
      i_s11[j] <= i_s10[j];
    end
  end

  // a * I and q * Q'
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      i_s12[j] <= SCALED_W'($signed({1'b0, gain_q[j/GROUP]})) * SCALED_W'(i_s11[j]);
      q_s12[j] <= SCALED_W'($signed({1'b0, q_gain_q[j/GROUP]})) * SCALED_W'(q_s11[j]);
    end
    gain_s12 <= gain_q[0];
  end

  // round and clamp to the output format
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      i_rounded[j] = (SCALED_W - GAIN_ROUND + 1)'((i_s12[j] + GAIN_HALF) >>> GAIN_ROUND);
      q_rounded[j] = (SCALED_W - GAIN_ROUND + 1)'((q_s12[j] + GAIN_HALF) >>> GAIN_ROUND);
    end
  end

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      if (i_rounded[j] > (SCALED_W - GAIN_ROUND + 1)'(SAMPLE_MAX)) begin
        sample_d[j].re = SAMPLE_MAX;
      end else if (i_rounded[j] < (SCALED_W - GAIN_ROUND + 1)'(SAMPLE_MIN)) begin
        sample_d[j].re = SAMPLE_MIN;
      end else begin
        sample_d[j].re = SAMPLE_W'(i_rounded[j]);
      end
      if (q_rounded[j] > (SCALED_W - GAIN_ROUND + 1)'(SAMPLE_MAX)) begin
        sample_d[j].im = SAMPLE_MAX;
      end else if (q_rounded[j] < (SCALED_W - GAIN_ROUND + 1)'(SAMPLE_MIN)) begin
        sample_d[j].im = SAMPLE_MIN;
      end else begin
        sample_d[j].im = SAMPLE_W'(q_rounded[j]);
      end
    end
  end

  // The port and the loops take copies of their own of the output register,
  // so that the loops do not load the output of the unit. keep stops
  // synthesis from joining the copies.
  (* keep *)sample_lanes_t sample_q;
  (* keep *)sample_lanes_t loop_sample_q;

  always_ff @(posedge clk_i) begin
    sample_q      <= sample_d;
    loop_sample_q <= sample_d;
    gain_o        <= gain_s12;
  end

  assign sample_o      = sample_q;
  assign loop_sample_o = loop_sample_q;

  for (genvar j = 0; j < SAMPLES; j++) begin : g_check
    `MKB_ASSERT(a_q_range, !valid_q[10] || q_diff[j] == (QP_W + 2)'(QP_W'(q_diff[j])), clk_i,
                rst_ni)
  end
  `MKB_COVER(c_clamp_high, valid_q[12] && i_rounded[0] > (SCALED_W - GAIN_ROUND + 1)'(SAMPLE_MAX),
             clk_i, rst_ni)

endmodule
