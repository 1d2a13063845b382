`include "mkb_assert.svh"

module mkb_popcount #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned LEVELS  = $clog2(WIDTH),
    localparam int unsigned COUNT_W = LEVELS + 1
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic [COUNT_W-1:0] count_o
);

  typedef logic [COUNT_W-1:0] count_t;

  // pairwise tree, node i of a level adds nodes i and i + span of the level below
  count_t node[WIDTH];

  always_comb begin
    for (int unsigned index = 0; index < WIDTH; index++) begin
      node[index] = count_t'(bits_i[index]);
    end
    for (int unsigned span = 1; span < WIDTH; span = 2 * span) begin
      for (int unsigned index = 0; index < WIDTH; index += 2 * span) begin
        node[index] = node[index] + node[index+span];
      end
    end
    count_o = node[0];
  end

  `MKB_ASSERT_INIT(width_power_of_two, (WIDTH >= 2) && (WIDTH == (1 << LEVELS)))

endmodule
