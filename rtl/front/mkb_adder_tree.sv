`include "mkb_assert.svh"

module mkb_adder_tree #(
    parameter  int unsigned INPUTS = 4,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned LEVELS = (INPUTS > 1) ? $clog2(INPUTS) : 0
) (
    input  logic                                clk_i,
    input  logic        [INPUTS-1:0][WIDTH-1:0] term_i,
    output logic signed [ WIDTH-1:0]            sum_o
);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = (INPUTS + (1 << level) - 1) >> level;

    logic [COUNT-1:0][WIDTH-1:0] node;

    if (level == 0) begin : g_leaf
      assign node = term_i;
    end else begin : g_add
      localparam int unsigned BELOW = (INPUTS + (1 << (level - 1)) - 1) >> (level - 1);

      for (genvar index = 0; index < COUNT; index++) begin : g_node
        if (2 * index + 1 < BELOW) begin : g_pair
          always_ff @(posedge clk_i) begin
            node[index] <= g_level[level-1].node[2*index] + g_level[level-1].node[2*index+1];
          end
        end else begin : g_pass
          always_ff @(posedge clk_i) begin
            node[index] <= g_level[level-1].node[2*index];
          end
        end
      end
    end
  end

  assign sum_o = $signed(g_level[LEVELS].node[0]);

  `MKB_ASSERT_INIT(tree_has_inputs, INPUTS >= 1)

endmodule
