`include "mkb_assert.svh"

module mkb_derotate
  import mkb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  sym_beat_t             sym_i,
    input  phasor_beat_t          phasor_i,
    output derotate_halves_beat_t halves_o
);

  localparam int unsigned HALF_W = PHASOR_W / 2;
  localparam int unsigned PARTIAL_W = SYM_W + HALF_W;
  localparam int unsigned HALF_SUM_W = PARTIAL_W + 1;

  // products of a lane, a = re and b = im of the symbol, c and s of the phasor
  localparam int unsigned AC = 0;
  localparam int unsigned BS = 1;
  localparam int unsigned BC = 2;
  localparam int unsigned AS = 3;
  localparam int unsigned PRODUCTS = 4;

  typedef logic signed [SYM_W-1:0] component_t;
  typedef logic signed [PHASOR_W-1:0] coefficient_t;
  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;

  `MKB_ASSERT_INIT(half_sum_width, HALF_SUM_W == DEROTATE_HALF_W)

  // halves of a phasor component, the upper one signed and the lower one
  // taken as a positive number
  function automatic half_t high_half(coefficient_t value);
    return half_t'(value >>> HALF_W);
  endfunction

  function automatic half_t low_half(logic [HALF_W-1:0] value);
    return half_t'({1'b0, value});
  endfunction

  // r * conj(p)
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      // The symbol and the phasor are registered again for each product, so
      // that no register bit drives more than one product. Keep stops
      // synthesis from joining the equal copies.
      (* keep *) component_t symbol_q[PRODUCTS];
      (* keep *) coefficient_t phasor_q[PRODUCTS];
      partial_t high[PRODUCTS];
      partial_t low[PRODUCTS];
      derotate_halves_t halves_q;

      // operands
      always_ff @(posedge clk_i) begin
        symbol_q[AC] <= sym_i[pol][lane].re;
        symbol_q[BS] <= sym_i[pol][lane].im;
        symbol_q[BC] <= sym_i[pol][lane].im;
        symbol_q[AS] <= sym_i[pol][lane].re;
        phasor_q[AC] <= phasor_i[pol][lane].re;
        phasor_q[BS] <= phasor_i[pol][lane].im;
        phasor_q[BC] <= phasor_i[pol][lane].re;
        phasor_q[AS] <= phasor_i[pol][lane].im;
      end

      // products split at bit 6 of the phasor, halves of equal weight summed
      for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
        assign high[index] = symbol_q[index] * high_half(phasor_q[index]);
        assign low[index]  = symbol_q[index] * low_half(phasor_q[index][HALF_W-1:0]);
      end

      always_ff @(posedge clk_i) begin
        halves_q.re_high <= half_sum_t'(high[AC]) + half_sum_t'(high[BS]);
        halves_q.re_low  <= half_sum_t'(low[AC]) + half_sum_t'(low[BS]);
        halves_q.im_high <= half_sum_t'(high[BC]) - half_sum_t'(high[AS]);
        halves_q.im_low  <= half_sum_t'(low[BC]) - half_sum_t'(low[AS]);
      end

      assign halves_o[pol][lane] = halves_q;

      // The copies hold no reset value, so they are compared once reset has
      // let go, when the clocks of the reset have loaded them.
      `MKB_ASSERT(re_copies_equal, symbol_q[AS] === symbol_q[AC], clk_i, rst_ni)
      `MKB_ASSERT(im_copies_equal, symbol_q[BC] === symbol_q[BS], clk_i, rst_ni)
      `MKB_ASSERT(cos_copies_equal, phasor_q[BC] === phasor_q[AC], clk_i, rst_ni)
      `MKB_ASSERT(sin_copies_equal, phasor_q[AS] === phasor_q[BS], clk_i, rst_ni)
    end
  end

endmodule
