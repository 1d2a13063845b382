`include "mkb_assert.svh"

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

  localparam int unsigned WORD_W = 2 * UNIT_W;
  localparam int unsigned KEPT_W = LANE_W + 1;
  localparam int unsigned QPSK_LLRS = 2;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [LANE_W-1:0] lane_index_t;

  // beat control
  typedef struct packed {
    logic valid;
    logic stop;
    logic framed;
    logic lock_lost;
    logic sf_start;
    logic locked;
    modulation_e modulation;
    logic [TAG_HIGH_W-1:0] tag_high;
  } control_t;

  control_t control_d;
  control_t prefix_control_q;
  control_t compact_control_q;

  assign control_d = '{
          valid: meta_i.valid,
          stop: meta_i.stop,
          framed: meta_i.framed,
          lock_lost: meta_i.lock_lost,
          sf_start: |meta_i.sf_start,
          locked: locked_i,
          modulation: meta_i.modulation,
          tag_high: meta_i.tag[TAG_W-1:LANE_W]
      };

  // payload lanes
  logic [LANES-1:0] keep;

  assign keep = (meta_i.valid && meta_i.framed) ? ~(meta_i.preamble | meta_i.pilot) : '0;

  // holes below each lane, by a parallel prefix over the lanes
  lane_index_t [LANE_W:0][LANES-1:0] holes;

  assign holes[0][0] = '0;
  for (genvar lane = 1; lane < LANES; lane++) begin : g_hole
    assign holes[0][lane] = lane_index_t'(!keep[lane-1]);
  end

  for (genvar level = 0; level < LANE_W; level++) begin : g_prefix
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= (1 << level)) begin : g_add
        assign holes[level+1][lane] = holes[level][lane] + holes[level][lane-(1<<level)];
      end else begin : g_pass
        assign holes[level+1][lane] = holes[level][lane];
      end
    end
  end

  logic [KEPT_W-1:0] kept_d;

  assign kept_d = KEPT_W'(LANES) - KEPT_W'(holes[LANE_W][LANES-1]) - KEPT_W'(!keep[LANES-1]);

  // one word of units per lane, the x unit in the low half
  word_t [LANES-1:0] word_d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (meta_i.modulation == MOD_QAM16) begin
        word_d[lane] = {llr_i[1][lane], llr_i[0][lane]};
      end else begin
        word_d[lane] = WORD_W'({llr_i[1][lane][QPSK_LLRS-1:0], llr_i[0][lane][QPSK_LLRS-1:0]});
      end
    end
  end

  // prefix stage
  logic [LANES-1:0] keep_q;
  lane_index_t [LANES-1:0] shift_q;
  word_t [LANES-1:0] word_q;
  logic [KEPT_W-1:0] kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_control_q <= '0;
      keep_q <= '0;
      kept_q <= '0;
    end else if (srst_i) begin
      prefix_control_q <= '0;
      keep_q <= '0;
      kept_q <= '0;
    end else begin
      prefix_control_q <= control_d;
      keep_q <= keep;
      kept_q <= kept_d;
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= holes[LANE_W];
    word_q  <= word_d;
  end

  // compaction: each kept lane moves down by its hole count, one bit of the count per level
  logic [LANE_W:0][LANES-1:0] stage_valid;
  lane_index_t [LANE_W-1:0][LANES-1:0] stage_shift;
  lane_index_t [LANE_W:0][LANES-1:0] stage_index;
  word_t [LANE_W:0][LANES-1:0] stage_word;

  assign stage_valid[0] = keep_q;
  assign stage_shift[0] = shift_q;
  assign stage_word[0]  = word_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_index
    assign stage_index[0][lane] = lane_index_t'(lane);
  end

  for (genvar level = 0; level < LANE_W; level++) begin : g_compact
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic from_above;
      logic stays;

      if (lane + (1 << level) < LANES) begin : g_above
        assign from_above = stage_valid[level][lane+(1<<level)] &&
                            stage_shift[level][lane+(1<<level)][level];
      end else begin : g_top
        assign from_above = 1'b0;
      end
      assign stays = stage_valid[level][lane] && !stage_shift[level][lane][level];

      assign stage_valid[level+1][lane] = from_above || stays;
      if (lane + (1 << level) < LANES) begin : g_move
        assign stage_index[level+1][lane] =
            from_above ? stage_index[level][lane+(1<<level)] : stage_index[level][lane];
        assign stage_word[level+1][lane] =
            from_above ? stage_word[level][lane+(1<<level)] : stage_word[level][lane];
      end else begin : g_hold
        assign stage_index[level+1][lane] = stage_index[level][lane];
        assign stage_word[level+1][lane]  = stage_word[level][lane];
      end

      // the last level needs no shift count
      if (level + 1 < LANE_W) begin : g_count
        if (lane + (1 << level) < LANES) begin : g_count_move
          assign stage_shift[level+1][lane] =
              from_above ? stage_shift[level][lane+(1<<level)] : stage_shift[level][lane];
        end else begin : g_count_hold
          assign stage_shift[level+1][lane] = stage_shift[level][lane];
        end
      end
    end
  end

  // lanes to units
  logic [UNITS-1:0][UNIT_W-1:0] units_d;
  logic [UNIT_COUNT_W-1:0] count_d;

  always_comb begin
    units_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (prefix_control_q.modulation == MOD_QAM16) begin
        units_d[2*lane]   = stage_word[LANE_W][lane][UNIT_W-1:0];
        units_d[2*lane+1] = stage_word[LANE_W][lane][WORD_W-1:UNIT_W];
      end else begin
        units_d[lane] = stage_word[LANE_W][lane][UNIT_W-1:0];
      end
    end
    if (prefix_control_q.modulation == MOD_QAM16) begin
      count_d = UNIT_COUNT_W'(kept_q) << 1;
    end else begin
      count_d = UNIT_COUNT_W'(kept_q);
    end
  end

  // compaction stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compact_control_q <= '0;
      count_o <= '0;
    end else if (srst_i) begin
      compact_control_q <= '0;
      count_o <= '0;
    end else begin
      compact_control_q <= prefix_control_q;
      count_o <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    units_o <= units_d;
    lane_index_o <= stage_index[LANE_W];
  end

  assign valid_o = compact_control_q.valid;
  assign stop_o = compact_control_q.stop;
  assign framed_o = compact_control_q.framed;
  assign lock_lost_o = compact_control_q.lock_lost;
  assign sf_start_o = compact_control_q.sf_start;
  assign locked_o = compact_control_q.locked;
  assign modulation_o = compact_control_q.modulation;
  assign tag_high_o = compact_control_q.tag_high;

  // input contract
  logic unused_meta;

  assign unused_meta = ^{meta_i.restart, meta_i.nco_phase, meta_i.nco_step, meta_i.quadrant,
                         meta_i.sf_pos};

  logic [LANES-1:0] at_or_above_start;

  assign at_or_above_start = ~(meta_i.sf_start - LANES'(1));

  `MKB_ASSERT(tag_lane_aligned, !meta_i.valid || (meta_i.tag[LANE_W-1:0] == '0), clk_i, rst_ni)
  `MKB_ASSERT(sf_start_one_lane, !meta_i.valid || $onehot0(meta_i.sf_start), clk_i, rst_ni)
  `MKB_ASSERT(no_payload_from_start,
              !meta_i.valid || (meta_i.sf_start == '0) || ((keep & at_or_above_start) == '0),
              clk_i, rst_ni)
  `MKB_ASSERT(kept_lanes_first,
              stage_valid[LANE_W] == LANES'((LANES + 1)'(1) << kept_q) - LANES'(1), clk_i, rst_ni)
  `MKB_ASSERT(count_matches_lanes, !valid_o || (count_o <= UNIT_COUNT_W'(UNITS)), clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(control_known, compact_control_q.valid, clk_i, rst_ni)

endmodule
