`include "mkb_assert.svh"

module mkb_cpr_terms
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic            clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            clear_i,
    input  beat_ctrl_t      ctrl_i,
    input  sym_lanes_t      sym_i,
    input  decision_lanes_t tentative_i,
    input  tables_t         tables_i,
    output vsum_lanes_t     x_o
);

  localparam int unsigned PRODUCT_W = SYM_W + LEVEL_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned PAIR_W = SYM_W + 3;
  localparam int unsigned WEIGHT_W = ALPHA_W + 1;
  localparam int unsigned WEIGHTED_W = WEIGHT_W + TERM_W;
  localparam int unsigned DIFFERENCE_W = WEIGHTED_W + 1;
  localparam int unsigned X_SHIFT = ALPHA_FRAC - V_FRAC;
  localparam int unsigned SPAN = HISTORY + LANES;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic signed [DIFFERENCE_W-1:0] difference_t;
  typedef logic [SINCE_W-1:0] since_t;

  `MKB_ASSERT_INIT(window_fits_history, WINDOW_MAX <= HISTORY)

  // beat control up to the terms
  localparam int unsigned CTRL_STAGES = 3;

  beat_ctrl_t ctrl_stage[CTRL_STAGES];

  assign ctrl_stage[0] = ctrl_i;

  for (genvar stage = 1; stage < CTRL_STAGES; stage++) begin : g_ctrl
    beat_ctrl_t ctrl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else if (clear_i) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_stage[stage-1];
      end
    end

    assign ctrl_stage[stage] = ctrl_q;
  end

  // A level is the sign and 1 or 3 times the inner level in 16-QAM, and the
  // sign times the QPSK level, so each part of r * conj(m~) is a signed sum
  // of the components scaled by a constant, and no multiplier is needed.
  function automatic pair_t level_weight(logic signed [SYM_W-1:0] value, logic negative,
                                         logic outer);
    pair_t weighted;
    weighted = outer ? pair_t'(value) + (pair_t'(value) <<< 1) : pair_t'(value);
    return negative ? -weighted : weighted;
  endfunction

  function automatic sum_t level_scale(pair_t value, logic qpsk);
    return qpsk ? sum_t'(value) * sum_t'(QPSK_LEVEL) : sum_t'(value) * sum_t'(QAM16_INNER);
  endfunction

  `MKB_ASSERT_INIT(outer_level_triple, QAM16_OUTER == 3 * QAM16_INNER)

  // terms r * conj(m~), rounded once
  term_t [LANES-1:0] term_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_term
    decision_t decision;
    logic qpsk;
    logic i_outer;
    logic q_outer;
    pair_t re_i_level;
    pair_t im_q_level;
    pair_t im_i_level;
    pair_t re_q_level;
    pair_t pair_re_q;
    pair_t pair_im_q;
    logic qpsk_q;
    sum_t scaled_re;
    sum_t scaled_im;
    term_t term;

    assign decision = tentative_i[lane];
    assign qpsk = (ctrl_i.modulation == MOD_QPSK);
    assign i_outer = !qpsk && decision.i_outer;
    assign q_outer = !qpsk && decision.q_outer;

    // signed sums before the constant scale
    assign re_i_level = level_weight(sym_i[lane].re, decision.i_neg, i_outer);
    assign im_q_level = level_weight(sym_i[lane].im, decision.q_neg, q_outer);
    assign im_i_level = level_weight(sym_i[lane].im, decision.i_neg, i_outer);
    assign re_q_level = level_weight(sym_i[lane].re, decision.q_neg, q_outer);

    always_ff @(posedge clk_i) begin
      pair_re_q <= re_i_level + im_q_level;
      pair_im_q <= im_i_level - re_q_level;
      qpsk_q <= qpsk;
    end

    assign scaled_re = level_scale(pair_re_q, qpsk_q);
    assign scaled_im = level_scale(pair_im_q, qpsk_q);
    assign term.re   = TERM_W'((scaled_re + sum_t'(1 << (TERM_SHIFT - 1))) >>> TERM_SHIFT);
    assign term.im   = TERM_W'((scaled_im + sum_t'(1 << (TERM_SHIFT - 1))) >>> TERM_SHIFT);

    always_ff @(posedge clk_i) begin
      term_q[lane] <= term;
    end
  end

  // term history: the HISTORY terms before the beat in term_q
  term_t [HISTORY-1:0] history_q;
  term_t [SPAN-1:0] span;

  assign span = {term_q, history_q};

  always_ff @(posedge clk_i) begin
    history_q <= span[SPAN-1-:HISTORY];
  end

  // symbols since the latest window restart
  beat_ctrl_t ctrl_term;
  since_t base_q;
  since_t since[LANES];

  assign ctrl_term = ctrl_stage[2];

  function automatic since_t since_add(since_t base, int unsigned lane);
    int unsigned sum;
    sum = int'(base) + lane;
    return (sum > int'(SINCE_MAX)) ? SINCE_MAX : since_t'(sum);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_since
    always_comb begin
      if (ctrl_term.switch_at.switched && lane >= int'(ctrl_term.switch_at.lane)) begin
        since[lane] = since_add('0, lane - int'(ctrl_term.switch_at.lane));
      end else if (ctrl_term.restart) begin
        since[lane] = since_add('0, lane);
      end else begin
        since[lane] = since_add(base_q, lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (clear_i) begin
      base_q <= '0;
    end else if (ctrl_term.valid) begin
      base_q <= since_add(since[LANES-1], 1);
    end
  end

  // leaving term, zero inside a shortened window
  term_t [LANES-1:0] current_q;
  term_t [LANES-1:0] leaving_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_leaving
    window_t window;
    term_t   leaving;

    assign window = tables_i[lane_bank(ctrl_term.switch_at, ctrl_term.bank, lane)].window;

    always_comb begin
      leaving = '0;
      for (int distance = 1; distance <= WINDOW_MAX; distance++) begin
        if (int'(window) == distance) begin
          leaving = span[HISTORY+lane-distance];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      current_q[lane] <= term_q[lane];
      leaving_q[lane] <= (since[lane] >= since_t'(window)) ? leaving : '0;
    end
  end

  // x = alpha * t(l) - alpha^(L+1) * t(l-L)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_x
    // Both polarizations select equal weights, and synthesis would merge
    // their registers into one that drives both sets of multipliers, so
    // each polarization keeps its own.
    (* keep *) power_t entering_power_q;
    (* keep *) power_t leaving_power_q;
    weight_t entering_weight;
    weight_t leaving_weight;
    weighted_t entering_re_q;
    weighted_t entering_im_q;
    weighted_t leaving_re_q;
    weighted_t leaving_im_q;
    difference_t difference_re;
    difference_t difference_im;
    vsum_t x_q;

    logic bank;

    // pick the weights one stage ahead to keep the table select out of the
    // multiply; the guard on table writes keeps the entries stable meanwhile
    assign bank = lane_bank(ctrl_term.switch_at, ctrl_term.bank, lane);

    always_ff @(posedge clk_i) begin
      entering_power_q <= tables_i[bank].power[0];
      leaving_power_q  <= tables_i[bank].power[POWER_L1];
    end

    assign entering_weight = weight_t'({1'b0, entering_power_q});
    assign leaving_weight  = weight_t'({1'b0, leaving_power_q});

    always_ff @(posedge clk_i) begin
      entering_re_q <= entering_weight * weighted_t'(current_q[lane].re);
      entering_im_q <= entering_weight * weighted_t'(current_q[lane].im);
      leaving_re_q  <= leaving_weight * weighted_t'(leaving_q[lane].re);
      leaving_im_q  <= leaving_weight * weighted_t'(leaving_q[lane].im);
    end

    assign difference_re = difference_t'(entering_re_q) - difference_t'(leaving_re_q);
    assign difference_im = difference_t'(entering_im_q) - difference_t'(leaving_im_q);

    always_ff @(posedge clk_i) begin
      x_q.re <= V_W'((difference_re + difference_t'(1 << (X_SHIFT - 1))) >>> X_SHIFT);
      x_q.im <= V_W'((difference_im + difference_t'(1 << (X_SHIFT - 1))) >>> X_SHIFT);
    end

    assign x_o[lane] = x_q;
  end

  `MKB_ASSERT_KNOWN(base_known, base_q, clk_i, rst_ni)

  logic unused;
  assign unused = ^{ctrl_term.joint, ctrl_term.modulation, ctrl_term.relative};

endmodule
