`include "mkb_assert.svh"

module mkb_ingress_loops
  import mkb_pkg::*;
#(
    localparam int unsigned CROSS_W = 16,
    localparam int unsigned GAIN_W  = 15,
    localparam int unsigned BALANCE_W = 16,
    localparam int unsigned ACC_W   = 32,
    localparam int unsigned LEVELS  = $clog2(SAMPLES),
    localparam int unsigned SQ_W    = 2 * SAMPLE_W - 1,
    localparam int unsigned POWER_W = SQ_W + 2,
    localparam int unsigned TERM_W  = SAMPLE_W + 1,
    localparam int unsigned POWER_SUM_W = POWER_W + LEVELS,
    localparam int unsigned TERM_SUM_W  = TERM_W + LEVELS,
    localparam int unsigned ERROR_W = SQ_W + 2,
    localparam int unsigned PROD_W  = GAIN_W + ERROR_W + 2,
    localparam int unsigned STEP_W  = ACC_W + 2,
    localparam int unsigned AGC_ACQUIRE_UPDATES = 1024,
    localparam int unsigned AGC_COUNT_W = $clog2(AGC_ACQUIRE_UPDATES + 1),
    localparam int unsigned IQ_ACQUIRE_UPDATES = 2048,
    localparam int unsigned IQ_COUNT_W = $clog2(IQ_ACQUIRE_UPDATES + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        srst_i,
    input  logic                        valid_i,
    input  sample_lanes_t               sample_i,
    input  logic          [ GAIN_W-1:0] gain_i,
    input  logic          [        3:0] iq_step_shift_i,
    input  logic          [        3:0] agc_step_shift_i,
    input  logic          [       15:0] agc_target_i,
    input  logic                        iq_freeze_i,
    input  logic                        agc_freeze_i,
    input  logic                        restart_i,
    input  logic                        weak_i,
    output logic signed   [CROSS_W-1:0] cross_o,
    output logic          [ GAIN_W-1:0] gain_o,
    output logic          [ GAIN_W-1:0] q_gain_o
);

  // c and g are Q2.14 in the upper 16 bits, a is Q5.10 in the upper 15
  localparam logic [ACC_W-1:0] BALANCE_RESET = 32'h4000_0000;
  localparam logic [ACC_W-1:0] GAIN_RESET = 32'h0800_0000;
  localparam logic [ACC_W-1:0] GAIN_FLOOR = 32'h0002_0000;
  localparam logic [ACC_W-1:0] UNSIGNED_MAX = '1;
  localparam int unsigned STEP_SCALE = 21;
  localparam int unsigned Q_GAIN_ROUND = 14;
  localparam int unsigned Q_GAIN_PROD_W = GAIN_W + BALANCE_W;
  localparam logic [Q_GAIN_PROD_W:0] Q_GAIN_HALF = 1 << (Q_GAIN_ROUND - 1);

  localparam logic [3:0] AGC_ACQUIRE_SHIFT = 4'd6;
  localparam logic [3:0] IQ_ACQUIRE_SHIFT = 4'd4;
  localparam int unsigned IQ_FIRST_STAGE = 8;

  localparam int unsigned STAGES = LEVELS + 5;
  localparam logic signed [ACC_W+1:0] CROSS_MAX = (ACC_W + 2)'(32'sh7fff_ffff);
  localparam logic signed [ACC_W+1:0] CROSS_MIN = -(ACC_W + 2)'(33'sh0_8000_0000);

  logic        [                  STAGES-1:0]              valid_q;
  logic        [                         3:0]              agc_step_shift_q  [       2];
  logic        [             AGC_COUNT_W-1:0]              agc_updates_q;
  logic                                                    agc_acquiring;
  logic        [              IQ_COUNT_W-1:0]              iq_updates_q;
  logic                                                    iq_acquiring;
  logic        [                         3:0]              iq_schedule_shift;
  logic        [                         3:0]              iq_step_shift;

  // per-sample terms
  logic        [                 SAMPLES-1:0][POWER_W-1:0] power_s2;
  logic        [                 SAMPLES-1:0][ TERM_W-1:0] corr_s1;
  logic        [                 SAMPLES-1:0][ TERM_W-1:0] bal_s1;
  logic        [                 SAMPLES-1:0][ TERM_W-1:0] corr_s2;
  logic        [                 SAMPLES-1:0][ TERM_W-1:0] bal_s2;
  logic        [                    SQ_W-1:0]              square_i_s1       [ SAMPLES];
  logic        [                    SQ_W-1:0]              square_q_s1       [ SAMPLES];

  logic signed [             POWER_SUM_W-1:0]              power_sum;
  logic signed [              TERM_SUM_W-1:0]              corr_sum;
  logic signed [              TERM_SUM_W-1:0]              bal_sum;

  // beat gain, aligned with the sums
  logic        [                  GAIN_W-1:0]              gain_pipe_q       [LEVELS+3];

  logic signed [                 ERROR_W-1:0]              target;
  logic signed [                 ERROR_W-1:0]              mean_power;
  logic signed [                 ERROR_W-1:0]              power_error_q;
  logic signed [                   ACC_W-1:0]              corr_step_q;
  logic signed [                   ACC_W-1:0]              bal_step_q;
  logic signed [                   ACC_W-1:0]              corr_step_s2;
  logic signed [                   ACC_W-1:0]              bal_step_s2;
  logic signed [                   ACC_W-1:0]              corr_step_s3;
  logic signed [                   ACC_W-1:0]              bal_step_s3;
  logic signed [                  PROD_W-1:0]              gain_prod_q;
  logic signed [                  STEP_W-1:0]              gain_step_q;
  logic signed [                  PROD_W-1:0]              gain_prod_shifted;

  logic signed [                   ACC_W-1:0]              cross_acc_q;
  logic        [                   ACC_W-1:0]              balance_acc_q;
  logic        [                   ACC_W-1:0]              gain_acc_q;
  logic signed [                   ACC_W+1:0]              cross_next;
  logic signed [                   ACC_W+1:0]              balance_next;
  logic signed [                   ACC_W+2:0]              gain_next;
  logic        [           Q_GAIN_PROD_W-1:0]              q_gain_prod_q;
  logic        [Q_GAIN_PROD_W-Q_GAIN_ROUND:0]              q_gain_rounded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (srst_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, valid_i});
    end
  end

  // squares, sign-selected Q, magnitude difference
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      square_i_s1[j] <= SQ_W'(sample_i[j].re * sample_i[j].re);
      square_q_s1[j] <= SQ_W'(sample_i[j].im * sample_i[j].im);
      corr_s1[j] <= sample_i[j].re[SAMPLE_W-1] ? -TERM_W'(sample_i[j].im) : TERM_W'(sample_i[j].im);
      bal_s1[j] <= (sample_i[j].re[SAMPLE_W-1] ? -TERM_W'(sample_i[j].re) : TERM_W'(sample_i[j].re))
                 - (sample_i[j].im[SAMPLE_W-1] ? -TERM_W'(sample_i[j].im) : TERM_W'(sample_i[j].im));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SAMPLES; j++) begin
      power_s2[j] <= POWER_W'(square_i_s1[j]) + POWER_W'(square_q_s1[j]);
    end
    corr_s2 <= corr_s1;
    bal_s2  <= bal_s1;
  end

  // beat sums
  mkb_sum_tree #(
      .N   (SAMPLES),
      .IN_W(POWER_W)
  ) u_power_sum (
      .clk_i (clk_i),
      .data_i(power_s2),
      .sum_o (power_sum)
  );

  mkb_sum_tree #(
      .N   (SAMPLES),
      .IN_W(TERM_W)
  ) u_corr_sum (
      .clk_i (clk_i),
      .data_i(corr_s2),
      .sum_o (corr_sum)
  );

  mkb_sum_tree #(
      .N   (SAMPLES),
      .IN_W(TERM_W)
  ) u_bal_sum (
      .clk_i (clk_i),
      .data_i(bal_s2),
      .sum_o (bal_sum)
  );

  always_ff @(posedge clk_i) begin
    gain_pipe_q[0] <= gain_i;
    for (int k = 1; k < LEVELS + 3; k++) begin
      gain_pipe_q[k] <= gain_pipe_q[k-1];
    end
  end

  // power error, clamped at -T so that an overload only slews the gain
  assign target = $signed({{(ERROR_W - 16) {1'b0}}, agc_target_i});
  assign mean_power = ERROR_W'(power_sum >>> LEVELS);

  always_ff @(posedge clk_i) begin
    if (mean_power > target <<< 1) begin
      power_error_q <= -target;
    end else begin
      power_error_q <= target - mean_power;
    end
  end

  // i/q updates since a reset or a frozen beat
  assign iq_acquiring = iq_updates_q < IQ_COUNT_W'(IQ_ACQUIRE_UPDATES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_updates_q <= '0;
    end else if (srst_i || restart_i) begin
      iq_updates_q <= '0;
    end else if (valid_q[STAGES-1] && !weak_i) begin
      if (iq_freeze_i) begin
        iq_updates_q <= '0;
      end else if (iq_acquiring) begin
        iq_updates_q <= iq_updates_q + 1'b1;
      end
    end
  end

  // The acquisition step grows by one shift each time the count doubles from
  // 256 updates on, so that both loops approach a running mean and leave little
  // coefficient noise when the tracking step takes over.
  always_comb begin
    iq_schedule_shift = IQ_ACQUIRE_SHIFT;
    for (int k = IQ_FIRST_STAGE; k < IQ_COUNT_W - 1; k++) begin
      if (iq_updates_q[k]) begin
        iq_schedule_shift = IQ_ACQUIRE_SHIFT + 4'(k - IQ_FIRST_STAGE + 1);
      end
    end
  end

  assign iq_step_shift = iq_acquiring && iq_step_shift_i > iq_schedule_shift ?
      iq_schedule_shift : iq_step_shift_i;

  always_ff @(posedge clk_i) begin
    corr_step_q <= (ACC_W'(corr_sum) <<< (STEP_SCALE - LEVELS)) >>> iq_step_shift;
    bal_step_q  <= (ACC_W'(bal_sum) <<< (STEP_SCALE - LEVELS)) >>> iq_step_shift;
  end

  // gain times error
  always_ff @(posedge clk_i) begin
    gain_prod_q <= (PROD_W'($signed({1'b0, gain_pipe_q[LEVELS+2]})) * PROD_W'(power_error_q)) <<< 1;
    corr_step_s2 <= corr_step_q;
    bal_step_s2 <= bal_step_q;
  end

  // The agc target and the i/q step enter three stages ahead of the loop
  // registers, the agc step one. Delay the agc step two clocks so that every
  // setting first acts at the same edge. While the agc acquires, its step is
  // capped at the acquisition step in the second of these registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_step_shift_q[0] <= '0;
      agc_step_shift_q[1] <= '0;
    end else begin
      agc_step_shift_q[0] <= agc_step_shift_i;
      if (agc_acquiring && agc_step_shift_q[0] > AGC_ACQUIRE_SHIFT) begin
        agc_step_shift_q[1] <= AGC_ACQUIRE_SHIFT;
      end else begin
        agc_step_shift_q[1] <= agc_step_shift_q[0];
      end
    end
  end

  // agc updates since a reset or a frozen beat
  assign agc_acquiring = agc_updates_q < AGC_COUNT_W'(AGC_ACQUIRE_UPDATES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_updates_q <= '0;
    end else if (srst_i || restart_i) begin
      agc_updates_q <= '0;
    end else if (valid_q[STAGES-1] && !weak_i) begin
      if (agc_freeze_i) begin
        agc_updates_q <= '0;
      end else if (agc_acquiring) begin
        agc_updates_q <= agc_updates_q + 1'b1;
      end
    end
  end

  // agc step, clamped so that the accumulator add stays one word wide
  assign gain_prod_shifted = gain_prod_q >>> agc_step_shift_q[1];

  always_ff @(posedge clk_i) begin
    if (gain_prod_shifted > PROD_W'(64'sh1_0000_0000)) begin
      gain_step_q <= STEP_W'(64'sh1_0000_0000);
    end else if (gain_prod_shifted < -PROD_W'(64'sh1_0000_0000)) begin
      gain_step_q <= -STEP_W'(64'sh1_0000_0000);
    end else begin
      gain_step_q <= STEP_W'(gain_prod_shifted);
    end
    corr_step_s3 <= corr_step_s2;
    bal_step_s3  <= bal_step_s2;
  end

  // accumulators
  assign cross_next = (ACC_W + 2)'(cross_acc_q) + (ACC_W + 2)'(corr_step_s3);
  assign balance_next = $signed({2'b00, balance_acc_q}) + (ACC_W + 2)'(bal_step_s3);
  assign gain_next = $signed({3'b000, gain_acc_q}) + (ACC_W + 3)'(gain_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_acc_q   <= '0;
      balance_acc_q <= BALANCE_RESET;
      gain_acc_q    <= GAIN_RESET;
    end else if (srst_i || restart_i) begin
      cross_acc_q   <= '0;
      balance_acc_q <= BALANCE_RESET;
      gain_acc_q    <= GAIN_RESET;
    end else if (valid_q[STAGES-1] && !weak_i) begin
      if (!iq_freeze_i) begin
        if (cross_next > CROSS_MAX) begin
          cross_acc_q <= 32'sh7fff_ffff;
        end else if (cross_next < CROSS_MIN) begin
          cross_acc_q <= 32'sh8000_0000;
        end else begin
          cross_acc_q <= ACC_W'(cross_next);
        end
        if (balance_next < 0) begin
          balance_acc_q <= '0;
        end else if (balance_next > $signed({2'b00, UNSIGNED_MAX})) begin
          balance_acc_q <= UNSIGNED_MAX;
        end else begin
          balance_acc_q <= ACC_W'(balance_next);
        end
      end
      if (!agc_freeze_i) begin
        if (gain_next < $signed({3'b000, GAIN_FLOOR})) begin
          gain_acc_q <= GAIN_FLOOR;
        end else if (gain_next > $signed({3'b000, UNSIGNED_MAX})) begin
          gain_acc_q <= UNSIGNED_MAX;
        end else begin
          gain_acc_q <= ACC_W'(gain_next);
        end
      end
    end
  end

  // coefficients to the gain stage, which holds the last register of each:
  // c one clock behind its register, a and q = a * g two clocks behind theirs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_o        <= '0;
      q_gain_prod_q <= '0;
    end else begin
      gain_o        <= gain_acc_q[ACC_W-1-:GAIN_W];
      q_gain_prod_q <= gain_acc_q[ACC_W-1-:GAIN_W] * balance_acc_q[ACC_W-1-:BALANCE_W];
    end
  end

  always_comb begin
    if (q_gain_rounded > (Q_GAIN_PROD_W - Q_GAIN_ROUND + 1)'({GAIN_W{1'b1}})) begin
      q_gain_o = '1;
    end else begin
      q_gain_o = GAIN_W'(q_gain_rounded);
    end
  end

  assign cross_o = cross_acc_q[ACC_W-1-:CROSS_W];

  assign q_gain_rounded = (Q_GAIN_PROD_W - Q_GAIN_ROUND + 1)'(
      ((Q_GAIN_PROD_W + 1)'(q_gain_prod_q) + Q_GAIN_HALF) >> Q_GAIN_ROUND);

  `MKB_ASSERT(a_gain_floor, gain_acc_q >= GAIN_FLOOR, clk_i, rst_ni)
  `MKB_ASSERT(a_power_bound,
              !valid_q[LEVELS+1] || power_sum <= POWER_SUM_W'(SAMPLES << (2 * SAMPLE_W - 1)),
              clk_i, rst_ni)
  `MKB_ASSERT(a_agc_updates_bound, agc_updates_q <= AGC_COUNT_W'(AGC_ACQUIRE_UPDATES), clk_i,
              rst_ni)
  `MKB_ASSERT(a_iq_updates_bound, iq_updates_q <= IQ_COUNT_W'(IQ_ACQUIRE_UPDATES), clk_i, rst_ni)
  `MKB_COVER(
      c_iq_acquired,
      valid_q[STAGES-1] && !weak_i && !iq_freeze_i && iq_updates_q == IQ_COUNT_W'(IQ_ACQUIRE_UPDATES - 1),
      clk_i, rst_ni)
  `MKB_COVER(
      c_agc_acquired,
      valid_q[STAGES-1] && !weak_i && !agc_freeze_i && agc_updates_q == AGC_COUNT_W'(AGC_ACQUIRE_UPDATES - 1),
      clk_i, rst_ni)

  // The floor is a safety clamp. Every AGC setting that the register file
  // accepts keeps the update above it, so the clamp is left out of coverage.
  logic gain_update;
  logic gain_below_floor;

  assign gain_update = !srst_i && !restart_i && valid_q[STAGES-1] && !weak_i && !agc_freeze_i;
  assign gain_below_floor = gain_next < $signed({3'b000, GAIN_FLOOR});

  `MKB_ASSERT_NEVER(
      a_gain_update_floor,
      gain_update && gain_below_floor && agc_step_shift_i >= 4'(mkb_regs_pkg::AGC_STEP_MIN) && agc_target_i >= 16'(mkb_regs_pkg::AGC_TARGET_MIN),
      clk_i, rst_ni)

endmodule
