`include "mkb_assert.svh"

module mkb_monitor_phase
  import mkb_pkg::*;
#(
    parameter int unsigned SLIP_DELAY = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       srst_i,
    input  logic                       valid_i,
    input  logic                       restart_i,
    input  logic                       first_i,
    input  logic                       last_i,
    input  logic        [         1:0] reference_i,
    input  logic                       slip_i,
    input  modulation_e                modulation_i,
    input  logic        [WINDOW_W-1:0] length_i,
    input  sym_t        [         1:0] z_i,
    input  decision_t   [         1:0] decision_i,
    input  phasor_t     [         1:0] phasor_i,
    output logic                       busy_o,
    output logic                       update_o,
    output logic        [        15:0] phase_var_o,
    output logic        [        15:0] sigma_p_o,
    output logic        [        15:0] sigma_n_o,
    output logic signed [        15:0] drift_o,
    output logic        [         5:0] length_o,
    output logic        [ ALPHA_W-1:0] alpha_o
);

  localparam int unsigned VECTOR_W = 24;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned MOMENT_W = 16;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned SQUARE_W = 44;
  localparam int unsigned TALLY_W = 16;
  localparam int unsigned MOMENTS = 4;
  localparam int unsigned HISTORY = 256 / LANES;
  localparam int unsigned FILL_W = $clog2(HISTORY + 1);

  // The sample register is reached SAMPLE_STAGE cycles after the beat is at
  // the monitor input: the input register, four product stages, the CORDIC
  // and the sample register itself.
  localparam int unsigned ANGLE_LATENCY = 4 + ANGLE_W + 1;
  localparam int unsigned SAMPLE_STAGE = ANGLE_LATENCY + 2;

  // slip reports and the look-back delay
  localparam int unsigned LOOK_BACK = 128 / LANES;
  localparam int unsigned AFTER = 256 / LANES;
  localparam int unsigned AFTER_W = $clog2(AFTER + 1);
  localparam int unsigned OFFSET = (SLIP_DELAY > SAMPLE_STAGE) ? SLIP_DELAY - SAMPLE_STAGE : 0;
  localparam int unsigned EVENT_DELAY = (SLIP_DELAY < SAMPLE_STAGE) ? SAMPLE_STAGE - SLIP_DELAY : 0;
  localparam int unsigned LINE = OFFSET + LOOK_BACK;

  localparam logic signed [MOMENT_W-1:0] SAMPLE_MAX = MOMENT_W'(3 * 2 ** (ANGLE_W - 3));
  localparam logic signed [MOMENT_W-1:0] SAMPLE_MIN = -SAMPLE_MAX;

  typedef logic signed [MOMENT_W-1:0] sample_t;

  function automatic sample_t clamp_sample(logic signed [VECTOR_W-1:0] value);
    if (value > VECTOR_W'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value < VECTOR_W'(SAMPLE_MIN)) return SAMPLE_MIN;
    return MOMENT_W'(value);
  endfunction

  // input register, so no port drives a product
  logic in_valid_q;
  logic in_restart_q;
  logic in_first_q;
  logic in_last_q;
  logic in_residual_keep_q;
  modulation_e in_modulation_q;
  sym_t [1:0] in_z_q;
  decision_t [1:0] in_decision_q;
  phasor_t [1:0] in_phasor_q;
  sym_t in_residual_z_q;
  decision_t in_residual_decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      in_restart_q <= 1'b0;
      in_first_q   <= 1'b0;
      in_last_q    <= 1'b0;
    end else if (srst_i) begin
      in_valid_q   <= 1'b0;
      in_restart_q <= 1'b0;
      in_first_q   <= 1'b0;
      in_last_q    <= 1'b0;
    end else begin
      in_valid_q   <= valid_i;
      in_restart_q <= valid_i && restart_i;
      in_first_q   <= valid_i && first_i;
      in_last_q    <= valid_i && last_i;
    end
  end

  // The sample lane is lane 0, or lane 1 when lane 0 holds a pilot or
  // preamble symbol. Its symbol is selected here, ahead of the products.
  always_ff @(posedge clk_i) begin
    in_residual_keep_q     <= reference_i != 2'b11;
    in_modulation_q        <= modulation_i;
    in_z_q                 <= z_i;
    in_decision_q          <= decision_i;
    in_phasor_q            <= phasor_i;
    in_residual_z_q        <= z_i[reference_i[0]];
    in_residual_decision_q <= decision_i[reference_i[0]];
  end

  // carrier and residual angles, radial error
  logic angle_valid;
  logic angle_restart;
  logic angle_first;
  logic angle_last;
  logic angle_residual_keep;
  logic [1:0][ANGLE_W-1:0] carrier_angle;
  logic [1:0] carrier_empty;
  logic [ANGLE_W-1:0] residual_angle;
  sample_t radial;

  mkb_monitor_angles #(
      .ANGLE_W (ANGLE_W),
      .RADIAL_W(MOMENT_W)
  ) u_angles (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .srst_i             (srst_i),
      .valid_i            (in_valid_q),
      .restart_i          (in_restart_q),
      .first_i            (in_first_q),
      .last_i             (in_last_q),
      .residual_keep_i    (in_residual_keep_q),
      .modulation_i       (in_modulation_q),
      .z_i                (in_z_q),
      .decision_i         (in_decision_q),
      .residual_z_i       (in_residual_z_q),
      .residual_decision_i(in_residual_decision_q),
      .phasor_i           (in_phasor_q),
      .valid_o            (angle_valid),
      .restart_o          (angle_restart),
      .first_o            (angle_first),
      .last_o             (angle_last),
      .residual_keep_o    (angle_residual_keep),
      .carrier_angle_o    (carrier_angle),
      .carrier_empty_o    (carrier_empty),
      .residual_angle_o   (residual_angle),
      .radial_o           (radial)
  );

  // lane 0 history, 256 symbols back
  logic [ANGLE_W-1:0] history_q[HISTORY];
  logic history_empty_q[HISTORY];
  logic [FILL_W-1:0] fill_q;
  logic history_full;

  assign history_full = fill_q == FILL_W'(HISTORY) && !angle_restart;

  always_ff @(posedge clk_i) begin
    if (angle_valid) begin
      history_q[0] <= carrier_angle[0];
      history_empty_q[0] <= carrier_empty[0];
      for (int beat = 1; beat < HISTORY; beat++) begin
        history_q[beat] <= history_q[beat-1];
        history_empty_q[beat] <= history_empty_q[beat-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (srst_i) begin
      fill_q <= '0;
    end else if (angle_valid) begin
      if (angle_restart) begin
        fill_q <= FILL_W'(1);
      end else if (fill_q != FILL_W'(HISTORY)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // slip reports, brought to the cycle in which their beat is in line stage OFFSET
  logic slip_now;

  if (EVENT_DELAY > 0) begin : g_slip_delay
    logic slip_delay_q[EVENT_DELAY];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slip_delay_q <= '{default: 1'b0};
      end else if (srst_i) begin
        slip_delay_q <= '{default: 1'b0};
      end else begin
        slip_delay_q[0] <= slip_i;
        for (int stage = 1; stage < EVENT_DELAY; stage++) begin
          slip_delay_q[stage] <= slip_delay_q[stage-1];
        end
      end
    end

    assign slip_now = slip_delay_q[EVENT_DELAY-1];
  end else begin : g_slip_direct
    assign slip_now = slip_i;
  end

  // samples: residual angle, radial error, lag 1 and lag 257 increments
  sample_t sample_d[MOMENTS];
  logic signed [ANGLE_W-1:0] lag_one;
  logic signed [ANGLE_W-1:0] lag_long;

  assign lag_one  = ANGLE_W'(carrier_angle[1] - carrier_angle[0]);
  assign lag_long = ANGLE_W'(carrier_angle[1] - history_q[HISTORY-1]);

  always_comb begin
    sample_d[0] = clamp_sample(VECTOR_W'(signed'(residual_angle)));
    sample_d[1] = radial;
    sample_d[2] = clamp_sample(VECTOR_W'(lag_one));
    sample_d[3] = clamp_sample(VECTOR_W'(lag_long));
  end

  // Look-back delay. Stage 0 is the sample register. A slip report clears
  // the increment flags of every stage and of the next AFTER beats to enter,
  // because the carrier angle steps by a quarter turn some symbols before
  // the slip unit confirms the slip.
  sample_t line_sample_q[LINE][MOMENTS];
  logic [LINE-1:0] line_valid_q;
  logic [LINE-1:0] line_first_q;
  logic [LINE-1:0] line_last_q;
  logic [LINE-1:0] line_residual_keep_q;
  logic [LINE-1:0] line_lag_keep_q;
  logic [AFTER_W-1:0] after_q;
  logic lag_keep;

  assign lag_keep = history_full && !slip_now && after_q == '0 && carrier_empty == '0
      && !history_empty_q[HISTORY-1];

  always_ff @(posedge clk_i) begin
    line_sample_q[0] <= sample_d;
    for (int stage = 1; stage < LINE; stage++) begin
      line_sample_q[stage] <= line_sample_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q         <= '0;
      line_first_q         <= '0;
      line_last_q          <= '0;
      line_residual_keep_q <= '0;
      line_lag_keep_q      <= '0;
      after_q              <= '0;
    end else if (srst_i) begin
      line_valid_q         <= '0;
      line_first_q         <= '0;
      line_last_q          <= '0;
      line_residual_keep_q <= '0;
      line_lag_keep_q      <= '0;
      after_q              <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LINE-2:0], angle_valid};
      line_first_q <= {line_first_q[LINE-2:0], angle_valid && angle_first};
      line_last_q <= {line_last_q[LINE-2:0], angle_valid && angle_last};
      line_residual_keep_q <= {line_residual_keep_q[LINE-2:0], angle_valid && angle_residual_keep};
      line_lag_keep_q <= {line_lag_keep_q[LINE-2:0], angle_valid && lag_keep} & {LINE{!slip_now}};
      if (slip_now) begin
        after_q <= AFTER_W'(AFTER) - AFTER_W'(angle_valid);
      end else if (angle_valid && after_q != '0) begin
        after_q <= after_q - 1'b1;
      end
    end
  end

  // window moments
  logic [MOMENTS-1:0][SUM_W-1:0] sum;
  logic [MOMENTS-1:0][SQUARE_W-1:0] square_sum;
  logic [MOMENTS-1:0][TALLY_W-1:0] count;
  logic [MOMENTS-1:0] keep;

  assign keep = {{2{line_lag_keep_q[LINE-1] && !slip_now}}, 1'b1, line_residual_keep_q[LINE-1]};

  for (genvar index = 0; index < MOMENTS; index++) begin : g_moment
    mkb_monitor_moment #(
        .MOMENT_W(MOMENT_W),
        .SUM_W   (SUM_W),
        .SQUARE_W(SQUARE_W),
        .COUNT_W (TALLY_W)
    ) u_moment (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .srst_i      (srst_i),
        .valid_i     (line_valid_q[LINE-1]),
        .first_i     (line_first_q[LINE-1]),
        .keep_i      (keep[index]),
        .sample_i    (line_sample_q[LINE-1][index]),
        .sum_o       (sum[index]),
        .square_sum_o(square_sum[index]),
        .count_o     (count[index])
    );
  end

  // totals are complete two cycles after the last sample
  logic [1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (srst_i) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[0], line_valid_q[LINE-1] && line_last_q[LINE-1]};
    end
  end

  // result sequence
  mkb_monitor_phase_results #(
      .MOMENTS (MOMENTS),
      .MOMENT_W(MOMENT_W),
      .SUM_W   (SUM_W),
      .SQUARE_W(SQUARE_W),
      .TALLY_W (TALLY_W)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srst_i      (srst_i),
      .done_i      (done_q[1]),
      .sum_i       (sum),
      .square_sum_i(square_sum),
      .count_i     (count),
      .length_i    (length_i),
      .busy_o      (busy_o),
      .update_o    (update_o),
      .phase_var_o (phase_var_o),
      .sigma_p_o   (sigma_p_o),
      .sigma_n_o   (sigma_n_o),
      .drift_o     (drift_o),
      .length_o    (length_o),
      .alpha_o     (alpha_o)
  );

  `MKB_ASSERT_INIT(a_history_whole, 256 % LANES == 0 && HISTORY >= 1)
  `MKB_ASSERT_INIT(a_line_long, LINE >= 2 && LOOK_BACK >= 2)
  `MKB_COVER(c_slip_excluded, slip_now && line_valid_q != '0, clk_i, rst_ni)
  `MKB_COVER(c_residual_skipped, line_valid_q[LINE-1] && !line_residual_keep_q[LINE-1], clk_i,
             rst_ni)

endmodule
