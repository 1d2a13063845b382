`include "mkb_assert.svh"

module mkb_frame_correlator
  import mkb_pkg::*;
  import mkb_frame_pkg::*;
#(
    localparam int unsigned WINDOW_BEATS = (LANES + PREAMBLE_LEN - 2) / LANES + 1,
    localparam int unsigned LATENCY = WINDOW_BEATS + 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             srst_i,
    input  logic                             valid_i,
    input  logic                             restart_i,
    input  quadrant_t [ POLS-1:0][LANES-1:0] quadrant_i,
    input  match_t                           detect_threshold_i,
    input  match_t                           check_threshold_i,
    output logic                             continuous_o,
    output logic      [LANES-1:0]            direct_o,
    output logic      [LANES-1:0]            swap_o,
    output logic      [LANES-1:0]            check_x_o,
    output logic      [LANES-1:0]            check_y_o,
    output quadrant_t [LANES-1:0]            hypothesis_x_o,
    output quadrant_t [LANES-1:0]            hypothesis_y_o
);

  localparam int unsigned WINDOW_SYMBOLS = WINDOW_BEATS * LANES;
  localparam int unsigned GROUP_LEN = 16;
  localparam int unsigned GROUPS = PREAMBLE_LEN / GROUP_LEN;
  localparam int unsigned GROUP_W = $clog2(GROUP_LEN) + 1;
  localparam int unsigned COUNTED = HYPOTHESES - 1;
  localparam int unsigned SUM_W = MATCH_W + 1;
  localparam int unsigned STAGES = 4;

  typedef quadrant_t [POLS-1:0][LANES-1:0] quadrant_beat_t;
  typedef logic [GROUP_W-1:0] group_count_t;
  typedef logic [SUM_W-1:0] sum_t;

  // window of quadrant decisions, entry 0 the newest beat
  quadrant_beat_t [WINDOW_BEATS-1:0] window_q;
  logic [WINDOW_BEATS-1:0] window_valid_q;
  logic [WINDOW_BEATS-2:0] window_restart_q;

  always_ff @(posedge clk_i) begin
    window_q <= {window_q[WINDOW_BEATS-2:0], quadrant_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q   <= '0;
      window_restart_q <= '0;
    end else if (srst_i) begin
      window_valid_q   <= '0;
      window_restart_q <= '0;
    end else begin
      window_valid_q   <= {window_valid_q[WINDOW_BEATS-2:0], valid_i};
      window_restart_q <= (WINDOW_BEATS - 1)'({window_restart_q, restart_i});
    end
  end

  // one-hot quadrant per window symbol, symbol 0 is lane 0 of the oldest beat
  logic [POLS-1:0][WINDOW_SYMBOLS-1:0][HYPOTHESES-1:0] onehot;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_onehot_pol
    for (genvar symbol = 0; symbol < WINDOW_SYMBOLS; symbol++) begin : g_onehot_symbol
      localparam int unsigned ENTRY = WINDOW_BEATS - 1 - symbol / LANES;
      localparam int unsigned LANE = symbol % LANES;
      for (genvar quadrant = 0; quadrant < HYPOTHESES; quadrant++) begin : g_onehot_bit
        assign onehot[pol][symbol][quadrant] =
            (window_q[ENTRY][pol][LANE] == quadrant_t'(quadrant));
      end
    end
  end

  // stage A, matches in groups of 16 symbols
  group_count_t [LANES-1:0][COMBOS-1:0][COUNTED-1:0][GROUPS-1:0] group_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar combo = 0; combo < COMBOS; combo++) begin : g_combo
      localparam int unsigned POL = combo / 2;
      localparam prbs_bits_t REFERENCE = (combo % 2 == 1) ? PRBS_Y : PRBS_X;
      for (genvar hyp = 0; hyp < COUNTED; hyp++) begin : g_hyp
        for (genvar group = 0; group < GROUPS; group++) begin : g_group
          logic [GROUP_LEN-1:0] match_bits;
          group_count_t group_count;

          for (genvar n = 0; n < GROUP_LEN; n++) begin : g_bit
            localparam int unsigned SYMBOL = group * GROUP_LEN + n;
            localparam quadrant_t WANTED = preamble_quadrant(REFERENCE, SYMBOL) + quadrant_t'(hyp);
            assign match_bits[n] = onehot[POL][lane+SYMBOL][WANTED];
          end

          mkb_popcount #(
              .WIDTH(GROUP_LEN)
          ) u_count (
              .bits_i (match_bits),
              .count_o(group_count)
          );

          always_ff @(posedge clk_i) begin
            group_q[lane][combo][hyp][group] <= group_count;
          end
        end
      end
    end
  end

  // stage B, match count per hypothesis
  match_t [LANES-1:0][COMBOS-1:0][HYPOTHESES-1:0] match_q;
  match_t [LANES-1:0][COMBOS-1:0][COUNTED-1:0] counted;
  logic [LANES-1:0][COMBOS-1:0] counted_over;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned combo = 0; combo < COMBOS; combo++) begin
        for (int unsigned hyp = 0; hyp < COUNTED; hyp++) begin
          match_t partial[GROUPS];
          for (int unsigned group = 0; group < GROUPS; group++) begin
            partial[group] = match_t'(group_q[lane][combo][hyp][group]);
          end
          for (int unsigned span = 1; span < GROUPS; span = 2 * span) begin
            for (int unsigned group = 0; group < GROUPS; group += 2 * span) begin
              partial[group] = partial[group] + partial[group+span];
            end
          end
          counted[lane][combo][hyp] = partial[0];
        end
        counted_over[lane][combo] = (sum_t'(counted[lane][combo][0])
            + sum_t'(counted[lane][combo][1]) + sum_t'(counted[lane][combo][2]))
            > sum_t'(PREAMBLE_LEN);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned combo = 0; combo < COMBOS; combo++) begin
        for (int unsigned hyp = 0; hyp < COUNTED; hyp++) begin
          match_q[lane][combo][hyp] <= counted[lane][combo][hyp];
        end
        match_q[lane][combo][HYPOTHESES-1] <= match_t'(PREAMBLE_LEN)
            - (counted[lane][combo][0] + counted[lane][combo][1]) - counted[lane][combo][2];
      end
    end
  end

  // stage C, best hypothesis, the lower one on a tie
  match_t [LANES-1:0][COMBOS-1:0] best_q;
  quadrant_t [LANES-1:0][COMBOS-1:0] best_hyp_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned combo = 0; combo < COMBOS; combo++) begin
        quadrant_t low;
        quadrant_t high;
        quadrant_t winner;
        low = (match_q[lane][combo][1] > match_q[lane][combo][0]) ? 2'd1 : 2'd0;
        high = (match_q[lane][combo][3] > match_q[lane][combo][2]) ? 2'd3 : 2'd2;
        winner = (match_q[lane][combo][high] > match_q[lane][combo][low]) ? high : low;
        best_q[lane][combo] <= match_q[lane][combo][winner];
        best_hyp_q[lane][combo] <= winner;
      end
    end
  end

  // stage D, detection flags per lane
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      sum_t direct_sum;
      sum_t swap_sum;
      logic direct_over;
      logic swap_over;
      direct_sum = sum_t'(best_q[lane][COMBO_XPX]) + sum_t'(best_q[lane][COMBO_YPY]);
      swap_sum = sum_t'(best_q[lane][COMBO_XPY]) + sum_t'(best_q[lane][COMBO_YPX]);
      direct_over = (best_q[lane][COMBO_XPX] >= detect_threshold_i)
          && (best_q[lane][COMBO_YPY] >= detect_threshold_i);
      swap_over = (best_q[lane][COMBO_XPY] >= detect_threshold_i)
          && (best_q[lane][COMBO_YPX] >= detect_threshold_i);
      direct_o[lane] <= direct_over && (direct_sum >= swap_sum);
      swap_o[lane] <= swap_over && (swap_sum > direct_sum);
      check_x_o[lane] <= best_q[lane][COMBO_XPX] >= check_threshold_i;
      check_y_o[lane] <= best_q[lane][COMBO_YPY] >= check_threshold_i;
      hypothesis_x_o[lane] <= best_hyp_q[lane][COMBO_XPX];
      hypothesis_y_o[lane] <= best_hyp_q[lane][COMBO_YPY];
    end
  end

  // window continuity, carried beside the stages
  logic window_continuous;
  logic [STAGES-1:0] continuous_q;

  assign window_continuous = (&window_valid_q) && !(|window_restart_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      continuous_q <= '0;
    end else if (srst_i) begin
      continuous_q <= '0;
    end else begin
      continuous_q <= {continuous_q[STAGES-2:0], window_continuous};
    end
  end

  assign continuous_o = continuous_q[STAGES-1];

  // invariants
  `MKB_ASSERT_INIT(window_covers_preamble, WINDOW_SYMBOLS >= PREAMBLE_LEN + LANES - 1)
  `MKB_ASSERT_INIT(latency_matches_stages, LATENCY == WINDOW_BEATS + STAGES)
  `MKB_ASSERT_INIT(groups_fill_preamble, GROUPS * GROUP_LEN == PREAMBLE_LEN)
  `MKB_ASSERT_KNOWN(valid_known, valid_i, clk_i, rst_ni)
  `MKB_ASSERT(quadrant_known, !valid_i || !$isunknown(quadrant_i), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(direct_and_swap, |(direct_o & swap_o), clk_i, rst_ni)

  // one quadrant per symbol, so three counts never pass the preamble length
  `MKB_ASSERT_NEVER(counts_exceed_preamble, continuous_q[0] && (|counted_over), clk_i, rst_ni)

endmodule
