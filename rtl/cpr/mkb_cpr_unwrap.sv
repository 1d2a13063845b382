`include "mkb_assert.svh"

module mkb_cpr_unwrap
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                           clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           clear_i,
    input  logic                           valid_i,
    input  logic                           restart_i,
    input  logic   [SUBS-1:0][ANGLE_W-1:0] angle_i,
    input  logic   [SUBS-1:0]              empty_i,
    output phase_t [SUBS-1:0]              phase_o
);

  typedef logic [QUARTER_W-1:0] quarter_t;
  typedef logic signed [QUARTER_W:0] difference_t;
  typedef logic [1:0] count_t;

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam difference_t EIGHTH_TURN = difference_t'(1) << (QUARTER_W - 1);
  localparam int unsigned PHASE_SHIFT = ANGLE_W - PHASE_W;
  localparam logic [ANGLE_W-1:0] PHASE_HALF = ANGLE_W'(1) << (PHASE_SHIFT - 1);

  // fourth-power angle to a quarter-turn reference
  quarter_t theta[SUBS];

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_theta
    assign theta[sub] = QUARTER_W'((angle_i[sub] + HALF_TURN) >> 2);
  end

  // Angle of the latest non-empty sub-block up to each one, a parallel
  // prefix so that a run of empty sub-blocks adds log2(SUBS) muxes, not SUBS.
  localparam int unsigned LEVELS = $clog2(SUBS);

  typedef struct packed {
    logic     found;
    quarter_t theta;
  } latest_t;

  typedef latest_t [SUBS-1:0] latest_subs_t;

  latest_subs_t angle_latest;
  latest_subs_t latest;

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_latest
    assign angle_latest[sub] = '{found: !empty_i[sub], theta: theta[sub]};
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned DISTANCE = 1 << level;

    latest_subs_t source;
    latest_subs_t merged;

    if (level == 0) begin : g_from_angles
      assign source = angle_latest;
    end else begin : g_from_level
      assign source = g_level[level-1].merged;
    end

    for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
      if (sub >= DISTANCE) begin : g_join
        assign merged[sub] = source[sub].found ? source[sub] : source[sub-DISTANCE];
      end else begin : g_pass
        assign merged[sub] = source[sub];
      end
    end
  end

  if (LEVELS == 0) begin : g_single
    assign latest = angle_latest;
  end else begin : g_prefix
    assign latest = g_level[LEVELS-1].merged;
  end

  // held angle and seen flag carried across beats, cleared by a restart
  quarter_t theta_last_q;
  logic seen_q;
  quarter_t theta_carry;
  logic seen_carry;

  assign theta_carry = restart_i ? '0 : theta_last_q;
  assign seen_carry  = !restart_i && seen_q;

  // quarter-turn steps between neighbouring sub-blocks
  quarter_t theta_used[SUBS];
  quarter_t theta_q[SUBS];
  count_t step_q[SUBS];
  logic empty_q[SUBS];
  logic valid_q;
  logic restart_q;

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_step
    quarter_t previous;
    logic seen;
    difference_t difference;
    count_t step;

    if (sub == 0) begin : g_first
      assign previous = theta_carry;
      assign seen = seen_carry;
    end else begin : g_next
      assign previous = latest[sub-1].found ? latest[sub-1].theta : theta_carry;
      assign seen = latest[sub-1].found || seen_carry;
    end

    assign theta_used[sub] = empty_i[sub] ? previous : theta[sub];
    assign difference = difference_t'({1'b0, theta[sub]}) - difference_t'({1'b0, previous});

    // the first angle after a restart starts the count without a step
    always_comb begin
      step = 2'd0;
      if (!empty_i[sub] && seen) begin
        if (difference < -EIGHTH_TURN) begin
          step = 2'd1;
        end else if (difference > EIGHTH_TURN) begin
          step = 2'd3;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      theta_q[sub] <= theta_used[sub];
      step_q[sub]  <= step;
      empty_q[sub] <= empty_i[sub];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      restart_q <= 1'b0;
      theta_last_q <= '0;
      seen_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      restart_q <= 1'b0;
      theta_last_q <= '0;
      seen_q <= 1'b0;
    end else begin
      valid_q   <= valid_i;
      restart_q <= valid_i && restart_i;
      if (valid_i) begin
        theta_last_q <= latest[SUBS-1].found ? latest[SUBS-1].theta : theta_carry;
        seen_q <= latest[SUBS-1].found || seen_carry;
      end
    end
  end

  // quarter-turn count carried across beats, a two-bit add per cycle
  count_t carry_q;
  count_t count[SUBS];
  phase_t phase_q[SUBS];

  always_comb begin
    count_t running;
    running = restart_q ? 2'd0 : carry_q;
    for (int sub = 0; sub < SUBS; sub++) begin
      running = running + step_q[sub];
      count[sub] = running;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else if (clear_i) begin
      carry_q <= '0;
    end else if (valid_q) begin
      carry_q <= count[SUBS-1];
    end
  end

  logic [ANGLE_W-1:0] reference[SUBS];

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_phase
    assign reference[sub] = {count[sub], theta_q[sub]};

    always_ff @(posedge clk_i) begin
      phase_q[sub] <= PHASE_W'((reference[sub] + PHASE_HALF) >> PHASE_SHIFT);
    end

    assign phase_o[sub] = phase_q[sub];
  end

  for (genvar sub = 1; sub < SUBS; sub++) begin : g_hold_check
    `MKB_ASSERT(empty_holds_reference,
                valid_q && empty_q[sub] |-> reference[sub] == reference[sub-1], clk_i, rst_ni)
  end

  `MKB_ASSERT_KNOWN(valid_known, valid_q, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(carry_unknown, valid_q && $isunknown(carry_q), clk_i, rst_ni)
  `MKB_COVER(empty_sub_block, valid_q && empty_q[0], clk_i, rst_ni)

endmodule
