`include "mkb_assert.svh"

module mkb_cpr_normalize
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic           clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           valid_i,
    input  vsum_t          v_i,
    input  logic    [15:0] floor_i,
    output phasor_t        phasor_o,
    output logic           hold_o
);

  localparam int unsigned SHIFT_W = $clog2(NORM_SQ_W / 2 + 1);
  localparam int unsigned FLOOR_SHIFT_W = $clog2(FLOOR_SHIFT + 2 * NORM_MSB + 1);
  localparam int unsigned SCALED_W = NORM_W + RSQRT_OUT_W + 1;
  localparam int unsigned MANTISSA_BYTE_W = RSQRT_OUT_W / 2;
  localparam int unsigned SCALED_HALF_W = NORM_W + MANTISSA_BYTE_W + 1;
  localparam int unsigned DELAY = RSQRT_LATENCY;

  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [MSB_W-1:0] msb_t;
  typedef logic signed [SCALED_HALF_W-1:0] scaled_half_t;
  typedef logic signed [MANTISSA_BYTE_W:0] byte_t;

  // one byte of the mantissa as a positive signed operand
  function automatic byte_t byte_of(logic [RSQRT_OUT_W-1:0] value, int unsigned index);
    return byte_t'({1'b0, value[index*MANTISSA_BYTE_W+:MANTISSA_BYTE_W]});
  endfunction

  `MKB_ASSERT_INIT(latency_matches, NORMALIZE_LATENCY == 4 + RSQRT_LATENCY + 2)

  // largest set bit of either component
  logic [V_W-1:0] magnitude_re;
  logic [V_W-1:0] magnitude_im;
  logic [V_W-1:0] magnitude;
  msb_t msb;

  assign magnitude_re = v_i.re[V_W-1] ? V_W'(-v_i.re) : V_W'(v_i.re);
  assign magnitude_im = v_i.im[V_W-1] ? V_W'(-v_i.im) : V_W'(v_i.im);
  assign magnitude = magnitude_re | magnitude_im;

  always_comb begin
    msb = '0;
    for (int position = 0; position < V_W; position++) begin
      if (magnitude[position]) begin
        msb = msb_t'(position);
      end
    end
  end

  vsum_t v_q;
  msb_t  msb_q [3];
  logic  zero_q[3];

  always_ff @(posedge clk_i) begin
    v_q <= v_i;
    msb_q[0] <= msb;
    zero_q[0] <= (magnitude == '0);
    msb_q[1] <= msb_q[0];
    zero_q[1] <= zero_q[0];
    msb_q[2] <= msb_q[1];
    zero_q[2] <= zero_q[1];
  end

  // block shift to NORM_W bits
  norm_t norm_re_q;
  norm_t norm_im_q;

  always_ff @(posedge clk_i) begin
    if (msb_q[0] >= msb_t'(NORM_MSB)) begin
      norm_re_q <= NORM_W'(v_q.re >>> (msb_q[0] - msb_t'(NORM_MSB)));
      norm_im_q <= NORM_W'(v_q.im >>> (msb_q[0] - msb_t'(NORM_MSB)));
    end else begin
      norm_re_q <= NORM_W'(v_q.re <<< (msb_t'(NORM_MSB) - msb_q[0]));
      norm_im_q <= NORM_W'(v_q.im <<< (msb_t'(NORM_MSB) - msb_q[0]));
    end
  end

  // squared magnitude and the floor test
  logic [NORM_SQ_W-1:0] square_re_q;
  logic [NORM_SQ_W-1:0] square_im_q;
  logic [NORM_SQ_W-1:0] square_q;
  logic hold_q;
  logic [NORM_SQ_W-1:0] square_sum;
  logic [FLOOR_SHIFT_W-1:0] floor_shift;
  logic below_floor;

  always_ff @(posedge clk_i) begin
    square_re_q <= NORM_SQ_W'(norm_re_q * norm_re_q);
    square_im_q <= NORM_SQ_W'(norm_im_q * norm_im_q);
  end

  // |V|^2 < floor * 2^14 with |V|^2 = n^2 / 4^(14 - msb), exact for msb <= 14
  assign square_sum = square_re_q + square_im_q;
  assign floor_shift = FLOOR_SHIFT_W'(FLOOR_SHIFT + 2 * NORM_MSB) - FLOOR_SHIFT_W'(2 * msb_q[2]);
  assign below_floor = (msb_q[2] <= msb_t'(NORM_MSB))
      && ((floor_shift >= FLOOR_SHIFT_W'(NORM_SQ_W)) ? (floor_i != '0)
          : ((square_sum >> floor_shift) < NORM_SQ_W'(floor_i)));

  always_ff @(posedge clk_i) begin
    square_q <= square_sum;
    hold_q   <= zero_q[2] || below_floor;
  end

  // reciprocal square root, one copy of the mantissa for each component
  logic [1:0][RSQRT_OUT_W-1:0] mantissa;
  logic [SHIFT_W-1:0] shift;
  logic rsqrt_valid;
  logic valid_q[DELAY+5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < DELAY + 5; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int stage = 1; stage < DELAY + 5; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  mkb_rsqrt #(
      .IN_W   (NORM_SQ_W),
      .LATENCY(RSQRT_LATENCY),
      .COPIES (2)
  ) u_rsqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q[3]),
      .x_i       (square_q),
      .valid_o   (rsqrt_valid),
      .mantissa_o(mantissa),
      .shift_o   (shift)
  );

  // components and hold flag wait for the root
  norm_t norm_re_d[DELAY+2];
  norm_t norm_im_d[DELAY+2];
  logic hold_d[DELAY+2];

  always_ff @(posedge clk_i) begin
    norm_re_d[0] <= norm_re_q;
    norm_im_d[0] <= norm_im_q;
    hold_d[0] <= hold_q;
    for (int stage = 1; stage < DELAY + 2; stage++) begin
      norm_re_d[stage] <= norm_re_d[stage-1];
      norm_im_d[stage] <= norm_im_d[stage-1];
      hold_d[stage] <= hold_d[stage-1];
    end
  end

  // scale to a unit phasor
  // Each product is split at the byte of the mantissa, so that a stage holds
  // two 16 x 9 bit products. The next stage adds the halves and the rounding
  // constant in one sum.
  scaled_half_t scaled_re_high_q;
  scaled_half_t scaled_re_low_q;
  scaled_half_t scaled_im_high_q;
  scaled_half_t scaled_im_low_q;
  logic [SHIFT_W-1:0] shift_q;
  scaled_t rounded_re;
  scaled_t rounded_im;
  phasor_t phasor_q;
  logic [SHIFT_W:0] phasor_shift;

  always_ff @(posedge clk_i) begin
    scaled_re_high_q <= norm_re_d[DELAY+1] * byte_of(mantissa[0], 1);
    scaled_re_low_q <= norm_re_d[DELAY+1] * byte_of(mantissa[0], 0);
    scaled_im_high_q <= norm_im_d[DELAY+1] * byte_of(mantissa[1], 1);
    scaled_im_low_q <= norm_im_d[DELAY+1] * byte_of(mantissa[1], 0);
    shift_q <= shift;
  end

  assign phasor_shift = (SHIFT_W + 1)'(PHASOR_SHIFT) - (SHIFT_W + 1)'(shift_q);
  assign rounded_re = ((scaled_t'(scaled_re_high_q) <<< MANTISSA_BYTE_W) + scaled_t'(scaled_re_low_q)
      + (scaled_t'(1) <<< (phasor_shift - 1'b1))) >>> phasor_shift;
  assign rounded_im = ((scaled_t'(scaled_im_high_q) <<< MANTISSA_BYTE_W) + scaled_t'(scaled_im_low_q)
      + (scaled_t'(1) <<< (phasor_shift - 1'b1))) >>> phasor_shift;

  always_ff @(posedge clk_i) begin
    phasor_q.re <= PHASOR_W'(rounded_re);
    phasor_q.im <= PHASOR_W'(rounded_im);
  end

  assign phasor_o = phasor_q;
  assign hold_o   = hold_d[DELAY+1];

  `MKB_ASSERT(rsqrt_aligned, rsqrt_valid == valid_q[DELAY+3], clk_i, rst_ni)
  `MKB_ASSERT_NEVER(root_of_zero, valid_q[2] && !zero_q[2] && (square_sum == '0), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(
      phasor_overflow,
      valid_q[DELAY+4] && !hold_d[DELAY] && (rounded_re != scaled_t'(PHASOR_W'(rounded_re)) || rounded_im != scaled_t'(PHASOR_W'(rounded_im))),
      clk_i, rst_ni)

endmodule
