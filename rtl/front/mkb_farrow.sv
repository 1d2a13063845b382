`include "mkb_assert.svh"

module mkb_farrow
  import mkb_pkg::*;
#(
    localparam int unsigned TAPS   = 4,
    localparam int unsigned WINDOW = SAMPLES + TAPS - 1,
    localparam int unsigned FRAC_W = 8,
    localparam int unsigned V_W    = 12,
    localparam int unsigned T_W    = 16,
    localparam int unsigned M6_W   = 15,
    localparam int unsigned PROD_W = T_W + FRAC_W + 1,
    localparam int unsigned WIDE_W = T_W + M6_W + 1,
    localparam int unsigned Y_W    = 13
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ WINDOW-1:0][ADC_W-1:0] window_i,
    input  logic [ FRAC_W-1:0]            frac_i,
    input  logic                          valid_i,
    output logic [SAMPLES-1:0][  Y_W-1:0] y_o
);

  // 2731 / 2^14 is 1/6 rounded
  localparam int unsigned SIXTH = 2731;
  localparam int unsigned SIXTH_W = 12;
  localparam int unsigned M6_ROUND = 5;
  localparam int unsigned HORNER_ROUND = FRAC_W;
  localparam int unsigned FINAL_ROUND = 17;
  localparam logic signed [WIDE_W-1:0] FINAL_HALF = 1 <<< (FINAL_ROUND - 1);

  logic [7:2] valid_q;
  // Each product takes its own copy of the settings per pair of samples, so
  // that a fraction bit drives few multipliers. Keep stops synthesis from
  // joining the copies.
  localparam int unsigned GROUP = 2;
  localparam int unsigned COPIES = (SAMPLES + GROUP - 1) / GROUP;

  (* keep *)logic        [FRAC_W-1:0] frac_t3_q[ COPIES];
  (* keep *)logic        [FRAC_W-1:0] frac_t2_q[ COPIES];
  (* keep *)logic        [  M6_W-1:0] sixth_q  [ COPIES];
  logic        [  M6_W-1:0] sixth;

  logic signed [   V_W-1:0] v1_s2    [SAMPLES];
  logic signed [   V_W-1:0] v2_s2    [SAMPLES];
  logic signed [   V_W-1:0] v3_s2    [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s2    [SAMPLES];
  logic signed [PROD_W-1:0] prod_s3  [SAMPLES];
  logic signed [   V_W-1:0] v1_s3    [SAMPLES];
  logic signed [   V_W-1:0] v2_s3    [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s3    [SAMPLES];
  logic signed [   T_W-1:0] t2_s4    [SAMPLES];
  logic signed [   V_W-1:0] v1_s4    [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s4    [SAMPLES];
  logic signed [PROD_W-1:0] prod_s5  [SAMPLES];
  logic signed [   V_W-1:0] v1_s5    [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s5    [SAMPLES];
  logic signed [   T_W-1:0] t1_s6    [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s6    [SAMPLES];
  logic signed [WIDE_W-1:0] prod_s7  [SAMPLES];
  logic signed [ ADC_W-1:0] x1_s7    [SAMPLES];
  logic signed [   T_W+1:0] t2_sum   [SAMPLES];
  logic signed [   T_W+1:0] t1_sum   [SAMPLES];
  logic signed [   Y_W+1:0] y_sum    [SAMPLES];

  // fraction and fraction / 6, static settings
  assign sixth = M6_W'(((FRAC_W + SIXTH_W)'(frac_i) * (FRAC_W + SIXTH_W)'(SIXTH)
                        + (FRAC_W + SIXTH_W)'(1 << (M6_ROUND - 1))) >> M6_ROUND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < COPIES; k++) begin
        frac_t3_q[k] <= '0;
        frac_t2_q[k] <= '0;
        sixth_q[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < COPIES; k++) begin
        frac_t3_q[k] <= frac_i;
        frac_t2_q[k] <= frac_i;
        sixth_q[k]   <= sixth;
      end
    end
  end

  // valid per stage, used by the range checks only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[6:2], valid_i};
    end
  end

  // sub-filters: tap k is x[j - delay - k], window index j + 3 - k
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      v3_s2[j] <= -V_W'($signed(
          window_i[j+3]
      )) + 3 * V_W'($signed(
          window_i[j+2]
      )) - 3 * V_W'($signed(
          window_i[j+1]
      )) + V_W'($signed(
          window_i[j]
      ));
      v2_s2[j] <= 3 * V_W'($signed(
          window_i[j+3]
      )) - 6 * V_W'($signed(
          window_i[j+2]
      )) + 3 * V_W'($signed(
          window_i[j+1]
      ));
      v1_s2[j] <= -2 * V_W'($signed(
          window_i[j+3]
      )) - 3 * V_W'($signed(
          window_i[j+2]
      )) + 6 * V_W'($signed(
          window_i[j+1]
      )) - V_W'($signed(
          window_i[j]
      ));
      x1_s2[j] <= $signed(window_i[j+2]);
    end
  end

  // m * t3 with t3 = 16 * V3
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      prod_s3[j] <= PROD_W'($signed({1'b0, frac_t3_q[j/GROUP]})) * (PROD_W'(v3_s2[j]) <<< 4);
      v2_s3[j]   <= v2_s2[j];
      v1_s3[j]   <= v1_s2[j];
      x1_s3[j]   <= x1_s2[j];
    end
  end

  // t2
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      t2_sum[j] = ((T_W + 2)'(v2_s3[j]) <<< 4)
                + (T_W + 2)'((prod_s3[j] + PROD_W'(1 << (HORNER_ROUND - 1))) >>> HORNER_ROUND);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      t2_s4[j] <= T_W'(t2_sum[j]);
      v1_s4[j] <= v1_s3[j];
      x1_s4[j] <= x1_s3[j];
    end
  end

  // m * t2
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      prod_s5[j] <= PROD_W'($signed({1'b0, frac_t2_q[j/GROUP]})) * PROD_W'(t2_s4[j]);
      v1_s5[j]   <= v1_s4[j];
      x1_s5[j]   <= x1_s4[j];
    end
  end

  // t1
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      t1_sum[j] = ((T_W + 2)'(v1_s5[j]) <<< 4)
                + (T_W + 2)'((prod_s5[j] + PROD_W'(1 << (HORNER_ROUND - 1))) >>> HORNER_ROUND);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      t1_s6[j] <= T_W'(t1_sum[j]);
      x1_s6[j] <= x1_s5[j];
    end
  end

  // m/6 * t1
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      prod_s7[j] <= WIDE_W'($signed({1'b0, sixth_q[j/GROUP]})) * WIDE_W'(t1_s6[j]);
      x1_s7[j]   <= x1_s6[j];
    end
  end

  // y in 1/16 LSB
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      y_sum[j] = ((Y_W + 2)'(x1_s7[j]) <<< 4)
               + (Y_W + 2)'((prod_s7[j] + FINAL_HALF) >>> FINAL_ROUND);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      y_o[j] <= Y_W'(y_sum[j]);
    end
  end

  // intermediate ranges
  for (genvar j = 0; j < SAMPLES; j++) begin : g_check
    `MKB_ASSERT(a_t2_range, !valid_q[3] || t2_sum[j] == (T_W + 2)'(T_W'(t2_sum[j])), clk_i, rst_ni)
    `MKB_ASSERT(a_t1_range, !valid_q[5] || t1_sum[j] == (T_W + 2)'(T_W'(t1_sum[j])), clk_i, rst_ni)
    `MKB_ASSERT(a_y_range, !valid_q[7] || y_sum[j] == (Y_W + 2)'(Y_W'(y_sum[j])), clk_i, rst_ni)
  end

endmodule
