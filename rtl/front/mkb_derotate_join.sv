`include "mkb_assert.svh"

module mkb_derotate_join
  import mkb_pkg::*;
(
    input  logic                  clk_i,
    input  derotate_halves_beat_t halves_i,
    output sym_beat_t             sym_o
);

  localparam int unsigned SUM_W = SYM_W + PHASOR_W + 1;
  localparam int unsigned SHIFT = $clog2(PHASOR_ONE);
  localparam int unsigned HALF_W = PHASOR_W / 2;

  typedef logic signed [SYM_W-1:0] component_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);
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

  // halves joined with the rounding constant, then the clamp
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      derotate_halves_t halves;
      sum_t sum_re;
      sum_t sum_im;
      sym_t result_q;

      assign halves = halves_i[pol][lane];
      assign sum_re = (sum_t'(halves.re_high) <<< HALF_W) + sum_t'(halves.re_low) + ROUND;
      assign sum_im = (sum_t'(halves.im_high) <<< HALF_W) + sum_t'(halves.im_low) + ROUND;

      always_ff @(posedge clk_i) begin
        result_q.re <= saturate(sum_re);
        result_q.im <= saturate(sum_im);
      end

      assign sym_o[pol][lane] = result_q;
    end
  end

endmodule
