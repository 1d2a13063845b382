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
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            srst_i,
    input  logic            valid_i,
    input  adc_rail_t       xi_i,
    input  adc_rail_t       xq_i,
    input  adc_rail_t       yi_i,
    input  adc_rail_t       yq_i,
    // one clock ahead of the edge where the settings act
    input  los_cfg_t        cfg_i,
    output logic            weak_o,
    output ingress_status_t status_o
);

  localparam int unsigned BEAT_W = 17;
  localparam int unsigned WINDOW_SUM_W = 32;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned BEAT_COUNT_W = (1 << SHIFT_W) - 1;
  localparam int unsigned WINDOWS_W = 4;

  logic [STAGES-1:0] valid_q;
  logic [SQ_W-1:0] square_q[POLS][2][SAMPLES];
  logic [POLS-1:0][SAMPLES-1:0][POWER_W-1:0] pair_q;
  logic signed [SUM_W-1:0] power_sum[POLS];
  logic [POLS-1:0][15:0] power;
  logic [BEAT_W-1:0] beat_power;
  logic below_threshold;

  logic [15:0] threshold_q;
  logic [WINDOW_SUM_W-1:0] limit_q;
  logic [BEAT_COUNT_W-1:0] last_beat_q;
  logic [WINDOWS_W-1:0] set_windows_q;
  logic [WINDOWS_W-1:0] clear_windows_q;

  logic [15:0] power_x_q;
  logic [15:0] power_y_q;
  logic weak_q;
  logic beat_valid_q;
  logic [BEAT_W-1:0] beat_power_q;
  logic sum_valid_q;
  logic [WINDOW_SUM_W-1:0] window_sum_q;
  logic [BEAT_COUNT_W-1:0] beat_count_q;
  logic [WINDOWS_W-1:0] low_count_q;
  logic [WINDOWS_W-1:0] good_count_q;
  logic los_q;

  logic closing;
  logic [WINDOW_SUM_W-1:0] window_sum_next;
  logic window_low;
  logic [WINDOWS_W-1:0] low_count_next;
  logic [WINDOWS_W-1:0] good_count_next;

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

  // the threshold is compared with the sum of both polarizations, because a
  // rotation near 45 degrees can cancel one of them to the noise floor over a
  // short beat while their sum stays
  assign beat_power = BEAT_W'(power[0]) + BEAT_W'(power[1]);
  assign below_threshold = beat_power < {threshold_q, 1'b0};

  // settings, with the window limit and length formed ahead of their use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q     <= '0;
      limit_q         <= '0;
      last_beat_q     <= '0;
      set_windows_q   <= '0;
      clear_windows_q <= '0;
    end else begin
      threshold_q <= cfg_i.threshold;
      limit_q <= WINDOW_SUM_W'(cfg_i.threshold) << ((SHIFT_W + 1)'(cfg_i.window_shift) + 1'b1);
      last_beat_q <= BEAT_COUNT_W'((1 << cfg_i.window_shift) - 1);
      set_windows_q <= cfg_i.set_windows;
      clear_windows_q <= cfg_i.clear_windows;
    end
  end

  // beat power and the per-beat flag of the loops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_x_q    <= '0;
      power_y_q    <= '0;
      weak_q       <= 1'b1;
      beat_valid_q <= 1'b0;
      beat_power_q <= '0;
    end else if (srst_i) begin
      power_x_q    <= '0;
      power_y_q    <= '0;
      weak_q       <= 1'b1;
      beat_valid_q <= 1'b0;
      beat_power_q <= '0;
    end else begin
      beat_valid_q <= valid_q[STAGES-1];
      if (valid_q[STAGES-1]) begin
        power_x_q    <= power[0];
        power_y_q    <= power[1];
        weak_q       <= below_threshold;
        beat_power_q <= beat_power;
      end else begin
        weak_q <= 1'b1;
      end
    end
  end

  // Window sum, restarted after a closed window and after a gap. The sum is
  // formed ahead of the restart select, so that the count compare drives only
  // the mux and not an adder.
  assign closing = sum_valid_q && beat_count_q >= last_beat_q;
  assign window_sum_next = window_sum_q + WINDOW_SUM_W'(beat_power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q  <= 1'b0;
      window_sum_q <= '0;
    end else if (srst_i) begin
      sum_valid_q  <= 1'b0;
      window_sum_q <= '0;
    end else begin
      sum_valid_q <= beat_valid_q;
      if (beat_valid_q) begin
        window_sum_q <= sum_valid_q && !closing ? window_sum_next : WINDOW_SUM_W'(beat_power_q);
      end
    end
  end

  // window decision
  assign window_low = window_sum_q < limit_q;
  assign low_count_next = low_count_q == '1 ? low_count_q : low_count_q + 1'b1;
  assign good_count_next = good_count_q == '1 ? good_count_q : good_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      low_count_q  <= '0;
      good_count_q <= '0;
      los_q        <= 1'b1;
    end else if (srst_i || !sum_valid_q) begin
      beat_count_q <= '0;
      low_count_q  <= '0;
      good_count_q <= '0;
      los_q        <= 1'b1;
    end else if (!closing) begin
      beat_count_q <= beat_count_q + 1'b1;
    end else begin
      beat_count_q <= '0;
      if (window_low) begin
        low_count_q  <= low_count_next;
        good_count_q <= '0;
        if (low_count_next >= set_windows_q) los_q <= 1'b1;
      end else begin
        low_count_q  <= '0;
        good_count_q <= good_count_next;
        if (good_count_next >= clear_windows_q) los_q <= 1'b0;
      end
    end
  end

  assign weak_o   = weak_q;
  assign status_o = '{los: los_q, power_x: power_x_q, power_y: power_y_q};

  for (genvar p = 0; p < POLS; p++) begin : g_check
    `MKB_ASSERT(a_power_range, !valid_q[STAGES-1] || power_sum[p] <= SUM_W'(SAMPLES << 15), clk_i,
                rst_ni)
  end
  `MKB_ASSERT(a_weak_without_beat, !valid_q[STAGES-1] |=> weak_o, clk_i, rst_ni)
  `MKB_ASSERT(a_los_without_beat, !sum_valid_q |=> status_o.los, clk_i, rst_ni)
  `MKB_ASSERT(a_los_changes_at_window_end, $changed(los_q) |-> $past
                                           (closing || !sum_valid_q || srst_i), clk_i, rst_ni)
  `MKB_ASSERT(a_window_sum_range,
              sum_valid_q |-> window_sum_q <= WINDOW_SUM_W'({1'b0, beat_count_q} + 1'b1) << 16,
              clk_i, rst_ni)
  `MKB_COVER(c_los_set_by_windows,
             closing && window_low && !los_q && low_count_next >= set_windows_q, clk_i, rst_ni)
  `MKB_COVER(c_los_cleared, closing && !window_low && los_q && good_count_next >= clear_windows_q,
             clk_i, rst_ni)
  `MKB_COVER(c_low_window_held, closing && window_low && !los_q && low_count_next < set_windows_q,
             clk_i, rst_ni)

endmodule
