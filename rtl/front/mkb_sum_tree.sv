`include "mkb_assert.svh"

module mkb_sum_tree #(
    parameter  int unsigned N      = 8,
    parameter  int unsigned IN_W   = 16,
    localparam int unsigned LEVELS = $clog2(N),
    localparam int unsigned OUT_W  = IN_W + LEVELS
) (
    input  logic                              clk_i,
    input  logic        [    N-1:0][IN_W-1:0] data_i,
    output logic signed [OUT_W-1:0]           sum_o
);

  // one adder level per stage, inputs are signed
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = N >> level;
    localparam int unsigned WIDTH = IN_W + level;
    logic signed [WIDTH-1:0] node[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < COUNT; i++) begin : g_in
        assign node[i] = $signed(data_i[i]);
      end
    end else begin : g_add
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        always_ff @(posedge clk_i) begin
          node[i] <= WIDTH'(g_level[level-1].node[2*i]) + WIDTH'(g_level[level-1].node[2*i+1]);
        end
      end
    end
  end

  assign sum_o = g_level[LEVELS].node[0];

  `MKB_ASSERT_INIT(a_power_of_two, N >= 2 && N == (1 << LEVELS))

endmodule
