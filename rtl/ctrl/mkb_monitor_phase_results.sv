`include "mkb_assert.svh"

module mkb_monitor_phase_results
  import mkb_pkg::*;
  import mkb_monitor_table_pkg::*;
#(
    parameter int unsigned MOMENTS  = 4,
    parameter int unsigned MOMENT_W = 16,
    parameter int unsigned SUM_W    = 32,
    parameter int unsigned SQUARE_W = 44,
    parameter int unsigned TALLY_W  = 16
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     srst_i,
    input  logic                                     done_i,
    input  logic        [ MOMENTS-1:0][   SUM_W-1:0] sum_i,
    input  logic        [ MOMENTS-1:0][SQUARE_W-1:0] square_sum_i,
    input  logic        [ MOMENTS-1:0][ TALLY_W-1:0] count_i,
    input  logic        [WINDOW_W-1:0]               length_i,
    output logic                                     busy_o,
    output logic                                     update_o,
    output logic        [        15:0]               phase_var_o,
    output logic        [        15:0]               sigma_p_o,
    output logic        [        15:0]               sigma_n_o,
    output logic signed [        15:0]               drift_o,
    output logic        [         5:0]               length_o,
    output logic        [ ALPHA_W-1:0]               alpha_o
);

  localparam int unsigned MEAN_FRACTION = 2;
  localparam int unsigned MEAN_W = 17;
  localparam int unsigned VAR_W = 32;
  localparam int unsigned PRODUCT_W = VAR_W + MEAN_W;
  localparam int unsigned DIVIDEND_W = SQUARE_W + 2 * MEAN_FRACTION;
  localparam int unsigned QUOTIENT_COUNT_W = $clog2(DIVIDEND_W + 1);

  // A mean is below 4 times the clamp and a mean square below 16 times its
  // square, so the quotients need no more bits than these.
  localparam int unsigned MEAN_BITS = MEAN_W;
  localparam int unsigned SECOND_BITS = 2 * (MOMENT_W - 1) + 2 * MEAN_FRACTION;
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

  // steps
  typedef enum logic [3:0] {
    PH_IDLE,
    PH_MEAN,
    PH_SECOND,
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
  logic [TALLY_W-1:0] count_hold_q[MOMENTS];
  logic [WINDOW_W-1:0] length_q;
  logic [MEAN_W-1:0] mean_magnitude_q[MOMENTS];
  logic [MEAN_W-1:0] mean_magnitude_d[MOMENTS];
  logic [MOMENTS-1:0] mean_negative_q;
  logic [MOMENTS-1:0] mean_negative_d;
  logic [VAR_W-1:0] second_q;
  logic [VAR_W-1:0] second_d;
  logic [VAR_W-1:0] variance_q[MOMENTS];
  logic [VAR_W-1:0] variance_d[MOMENTS];
  logic [15:0] sigma_p_next_q;
  logic [15:0] sigma_p_next_d;
  logic [15:0] phase_var_next_q;
  logic [15:0] phase_var_next_d;
  logic [RATIO_W-1:0] ratio_q;
  logic [RATIO_W-1:0] ratio_d;

  assign load = done_i && step_q == PH_IDLE;

  // a result without samples keeps its previous value
  logic residual_present;
  logic lag_present;
  logic moment_empty;

  assign residual_present = count_hold_q[0] != '0;
  assign lag_present = count_hold_q[2] != '0;
  assign moment_empty = count_hold_q[moment_q] == '0;

  // drift and additive noise come straight from the variances and means
  logic signed [MEAN_W:0] mean_lag_one;
  logic signed [MEAN_W:0] mean_lag_long;
  logic signed [MEAN_W+1:0] drift_wide;
  logic signed [15:0] drift_next;
  logic [15:0] sigma_n_next;
  logic signed [VAR_W+1:0] lag_excess;
  logic [VAR_W-1:0] lag_excess_scaled;

  assign mean_lag_one = mean_negative_q[2] ? -signed'({1'b0, mean_magnitude_q[2]}) :
      signed'({1'b0, mean_magnitude_q[2]});
  assign mean_lag_long = mean_negative_q[3] ? -signed'({1'b0, mean_magnitude_q[3]}) :
      signed'({1'b0, mean_magnitude_q[3]});

  always_comb begin
    drift_wide = ((MEAN_W + 2)'(mean_lag_long) - (MEAN_W + 2)'(mean_lag_one)) >>> DRIFT_SHIFT;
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

  // serial units; the scalings run the wide operand through the multiplier
  // bits, so that neither multiplier adds more than 18 bits a clock
  logic multiply_start;
  logic multiply_done;
  logic square_busy;
  logic square_done;
  logic [2*MEAN_W-1:0] square;
  logic [VAR_W-1:0] scale_operand;
  logic scale_busy;
  logic scale_done;
  logic [PRODUCT_W-1:0] product;
  logic quotient_start;
  logic [QUOTIENT_COUNT_W-1:0] quotient_bits;
  logic [DIVIDEND_W-1:0] quotient_dividend;
  logic quotient_busy;
  logic quotient_done;
  logic [DIVIDEND_W-1:0] quotient;
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [RATIO_W-1:0] divide_result;
  logic signed [VAR_W+2:0] difference;
  logic [SUM_W-1:0] sum_magnitude;

  assign sum_magnitude = sum_hold_q[moment_q] < 0 ? SUM_W'(-sum_hold_q[moment_q]) :
      SUM_W'(sum_hold_q[moment_q]);

  assign scale_operand = (step_q == PH_SIGMA_P) ? lag_excess_scaled : variance_q[0];
  assign multiply_done = (step_q == PH_SQUARE) ? square_done : scale_done;

  always_comb begin
    if (step_q == PH_MEAN) begin
      quotient_bits     = QUOTIENT_COUNT_W'(MEAN_BITS);
      quotient_dividend = DIVIDEND_W'(sum_magnitude) << MEAN_FRACTION;
    end else begin
      quotient_bits     = QUOTIENT_COUNT_W'(SECOND_BITS);
      quotient_dividend = DIVIDEND_W'(square_hold_q[moment_q]) << (2 * MEAN_FRACTION);
    end
  end

  // the square of a mean is below 2^34 and the mean square below 2^32
  assign difference = (VAR_W + 3)'(second_q) - (VAR_W + 3)'(square);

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
    mean_magnitude_d = mean_magnitude_q;
    mean_negative_d  = mean_negative_q;
    second_d         = second_q;
    variance_d       = variance_q;
    sigma_p_next_d   = sigma_p_next_q;
    phase_var_next_d = phase_var_next_q;
    ratio_d          = ratio_q;
    multiply_start   = 1'b0;
    quotient_start   = 1'b0;
    divide_start     = 1'b0;

    case (step_q)
      PH_IDLE: begin
        if (load) begin
          step_d   = PH_MEAN;
          moment_d = '0;
          issued_d = 1'b0;
        end
      end

      // mean and mean square over the samples kept, by the count
      PH_MEAN, PH_SECOND: begin
        if (moment_empty) begin
          if (step_q == PH_MEAN) begin
            mean_magnitude_d[moment_q] = '0;
            mean_negative_d[moment_q] = 1'b0;
            step_d = PH_SECOND;
          end else begin
            second_d = '0;
            step_d   = PH_SQUARE;
          end
        end else if (!issued_q) begin
          quotient_start = 1'b1;
          issued_d = 1'b1;
        end else if (quotient_done) begin
          issued_d = 1'b0;
          if (step_q == PH_MEAN) begin
            mean_magnitude_d[moment_q] = MEAN_W'(quotient);
            mean_negative_d[moment_q] = sum_hold_q[moment_q] < 0;
            step_d = PH_SECOND;
          end else begin
            second_d = (quotient > DIVIDEND_W'({VAR_W{1'b1}})) ? '1 : VAR_W'(quotient);
            step_d   = PH_SQUARE;
          end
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
              end else begin
                variance_d[moment_q] = VAR_W'(difference);
              end
              moment_d = moment_q + 1'b1;
              step_d   = (moment_q == 2'(MOMENTS - 1)) ? PH_SIGMA_P : PH_MEAN;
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
      quotient_start = 1'b0;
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
      for (int index = 0; index < MOMENTS; index++) begin
        sum_hold_q[index]    <= signed'(sum_i[index]);
        square_hold_q[index] <= square_sum_i[index];
        count_hold_q[index]  <= count_i[index];
      end
      length_q <= length_i;
    end
    mean_magnitude_q <= mean_magnitude_d;
    mean_negative_q  <= mean_negative_d;
    second_q         <= second_d;
    variance_q       <= variance_d;
    sigma_p_next_q   <= sigma_p_next_d;
    phase_var_next_q <= phase_var_next_d;
    ratio_q          <= ratio_d;
  end

  mkb_monitor_multiply #(
      .A_W(MEAN_W),
      .B_W(MEAN_W)
  ) u_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .abort_i  (srst_i),
      .start_i  (multiply_start && step_q == PH_SQUARE),
      .a_i      (mean_magnitude_q[moment_q]),
      .b_i      (mean_magnitude_q[moment_q]),
      .busy_o   (square_busy),
      .done_o   (square_done),
      .product_o(square)
  );

  mkb_monitor_multiply #(
      .A_W(MEAN_W),
      .B_W(VAR_W)
  ) u_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .abort_i  (srst_i),
      .start_i  (multiply_start && step_q != PH_SQUARE),
      .a_i      (TWO_PI_SQUARED),
      .b_i      (scale_operand),
      .busy_o   (scale_busy),
      .done_o   (scale_done),
      .product_o(product)
  );

  mkb_monitor_divide #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (TALLY_W)
  ) u_quotient (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (srst_i),
      .start_i   (quotient_start),
      .bits_i    (quotient_bits),
      .dividend_i(quotient_dividend),
      .divisor_i (count_hold_q[moment_q]),
      .busy_o    (quotient_busy),
      .done_o    (quotient_done),
      .quotient_o(quotient)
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

  // ratio cell: octave from the leading one, quarter from the two bits below it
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
  logic write;

  assign write = step_q == PH_WRITE && !srst_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_var_o <= '0;
      sigma_p_o   <= '0;
      sigma_n_o   <= '0;
      drift_o     <= '0;
      length_o    <= '0;
      alpha_o     <= '0;
    end else if (write) begin
      sigma_n_o <= sigma_n_next;
      if (residual_present) begin
        phase_var_o <= phase_var_next_q;
      end
      if (lag_present) begin
        sigma_p_o <= sigma_p_next_q;
        drift_o   <= drift_next;
        length_o  <= 6'(length_count_q) + 6'd1;
        alpha_o   <= ALPHA_W'(MONITOR_ALPHA[row][ratio_cell]) << ALPHA_SHIFT;
      end
    end
  end

  assign busy_o   = step_q != PH_IDLE;
  assign update_o = update_q;

  `MKB_ASSERT_INIT(a_moments, MOMENTS == 4)
  `MKB_ASSERT(a_window_when_idle, done_i |-> step_q == PH_IDLE, clk_i, rst_ni)
  `MKB_ASSERT(a_lag_counts_equal, load |-> count_i[2] == count_i[3], clk_i, rst_ni)
  `MKB_ASSERT(a_multiply_idle, multiply_start |-> !square_busy && !scale_busy, clk_i, rst_ni)
  `MKB_ASSERT(a_quotient_idle, quotient_start |-> !quotient_busy, clk_i, rst_ni)
  `MKB_ASSERT(a_divide_idle, divide_start |-> !divide_busy, clk_i, rst_ni)
  `MKB_ASSERT(
      a_multiply_done_in_step,
      square_done || scale_done |-> issued_q && step_q inside {PH_SQUARE, PH_SIGMA_P, PH_PHASE_VAR},
      clk_i, rst_ni)
  `MKB_ASSERT(a_quotient_done_in_step,
              quotient_done |-> issued_q && step_q inside {PH_MEAN, PH_SECOND}, clk_i, rst_ni)
  `MKB_ASSERT(a_divide_done_in_step, divide_done |-> issued_q && step_q == PH_RATIO, clk_i, rst_ni)
  `MKB_ASSERT(a_step_order,
              step_q != $past(step_q) && !$past(srst_i) |-> (step_q == PH_MEAN && $past(step_q)
              inside {PH_IDLE, PH_SQUARE}) || (step_q == PH_SECOND && $past(step_q)
              == PH_MEAN) || (step_q == PH_SQUARE && $past(step_q)
              == PH_SECOND) || (step_q == PH_SIGMA_P && $past(step_q)
              == PH_SQUARE) || (step_q == PH_PHASE_VAR && $past(step_q)
              == PH_SIGMA_P) || (step_q == PH_RATIO && $past(step_q)
              == PH_PHASE_VAR) || (step_q == PH_LENGTH && $past(step_q)
              == PH_RATIO) || (step_q == PH_WRITE && $past(step_q)
              == PH_LENGTH) || (step_q == PH_IDLE && $past(step_q) == PH_WRITE), clk_i, rst_ni)
  `MKB_ASSERT(a_length_legal, update_q && lag_present |-> length_o >= 6'd1 && length_o <= 6'd32,
              clk_i, rst_ni)

endmodule
