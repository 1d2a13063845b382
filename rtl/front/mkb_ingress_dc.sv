`include "mkb_assert.svh"

module mkb_ingress_dc
  import mkb_pkg::*;
#(
    localparam int unsigned Y_W       = 13,
    localparam int unsigned D_W       = 14,
    localparam int unsigned LEVELS    = $clog2(SAMPLES),
    localparam int unsigned SUM_W     = Y_W + LEVELS,
    localparam int unsigned MEAN_W    = 32,
    localparam int unsigned MEAN_FRAC = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        srst_i,
    input  logic                        valid_i,
    input  logic [SAMPLES-1:0][Y_W-1:0] y_i,
    input  logic [        3:0]          leak_shift_i,
    input  logic                        freeze_i,
    input  logic                        restart_i,
    input  logic                        weak_i,
    output logic [SAMPLES-1:0][D_W-1:0] d_o
);

  localparam logic signed [MEAN_W-1:0] MEAN_HALF = 1 <<< (MEAN_FRAC - 1);

  logic        [ LEVELS-1:0] sum_valid_q;
  logic signed [  SUM_W-1:0] beat_sum;
  logic signed [ MEAN_W-1:0] beat_mean;
  logic signed [ MEAN_W-1:0] mean_q;
  logic signed [ MEAN_W-1:0] mean_d;
  logic signed [MEAN_FRAC:0] mean_rounded;

  // beat sum
  mkb_sum_tree #(
      .N   (SAMPLES),
      .IN_W(Y_W)
  ) u_sum (
      .clk_i (clk_i),
      .data_i(y_i),
      .sum_o (beat_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= '0;
    end else if (srst_i) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= LEVELS'({sum_valid_q, valid_i});
    end
  end

  // leaky mean, one shift and one add
  assign beat_mean = MEAN_W'(beat_sum) <<< (MEAN_FRAC - LEVELS);
  assign mean_d = mean_q - (mean_q >>> leak_shift_i) + (beat_mean >>> leak_shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_q <= '0;
    end else if (srst_i || restart_i) begin
      mean_q <= '0;
    end else if (sum_valid_q[LEVELS-1] && !freeze_i && !weak_i) begin
      mean_q <= mean_d;
    end
  end

  // subtract
  assign mean_rounded = (MEAN_FRAC + 1)'((mean_q + MEAN_HALF) >>> MEAN_FRAC);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      d_o[j] <= D_W'($signed(y_i[j]) - mean_rounded);
    end
  end

  `MKB_ASSERT(a_mean_range, mean_rounded < 17'sd4096 && mean_rounded > -17'sd4096, clk_i, rst_ni)
  `MKB_COVER(c_frozen_update, sum_valid_q[LEVELS-1] && freeze_i, clk_i, rst_ni)

endmodule
