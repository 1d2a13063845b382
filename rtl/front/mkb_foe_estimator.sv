`include "mkb_assert.svh"

module mkb_foe_estimator
  import mkb_pkg::*;
#(
    localparam int unsigned PAIRS = FOE_PAIRS,
    localparam int unsigned FIRST_LANE = (PAIRS == LANES) ? 0 : 1,
    localparam int unsigned RING_LANES = FIRST_LANE + PAIRS,
    localparam int unsigned TERMS = POLS * PAIRS,
    localparam int unsigned TREE_LEVELS = $clog2(TERMS),
    localparam int unsigned CORDIC_LATENCY = 19,
    localparam int unsigned LATENCY = 11 + TREE_LEVELS + CORDIC_LATENCY,
    localparam int unsigned LEAK_W = 4,
    localparam int unsigned LEAK_COPIES = 3,
    localparam int unsigned THRESHOLD_W = 16
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      srst_i,
    input  logic                                      valid_i,
    input  logic                                      restart_i,
    input  sym_beat_t                                 sym_i,
    input  sym_t        [       POLS-1:0][ PAIRS-1:0] earlier_i,
    input  logic        [LEAK_COPIES-1:0][LEAK_W-1:0] leak_shift_i,
    input  logic        [THRESHOLD_W-1:0]             ring_inner_low_i,
    input  logic        [THRESHOLD_W-1:0]             ring_inner_high_i,
    input  logic        [THRESHOLD_W-1:0]             ring_outer_low_i,
    input  logic        [THRESHOLD_W-1:0]             ring_outer_high_i,
    input  modulation_e                               modulation_i,
    output logic                                      estimate_valid_o,
    output logic signed [      NCO_W-1:0]             estimate_o
);

  localparam int unsigned TERM_W = 19;
  localparam int unsigned POWER_W = 2 * SYM_W - 4;
  localparam int unsigned SQUARE_W = 2 * SYM_W;
  localparam int unsigned POWER_SHIFT = SQUARE_W - POWER_W;
  localparam int unsigned SUM_W = TERM_W + TREE_LEVELS;
  localparam int unsigned AVERAGE_W = 32;
  localparam int unsigned GUARD_W = AVERAGE_W - 1 - SUM_W;
  localparam int unsigned CORDIC_IN_W = 28;
  localparam int unsigned ANGLE_W = NCO_W - 2;
  localparam int unsigned TERM_DELAY = 8;
  localparam int unsigned RING_DELAY = 3;
  localparam int unsigned CONTROL_DELAY = TERM_DELAY + TREE_LEVELS + 2;
  localparam int unsigned FLUSH_W = $clog2(CORDIC_LATENCY + 1);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [AVERAGE_W-1:0] average_t;
  typedef logic signed [AVERAGE_W:0] cut_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic [RING_LANES-1:0] lane_mask_t;
  typedef lane_mask_t [POLS-1:0] beat_mask_t;
  typedef logic [PAIRS-1:0] pair_mask_t;
  typedef pair_mask_t [POLS-1:0] pair_beat_mask_t;

  `MKB_ASSERT_INIT(latency_matches, LATENCY == CONTROL_DELAY + 1 + CORDIC_LATENCY)
  `MKB_ASSERT_INIT(guard_positive, GUARD_W >= 1 && GUARD_W <= 15)
  `MKB_ASSERT_INIT(lanes_power_of_two, TERMS == (1 << TREE_LEVELS))
  `MKB_ASSERT_INIT(pairs_fit_beat, PAIRS == LANES || 2 * PAIRS == LANES)

  // The wider builds chain the pairs (k, k + 1) over the first half of the
  // beat, which needs half the multipliers of every pair. Disjoint pairs
  // would need as few but lose accuracy, because the noise of a symbol shared
  // by two pairs turns their terms in opposite directions and mostly cancels.
  pair_mask_t pair_valid;

  if (FIRST_LANE == 0) begin : g_across
    sym_t [POLS-1:0] last_sym_q;
    logic previous_valid_q;

    always_ff @(posedge clk_i) begin
      for (int pol = 0; pol < POLS; pol++) begin
        last_sym_q[pol] <= earlier_i[pol][LANES-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_valid_q <= 1'b0;
      end else if (srst_i) begin
        previous_valid_q <= 1'b0;
      end else begin
        previous_valid_q <= valid_i;
      end
    end

    // the lane 0 pair needs the beat before
    always_comb begin
      pair_valid = {PAIRS{valid_i}};
      pair_valid[0] = valid_i && !restart_i && previous_valid_q;
    end
  end else begin : g_within
    assign pair_valid = {PAIRS{valid_i}};
  end

  // symbol power
  logic [POWER_W-1:0] power[POLS][RING_LANES];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_power_pol
    for (genvar lane = 0; lane < RING_LANES; lane++) begin : g_power_lane
      square_t square_re_q;
      square_t square_im_q;
      logic [POWER_W-1:0] power_q;

      always_ff @(posedge clk_i) begin
        square_re_q <= square_t'(sym_i[pol][lane].re) * square_t'(sym_i[pol][lane].re);
        square_im_q <= square_t'(sym_i[pol][lane].im) * square_t'(sym_i[pol][lane].im);
        power_q <= POWER_W'(($unsigned(square_re_q) + $unsigned(square_im_q)) >> POWER_SHIFT);
      end

      assign power[pol][lane] = power_q;
    end
  end

  // pair terms
  term_t term_re[TERMS];
  term_t term_im[TERMS];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      localparam int unsigned LANE = FIRST_LANE + pair;

      sym_t previous;

      if (LANE == 0) begin : g_first
        assign previous = g_across.last_sym_q[pol];
      end else begin : g_next
        assign previous = earlier_i[pol][LANE-1];
      end

      mkb_foe_term u_term (
          .clk_i     (clk_i),
          .current_i (sym_i[pol][LANE]),
          .previous_i(previous),
          .term_re_o (term_re[pol*PAIRS+pair]),
          .term_im_o (term_im[pol*PAIRS+pair])
      );
    end
  end

  pair_mask_t pair_valid_q[RING_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < RING_DELAY; stage++) begin
        pair_valid_q[stage] <= '0;
      end
    end else if (srst_i) begin
      for (int stage = 0; stage < RING_DELAY; stage++) begin
        pair_valid_q[stage] <= '0;
      end
    end else begin
      pair_valid_q[0] <= pair_valid;
      for (int stage = 1; stage < RING_DELAY; stage++) begin
        pair_valid_q[stage] <= pair_valid_q[stage-1];
      end
    end
  end

  // ring selection on |r|^2 / 16
  beat_mask_t ring;
  beat_mask_t ring_q;

  function automatic logic in_range(logic [POWER_W-1:0] value, logic [THRESHOLD_W-1:0] low,
                                    logic [THRESHOLD_W-1:0] high);
    return value >= POWER_W'(low) && value <= POWER_W'(high);
  endfunction

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < RING_LANES; lane++) begin
        ring[pol][lane] = modulation_i == MOD_QPSK ||
            in_range(power[pol][lane], ring_inner_low_i, ring_inner_high_i) ||
            in_range(power[pol][lane], ring_outer_low_i, ring_outer_high_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else begin
      ring_q <= ring;
    end
  end

  // both symbols of a pair on a ring
  pair_beat_mask_t pair_ring;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_ring_pol
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_ring_pair
      localparam int unsigned LANE = FIRST_LANE + pair;

      if (LANE == 0) begin : g_first
        logic last_ring_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            last_ring_q <= 1'b0;
          end else begin
            last_ring_q <= ring_q[pol][LANES-1];
          end
        end

        assign pair_ring[pol][pair] = ring_q[pol][LANE] && last_ring_q;
      end else begin : g_next
        assign pair_ring[pol][pair] = ring_q[pol][LANE] && ring_q[pol][LANE-1];
      end
    end
  end

  // pair selection, aligned with the terms
  localparam int unsigned SELECT_DELAY = TERM_DELAY - RING_DELAY;

  pair_beat_mask_t select_q[SELECT_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < SELECT_DELAY; stage++) begin
        select_q[stage] <= '0;
      end
    end else if (srst_i) begin
      for (int stage = 0; stage < SELECT_DELAY; stage++) begin
        select_q[stage] <= '0;
      end
    end else begin
      for (int pol = 0; pol < POLS; pol++) begin
        select_q[0][pol] <= pair_valid_q[RING_DELAY-1] & pair_ring[pol];
      end
      for (int stage = 1; stage < SELECT_DELAY; stage++) begin
        select_q[stage] <= select_q[stage-1];
      end
    end
  end

  // beat sum, one add per level
  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = TERMS >> level;
    localparam int unsigned WIDTH = TERM_W + level;

    logic signed [WIDTH-1:0] node_re[COUNT];
    logic signed [WIDTH-1:0] node_im[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < COUNT; index++) begin : g_term
        logic selected;

        assign selected = select_q[SELECT_DELAY-1][index/PAIRS][index%PAIRS];
        assign node_re[index] = selected ? term_re[index] : '0;
        assign node_im[index] = selected ? term_im[index] : '0;
      end
    end else begin : g_add
      for (genvar index = 0; index < COUNT; index++) begin : g_node
        always_ff @(posedge clk_i) begin
          node_re[index] <= WIDTH'(g_level[level-1].node_re[2*index])
              + WIDTH'(g_level[level-1].node_re[2*index+1]);
          node_im[index] <= WIDTH'(g_level[level-1].node_im[2*index])
              + WIDTH'(g_level[level-1].node_im[2*index+1]);
        end
      end
    end
  end

  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = g_level[TREE_LEVELS].node_re[0];
  assign sum_im = g_level[TREE_LEVELS].node_im[0];

  // control pipeline up to the average
  logic [CONTROL_DELAY-1:0] valid_q;
  logic [CONTROL_DELAY-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else if (srst_i) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[CONTROL_DELAY-2:0], valid_i};
      restart_q <= {restart_q[CONTROL_DELAY-2:0], restart_i};
    end
  end

  // copies of the leak setting by reader
  localparam int unsigned LEAK_INPUT = 0;
  localparam int unsigned LEAK_RE = 1;
  localparam int unsigned LEAK_IM = 2;

  // input of the average, sum * 2^(GUARD_W - leak_shift) rounded
  logic [LEAK_W-1:0] leak_shift;
  average_t half_lsb;
  average_t scaled_re_q;
  average_t scaled_im_q;
  average_t input_re_q;
  average_t input_im_q;

  assign leak_shift = leak_shift_i[LEAK_INPUT];
  assign half_lsb   = (leak_shift == '0) ? '0 : average_t'(1) <<< (leak_shift - 1'b1);

  always_ff @(posedge clk_i) begin
    scaled_re_q <= (average_t'(sum_re) <<< GUARD_W) + half_lsb;
    scaled_im_q <= (average_t'(sum_im) <<< GUARD_W) + half_lsb;
    input_re_q  <= scaled_re_q >>> leak_shift;
    input_im_q  <= scaled_im_q >>> leak_shift;
  end

  // Leaky average, one shift and one add in the loop. The leak is rounded to
  // nearest by adding the bit below the cut, which the adder takes as a
  // carry, because a truncated leak pulls the average toward 45 degrees.
  // Shifting {A, 0} gives that bit beside the leak, with no index to decode.
  average_t average_re_q;
  average_t average_im_q;
  logic average_valid_q;
  logic average_valid;
  logic average_restart;
  cut_t cut_re;
  cut_t cut_im;
  average_t leak_re;
  average_t leak_im;
  logic round_re;
  logic round_im;

  assign average_valid = valid_q[CONTROL_DELAY-1];
  assign average_restart = restart_q[CONTROL_DELAY-1];
  assign cut_re = $signed({average_re_q, 1'b0}) >>> leak_shift_i[LEAK_RE];
  assign cut_im = $signed({average_im_q, 1'b0}) >>> leak_shift_i[LEAK_IM];
  assign leak_re = cut_re[AVERAGE_W:1];
  assign leak_im = cut_im[AVERAGE_W:1];
  assign round_re = cut_re[0];
  assign round_im = cut_im[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_re_q <= '0;
      average_im_q <= '0;
      average_valid_q <= 1'b0;
    end else if (srst_i) begin
      average_re_q <= '0;
      average_im_q <= '0;
      average_valid_q <= 1'b0;
    end else begin
      average_valid_q <= average_valid;
      if (average_valid && average_restart) begin
        average_re_q <= input_re_q;
        average_im_q <= input_im_q;
      end else if (average_valid) begin
        average_re_q <= average_re_q - leak_re - average_t'(round_re) + input_re_q;
        average_im_q <= average_im_q - leak_im - average_t'(round_im) + input_im_q;
      end
    end
  end

  // angle of the average, a zero vector holds the step
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;
  logic cordic_valid;
  logic angle_valid;
  logic [ANGLE_W-1:0] angle;

  assign cordic_x = average_re_q[AVERAGE_W-1-:CORDIC_IN_W];
  assign cordic_y = average_im_q[AVERAGE_W-1-:CORDIC_IN_W];
  assign cordic_valid = average_valid_q && !srst_i && (|cordic_x || |cordic_y);

  mkb_cordic #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(ANGLE_W),
      .LATENCY(CORDIC_LATENCY)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  // results of angles in flight at a software reset are dropped
  logic [FLUSH_W-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else if (srst_i) begin
      flush_q <= FLUSH_W'(CORDIC_LATENCY);
    end else if (flush_q != '0) begin
      flush_q <= flush_q - 1'b1;
    end
  end

  // the fourth-power angle divided by four
  assign estimate_valid_o = angle_valid && flush_q == '0;
  assign estimate_o = NCO_W'($signed(angle));

  localparam term_t TERM_LIMIT = term_t'(261632);

  for (genvar index = 0; index < TERMS; index++) begin : g_check
    `MKB_ASSERT(term_bounded,
                select_q[SELECT_DELAY-1][index/PAIRS][index%PAIRS]
                |-> (term_re[index] <= TERM_LIMIT && term_re[index] >= -TERM_LIMIT
                     && term_im[index] <= TERM_LIMIT && term_im[index] >= -TERM_LIMIT),
                clk_i, rst_ni)
  end

  `MKB_ASSERT(restart_is_valid, restart_i |-> valid_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(estimate_valid_known, estimate_valid_o, clk_i, rst_ni)
  `MKB_ASSERT(estimate_known, estimate_valid_o |-> !$isunknown(estimate_o), clk_i, rst_ni)

endmodule
