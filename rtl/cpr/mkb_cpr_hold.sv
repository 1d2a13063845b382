`include "mkb_assert.svh"

module mkb_cpr_hold
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                       clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       clear_i,
    input  logic                       valid_i,
    input  logic                       restart_i,
    input  phasor_lanes_t              phasor_i,
    input  logic          [ LANES-1:0] hold_i,
    output phasor_lanes_t [COPIES-1:0] phasor_o,
    output logic                       held_o
);

  localparam int unsigned DEPTH = $clog2(LANES);
  localparam phasor_t PHASOR_START = '{re: PHASOR_W'(PHASOR_ONE), im: '0};

  // latest lane that does not hold, as a log-depth prefix
  phasor_lanes_t value[DEPTH+1];
  logic [LANES-1:0] held[DEPTH+1];

  assign value[0] = phasor_i;
  assign held[0]  = hold_i;

  for (genvar level = 0; level < DEPTH; level++) begin : g_level
    localparam int unsigned DISTANCE = 1 << level;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= DISTANCE) begin : g_combine
        assign value[level+1][lane] = held[level][lane] ? value[level][lane-DISTANCE]
            : value[level][lane];
        assign held[level+1][lane] = held[level][lane] && held[level][lane-DISTANCE];
      end else begin : g_pass
        assign value[level+1][lane] = value[level][lane];
        assign held[level+1][lane]  = held[level][lane];
      end
    end
  end

  // lanes held back to the beat start take the carried phasor
  phasor_t carried_q;
  phasor_t base;
  phasor_lanes_t phasor;
  logic held_q;

  // one output register per group of readers, kept apart from the others
  (* keep *) phasor_lanes_t [COPIES-1:0] phasor_q;

  assign base = restart_i ? PHASOR_START : carried_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    assign phasor[lane] = held[DEPTH][lane] ? base : value[DEPTH][lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carried_q <= PHASOR_START;
      held_q <= 1'b0;
    end else if (clear_i) begin
      carried_q <= PHASOR_START;
      held_q <= 1'b0;
    end else begin
      if (valid_i) begin
        carried_q <= phasor[LANES-1];
      end
      held_q <= valid_i && (hold_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      phasor_q[copy] <= phasor;
    end
  end

  for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy_check
    `MKB_ASSERT(copies_equal, phasor_q[copy] === phasor_q[0], clk_i, rst_ni)
  end

  assign phasor_o = phasor_q;
  assign held_o   = held_q;

  `MKB_ASSERT_KNOWN(carried_known, carried_q, clk_i, rst_ni)

endmodule
