`include "mkb_assert.svh"

module mkb_cpr_alpha_table
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                 clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 clear_i,
    input  alpha_t               alpha_i,
    input  window_t              window_i,
    input  logic                 joint_i,
    input  logic                 valid_i,
    input  logic                 restart_i,
    input  logic    [ LANES-1:0] sf_start_i,
    input  logic                 framed_i,
    output logic                 switch_o,
    output logic    [LANE_W-1:0] switch_lane_o,
    output logic                 bank_o,
    output tables_t              tables_o,
    output logic                 pending_o
);

  localparam int unsigned BLOCK_BEATS = (BLOCK_LEN > LANES) ? BLOCK_LEN / LANES : 1;
  localparam int unsigned BLOCK_W = (BLOCK_BEATS > 1) ? $clog2(BLOCK_BEATS) : 1;
  localparam int unsigned GUARD_W = $clog2(TABLE_GUARD + 1);
  localparam int unsigned PRODUCT_W = 2 * ALPHA_W;
  localparam window_t WINDOW_LIMIT = window_t'(WINDOW_MAX);
  localparam power_t POWER_ONE = ALPHA_ONE;

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_COMPUTE,
    TABLE_READY
  } table_state_e;

  typedef struct packed {
    alpha_t alpha;
    window_t window;
    logic joint;
  } setting_t;

  localparam setting_t SETTING_RESET = '{alpha: ALPHA_ONE, window: WINDOW_LIMIT, joint: 1'b0};
  localparam table_t TABLE_RESET = '{
      power: {POWERS{POWER_ONE}},
      alpha: ALPHA_ONE,
      window: WINDOW_LIMIT,
      joint: 1'b0
  };

  // settings as the hardware uses them
  setting_t requested;

  always_comb begin
    requested.alpha = alpha_i;
    if (alpha_i > ALPHA_ONE) begin
      requested.alpha = ALPHA_ONE;
    end else if (alpha_i < ALPHA_MIN) begin
      requested.alpha = ALPHA_MIN;
    end
    requested.window = window_i;
    if (window_i == '0) begin
      requested.window = window_t'(1);
    end else if (window_i > WINDOW_LIMIT) begin
      requested.window = WINDOW_LIMIT;
    end
    requested.joint = joint_i;
  end

  // banks
  tables_t tables_q;
  logic active_q;
  table_state_e state_q;
  setting_t target_q;
  logic [CHAIN_W-1:0] step_q;
  logic phase_q;
  power_t power_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [GUARD_W-1:0] guard_q;
  setting_t applied;
  logic differs_applied;
  logic differs_target;
  logic idle_bank;
  power_t next_power;
  logic [CHAIN_W-1:0] next_step;

  assign applied = '{
          alpha: tables_q[active_q].alpha,
          window: tables_q[active_q].window,
          joint: tables_q[active_q].joint
      };
  assign differs_applied = requested != applied;
  assign differs_target = requested != target_q;
  assign idle_bank = !active_q;
  assign next_power = power_t'((product_q + PRODUCT_W'(1 << (ALPHA_FRAC - 1))) >> ALPHA_FRAC);
  assign next_step = step_q + 1'b1;

  // switch point at the input beat
  logic [BLOCK_W-1:0] block_q;
  logic [BLOCK_W-1:0] block;
  logic frame_start;
  logic [LANE_W-1:0] start_lane;
  logic ready;

  assign block = restart_i ? '0 : block_q;
  assign frame_start = sf_start_i != '0;
  assign ready = (state_q == TABLE_READY) && !differs_target;

  always_comb begin
    start_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (sf_start_i[lane]) begin
        start_lane = LANE_W'(lane);
      end
    end
  end

  assign switch_o = valid_i && ready && (framed_i ? frame_start : (block == '0));
  assign switch_lane_o = framed_i ? start_lane : '0;
  assign bank_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else if (clear_i) begin
      block_q <= '0;
    end else if (valid_i) begin
      if (BLOCK_BEATS > 1) begin
        block_q <= (block == BLOCK_W'(BLOCK_BEATS - 1)) ? '0 : block + 1'b1;
      end
    end
  end

  // serial recompute, a multiply and a rounding per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_q[0] <= TABLE_RESET;
      tables_q[1] <= TABLE_RESET;
      active_q <= 1'b0;
      state_q <= TABLE_IDLE;
      target_q <= SETTING_RESET;
      step_q <= '0;
      phase_q <= 1'b0;
      power_q <= '0;
      product_q <= '0;
      guard_q <= '0;
    end else if (clear_i) begin
      tables_q[0] <= TABLE_RESET;
      tables_q[1] <= TABLE_RESET;
      active_q <= 1'b0;
      state_q <= TABLE_IDLE;
      target_q <= SETTING_RESET;
      step_q <= '0;
      phase_q <= 1'b0;
      power_q <= '0;
      product_q <= '0;
      guard_q <= '0;
    end else begin
      if (guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end

      case (state_q)
        TABLE_IDLE: begin
          if (differs_applied && guard_q == '0) begin
            state_q <= TABLE_COMPUTE;
            target_q <= requested;
            step_q <= CHAIN_W'(1);
            phase_q <= 1'b0;
            power_q <= requested.alpha;
            tables_q[idle_bank].power[0] <= requested.alpha;
          end
        end

        TABLE_COMPUTE: begin
          if (differs_target) begin
            target_q <= requested;
            step_q <= CHAIN_W'(1);
            phase_q <= 1'b0;
            power_q <= requested.alpha;
            tables_q[idle_bank].power[0] <= requested.alpha;
          end else if (!phase_q) begin
            product_q <= power_q * target_q.alpha;
            phase_q   <= 1'b1;
          end else begin
            power_q <= next_power;
            step_q  <= next_step;
            phase_q <= 1'b0;
            for (int entry = 2; entry <= LANES; entry++) begin
              if (next_step == CHAIN_W'(entry)) begin
                tables_q[idle_bank].power[entry-1] <= next_power;
              end
            end
            if (next_step == CHAIN_W'(target_q.window) + 1'b1) begin
              tables_q[idle_bank].power[POWER_L1] <= next_power;
            end
            if (next_step == CHAIN_W'(2 * LANES)) begin
              tables_q[idle_bank].power[POWER_2N] <= next_power;
            end
            if (next_step == CHAIN_W'(CHAIN_MAX)) begin
              state_q <= TABLE_READY;
              tables_q[idle_bank].alpha <= target_q.alpha;
              tables_q[idle_bank].window <= target_q.window;
              tables_q[idle_bank].joint <= target_q.joint;
            end
          end
        end

        TABLE_READY: begin
          if (switch_o) begin
            active_q <= idle_bank;
            state_q  <= TABLE_IDLE;
            guard_q  <= GUARD_W'(TABLE_GUARD);
          end else if (differs_target) begin
            if (!differs_applied) begin
              state_q <= TABLE_IDLE;
            end else begin
              state_q <= TABLE_COMPUTE;
              target_q <= requested;
              step_q <= CHAIN_W'(1);
              phase_q <= 1'b0;
              power_q <= requested.alpha;
              tables_q[idle_bank].power[0] <= requested.alpha;
            end
          end
        end

        default: begin
          state_q <= TABLE_IDLE;
        end
      endcase
    end
  end

  assign tables_o  = tables_q;
  assign pending_o = (state_q != TABLE_IDLE) || differs_applied;

  `MKB_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MKB_ASSERT(switch_when_ready, switch_o |-> state_q == TABLE_READY, clk_i, rst_ni)
  `MKB_ASSERT(one_frame_start, framed_i && valid_i |-> $onehot0(sf_start_i), clk_i, rst_ni)
  `MKB_ASSERT(no_compute_in_guard, state_q == TABLE_COMPUTE |-> guard_q == '0, clk_i, rst_ni)
  `MKB_ASSERT(power_at_most_one, state_q == TABLE_COMPUTE |-> power_q <= ALPHA_ONE, clk_i, rst_ni)

endmodule
