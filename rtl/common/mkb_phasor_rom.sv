`include "mkb_assert.svh"

module mkb_phasor_rom
  import mkb_pkg::*;
  import mkb_phasor_table_pkg::*;
#(
    parameter int unsigned PHASE_W = 10,
    parameter int unsigned LATENCY = 2
) (
    input  logic                  clk_i,
    input  logic    [PHASE_W-1:0] phase_i,
    output phasor_t               phasor_o
);

  localparam int unsigned OFFSET_W = PHASE_W - 3;
  localparam int unsigned INDEX_W = OFFSET_W + 1;
  localparam int unsigned TABLE_INDEX_W = PHASOR_TABLE_PHASE_W - 3;
  localparam logic [INDEX_W-1:0] OCTANT_SPAN = INDEX_W'(1) << OFFSET_W;

  typedef struct packed {
    logic [PHASOR_MAG_W-1:0] cos;
    logic [PHASOR_MAG_W-1:0] sin;
  } entry_t;

  `MKB_ASSERT_INIT(latency_matches, LATENCY == 2)
  `MKB_ASSERT_INIT(phase_width_range, PHASE_W >= 4 && PHASE_W <= PHASOR_TABLE_PHASE_W)

  // fold into the first octant
  quadrant_t quadrant;
  logic octant;
  logic [OFFSET_W-1:0] offset;
  logic [INDEX_W-1:0] index;
  logic [TABLE_INDEX_W-1:0] table_index;
  logic octant_end;
  entry_t entry;

  assign quadrant = phase_i[PHASE_W-1-:2];
  assign octant = phase_i[OFFSET_W];
  assign offset = phase_i[OFFSET_W-1:0];
  assign index = octant ? OCTANT_SPAN - INDEX_W'(offset) : INDEX_W'(offset);

  // A coarser phase reads every 2^(12 - PHASE_W)-th entry. The last entry
  // (45 degrees) is read apart so that the addressed part has 2^n entries.
  always_comb begin
    table_index = '0;
    table_index[TABLE_INDEX_W-1-:OFFSET_W] = index[OFFSET_W-1:0];
  end

  assign octant_end = index[OFFSET_W];
  assign entry = octant_end ? entry_t'(PHASOR_OCTANT[PHASOR_OCTANT_DEPTH-1])
                            : entry_t'(PHASOR_OCTANT[{1'b0, table_index}]);

  // table read, octant swap
  logic [PHASOR_MAG_W-1:0] cos_q;
  logic [PHASOR_MAG_W-1:0] sin_q;
  quadrant_t quadrant_q;

  always_ff @(posedge clk_i) begin
    cos_q <= octant ? entry.sin : entry.cos;
    sin_q <= octant ? entry.cos : entry.sin;
    quadrant_q <= quadrant;
  end

  // quadrant rotation
  logic signed [PHASOR_W-1:0] cos_value;
  logic signed [PHASOR_W-1:0] sin_value;
  phasor_t phasor_d;
  phasor_t phasor_q;

  assign cos_value = PHASOR_W'(cos_q);
  assign sin_value = PHASOR_W'(sin_q);

  always_comb begin
    unique case (quadrant_q)
      2'd0: begin
        phasor_d.re = cos_value;
        phasor_d.im = sin_value;
      end
      2'd1: begin
        phasor_d.re = -sin_value;
        phasor_d.im = cos_value;
      end
      2'd2: begin
        phasor_d.re = -cos_value;
        phasor_d.im = -sin_value;
      end
      2'd3: begin
        phasor_d.re = sin_value;
        phasor_d.im = -cos_value;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    phasor_q <= phasor_d;
  end

  assign phasor_o = phasor_q;

  // The output flops have no reset, so the checks look at the fold and the
  // table read instead of the output.
  localparam logic [PHASOR_MAG_W-1:0] UNIT = PHASOR_MAG_W'(PHASOR_ONE);

  `MKB_ASSERT(index_in_octant, $isunknown(phase_i) || index <= OCTANT_SPAN, clk_i, 1'b1)
  `MKB_ASSERT(entry_bounded, $isunknown(phase_i) || (entry.cos <= UNIT && entry.sin <= UNIT),
              clk_i, 1'b1)

endmodule
