`include "mkb_assert.svh"

module mkb_derotate
  import mkb_pkg::*;
(
    input  logic         clk_i,
    input  sym_beat_t    sym_i,
    input  phasor_beat_t phasor_i,
    output sym_beat_t    sym_o
);

  localparam int unsigned PRODUCT_W = SYM_W + PHASOR_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned SHIFT = $clog2(PHASOR_ONE);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SYM_W-1:0] component_t;

  localparam product_t ROUND = product_t'(1) <<< (SHIFT - 1);
  localparam component_t COMPONENT_MAX = component_t'((1 << (SYM_W - 1)) - 1);
  localparam component_t COMPONENT_MIN = component_t'(-(1 << (SYM_W - 1)));

  `MKB_ASSERT_INIT(phasor_one_power_of_two, PHASOR_ONE == (1 << SHIFT))

  function automatic component_t saturate(sum_t value);
    sum_t shifted = value >>> SHIFT;
    if (shifted > sum_t'(COMPONENT_MAX)) begin
      return COMPONENT_MAX;
    end else if (shifted < sum_t'(COMPONENT_MIN)) begin
      return COMPONENT_MIN;
    end
    return component_t'(shifted);
  endfunction

  // r * conj(p), products with the rounding constant folded in
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      product_t product_rc_q;
      product_t product_is_q;
      product_t product_ic_q;
      product_t product_rs_q;
      sym_t result_q;

      always_ff @(posedge clk_i) begin
        product_rc_q <= product_t'(sym_i[pol][lane].re) * product_t'(phasor_i[pol][lane].re) + ROUND;
        product_is_q <= product_t'(sym_i[pol][lane].im) * product_t'(phasor_i[pol][lane].im);
        product_ic_q <= product_t'(sym_i[pol][lane].im) * product_t'(phasor_i[pol][lane].re) + ROUND;
        product_rs_q <= product_t'(sym_i[pol][lane].re) * product_t'(phasor_i[pol][lane].im);
      end

      always_ff @(posedge clk_i) begin
        result_q.re <= saturate(sum_t'(product_rc_q) + sum_t'(product_is_q));
        result_q.im <= saturate(sum_t'(product_ic_q) - sum_t'(product_rs_q));
      end

      assign sym_o[pol][lane] = result_q;
    end
  end

endmodule
