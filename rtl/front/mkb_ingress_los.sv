`include "mkb_assert.svh"

module mkb_ingress_los
  import mkb_pkg::*;
#(
    localparam int unsigned LEVELS  = $clog2(SAMPLES),
    localparam int unsigned SQ_W    = 2 * ADC_W - 1,
    localparam int unsigned POWER_W = SQ_W + 2,
    localparam int unsigned SUM_W   = POWER_W + LEVELS,
    localparam int unsigned STAGES  = LEVELS + 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   srst_i,
    input  logic                   valid_i,
    input  adc_rail_t              xi_i,
    input  adc_rail_t              xq_i,
    input  adc_rail_t              yi_i,
    input  adc_rail_t              yq_i,
    input  logic            [15:0] threshold_i,
    output ingress_status_t        status_o
);

  localparam int unsigned BOTH_W = 17;

  logic [STAGES-1:0] valid_q;
  logic [SQ_W-1:0] square_q[POLS][2][SAMPLES];
  logic [POLS-1:0][SAMPLES-1:0][POWER_W-1:0] pair_q;
  logic signed [SUM_W-1:0] power_sum[POLS];
  logic [POLS-1:0][15:0] power;
  logic below_threshold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (srst_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, valid_i});
    end
  end

  // squares of the raw samples
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      square_q[0][0][j] <= SQ_W'($signed(xi_i[j]) * $signed(xi_i[j]));
      square_q[0][1][j] <= SQ_W'($signed(xq_i[j]) * $signed(xq_i[j]));
      square_q[1][0][j] <= SQ_W'($signed(yi_i[j]) * $signed(yi_i[j]));
      square_q[1][1][j] <= SQ_W'($signed(yq_i[j]) * $signed(yq_i[j]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        pair_q[p][j] <= POWER_W'(square_q[p][0][j]) + POWER_W'(square_q[p][1][j]);
      end
    end
  end

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    mkb_sum_tree #(
        .N   (SAMPLES),
        .IN_W(POWER_W)
    ) u_sum (
        .clk_i (clk_i),
        .data_i(pair_q[p]),
        .sum_o (power_sum[p])
    );

    assign power[p] = 16'(power_sum[p] >>> LEVELS);
  end

  // the threshold is compared with the mean of both polarizations, because a
  // rotation near 45 degrees can cancel one of them to the noise floor over a
  // short beat while their sum stays
  assign below_threshold = BOTH_W'(power[0]) + BOTH_W'(power[1]) < {threshold_i, 1'b0};

  // status: a cycle without a measured beat is loss of signal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '{los: 1'b1, power_x: '0, power_y: '0};
    end else if (srst_i) begin
      status_o <= '{los: 1'b1, power_x: '0, power_y: '0};
    end else if (valid_q[STAGES-1]) begin
      status_o.los     <= below_threshold;
      status_o.power_x <= power[0];
      status_o.power_y <= power[1];
    end else begin
      status_o.los <= 1'b1;
    end
  end

  for (genvar p = 0; p < POLS; p++) begin : g_check
    `MKB_ASSERT(a_power_range, !valid_q[STAGES-1] || power_sum[p] <= SUM_W'(SAMPLES << 15), clk_i,
                rst_ni)
  end
  `MKB_ASSERT(a_los_without_beat, !valid_q[STAGES-1] |=> status_o.los, clk_i, rst_ni)

endmodule
