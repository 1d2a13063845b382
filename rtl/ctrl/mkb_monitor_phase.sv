`include "mkb_assert.svh"

module mkb_monitor_phase
  import mkb_pkg::*;
  import mkb_monitor_table_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       srst_i,
    input  logic                       valid_i,
    input  logic                       restart_i,
    input  logic                       first_i,
    input  logic                       last_i,
    input  modulation_e                modulation_i,
    input  logic        [         3:0] window_shift_i,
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
  localparam int unsigned MOMENTS = 4;
  localparam int unsigned HISTORY = 256 / LANES;
  localparam int unsigned FILL_W = $clog2(HISTORY + 1);
  localparam int unsigned MEAN_FRACTION = 2;
  localparam int unsigned MEAN_W = 24;
  localparam int unsigned VAR_W = 32;
  localparam int unsigned PRODUCT_W = VAR_W + MEAN_W;
  localparam int unsigned RATIO_W = 32;
  localparam int unsigned DIVIDE_COUNT_W = $clog2(RATIO_W + 1);
  localparam int unsigned LENGTH_COUNT_W = 5;
  localparam int unsigned CELL_W = $clog2(MONITOR_CELLS);
  localparam int unsigned MSB_W = $clog2(RATIO_W);

  // (2 pi)^2 in Q6.10, and the shifts that take the scaled variances to their formats
  localparam logic [MEAN_W-1:0] TWO_PI_SQUARED = MEAN_W'(40426);
  localparam int unsigned SIGMA_P_SHIFT = 22;
  localparam int unsigned PHASE_VAR_SHIFT = 26;
  localparam int unsigned SIGMA_N_SHIFT = 7;
  localparam int unsigned DRIFT_SHIFT = 6;
  localparam int unsigned LAG_SHIFT = 8;
  localparam int unsigned ALPHA_SHIFT = $clog2(ALPHA_ONE) - (MONITOR_ALPHA_CODE_W - 1);

  localparam logic signed [MOMENT_W-1:0] SAMPLE_MAX = MOMENT_W'(3 * 2 ** (ANGLE_W - 3));
  localparam logic signed [MOMENT_W-1:0] SAMPLE_MIN = -SAMPLE_MAX;

  typedef logic signed [MOMENT_W-1:0] sample_t;

  function automatic sample_t clamp_sample(logic signed [VECTOR_W-1:0] value);
    if (value > VECTOR_W'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value < VECTOR_W'(SAMPLE_MIN)) return SAMPLE_MIN;
    return MOMENT_W'(value);
  endfunction

  // carrier and residual angles, radial error
  logic angle_valid;
  logic angle_restart;
  logic angle_first;
  logic angle_last;
  logic [1:0][ANGLE_W-1:0] carrier_angle;
  logic [ANGLE_W-1:0] residual_angle;
  sample_t radial;

  mkb_monitor_angles #(
      .ANGLE_W (ANGLE_W),
      .RADIAL_W(MOMENT_W)
  ) u_angles (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .srst_i          (srst_i),
      .valid_i         (valid_i),
      .restart_i       (restart_i),
      .first_i         (first_i),
      .last_i          (last_i),
      .modulation_i    (modulation_i),
      .z_i             (z_i),
      .decision_i      (decision_i),
      .phasor_i        (phasor_i),
      .valid_o         (angle_valid),
      .restart_o       (angle_restart),
      .first_o         (angle_first),
      .last_o          (angle_last),
      .carrier_angle_o (carrier_angle),
      .residual_angle_o(residual_angle),
      .radial_o        (radial)
  );

  // lane 0 history, 256 symbols back
  logic [ANGLE_W-1:0] history_q[HISTORY];
  logic [FILL_W-1:0] fill_q;
  logic history_full;

  assign history_full = fill_q == FILL_W'(HISTORY) && !angle_restart;

  always_ff @(posedge clk_i) begin
    if (angle_valid) begin
      history_q[0] <= carrier_angle[0];
      for (int beat = 1; beat < HISTORY; beat++) begin
        history_q[beat] <= history_q[beat-1];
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

  // samples: residual angle, radial error, lag 1 and lag 257 increments
  sample_t sample_d[MOMENTS];
  sample_t sample_q[MOMENTS];
  logic sample_valid_q;
  logic sample_first_q;
  logic sample_last_q;
  logic window_complete_q;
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

  always_ff @(posedge clk_i) begin
    sample_q <= sample_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q    <= 1'b0;
      sample_first_q    <= 1'b0;
      sample_last_q     <= 1'b0;
      window_complete_q <= 1'b0;
    end else if (srst_i) begin
      sample_valid_q    <= 1'b0;
      sample_first_q    <= 1'b0;
      sample_last_q     <= 1'b0;
      window_complete_q <= 1'b0;
    end else begin
      sample_valid_q <= angle_valid;
      sample_first_q <= angle_valid && angle_first;
      sample_last_q  <= angle_valid && angle_last;
      if (angle_valid) begin
        window_complete_q <= (angle_first || window_complete_q) && history_full;
      end
    end
  end

  // window moments
  logic signed [SUM_W-1:0] sum[MOMENTS];
  logic [SQUARE_W-1:0] square_sum[MOMENTS];

  for (genvar index = 0; index < MOMENTS; index++) begin : g_moment
    mkb_monitor_moment #(
        .MOMENT_W(MOMENT_W),
        .SUM_W   (SUM_W),
        .SQUARE_W(SQUARE_W)
    ) u_moment (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .srst_i      (srst_i),
        .valid_i     (sample_valid_q),
        .first_i     (sample_first_q),
        .sample_i    (sample_q[index]),
        .sum_o       (sum[index]),
        .square_sum_o(square_sum[index])
    );
  end

  // totals are complete two cycles after the last sample
  logic [1:0] done_q;
  logic [1:0] complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      complete_q <= '0;
    end else if (srst_i) begin
      done_q     <= '0;
      complete_q <= '0;
    end else begin
      done_q     <= {done_q[0], sample_last_q};
      complete_q <= {complete_q[0], window_complete_q};
    end
  end

  // result sequence
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SQUARE,
    PH_SIGMA_P,
    PH_PHASE_VAR,
    PH_RATIO,
    PH_LENGTH,
    PH_WRITE
  } phase_step_e;

  phase_step_e step_q;
  phase_step_e step_d;
  logic [1:0] moment_q;
  logic [1:0] moment_d;
  logic issued_q;
  logic issued_d;
  logic [LENGTH_COUNT_W-1:0] length_count_q;
  logic [LENGTH_COUNT_W-1:0] length_count_d;
  logic update_q;
  logic load;

  logic signed [SUM_W-1:0] sum_hold_q[MOMENTS];
  logic [SQUARE_W-1:0] square_hold_q[MOMENTS];
  logic [3:0] shift_q;
  logic [WINDOW_W-1:0] length_q;
  logic [VAR_W-1:0] variance_q[MOMENTS];
  logic [VAR_W-1:0] variance_d[MOMENTS];
  logic [15:0] sigma_p_next_q;
  logic [15:0] sigma_p_next_d;
  logic [15:0] phase_var_next_q;
  logic [15:0] phase_var_next_d;
  logic [RATIO_W-1:0] ratio_q;
  logic [RATIO_W-1:0] ratio_d;

  assign load = done_q[1] && complete_q[1] && step_q == PH_IDLE;

  // mean with two fraction bits, and the mean square at the same scale
  logic signed [SUM_W+MEAN_FRACTION-1:0] mean;
  logic [MEAN_W-1:0] mean_magnitude;
  logic [SQUARE_W+2*MEAN_FRACTION-1:0] second;
  logic [VAR_W:0] second_clamped;

  always_comb begin
    mean = (signed'((SUM_W + MEAN_FRACTION)'(sum_hold_q[moment_q])) <<< MEAN_FRACTION) >>> shift_q;
    mean_magnitude = MEAN_W'(mean < 0 ? -mean : mean);
    second = ((SQUARE_W + 2 * MEAN_FRACTION)'(square_hold_q[moment_q]) << (2 * MEAN_FRACTION)) >>
        shift_q;
    second_clamped = (second > (SQUARE_W + 2 * MEAN_FRACTION)'({VAR_W{1'b1}})) ?
        {1'b0, {VAR_W{1'b1}}} : (VAR_W + 1)'(second);
  end

  // drift and additive noise come straight from the variances and means
  logic signed [SUM_W+MEAN_FRACTION-1:0] mean_lag_one;
  logic signed [SUM_W+MEAN_FRACTION-1:0] mean_lag_long;
  logic signed [SUM_W+MEAN_FRACTION:0] drift_wide;
  logic signed [15:0] drift_next;
  logic [15:0] sigma_n_next;
  logic signed [VAR_W+1:0] lag_excess;
  logic [VAR_W-1:0] lag_excess_scaled;

  assign mean_lag_one = (signed'((SUM_W + MEAN_FRACTION)'(sum_hold_q[2])) <<< MEAN_FRACTION) >>>
      shift_q;
  assign mean_lag_long = (signed'((SUM_W + MEAN_FRACTION)'(sum_hold_q[3])) <<< MEAN_FRACTION) >>>
      shift_q;

  always_comb begin
    drift_wide = ((SUM_W + MEAN_FRACTION + 1)'(mean_lag_long) -
                  (SUM_W + MEAN_FRACTION + 1)'(mean_lag_one)) >>> DRIFT_SHIFT;
    if (drift_wide > 32767) begin
      drift_next = 16'sh7FFF;
    end else if (drift_wide < -32768) begin
      drift_next = -16'sh8000;
    end else begin
      drift_next = 16'(drift_wide);
    end

    sigma_n_next = ((variance_q[1] >> SIGMA_N_SHIFT) > VAR_W'(16'hFFFF)) ? 16'hFFFF :
        16'(variance_q[1] >> SIGMA_N_SHIFT);

    lag_excess = (VAR_W + 2)'(variance_q[3]) - (VAR_W + 2)'(variance_q[2]);
    lag_excess_scaled = (lag_excess < 0) ? '0 : VAR_W'(lag_excess >>> LAG_SHIFT);
  end

  // shared serial multiplier and divider
  logic multiply_start;
  logic [VAR_W-1:0] multiply_a;
  logic [MEAN_W-1:0] multiply_b;
  logic multiply_busy;
  logic multiply_done;
  logic [PRODUCT_W-1:0] product;
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [RATIO_W-1:0] divide_result;
  logic [PRODUCT_W-1:0] difference_source;
  logic signed [PRODUCT_W:0] difference;

  always_comb begin
    multiply_a = VAR_W'(mean_magnitude);
    multiply_b = mean_magnitude;
    case (step_q)
      PH_SIGMA_P: begin
        multiply_a = lag_excess_scaled;
        multiply_b = TWO_PI_SQUARED;
      end
      PH_PHASE_VAR: begin
        multiply_a = variance_q[0];
        multiply_b = TWO_PI_SQUARED;
      end
      default: ;
    endcase
  end

  assign difference_source = PRODUCT_W'(second_clamped);
  assign difference = (PRODUCT_W + 1)'(difference_source) - (PRODUCT_W + 1)'(product);

  function automatic logic [15:0] saturate_shift(logic [PRODUCT_W-1:0] value, int unsigned shift);
    logic [PRODUCT_W-1:0] shifted;
    shifted = value >> shift;
    return (shifted > PRODUCT_W'(16'hFFFF)) ? 16'hFFFF : 16'(shifted);
  endfunction

  always_comb begin
    step_d           = step_q;
    moment_d         = moment_q;
    issued_d         = issued_q;
    length_count_d   = length_count_q;
    variance_d       = variance_q;
    sigma_p_next_d   = sigma_p_next_q;
    phase_var_next_d = phase_var_next_q;
    ratio_d          = ratio_q;
    multiply_start   = 1'b0;
    divide_start     = 1'b0;

    case (step_q)
      PH_IDLE: begin
        if (load) begin
          step_d   = PH_SQUARE;
          moment_d = '0;
          issued_d = 1'b0;
        end
      end

      PH_SQUARE, PH_SIGMA_P, PH_PHASE_VAR: begin
        if (!issued_q) begin
          multiply_start = 1'b1;
          issued_d = 1'b1;
        end else if (multiply_done) begin
          issued_d = 1'b0;
          case (step_q)
            PH_SQUARE: begin
              if (difference < 0) begin
                variance_d[moment_q] = '0;
              end else if (difference > (PRODUCT_W + 1)'({VAR_W{1'b1}})) begin
                variance_d[moment_q] = '1;
              end else begin
                variance_d[moment_q] = VAR_W'(difference);
              end
              moment_d = moment_q + 1'b1;
              if (moment_q == 2'(MOMENTS - 1)) begin
                step_d = PH_SIGMA_P;
              end
            end
            PH_SIGMA_P: begin
              sigma_p_next_d = saturate_shift(product, SIGMA_P_SHIFT);
              step_d = PH_PHASE_VAR;
            end
            default: begin
              phase_var_next_d = saturate_shift(product, PHASE_VAR_SHIFT);
              step_d = PH_RATIO;
            end
          endcase
        end
      end

      PH_RATIO: begin
        if (!issued_q) begin
          divide_start = 1'b1;
          issued_d = 1'b1;
        end else if (divide_done) begin
          issued_d = 1'b0;
          ratio_d = divide_result;
          length_count_d = '0;
          step_d = PH_LENGTH;
        end
      end

      // L rises by one for every limit the ratio exceeds
      PH_LENGTH: begin
        if (ratio_q > MONITOR_LENGTH_LIMIT[length_count_q]) begin
          length_count_d = length_count_q + 1'b1;
        end else begin
          step_d = PH_WRITE;
        end
      end

      default: begin
        step_d = PH_IDLE;
      end
    endcase

    if (srst_i) begin
      step_d         = PH_IDLE;
      issued_d       = 1'b0;
      multiply_start = 1'b0;
      divide_start   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q         <= PH_IDLE;
      moment_q       <= '0;
      issued_q       <= 1'b0;
      length_count_q <= '0;
      update_q       <= 1'b0;
    end else begin
      step_q         <= step_d;
      moment_q       <= moment_d;
      issued_q       <= issued_d;
      length_count_q <= length_count_d;
      update_q       <= step_q == PH_WRITE && !srst_i;
    end
  end

  // operands and pending results, read only inside a sequence
  always_ff @(posedge clk_i) begin
    if (load) begin
      sum_hold_q    <= sum;
      square_hold_q <= square_sum;
      shift_q       <= window_shift_i;
      length_q      <= length_i;
    end
    variance_q       <= variance_d;
    sigma_p_next_q   <= sigma_p_next_d;
    phase_var_next_q <= phase_var_next_d;
    ratio_q          <= ratio_d;
  end

  mkb_monitor_multiply #(
      .A_W(VAR_W),
      .B_W(MEAN_W)
  ) u_multiply (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .abort_i  (srst_i),
      .start_i  (multiply_start),
      .a_i      (multiply_a),
      .b_i      (multiply_b),
      .busy_o   (multiply_busy),
      .done_o   (multiply_done),
      .product_o(product)
  );

  mkb_serial_divide #(
      .OPERAND_W(48),
      .RESULT_W (RATIO_W)
  ) u_divide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (srst_i),
      .start_i   (divide_start),
      .sqrt_i    (1'b0),
      .bits_i    (DIVIDE_COUNT_W'(RATIO_W)),
      .dividend_i(48'(sigma_n_next)),
      .divisor_i (48'({sigma_p_next_q, 16'h0000})),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .result_o  (divide_result)
  );

  // ratio ratio_cell: octave from the leading one, quarter from the two bits below it
  logic [MSB_W-1:0] leading;
  logic [CELL_W-1:0] ratio_cell;
  logic [4:0] row;

  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < RATIO_W; bit_index++) begin
      if (ratio_q[bit_index]) begin
        leading = MSB_W'(bit_index);
      end
    end
  end

  localparam int unsigned CELL_ZERO_BIT = MONITOR_RATIO_FRACTION_W + MONITOR_FIRST_OCTAVE;
  localparam int unsigned CELL_LAST_BIT = CELL_ZERO_BIT + MONITOR_CELLS / 4 - 1;

  // the two bits below the leading one, by a shift that stays inside the word
  logic [MONITOR_CELL_BITS-1:0] quarter;

  assign quarter = MONITOR_CELL_BITS'(({ratio_q, 2'b00}) >> leading);

  always_comb begin
    if (32'(leading) < CELL_ZERO_BIT) begin
      ratio_cell = '0;
    end else if (32'(leading) > CELL_LAST_BIT) begin
      ratio_cell = '1;
    end else begin
      ratio_cell = CELL_W'({leading - MSB_W'(CELL_ZERO_BIT), quarter});
    end
    if (length_q == '0) begin
      row = '0;
    end else if (length_q > WINDOW_W'(MONITOR_LENGTH_MAX)) begin
      row = 5'(MONITOR_LENGTH_MAX - 1);
    end else begin
      row = 5'(length_q - 1'b1);
    end
  end

  // published results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_var_o <= '0;
      sigma_p_o   <= '0;
      sigma_n_o   <= '0;
      drift_o     <= '0;
      length_o    <= '0;
      alpha_o     <= '0;
    end else if (step_q == PH_WRITE && !srst_i) begin
      phase_var_o <= phase_var_next_q;
      sigma_p_o   <= sigma_p_next_q;
      sigma_n_o   <= sigma_n_next;
      drift_o     <= drift_next;
      length_o    <= 6'(length_count_q) + 6'd1;
      alpha_o     <= ALPHA_W'(MONITOR_ALPHA[row][ratio_cell]) << ALPHA_SHIFT;
    end
  end

  assign busy_o   = step_q != PH_IDLE;
  assign update_o = update_q;


  `MKB_ASSERT_INIT(a_history_whole, 256 % LANES == 0 && HISTORY >= 1)
  `MKB_ASSERT(a_multiply_idle, multiply_start |-> !multiply_busy, clk_i, rst_ni)
  `MKB_ASSERT(a_divide_idle, divide_start |-> !divide_busy, clk_i, rst_ni)
  `MKB_ASSERT(a_multiply_done_in_step,
              multiply_done |-> issued_q && step_q inside {PH_SQUARE, PH_SIGMA_P, PH_PHASE_VAR},
              clk_i, rst_ni)
  `MKB_ASSERT(a_divide_done_in_step, divide_done |-> issued_q && step_q == PH_RATIO, clk_i, rst_ni)
  `MKB_ASSERT(a_step_order,
              step_q != $past(step_q) && !$past(srst_i) |-> (step_q == PH_SQUARE && $past(step_q)
              == PH_IDLE) || (step_q == PH_SIGMA_P && $past(step_q)
              == PH_SQUARE) || (step_q == PH_PHASE_VAR && $past(step_q)
              == PH_SIGMA_P) || (step_q == PH_RATIO && $past(step_q)
              == PH_PHASE_VAR) || (step_q == PH_LENGTH && $past(step_q)
              == PH_RATIO) || (step_q == PH_WRITE && $past(step_q)
              == PH_LENGTH) || (step_q == PH_IDLE && $past(step_q) == PH_WRITE), clk_i, rst_ni)
  `MKB_ASSERT(a_length_legal, update_q |-> length_o >= 6'd1 && length_o <= 6'd32, clk_i, rst_ni)
  `MKB_COVER(c_window_skipped, done_q[1] && !complete_q[1], clk_i, rst_ni)

endmodule
