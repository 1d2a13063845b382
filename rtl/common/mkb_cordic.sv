`include "mkb_assert.svh"

module mkb_cordic
  import mkb_cordic_atan_pkg::*;
#(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned LATENCY = ANGLE_W + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [   IN_W-1:0] x_i,
    input  logic signed [   IN_W-1:0] y_i,
    output logic                      valid_o,
    output logic        [ANGLE_W-1:0] angle_o
);

  localparam int unsigned ITERATIONS = ANGLE_W;
  localparam int unsigned FRACTION_W = 2;
  localparam int unsigned GROWTH_W = 2;
  localparam int unsigned DATA_W = IN_W + GROWTH_W + FRACTION_W;
  localparam int unsigned GUARD_W = 4;
  localparam int unsigned TURN_W = ANGLE_W + GUARD_W;
  localparam int unsigned TABLE_SHIFT = CORDIC_ATAN_W - TURN_W;
  localparam int unsigned TABLE_INDEX_W = $clog2(CORDIC_ATAN_COUNT);
  localparam int unsigned LAST = ITERATIONS - 1;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic [TURN_W-1:0] turn_t;

  localparam turn_t QUARTER_TURN = turn_t'(1) << (TURN_W - 2);
  localparam turn_t THREE_QUARTERS = turn_t'(3) << (TURN_W - 2);
  localparam turn_t HALF_LSB = turn_t'(1) << (GUARD_W - 1);
  localparam logic [CORDIC_ATAN_W-1:0] TABLE_ROUND = 1 << (TABLE_SHIFT - 1);

  // arctangent of 2^-i rounded from the 32-bit table
  function automatic turn_t atan_step(logic [TABLE_INDEX_W-1:0] i);
    return turn_t'((CORDIC_ATAN[i] + TABLE_ROUND) >> TABLE_SHIFT);
  endfunction

  `MKB_ASSERT_INIT(latency_matches, LATENCY == ITERATIONS + 1)
  `MKB_ASSERT_INIT(input_width_range, IN_W >= 2 && IN_W <= 28)
  `MKB_ASSERT_INIT(angle_width_range, ANGLE_W >= 4 && ANGLE_W <= 24)

  // valid pipeline
  logic [ITERATIONS:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ITERATIONS-1:0], valid_i};
    end
  end

  assign valid_o = valid_q[ITERATIONS];

  // pre-rotation into the right half plane
  data_t x_q[LAST];
  data_t y_q[ITERATIONS];
  turn_t z_q[ITERATIONS];
  data_t x_start;
  data_t y_start;
  turn_t z_start;

  always_comb begin
    x_start = data_t'(x_i);
    y_start = data_t'(y_i);
    z_start = HALF_LSB;
    if (x_i[IN_W-1] && !y_i[IN_W-1]) begin
      x_start = data_t'(y_i);
      y_start = -data_t'(x_i);
      z_start = QUARTER_TURN + HALF_LSB;
    end else if (x_i[IN_W-1]) begin
      x_start = -data_t'(y_i);
      y_start = data_t'(x_i);
      z_start = THREE_QUARTERS + HALF_LSB;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q[0] <= x_start <<< FRACTION_W;
    y_q[0] <= y_start <<< FRACTION_W;
    z_q[0] <= z_start;
  end

  // iterations, one add per register stage
  for (genvar i = 0; i < LAST; i++) begin : g_iteration
    localparam turn_t STEP = atan_step(TABLE_INDEX_W'(i));

    always_ff @(posedge clk_i) begin
      if (!y_q[i][DATA_W-1]) begin
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + STEP;
      end else begin
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - STEP;
      end
    end

    // the last iteration reads y only
    if (i + 1 < LAST) begin : g_x
      always_ff @(posedge clk_i) begin
        if (!y_q[i][DATA_W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        end
      end
    end
  end

  // last iteration, rounded by the half LSB preset into z
  localparam turn_t LAST_STEP = atan_step(TABLE_INDEX_W'(LAST));

  logic [ANGLE_W-1:0] angle_q;

  always_ff @(posedge clk_i) begin
    if (!y_q[LAST][DATA_W-1]) begin
      angle_q <= ANGLE_W'((z_q[LAST] + LAST_STEP) >> GUARD_W);
    end else begin
      angle_q <= ANGLE_W'((z_q[LAST] - LAST_STEP) >> GUARD_W);
    end
  end

  assign angle_o = angle_q;

  `MKB_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `MKB_ASSERT(angle_known, valid_o |-> !$isunknown(angle_o), clk_i, rst_ni)

endmodule
