`include "mkb_assert.svh"

module mkb_cpr_relative
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic          clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          clear_i,
    input  logic          valid_i,
    input  logic          restart_i,
    input  vsum_t         v_x_i,
    input  vsum_t         v_y_i,
    input  logic   [15:0] floor_i,
    input  logic   [ 3:0] leak_shift_i,
    output phase_t        relative_o
);

  localparam int unsigned PRODUCT_W = 2 * PHASOR_W + 1;
  localparam int unsigned PHASOR_SHIFT_W = 10;
  localparam int unsigned TRACK = NORMALIZE_LATENCY + 2;
  localparam int unsigned FOLD_W = CROSS_W + RELATIVE_IN_W;
  localparam int unsigned PHASE_SHIFT = ANGLE_W - PHASE_W;
  localparam logic [ANGLE_W-1:0] PHASE_HALF = ANGLE_W'(1) << (PHASE_SHIFT - 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [RELATIVE_W-1:0] average_t;
  typedef logic signed [RELATIVE_IN_W-1:0] reference_t;
  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [FOLD_W:0] fold_sum_t;
  typedef logic signed [CROSS_W-1:0] cross_t;

  `MKB_ASSERT_INIT(phasor_unit_shift, (1 << PHASOR_SHIFT_W) == PHASOR_ONE)

  // beat flags until the average
  logic [TRACK-1:0] valid_q;
  logic [TRACK-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else if (clear_i) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[TRACK-2:0], valid_i};
      restart_q <= {restart_q[TRACK-2:0], valid_i && restart_i};
    end
  end

  // phasors of the carried states
  phasor_t phasor_x;
  phasor_t phasor_y;
  logic hold_x;
  logic hold_y;

  mkb_cpr_normalize u_normalize_x (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .v_i     (v_x_i),
      .floor_i (floor_i),
      .phasor_o(phasor_x),
      .hold_o  (hold_x)
  );

  mkb_cpr_normalize u_normalize_y (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .v_i     (v_y_i),
      .floor_i (floor_i),
      .phasor_o(phasor_y),
      .hold_o  (hold_y)
  );

  // cross phasor X * conj(Y)
  product_t re_re_q;
  product_t im_im_q;
  product_t im_re_q;
  product_t re_im_q;
  logic use_q;
  logic signed [CROSS_W-1:0] cross_re_q;
  logic signed [CROSS_W-1:0] cross_im_q;
  logic signed [CROSS_W-1:0] cross_re;
  logic signed [CROSS_W-1:0] cross_im;

  always_ff @(posedge clk_i) begin
    re_re_q <= phasor_x.re * phasor_y.re;
    im_im_q <= phasor_x.im * phasor_y.im;
    im_re_q <= phasor_x.im * phasor_y.re;
    re_im_q <= phasor_x.re * phasor_y.im;
  end

  assign cross_re = CROSS_W'((re_re_q + im_im_q + product_t'(1 << (PHASOR_SHIFT_W - 1)))
                             >>> PHASOR_SHIFT_W);
  assign cross_im = CROSS_W'((im_re_q - re_im_q + product_t'(1 << (PHASOR_SHIFT_W - 1)))
                             >>> PHASOR_SHIFT_W);

  logic hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b1;
      use_q  <= 1'b0;
    end else if (clear_i) begin
      hold_q <= 1'b1;
      use_q  <= 1'b0;
    end else begin
      hold_q <= hold_x || hold_y;
      use_q  <= valid_q[TRACK-2] && !hold_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cross_re_q <= cross_re;
    cross_im_q <= cross_im;
  end

  // quadrant of the measurement against the average
  average_t average_re_q;
  average_t average_im_q;
  reference_t reference_re;
  reference_t reference_im;
  fold_t fold_re_re_q;
  fold_t fold_im_im_q;
  fold_t fold_im_re_q;
  fold_t fold_re_im_q;
  cross_t fold_cross_re_q;
  cross_t fold_cross_im_q;
  logic fold_use_q;
  logic fold_restart_q;

  assign reference_re = RELATIVE_IN_W'(average_re_q >>> RELATIVE_SHIFT);
  assign reference_im = RELATIVE_IN_W'(average_im_q >>> RELATIVE_SHIFT);

  always_ff @(posedge clk_i) begin
    fold_re_re_q <= cross_re_q * reference_re;
    fold_im_im_q <= cross_im_q * reference_im;
    fold_im_re_q <= cross_im_q * reference_re;
    fold_re_im_q <= cross_re_q * reference_im;
    fold_cross_re_q <= cross_re_q;
    fold_cross_im_q <= cross_im_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_use_q     <= 1'b0;
      fold_restart_q <= 1'b0;
    end else if (clear_i) begin
      fold_use_q     <= 1'b0;
      fold_restart_q <= 1'b0;
    end else begin
      fold_use_q     <= use_q;
      fold_restart_q <= restart_q[TRACK-1];
    end
  end

  // The fold reads the average as it stood three cycles before this update.
  // When a restart beat has cleared it since, the fold is 0.
  fold_sum_t product_re;
  fold_sum_t product_im;
  logic signed [FOLD_W+1:0] diagonal_plus;
  logic signed [FOLD_W+1:0] diagonal_minus;
  logic [1:0] fold;
  logic update_restart_q;
  logic applied_restart_q;
  cross_t turned_re;
  cross_t turned_im;

  assign product_re = fold_sum_t'(fold_re_re_q) + fold_im_im_q;
  assign product_im = fold_sum_t'(fold_im_re_q) - fold_re_im_q;
  assign diagonal_plus = (FOLD_W + 2)'(product_re) + product_im;
  assign diagonal_minus = (FOLD_W + 2)'(product_re) - product_im;

  always_comb begin
    if (update_restart_q || applied_restart_q) begin
      fold = 2'd0;
    end else begin
      case ({diagonal_plus[FOLD_W+1], diagonal_minus[FOLD_W+1]})
        2'b00: fold = 2'd0;
        2'b01: fold = 2'd1;
        2'b11: fold = 2'd2;
        default: fold = 2'd3;
      endcase
    end
  end

  always_comb begin
    case (fold)
      2'd0: begin
        turned_re = fold_cross_re_q;
        turned_im = fold_cross_im_q;
      end
      2'd1: begin
        turned_re = fold_cross_im_q;
        turned_im = -fold_cross_re_q;
      end
      2'd2: begin
        turned_re = -fold_cross_re_q;
        turned_im = -fold_cross_im_q;
      end
      default: begin
        turned_re = -fold_cross_im_q;
        turned_im = fold_cross_re_q;
      end
    endcase
  end

  cross_t update_re_q;
  cross_t update_im_q;
  logic update_use_q;

  always_ff @(posedge clk_i) begin
    update_re_q <= turned_re;
    update_im_q <= turned_im;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_use_q      <= 1'b0;
      update_restart_q  <= 1'b0;
      applied_restart_q <= 1'b0;
    end else if (clear_i) begin
      update_use_q      <= 1'b0;
      update_restart_q  <= 1'b0;
      applied_restart_q <= 1'b0;
    end else begin
      update_use_q      <= fold_use_q;
      update_restart_q  <= fold_restart_q;
      applied_restart_q <= update_restart_q;
    end
  end

  // The leak setting is registered once, which takes the port off the path
  // through both variable shifts and the three-operand add of the average.
  logic [3:0] leak_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_shift_q <= '0;
    end else begin
      leak_shift_q <= leak_shift_i;
    end
  end

  // leaky average with a power-of-two leak, one add per cycle
  average_t input_re;
  average_t input_im;

  assign input_re = average_t'(update_re_q) <<< RELATIVE_FRAC;
  assign input_im = average_t'(update_im_q) <<< RELATIVE_FRAC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else if (clear_i || update_restart_q) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else if (update_use_q) begin
      average_re_q <= average_re_q - (average_re_q >>> leak_shift_q) + (input_re >>> leak_shift_q);
      average_im_q <= average_im_q - (average_im_q >>> leak_shift_q) + (input_im >>> leak_shift_q);
    end
  end

  // relative phase
  logic [ANGLE_W-1:0] angle;
  logic angle_valid;
  phase_t rounded;
  phase_t relative_q;

  mkb_cordic #(
      .IN_W   (RELATIVE_IN_W),
      .ANGLE_W(ANGLE_W),
      .LATENCY(CORDIC_LATENCY)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .x_i    (reference_re),
      .y_i    (reference_im),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  assign rounded = PHASE_W'((angle + PHASE_HALF) >> PHASE_SHIFT);

  // Angles already in the CORDIC when the unit is cleared belong to the old
  // average, so they are dropped until the pipeline has refilled.
  logic [CORDIC_LATENCY-1:0] fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (clear_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= {fill_q[CORDIC_LATENCY-2:0], 1'b1};
    end
  end

  // an average of zero has no angle, so the register keeps its value
  logic [CORDIC_LATENCY-1:0] zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '1;
    end else begin
      zero_q <= {zero_q[CORDIC_LATENCY-2:0], reference_re == '0 && reference_im == '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relative_q <= '0;
    end else if (clear_i) begin
      relative_q <= '0;
    end else if (angle_valid && fill_q[CORDIC_LATENCY-1] && !zero_q[CORDIC_LATENCY-1]) begin
      relative_q <= rounded;
    end
  end

  assign relative_o = relative_q;

  `MKB_ASSERT_KNOWN(relative_known, relative_q, clk_i, rst_ni)
  `MKB_ASSERT(track_aligned, restart_q[TRACK-1] |-> valid_q[TRACK-1], clk_i, rst_ni)

endmodule
