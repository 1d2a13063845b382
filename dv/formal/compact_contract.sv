module compact_contract
  import mkb_pkg::*;
#(
    parameter bit ASSUME = 1'b0,
    parameter int unsigned NUMBER_W = 8,
    localparam int unsigned UNIT_W = 4 * LLR_W,
    localparam int unsigned TAG_FIELD_W = UNIT_W / 2,
    localparam int unsigned UNITS = 2 * LANES,
    localparam int unsigned UNIT_COUNT_W = $clog2(UNITS + 1),
    localparam int unsigned TAG_HIGH_W = TAG_W - LANE_W
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       srst_i,
    input logic                                       valid_i,
    input logic                                       stop_i,
    input logic                                       framed_i,
    input logic                                       lock_lost_i,
    input logic                                       sf_start_i,
    input logic                                       locked_i,
    input modulation_e                                modulation_i,
    input tag_t                                       tag_i,
    input logic        [    NUMBER_W-1:0]             number_i,
    input logic        [    NUMBER_W-1:0]             units_i,
    input logic        [    NUMBER_W-1:0]             marked_i,
    input logic                                       in_valid_i,
    input logic                                       in_stop_i,
    input logic                                       in_framed_i,
    input logic                                       in_lock_lost_i,
    input logic                                       in_sf_start_i,
    input logic                                       in_locked_i,
    input modulation_e                                in_modulation_i,
    input logic        [  TAG_HIGH_W-1:0]             in_tag_high_i,
    input logic        [UNIT_COUNT_W-1:0]             in_count_i,
    input logic        [       UNITS-1:0][UNIT_W-1:0] in_units_i,
    input logic        [       LANES-1:0][LANE_W-1:0] in_lane_index_i
);

  localparam int unsigned PIPE = 2;

  typedef logic [NUMBER_W-1:0] number_t;
  typedef logic [TAG_FIELD_W-1:0] tag_field_t;

  typedef struct packed {
    logic valid;
    logic stop;
    logic framed;
    logic lock_lost;
    logic sf_start;
    logic locked;
    modulation_e modulation;
    tag_t tag;
    number_t number;
    number_t unit_count;
  } beat_t;

  beat_t incoming;
  beat_t [PIPE-1:0] beat_q;
  beat_t expected;

  assign incoming = '{
          valid: valid_i,
          stop: stop_i,
          framed: framed_i,
          lock_lost: lock_lost_i,
          sf_start: sf_start_i,
          locked: locked_i,
          modulation: modulation_i,
          tag: tag_i,
          number: number_i,
          unit_count: units_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (srst_i) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[PIPE-2:0], incoming};
    end
  end

  assign expected = beat_q[PIPE-1];

  // control of the beat leaving the compaction
  logic control_matches;

  assign control_matches = (in_valid_i == expected.valid) && (in_stop_i == expected.stop) &&
                           (in_framed_i == expected.framed) &&
                           (in_lock_lost_i == expected.lock_lost) &&
                           (in_sf_start_i == expected.sf_start) &&
                           (in_locked_i == expected.locked) &&
                           (in_modulation_i == expected.modulation) &&
                           (in_tag_high_i == expected.tag[TAG_W-1:LANE_W]) &&
                           (number_t'(in_count_i) == expected.unit_count);

  // the marked unit sits at its number and carries its symbol tag
  logic units_match;
  logic marked_inside;

  always_comb begin
    units_match   = 1'b1;
    marked_inside = 1'b0;
    for (int unit = 0; unit < UNITS; unit++) begin
      logic marker;
      logic [LANE_W-1:0] lane;
      tag_t symbol_tag;
      marker = in_units_i[unit][0];
      lane = (expected.modulation == MOD_QAM16) ? LANE_W'(unit >> 1) : LANE_W'(unit);
      symbol_tag = {in_tag_high_i, in_lane_index_i[lane]};
      if (unit < int'(in_count_i)) begin
        if (marker && (unit > 0)) marked_inside = 1'b1;
        if (marker != ((expected.number + number_t'(unit)) == marked_i)) units_match = 1'b0;
        if (marker && (in_units_i[unit][UNIT_W-1-:TAG_FIELD_W] != tag_field_t'(symbol_tag))) begin
          units_match = 1'b0;
        end
      end
    end
  end

  // The output stage proof cuts the compaction away and assumes what the
  // compaction proof asserts here.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (ASSUME) begin
        assume (control_matches);
        assume (units_match);
      end else begin
        compact_control : assert (control_matches);
        compact_units : assert (units_match);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !ASSUME) begin
      cover_gap_moved :
      cover (in_valid_i && marked_inside && (in_count_i < UNIT_COUNT_W'(UNITS)) &&
                              (in_lane_index_i[0] != '0));
    end
  end
`else
  compact_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_matches);
  compact_units :
  assert property (@(posedge clk_i) disable iff (!rst_ni) units_match);
`endif

endmodule
