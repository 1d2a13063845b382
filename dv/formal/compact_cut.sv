module mkb_gearbox_compact
  import mkb_pkg::*;
#(
    localparam int unsigned UNIT_W = 4 * LLR_W,
    localparam int unsigned UNITS = 2 * LANES,
    localparam int unsigned UNIT_COUNT_W = $clog2(UNITS + 1),
    localparam int unsigned TAG_HIGH_W = TAG_W - LANE_W
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       srst_i,
    input  meta_t                                      meta_i,
    input  llr_beat_t                                  llr_i,
    input  logic                                       locked_i,
    output logic                                       valid_o,
    output logic                                       stop_o,
    output logic                                       framed_o,
    output logic                                       lock_lost_o,
    output logic                                       sf_start_o,
    output logic                                       locked_o,
    output modulation_e                                modulation_o,
    output logic        [  TAG_HIGH_W-1:0]             tag_high_o,
    output logic        [UNIT_COUNT_W-1:0]             count_o,
    output logic        [       UNITS-1:0][UNIT_W-1:0] units_o,
    output logic        [       LANES-1:0][LANE_W-1:0] lane_index_o
);

  // Stand-in for the compaction stages in the output stage proof. The outputs
  // are free inputs of the proof's top level, constrained there by the
  // compaction contract, because a net left undriven here would give the
  // proof a second, unrelated free value wherever it is referenced.
  assign valid_o = formal_output_stage.compact_valid_i;
  assign stop_o = formal_output_stage.compact_stop_i;
  assign framed_o = formal_output_stage.compact_framed_i;
  assign lock_lost_o = formal_output_stage.compact_lock_lost_i;
  assign sf_start_o = formal_output_stage.compact_sf_start_i;
  assign locked_o = formal_output_stage.compact_locked_i;
  assign modulation_o = formal_output_stage.compact_modulation_i;
  assign tag_high_o = formal_output_stage.compact_tag_high_i;
  assign count_o = formal_output_stage.compact_count_i;
  assign units_o = formal_output_stage.compact_units_i;
  assign lane_index_o = formal_output_stage.compact_lane_index_i;

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, srst_i, meta_i, llr_i, locked_i};

endmodule
