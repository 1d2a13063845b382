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

  // quarter-turn steps between neighbouring sub-blocks
  quarter_t theta_q[SUBS];
  quarter_t theta_last_q;
  count_t step_q[SUBS];
  logic valid_q;
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      restart_q <= 1'b0;
      theta_last_q <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      restart_q <= 1'b0;
      theta_last_q <= '0;
    end else begin
      valid_q   <= valid_i;
      restart_q <= valid_i && restart_i;
      if (valid_i) begin
        theta_last_q <= theta[SUBS-1];
      end
    end
  end

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_step
    quarter_t previous;
    difference_t difference;
    count_t step;

    if (sub == 0) begin : g_first
      assign previous = theta_last_q;
    end else begin : g_next
      assign previous = theta[sub-1];
    end

    assign difference = difference_t'({1'b0, theta[sub]}) - difference_t'({1'b0, previous});

    always_comb begin
      step = 2'd0;
      if (sub == 0 && restart_i) begin
        step = 2'd0;
      end else if (difference < -EIGHTH_TURN) begin
        step = 2'd1;
      end else if (difference > EIGHTH_TURN) begin
        step = 2'd3;
      end
    end

    always_ff @(posedge clk_i) begin
      theta_q[sub] <= theta[sub];
      step_q[sub]  <= step;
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

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_phase
    logic [ANGLE_W-1:0] reference;

    assign reference = {count[sub], theta_q[sub]};

    always_ff @(posedge clk_i) begin
      phase_q[sub] <= PHASE_W'((reference + PHASE_HALF) >> PHASE_SHIFT);
    end

    assign phase_o[sub] = phase_q[sub];
  end

  `MKB_ASSERT_KNOWN(valid_known, valid_q, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(carry_unknown, valid_q && $isunknown(carry_q), clk_i, rst_ni)

endmodule
