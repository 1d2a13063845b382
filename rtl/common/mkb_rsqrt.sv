`include "mkb_assert.svh"

module mkb_rsqrt #(
    parameter int unsigned IN_W = 32,
    parameter int unsigned LATENCY = 8,
    parameter int unsigned COPIES = 1,
    localparam int unsigned OUT_W = 16,
    localparam int unsigned SHIFT_W = $clog2(IN_W / 2 + 1)
) (
    input  logic                          clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          valid_i,
    input  logic [   IN_W-1:0]            x_i,
    output logic                          valid_o,
    output logic [ COPIES-1:0][OUT_W-1:0] mantissa_o,
    output logic [SHIFT_W-1:0]            shift_o
);

  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned SEED_ENTRIES = 1 << SEED_INDEX_W;
  localparam int unsigned SEED_FIRST = SEED_ENTRIES / 4;
  localparam int unsigned UNIT_FRAC = OUT_W - 2;
  localparam int unsigned SQUARE_SHIFT = OUT_W - 1;
  localparam int unsigned PRODUCT_W = 2 * OUT_W;
  localparam int unsigned CORRECTION_W = PRODUCT_W + 1;
  localparam int unsigned CORRECTION_SHIFT = UNIT_FRAC;
  localparam int unsigned STEP_W = OUT_W + 2;
  localparam int unsigned RESULT_W = OUT_W + STEP_W + 1;
  localparam int unsigned RESULT_SHIFT = OUT_W;
  localparam int unsigned BYTE_W = OUT_W / 2;
  localparam int unsigned HALF_PRODUCT_W = OUT_W + BYTE_W;
  localparam int unsigned HALF_RESULT_W = BYTE_W + STEP_W + 1;
  localparam logic [CORRECTION_W-1:0] THREE = CORRECTION_W'(3) << (PRODUCT_W - 3);

  typedef logic [OUT_W-1:0] seed_t;
  typedef seed_t seed_table_t[SEED_ENTRIES];

  `MKB_ASSERT_INIT(latency_matches, LATENCY == 8)
  `MKB_ASSERT_INIT(input_width_even, IN_W % 2 == 0 && IN_W >= OUT_W)

  // integer square root, rounded down
  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned bit_value;
    longint unsigned rest;
    root = 0;
    rest = value;
    bit_value = 64'd1 << 62;
    while (bit_value > value) begin
      bit_value = bit_value >> 2;
    end
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest = rest - (root + bit_value);
        root = (root >> 1) + bit_value;
      end else begin
        root = root >> 1;
      end
      bit_value = bit_value >> 2;
    end
    return root;
  endfunction

  // seed: round(2^14 / sqrt((i + 1/2) / 64)) for the normalized indices
  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    longint unsigned numerator;
    for (int unsigned i = 0; i < SEED_ENTRIES; i++) begin
      if (i < SEED_FIRST) begin
        table_value[i] = '0;
      end else begin
        numerator = (64'd1 << (2 * UNIT_FRAC + SEED_INDEX_W + 3)) / longint'(2 * i + 1);
        table_value[i] = OUT_W'((isqrt(numerator) + 1) >> 1);
      end
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = seed_table();

  // The rounded square of each seed is a table of its own, so the Newton
  // step needs no multiplier for y0^2.
  function automatic seed_table_t seed_square_table();
    seed_table_t table_value;
    longint unsigned square;
    for (int unsigned i = 0; i < SEED_ENTRIES; i++) begin
      square = longint'(SEED[i]) * longint'(SEED[i]);
      table_value[i] = OUT_W'((square + (64'd1 << (SQUARE_SHIFT - 1))) >> SQUARE_SHIFT);
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED_SQUARE = seed_square_table();

  // valid and zero flags
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // normalize by an even shift
  logic [SHIFT_W-1:0] half_zeros;

  always_comb begin
    half_zeros = SHIFT_W'(IN_W / 2);
    for (int pair = 0; pair < IN_W / 2; pair++) begin
      if (x_i[IN_W-1-2*pair] || x_i[IN_W-2-2*pair]) begin
        half_zeros = SHIFT_W'(pair);
        break;
      end
    end
  end

  logic [OUT_W-1:0] normal_q;
  logic [SHIFT_W-1:0] shift_q[LATENCY];
  logic zero_q[LATENCY];

  always_ff @(posedge clk_i) begin
    normal_q   <= OUT_W'((x_i << (2 * half_zeros)) >> (IN_W - OUT_W));
    shift_q[0] <= half_zeros;
    zero_q[0]  <= (x_i == '0);
    for (int stage = 1; stage < LATENCY; stage++) begin
      shift_q[stage] <= shift_q[stage-1];
      zero_q[stage]  <= zero_q[stage-1];
    end
  end

  // seed and the top bits of the normalized input
  seed_t seed_q[5];
  logic [OUT_W-1:0] unit_q[3];

  always_ff @(posedge clk_i) begin
    seed_q[0] <= SEED[normal_q[OUT_W-1-:SEED_INDEX_W]];
    unit_q[0] <= normal_q;
    for (int stage = 1; stage < 5; stage++) begin
      seed_q[stage] <= seed_q[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      unit_q[stage] <= unit_q[stage-1];
    end
  end

  // one Newton step: g = y0 * (3 - u * y0^2) / 2
  logic [OUT_W-1:0] square_rounded_q;
  logic [HALF_PRODUCT_W-1:0] product_high_q;
  logic [HALF_PRODUCT_W-1:0] product_low_q;
  logic signed [CORRECTION_W-1:0] correction;
  logic signed [STEP_W-1:0] step_q;
  logic signed [HALF_RESULT_W-1:0] result_high_q;
  logic signed [HALF_RESULT_W-1:0] result_low_q;
  logic signed [RESULT_W-1:0] result;

  // u * q is split at the byte of q, so that a stage holds two products of
  // 16 x 8 bits, and the halves are subtracted in one sum.
  assign correction = $signed(
      THREE + CORRECTION_W'(1 << (CORRECTION_SHIFT - 1))
  ) - $signed(
      CORRECTION_W'(product_high_q) << BYTE_W
  ) - $signed(
      CORRECTION_W'(product_low_q)
  );

  always_ff @(posedge clk_i) begin
    square_rounded_q <= SEED_SQUARE[unit_q[1][OUT_W-1-:SEED_INDEX_W]];
    product_high_q <= unit_q[2] * square_rounded_q[OUT_W-1:BYTE_W];
    product_low_q <= unit_q[2] * square_rounded_q[BYTE_W-1:0];
    step_q <= STEP_W'(correction >>> CORRECTION_SHIFT);
    result_high_q <= $signed({1'b0, seed_q[4][OUT_W-1:BYTE_W]}) * step_q;
    result_low_q <= $signed({1'b0, seed_q[4][BYTE_W-1:0]}) * step_q;
  end

  // The product y0 * h is split at the byte of the seed, so that a stage
  // holds two products of 9 x 18 bits, and the halves are added with the
  // rounding constant in one sum.
  assign result = ((RESULT_W'(result_high_q) <<< BYTE_W) + RESULT_W'(result_low_q)
      + RESULT_W'(1 << (RESULT_SHIFT - 1))) >>> RESULT_SHIFT;

  logic [OUT_W-1:0] mantissa;

  always_comb begin
    if (zero_q[LATENCY-2] || result < 0) begin
      mantissa = '0;
    end else if (result > RESULT_W'({OUT_W{1'b1}})) begin
      mantissa = '1;
    end else begin
      mantissa = OUT_W'(result);
    end
  end

  // Each reader takes a copy of its own, so that a bit drives one multiplier.
  // keep stops synthesis from joining the copies.
  (* keep *) logic [COPIES-1:0][OUT_W-1:0] mantissa_q;

  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      mantissa_q[copy] <= mantissa;
    end
  end

  for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy_check
    `MKB_ASSERT(mantissa_copies_equal, mantissa_q[copy] === mantissa_q[0], clk_i, rst_ni)
  end

  assign mantissa_o = mantissa_q;
  assign shift_o = shift_q[LATENCY-1];

  `MKB_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `MKB_ASSERT(output_known, valid_o |-> !$isunknown({mantissa_o, shift_o}), clk_i, rst_ni)

endmodule
