`include "mkb_assert.svh"

module mkb_eq_seed
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
(
    input  logic              clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              srst_i,
    input  logic              valid_i,
    // only the last lanes of the beat are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_beat_t      sample_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              estimate_i,
    input  logic              restart_i,
    input  seed_orientation_e orientation_i,
    output tap_bank_t         seed_o,
    output seed_orientation_e best_o
);

  localparam int unsigned SEED_LANES = 4;
  localparam int unsigned SEED_PAIRS = 2 * SEED_LANES - 1;
  localparam int unsigned SEED_SUM_W = 36;
  localparam int unsigned SEED_CORDIC_W = 16;
  localparam int unsigned SEED_ANGLE_W = 14;
  localparam int unsigned SEED_PHASE_W = 12;
  localparam int unsigned FIRST_SAMPLE = SAMPLES - 2 * SEED_LANES;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned TERMS = POLS * SEED_PAIRS;
  localparam int unsigned TREE_LEVELS = $clog2(TERMS);
  localparam int unsigned BEAT_W = PAIR_W + TREE_LEVELS;
  localparam int unsigned CONTROL_STAGES = 3 + TREE_LEVELS;
  localparam int unsigned LENGTH_W = $clog2(SEED_SUM_W + 1);
  localparam int unsigned SHIFT_W = $clog2(SEED_SUM_W - SEED_CORDIC_W + 2);
  localparam int unsigned CORDIC_LATENCY = SEED_ANGLE_W + 1;
  localparam int unsigned SEED_DELAY = 2 + CORDIC_LATENCY + 1 + 2 + 1;
  localparam int unsigned READY_W = $clog2(SEED_DELAY);
  localparam logic [READY_W-1:0] READY = READY_W'(SEED_DELAY - 1);
  localparam int unsigned TURN_W = SEED_ANGLE_W + 3;
  localparam int unsigned SCALED_W = COEF_W + PHASOR_W + 1;
  localparam int unsigned POL_X = 0;
  localparam int unsigned POL_Y = 1;
  localparam int unsigned ROWS = 3;
  localparam int unsigned ROW_W = SAMPLE_W + 1;
  localparam int unsigned ROW_POWER_W = 2 * ROW_W - 1;
  localparam int unsigned POWER_SHIFT = 8;
  localparam int unsigned LEVEL_W = ROW_POWER_W - POWER_SHIFT;
  localparam int unsigned FOURTH_W = 2 * LEVEL_W;
  localparam int unsigned FOURTH_LANES = LANES > 16 ? 16 : SEED_LANES;
  localparam int unsigned FOURTH_FIRST = SAMPLES - 2 * FOURTH_LANES;
  localparam int unsigned ROW_TERMS = 2 * FOURTH_LANES;
  localparam int unsigned FOURTH_BEAT_W = FOURTH_W + $clog2(ROW_TERMS) + 1;
  localparam int unsigned FOURTH_SUM_W = 40;
  localparam int unsigned POWER_BEAT_W = LEVEL_W + $clog2(ROW_TERMS) + 1;
  localparam int unsigned POWER_SUM_W = 32;
  localparam int unsigned FOURTH_NORM_W = 16;
  localparam int unsigned POWER_NORM_W = 12;
  localparam int unsigned SQUARE_NORM_W = 16;
  localparam int unsigned CROSS_W = FOURTH_NORM_W + SQUARE_NORM_W;
  localparam int unsigned FOURTH_SHIFT_W = $clog2(FOURTH_SUM_W - FOURTH_NORM_W + 1);
  localparam int unsigned POWER_SHIFT_W = $clog2(POWER_SUM_W - POWER_NORM_W + 1);
  localparam int unsigned FOURTH_STAGES = 5 + $clog2(ROW_TERMS);

  typedef logic signed [SEED_SUM_W-1:0] sum_t;
  typedef logic signed [BEAT_W-1:0] beat_sum_t;
  typedef logic signed [COEF_W-1:0] coef_value_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef logic [FOURTH_SUM_W-1:0] fourth_sum_t;
  typedef logic [POWER_SUM_W-1:0] power_sum_t;

  typedef struct packed {
    logic signed [ROW_W-1:0] re;
    logic signed [ROW_W-1:0] im;
  } row_sample_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] im_re;
    logic signed [PRODUCT_W-1:0] re_im;
  } products_t;

  // both parts halve together, which keeps the angle
  function automatic logic halve(sum_t re, sum_t im);
    return (re[SEED_SUM_W-1] != re[SEED_SUM_W-2]) || (im[SEED_SUM_W-1] != im[SEED_SUM_W-2]);
  endfunction

  function automatic int seed_tap(int tap, logic half);
    logic [SEED_INDEX_W-1:0] reach;
    reach = SEED_INDEX_W'(tap > CENTRE_TAP ? tap - CENTRE_TAP : CENTRE_TAP - tap);
    return half ? SEED_HALF_TAPS[reach] : SEED_TAPS[reach];
  endfunction

  // orientation turned on by the steps of the acquisition register
  function automatic seed_orientation_e turned(seed_orientation_e from, seed_orientation_e steps);
    logic [2:0] index;
    index = 3'(from) + 3'(steps);
    return seed_orientation_e'(index >= 3'd3 ? 2'(index - 3'd3) : 2'(index));
  endfunction

  // shift that leaves the largest of the ORed values in width bits
  function automatic int unsigned norm_shift(logic [FOURTH_SUM_W-1:0] ored, int unsigned width);
    int unsigned shift;
    shift = 0;
    for (int unsigned bit_index = 0; bit_index < FOURTH_SUM_W; bit_index++) begin
      if (ored[bit_index] && bit_index >= width) shift = bit_index + 1 - width;
    end
    return shift;
  endfunction

  function automatic coef_value_t round_scaled(scaled_t value);
    return COEF_W'((value + scaled_t'(PHASOR_ONE / 2)) >>> $clog2(PHASOR_ONE));
  endfunction

  // samples of the used lanes
  sample_t [POLS-1:0][2*SEED_LANES-1:0] sample_q;
  logic [FOURTH_STAGES-1:0] take_q;
  logic [FOURTH_STAGES-1:0] restart_q;

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int index = 0; index < 2 * SEED_LANES; index++) begin
        sample_q[pol][index] <= sample_i[pol][FIRST_SAMPLE+index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
      restart_q <= '0;
    end else if (srst_i) begin
      take_q <= '0;
      restart_q <= '0;
    end else begin
      take_q <= {take_q[FOURTH_STAGES-2:0], valid_i && estimate_i};
      restart_q <= {restart_q[FOURTH_STAGES-2:0], restart_i};
    end
  end

  // lag-one products x[n]·conj(x[n-1])
  products_t [POLS-1:0][SEED_PAIRS-1:0] product_q;
  logic [TERMS-1:0][BEAT_W-1:0] term_re_q;
  logic [TERMS-1:0][BEAT_W-1:0] term_im_q;

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int pair = 0; pair < SEED_PAIRS; pair++) begin
        product_q[pol][pair].re_re <= sample_q[pol][pair+1].re * sample_q[pol][pair].re;
        product_q[pol][pair].im_im <= sample_q[pol][pair+1].im * sample_q[pol][pair].im;
        product_q[pol][pair].im_re <= sample_q[pol][pair+1].im * sample_q[pol][pair].re;
        product_q[pol][pair].re_im <= sample_q[pol][pair+1].re * sample_q[pol][pair].im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int pair = 0; pair < SEED_PAIRS; pair++) begin
        term_re_q[pol*SEED_PAIRS+pair] <= BEAT_W'(product_q[pol][pair].re_re) +
            BEAT_W'(product_q[pol][pair].im_im);
        term_im_q[pol*SEED_PAIRS+pair] <= BEAT_W'(product_q[pol][pair].im_re) -
            BEAT_W'(product_q[pol][pair].re_im);
      end
    end
  end

  beat_sum_t beat_re;
  beat_sum_t beat_im;

  mkb_adder_tree #(
      .INPUTS(TERMS),
      .WIDTH (BEAT_W)
  ) u_tree_re (
      .clk_i (clk_i),
      .term_i(term_re_q),
      .sum_o (beat_re)
  );

  mkb_adder_tree #(
      .INPUTS(TERMS),
      .WIDTH (BEAT_W)
  ) u_tree_im (
      .clk_i (clk_i),
      .term_i(term_im_q),
      .sum_o (beat_im)
  );

  // sum over the estimate
  sum_t sum_re_q;
  sum_t sum_im_q;
  sum_t kept_re;
  sum_t kept_im;
  logic take;
  logic restart;

  assign take = take_q[CONTROL_STAGES-1];
  assign restart = restart_q[CONTROL_STAGES-1];

  always_comb begin
    kept_re = sum_re_q;
    kept_im = sum_im_q;
    if (restart) begin
      kept_re = '0;
      kept_im = '0;
    end else if (halve(sum_re_q, sum_im_q)) begin
      kept_re = sum_re_q >>> 1;
      kept_im = sum_im_q >>> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (srst_i) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (take) begin
      sum_re_q <= kept_re + SEED_SUM_W'(beat_re);
      sum_im_q <= kept_im + SEED_SUM_W'(beat_im);
    end else if (restart) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end
  end

  // common shift into the angle's input width
  sum_t magnitude;
  logic [LENGTH_W-1:0] length;
  logic [SHIFT_W-1:0] shift_q;
  sum_t shift_re_q;
  sum_t shift_im_q;
  logic signed [SEED_CORDIC_W-1:0] cordic_x_q;
  logic signed [SEED_CORDIC_W-1:0] cordic_y_q;
  logic cordic_valid_q;

  assign magnitude = (sum_re_q[SEED_SUM_W-1] ? ~sum_re_q : sum_re_q) |
      (sum_im_q[SEED_SUM_W-1] ? ~sum_im_q : sum_im_q);

  always_comb begin
    length = '0;
    for (int bit_index = 0; bit_index < SEED_SUM_W; bit_index++) begin
      if (magnitude[bit_index]) length = LENGTH_W'(bit_index + 1);
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= length > LENGTH_W'(SEED_CORDIC_W - 1) ?
        SHIFT_W'(length - LENGTH_W'(SEED_CORDIC_W - 1)) : '0;
    shift_re_q <= sum_re_q;
    shift_im_q <= sum_im_q;
    cordic_x_q <= SEED_CORDIC_W'(shift_re_q >>> shift_q);
    cordic_y_q <= SEED_CORDIC_W'(shift_im_q >>> shift_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_valid_q <= 1'b0;
    end else begin
      cordic_valid_q <= shift_re_q != '0 || shift_im_q != '0;
    end
  end

  // angle of the sum, a zero sum leaves the seed unshifted
  logic angle_valid;
  logic [SEED_ANGLE_W-1:0] angle;

  mkb_cordic #(
      .IN_W   (SEED_CORDIC_W),
      .ANGLE_W(SEED_ANGLE_W),
      .LATENCY(CORDIC_LATENCY)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid_q),
      .x_i    (cordic_x_q),
      .y_i    (cordic_y_q),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  // phasor of the angle times each distance from the centre tap
  logic [CENTRE_TAP:1][SEED_PHASE_W-1:0] phase_q;
  phasor_t [CENTRE_TAP:1] phasor;

  for (genvar distance = 1; distance <= CENTRE_TAP; distance++) begin : g_distance
    logic [TURN_W-1:0] turn;

    assign turn = angle_valid ? TURN_W'(angle) * TURN_W'(distance) : '0;

    always_ff @(posedge clk_i) begin
      phase_q[distance] <= SEED_PHASE_W'((turn + TURN_W'(1 << (SEED_ANGLE_W - SEED_PHASE_W - 1)))
                                           >> (SEED_ANGLE_W - SEED_PHASE_W));
    end

    mkb_phasor_rom #(
        .PHASE_W(SEED_PHASE_W),
        .LATENCY(2)
    ) u_rom (
        .clk_i   (clk_i),
        .phase_i (phase_q[distance]),
        .phasor_o(phasor[distance])
    );
  end

  // Coefficients are taken only once the pipeline holds sums from after the
  // last reset, so a seed is never built from a stale or unknown angle.
  logic [READY_W-1:0] ready_q;
  coef_value_t [NTAPS-1:0] seed_re_q;
  coef_value_t [NTAPS-1:0] seed_im_q;
  coef_value_t [NTAPS-1:0] half_re_q;
  coef_value_t [NTAPS-1:0] half_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (srst_i) begin
      ready_q <= '0;
    end else if (ready_q != READY) begin
      ready_q <= ready_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < NTAPS; tap++) begin
        seed_re_q[tap] <= COEF_W'(seed_tap(tap, 1'b0));
        seed_im_q[tap] <= '0;
        half_re_q[tap] <= COEF_W'(seed_tap(tap, 1'b1));
        half_im_q[tap] <= '0;
      end
    end else if (srst_i) begin
      for (int tap = 0; tap < NTAPS; tap++) begin
        seed_re_q[tap] <= COEF_W'(seed_tap(tap, 1'b0));
        seed_im_q[tap] <= '0;
        half_re_q[tap] <= COEF_W'(seed_tap(tap, 1'b1));
        half_im_q[tap] <= '0;
      end
    end else if (ready_q == READY) begin
      for (int reach = 1; reach <= CENTRE_TAP; reach++) begin
        seed_re_q[CENTRE_TAP+reach] <= round_scaled(
            scaled_t'(SEED_TAPS[reach]) * scaled_t'(phasor[reach].re)
        );
        seed_im_q[CENTRE_TAP+reach] <= round_scaled(
            scaled_t'(SEED_TAPS[reach]) * scaled_t'(phasor[reach].im)
        );
        seed_re_q[CENTRE_TAP-reach] <= round_scaled(
            scaled_t'(SEED_TAPS[reach]) * scaled_t'(phasor[reach].re)
        );
        seed_im_q[CENTRE_TAP-reach] <= round_scaled(
            -scaled_t'(SEED_TAPS[reach]) * scaled_t'(phasor[reach].im)
        );
        half_re_q[CENTRE_TAP+reach] <= round_scaled(
            scaled_t'(SEED_HALF_TAPS[reach]) * scaled_t'(phasor[reach].re)
        );
        half_im_q[CENTRE_TAP+reach] <= round_scaled(
            scaled_t'(SEED_HALF_TAPS[reach]) * scaled_t'(phasor[reach].im)
        );
        half_re_q[CENTRE_TAP-reach] <= round_scaled(
            scaled_t'(SEED_HALF_TAPS[reach]) * scaled_t'(phasor[reach].re)
        );
        half_im_q[CENTRE_TAP-reach] <= round_scaled(
            -scaled_t'(SEED_HALF_TAPS[reach]) * scaled_t'(phasor[reach].im)
        );
      end
    end
  end

  // The fourth moments take more lanes than the offset estimate at the large
  // build, whose TIMING holds too few beats for four.
  sample_t [POLS-1:0][ROW_TERMS-1:0] fourth_sample_q;

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int index = 0; index < ROW_TERMS; index++) begin
        fourth_sample_q[pol][index] <= sample_i[pol][FOURTH_FIRST+index];
      end
    end
  end

  // first rows of the three orientations, x, x - y and x - jy, the diagonal
  // one doubled in power to match the others
  row_sample_t [ROWS-1:0][ROW_TERMS-1:0] row_q;
  logic [ROWS-1:0][ROW_TERMS-1:0][ROW_POWER_W-1:0] square_re_q;
  logic [ROWS-1:0][ROW_TERMS-1:0][ROW_POWER_W-1:0] square_im_q;
  logic [ROWS-1:0][ROW_TERMS-1:0][LEVEL_W-1:0] level_q;
  logic [ROWS-1:0][ROW_TERMS-1:0][FOURTH_BEAT_W-1:0] fourth_term_q;
  logic [ROWS-1:0][ROW_TERMS-1:0][POWER_BEAT_W-1:0] power_term_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < ROW_TERMS; index++) begin
      row_q[SEED_DIAGONAL][index].re <= ROW_W'(fourth_sample_q[POL_X][index].re);
      row_q[SEED_DIAGONAL][index].im <= ROW_W'(fourth_sample_q[POL_X][index].im);
      row_q[SEED_REAL][index].re <= ROW_W'(fourth_sample_q[POL_X][index].re) -
          ROW_W'(fourth_sample_q[POL_Y][index].re);
      row_q[SEED_REAL][index].im <= ROW_W'(fourth_sample_q[POL_X][index].im) -
          ROW_W'(fourth_sample_q[POL_Y][index].im);
      row_q[SEED_COMPLEX][index].re <= ROW_W'(fourth_sample_q[POL_X][index].re) +
          ROW_W'(fourth_sample_q[POL_Y][index].im);
      row_q[SEED_COMPLEX][index].im <= ROW_W'(fourth_sample_q[POL_X][index].im) -
          ROW_W'(fourth_sample_q[POL_Y][index].re);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int index = 0; index < ROW_TERMS; index++) begin
        square_re_q[row][index] <= row_q[row][index].re * row_q[row][index].re;
        square_im_q[row][index] <= row_q[row][index].im * row_q[row][index].im;
      end
    end
  end

  // |u|^2 >> POWER_SHIFT, then its square
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int index = 0; index < ROW_TERMS; index++) begin
        if (row == int'(SEED_DIAGONAL)) begin
          level_q[row][index] <= LEVEL_W'((square_re_q[row][index] + square_im_q[row][index])
                                          >> (POWER_SHIFT - 1));
        end else begin
          level_q[row][index] <= LEVEL_W'((square_re_q[row][index] + square_im_q[row][index])
                                          >> POWER_SHIFT);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int index = 0; index < ROW_TERMS; index++) begin
        fourth_term_q[row][index] <= level_q[row][index] * level_q[row][index];
        power_term_q[row][index]  <= POWER_BEAT_W'(level_q[row][index]);
      end
    end
  end

  logic [ROWS-1:0][FOURTH_BEAT_W-1:0] fourth_beat;
  logic [ROWS-1:0][ POWER_BEAT_W-1:0] power_beat;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    mkb_adder_tree #(
        .INPUTS(ROW_TERMS),
        .WIDTH (FOURTH_BEAT_W)
    ) u_tree_fourth (
        .clk_i (clk_i),
        .term_i(fourth_term_q[row]),
        .sum_o (fourth_beat[row])
    );

    mkb_adder_tree #(
        .INPUTS(ROW_TERMS),
        .WIDTH (POWER_BEAT_W)
    ) u_tree_power (
        .clk_i (clk_i),
        .term_i(power_term_q[row]),
        .sum_o (power_beat[row])
    );
  end

  // fourth-moment and power sums, halved together so that the ratios keep
  // their order
  fourth_sum_t [ROWS-1:0] fourth_q;
  fourth_sum_t [ROWS-1:0] fourth_kept;
  power_sum_t [ROWS-1:0] power_q;
  power_sum_t [ROWS-1:0] power_kept;
  logic fourth_take;
  logic fourth_restart;
  logic fourth_halve;

  assign fourth_take = take_q[FOURTH_STAGES-1];
  assign fourth_restart = restart_q[FOURTH_STAGES-1];

  always_comb begin
    fourth_halve = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      fourth_halve |= fourth_q[row][FOURTH_SUM_W-1:FOURTH_SUM_W-2] != '0;
      fourth_halve |= power_q[row][POWER_SUM_W-1:POWER_SUM_W-2] != '0;
    end
    for (int row = 0; row < ROWS; row++) begin
      if (fourth_restart) begin
        fourth_kept[row] = '0;
        power_kept[row]  = '0;
      end else if (fourth_halve) begin
        fourth_kept[row] = fourth_q[row] >> 1;
        power_kept[row]  = power_q[row] >> 1;
      end else begin
        fourth_kept[row] = fourth_q[row];
        power_kept[row]  = power_q[row];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fourth_q <= '0;
      power_q  <= '0;
    end else if (srst_i) begin
      fourth_q <= '0;
      power_q  <= '0;
    end else if (fourth_take) begin
      for (int row = 0; row < ROWS; row++) begin
        fourth_q[row] <= fourth_kept[row] + FOURTH_SUM_W'(fourth_beat[row]);
        power_q[row]  <= power_kept[row] + POWER_SUM_W'(power_beat[row]);
      end
    end else if (fourth_restart) begin
      fourth_q <= '0;
      power_q  <= '0;
    end
  end

  // Rows of unequal power, as polarization-dependent loss makes them, are
  // compared by F / P^2, so that a weak row does not win on its power alone.
  // Each set of three sums takes one common shift, which keeps the ratios.
  fourth_sum_t [ROWS-1:0] fourth_held_q;
  power_sum_t [ROWS-1:0] power_held_q;
  logic [FOURTH_SHIFT_W-1:0] fourth_shift_q;
  logic [POWER_SHIFT_W-1:0] power_shift_q;
  logic [ROWS-1:0][FOURTH_NORM_W-1:0] fourth_norm_q;
  logic [ROWS-1:0][POWER_NORM_W-1:0] power_norm_q;
  logic [ROWS-1:0][FOURTH_NORM_W-1:0] fourth_wait_q;
  logic [ROWS-1:0][SQUARE_NORM_W-1:0] square_norm_q;
  logic [CROSS_W-1:0] real_diagonal_q;
  logic [CROSS_W-1:0] diagonal_real_q;
  logic [CROSS_W-1:0] complex_diagonal_q;
  logic [CROSS_W-1:0] diagonal_complex_q;
  logic [CROSS_W-1:0] complex_real_q;
  logic [CROSS_W-1:0] real_complex_q;
  logic [2*POWER_NORM_W-1:0] power_square[ROWS];
  fourth_sum_t fourth_ored;
  fourth_sum_t power_ored;

  always_comb begin
    fourth_ored = '0;
    power_ored  = '0;
    for (int row = 0; row < ROWS; row++) begin
      fourth_ored |= fourth_q[row];
      power_ored |= FOURTH_SUM_W'(power_q[row]);
      power_square[row] = power_norm_q[row] * power_norm_q[row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fourth_held_q <= '0;
      power_held_q <= '0;
      fourth_shift_q <= '0;
      power_shift_q <= '0;
      fourth_norm_q <= '0;
      power_norm_q <= '0;
      fourth_wait_q <= '0;
      square_norm_q <= '0;
      real_diagonal_q <= '0;
      diagonal_real_q <= '0;
      complex_diagonal_q <= '0;
      diagonal_complex_q <= '0;
      complex_real_q <= '0;
      real_complex_q <= '0;
    end else if (srst_i) begin
      fourth_held_q <= '0;
      power_held_q <= '0;
      fourth_shift_q <= '0;
      power_shift_q <= '0;
      fourth_norm_q <= '0;
      power_norm_q <= '0;
      fourth_wait_q <= '0;
      square_norm_q <= '0;
      real_diagonal_q <= '0;
      diagonal_real_q <= '0;
      complex_diagonal_q <= '0;
      diagonal_complex_q <= '0;
      complex_real_q <= '0;
      real_complex_q <= '0;
    end else begin
      // common shifts
      fourth_held_q  <= fourth_q;
      power_held_q   <= power_q;
      fourth_shift_q <= FOURTH_SHIFT_W'(norm_shift(fourth_ored, FOURTH_NORM_W));
      power_shift_q  <= POWER_SHIFT_W'(norm_shift(power_ored, POWER_NORM_W));

      // normalized sums
      for (int row = 0; row < ROWS; row++) begin
        fourth_norm_q[row] <= FOURTH_NORM_W'(fourth_held_q[row] >> fourth_shift_q);
        power_norm_q[row]  <= POWER_NORM_W'(power_held_q[row] >> power_shift_q);
      end

      // squared powers
      for (int row = 0; row < ROWS; row++) begin
        fourth_wait_q[row] <= fourth_norm_q[row];
        square_norm_q[row] <= SQUARE_NORM_W'(power_square[row] >> (2 * POWER_NORM_W - SQUARE_NORM_W));
      end

      // cross products
      real_diagonal_q <= fourth_wait_q[SEED_REAL] * square_norm_q[SEED_DIAGONAL];
      diagonal_real_q <= fourth_wait_q[SEED_DIAGONAL] * square_norm_q[SEED_REAL];
      complex_diagonal_q <= fourth_wait_q[SEED_COMPLEX] * square_norm_q[SEED_DIAGONAL];
      diagonal_complex_q <= fourth_wait_q[SEED_DIAGONAL] * square_norm_q[SEED_COMPLEX];
      complex_real_q <= fourth_wait_q[SEED_COMPLEX] * square_norm_q[SEED_REAL];
      real_complex_q <= fourth_wait_q[SEED_REAL] * square_norm_q[SEED_COMPLEX];
    end
  end

  // orientation of the smallest ratio, the earlier one on a tie
  logic real_below_diagonal_q;
  logic complex_below_diagonal_q;
  logic complex_below_real_q;
  seed_orientation_e best_q;
  seed_orientation_e orientation;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      real_below_diagonal_q <= 1'b0;
      complex_below_diagonal_q <= 1'b0;
      complex_below_real_q <= 1'b0;
      best_q <= SEED_DIAGONAL;
    end else if (srst_i) begin
      real_below_diagonal_q <= 1'b0;
      complex_below_diagonal_q <= 1'b0;
      complex_below_real_q <= 1'b0;
      best_q <= SEED_DIAGONAL;
    end else begin
      real_below_diagonal_q <= real_diagonal_q < diagonal_real_q;
      complex_below_diagonal_q <= complex_diagonal_q < diagonal_complex_q;
      complex_below_real_q <= complex_real_q < real_complex_q;
      if (complex_below_diagonal_q && complex_below_real_q) best_q <= SEED_COMPLEX;
      else if (real_below_diagonal_q) best_q <= SEED_REAL;
      else best_q <= SEED_DIAGONAL;
    end
  end

  assign orientation = turned(best_q, orientation_i);
  assign best_o = best_q;

  // orientation of the rows
  always_comb begin
    seed_o = '0;
    for (int tap = 0; tap < NTAPS; tap++) begin
      case (orientation)
        SEED_REAL: begin
          seed_o[FILT_XX][tap].re = TAP_W'(half_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XX][tap].im = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XY][tap].re = -(TAP_W'(half_re_q[tap]) <<< TAP_FRAC);
          seed_o[FILT_XY][tap].im = -(TAP_W'(half_im_q[tap]) <<< TAP_FRAC);
          seed_o[FILT_YX][tap].re = TAP_W'(half_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YX][tap].im = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YY][tap].re = TAP_W'(half_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YY][tap].im = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
        end
        SEED_COMPLEX: begin
          seed_o[FILT_XX][tap].re = TAP_W'(half_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XX][tap].im = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XY][tap].re = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XY][tap].im = -(TAP_W'(half_re_q[tap]) <<< TAP_FRAC);
          seed_o[FILT_YX][tap].re = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YX][tap].im = -(TAP_W'(half_re_q[tap]) <<< TAP_FRAC);
          seed_o[FILT_YY][tap].re = TAP_W'(half_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YY][tap].im = TAP_W'(half_im_q[tap]) <<< TAP_FRAC;
        end
        default: begin
          seed_o[FILT_XX][tap].re = TAP_W'(seed_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_XX][tap].im = TAP_W'(seed_im_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YY][tap].re = TAP_W'(seed_re_q[tap]) <<< TAP_FRAC;
          seed_o[FILT_YY][tap].im = TAP_W'(seed_im_q[tap]) <<< TAP_FRAC;
        end
      endcase
    end
  end

  `MKB_ASSERT_INIT(lanes_hold_seed_lanes, LANES >= SEED_LANES)
  `MKB_ASSERT_INIT(lanes_hold_fourth_lanes, LANES >= FOURTH_LANES)
  `MKB_ASSERT_INIT(beat_fits_sum, BEAT_W <= SEED_SUM_W - 2)
  `MKB_ASSERT(restart_clears, $past(restart && !take && !srst_i)
                              |-> sum_re_q == '0 && sum_im_q == '0, clk_i, rst_ni)
  `MKB_ASSERT_INIT(fourth_beat_fits_sum, FOURTH_BEAT_W <= FOURTH_SUM_W - 2)
  `MKB_ASSERT_INIT(power_beat_fits_sum, POWER_BEAT_W <= POWER_SUM_W - 2)
  `MKB_ASSERT_INIT(power_fits_ored, POWER_SUM_W <= FOURTH_SUM_W)
  `MKB_ASSERT(fourth_restart_clears, $past(fourth_restart && !fourth_take && !srst_i)
                                     |-> fourth_q == '0 && power_q == '0, clk_i, rst_ni)
  `MKB_ASSERT(best_is_orientation, best_q != 2'd3, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(control_known, {valid_i, estimate_i, restart_i, orientation_i}, clk_i, rst_ni)

endmodule
