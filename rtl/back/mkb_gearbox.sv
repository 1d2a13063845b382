`include "mkb_assert.svh"

module mkb_gearbox
  import mkb_pkg::*;
#(
    parameter int unsigned PAYLOAD_SYMBOLS = PAYLOAD_LEN
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         srst_i,
    input  meta_t                        meta_i,
    input  llr_beat_t                    llr_i,
    input  logic                         locked_i,
    input  logic                         skid_full_i,
    input  logic                         skid_reserve_free_i,
    output logic                         push_o,
    output logic           [TDATA_W-1:0] push_data_o,
    output logic                         push_last_o,
    output logic           [TUSER_W-1:0] push_user_o,
    output logic                         push_close_o,
    output output_status_t               status_o
);

  localparam int unsigned LATENCY = 3;

  localparam int unsigned UNIT_W = 4 * LLR_W;
  localparam int unsigned UNITS = 2 * LANES;
  localparam int unsigned FILL_W = $clog2(UNITS);
  localparam int unsigned UNIT_COUNT_W = $clog2(UNITS + 1);
  localparam int unsigned SUM_W = FILL_W + 1;
  localparam int unsigned TAG_HIGH_W = TAG_W - LANE_W;
  localparam int unsigned BEATS_QAM16 = PAYLOAD_SYMBOLS / LANES;
  localparam int unsigned BEATS_QPSK = PAYLOAD_SYMBOLS / (2 * LANES);
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS_QAM16);

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  typedef enum logic [1:0] {
    OUT_IDLE = 2'd0,
    OUT_OPEN = 2'd1,
    OUT_DROP = 2'd2
  } out_state_e;

  // mask, compaction and unit expansion
  logic in_valid;
  logic in_stop;
  logic in_framed;
  logic in_lock_lost;
  logic in_sf_start;
  logic in_locked;
  modulation_e in_modulation;
  logic [TAG_HIGH_W-1:0] in_tag_high;
  logic [UNIT_COUNT_W-1:0] in_count;
  unit_t [UNITS-1:0] in_units;
  logic [LANES-1:0][LANE_W-1:0] in_lane_index;

  mkb_gearbox_compact u_compact (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srst_i      (srst_i),
      .meta_i      (meta_i),
      .llr_i       (llr_i),
      .locked_i    (locked_i),
      .valid_o     (in_valid),
      .stop_o      (in_stop),
      .framed_o    (in_framed),
      .lock_lost_o (in_lock_lost),
      .sf_start_o  (in_sf_start),
      .locked_o    (in_locked),
      .modulation_o(in_modulation),
      .tag_high_o  (in_tag_high),
      .count_o     (in_count),
      .units_o     (in_units),
      .lane_index_o(in_lane_index)
  );

  // output stage state, outside the software reset
  out_state_e state_q;
  out_state_e state_d;
  fill_t fill_q;
  fill_t fill_d;
  beat_count_t beat_count_q;
  beat_count_t beat_count_d;
  logic lock_lost_q;
  logic lock_lost_d;
  tag_t first_tag_q;
  tag_t first_tag_d;
  unit_t [UNITS-1:0] packing_q;
  unit_t [UNITS-1:0] packing_d;

  // new units placed above the ones already held
  unit_t [FILL_W:0][2*UNITS-1:0] shifted;

  assign shifted[0] = {{UNITS{unit_t'(0)}}, in_units};

  for (genvar level = 0; level < FILL_W; level++) begin : g_shift
    for (genvar unit = 0; unit < 2 * UNITS; unit++) begin : g_unit
      if (unit >= (1 << level)) begin : g_move
        assign shifted[level+1][unit] =
            fill_q[level] ? shifted[level][unit-(1<<level)] : shifted[level][unit];
      end else begin : g_low
        assign shifted[level+1][unit] = fill_q[level] ? '0 : shifted[level][unit];
      end
    end
  end

  unit_t [2*UNITS-1:0] merged;

  always_comb begin
    merged = shifted[FILL_W];
    for (int unit = 0; unit < UNITS; unit++) begin
      if (fill_t'(unit) < fill_q) begin
        merged[unit] = packing_q[unit];
      end
    end
  end

  // tag of the first unit left over after this beat
  fill_t first_unit;
  logic [LANE_W-1:0] first_lane;
  tag_t tag_now;

  assign first_unit = fill_t'(UNITS) - fill_q;
  assign first_lane = (in_modulation == MOD_QAM16) ? LANE_W'(first_unit >> 1) : LANE_W'(first_unit);
  assign tag_now = {in_tag_high, in_lane_index[first_lane]};

  // beat accounting
  logic active;
  logic open;
  sum_t sum;
  logic complete;
  beat_count_t beats_last;
  logic final_beat;
  logic lock_lost_now;
  logic start;
  logic unframed;
  logic close;
  logic data_push;
  logic accept;

  assign active = (state_q != OUT_IDLE);
  assign open = (state_q == OUT_OPEN);
  assign sum = sum_t'(fill_q) + (active ? sum_t'(in_count) : '0);
  assign complete = (sum >= sum_t'(UNITS));
  assign beats_last = (in_modulation == MOD_QAM16) ? beat_count_t'(BEATS_QAM16 - 1) :
                                                     beat_count_t'(BEATS_QPSK - 1);
  assign final_beat = complete && (beat_count_q == beats_last);
  assign lock_lost_now = lock_lost_q || (in_valid && in_lock_lost);
  assign start = in_valid && in_sf_start && !srst_i;
  assign unframed = in_valid && !in_framed;

  // an open superframe ends with a closing beat on every abort
  assign close = open && (srst_i || in_stop || unframed || (start && !final_beat) ||
                          (complete && skid_full_i));
  assign data_push = open && complete && !close;
  assign accept = start && in_framed && in_locked && skid_reserve_free_i && !close;

  always_comb begin
    state_d = state_q;
    fill_d = fill_q;
    beat_count_d = beat_count_q;
    lock_lost_d = lock_lost_q;
    first_tag_d = first_tag_q;
    packing_d = packing_q;

    if (active) begin
      fill_d = fill_t'(sum);
      lock_lost_d = lock_lost_now;
      if (complete) begin
        beat_count_d = beat_count_q + beat_count_t'(1);
        packing_d = merged[2*UNITS-1:UNITS];
      end else begin
        packing_d = merged[UNITS-1:0];
      end
      if ((in_count != '0) && ((fill_q == '0) || complete)) begin
        first_tag_d = tag_now;
      end
    end

    if (srst_i || in_stop || unframed || final_beat) begin
      state_d = OUT_IDLE;
    end else if (close) begin
      state_d = OUT_DROP;
    end

    if (start) begin
      state_d = accept ? OUT_OPEN : OUT_IDLE;
    end

    if (state_d != OUT_OPEN && state_d != OUT_DROP) begin
      fill_d = '0;
      beat_count_d = '0;
      lock_lost_d = 1'b0;
    end
    if (accept) begin
      fill_d = '0;
      beat_count_d = '0;
      lock_lost_d = in_lock_lost;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OUT_IDLE;
      fill_q <= '0;
      beat_count_q <= '0;
      lock_lost_q <= 1'b0;
      first_tag_q <= '0;
    end else begin
      state_q <= state_d;
      fill_q <= fill_d;
      beat_count_q <= beat_count_d;
      lock_lost_q <= lock_lost_d;
      first_tag_q <= first_tag_d;
    end
  end

  always_ff @(posedge clk_i) begin
    packing_q <= packing_d;
  end

  // push to the skid buffer
  tag_t push_tag;

  assign push_tag = (fill_q == '0) ? tag_now : first_tag_q;
  assign push_o = data_push || close;
  assign push_close_o = close;
  assign push_last_o = close || final_beat;
  assign push_data_o = close ? '0 : TDATA_W'(merged[UNITS-1:0]);
  assign push_user_o = {lock_lost_now, close, close ? tag_t'(0) : push_tag};

  // status pulses
  assign status_o.overflow_event = complete && !srst_i &&
                                   ((open && skid_full_i) || (state_q == OUT_DROP));
  assign status_o.abort_event = close;
  assign status_o.sf_dropped = start && in_framed && in_locked && !accept;

  // modulation of the last valid beat, for the invariants
  modulation_e last_modulation_q;
  logic last_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_modulation_q <= MOD_QPSK;
      last_start_q <= 1'b0;
    end else if (in_valid) begin
      last_modulation_q <= in_modulation;
      last_start_q <= in_sf_start || !in_framed;
    end
  end

  `MKB_ASSERT(one_modulation_per_superframe,
              open && in_valid && in_framed && !last_start_q |-> in_modulation == last_modulation_q,
              clk_i, rst_ni)
  `MKB_ASSERT(latency_holds, $past(srst_i, 1) || $past(srst_i, LATENCY - 1) || !$past(rst_ni, 1)
              || !$past(rst_ni, LATENCY - 1) || (in_valid == $past(meta_i.valid, LATENCY - 1)),
              clk_i, rst_ni)
  `MKB_ASSERT_INIT(payload_fills_beats, (PAYLOAD_SYMBOLS % (2 * LANES) == 0) && (BEATS_QPSK > 0))
  `MKB_ASSERT_NEVER(push_into_full, push_o && !push_close_o && skid_full_i, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(close_without_reserve, push_close_o && !skid_reserve_free_i, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(close_carries_last, push_close_o && !push_last_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(push_outside_superframe, push_o && !open, clk_i, rst_ni)
  `MKB_ASSERT(state_legal, state_q inside {OUT_IDLE, OUT_OPEN, OUT_DROP}, clk_i, rst_ni)
  `MKB_ASSERT(count_in_range, int'(beat_count_q) < BEATS_QAM16, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(stop_with_valid, in_stop && in_valid, clk_i, rst_ni)
  `MKB_COVER(overflow_seen, status_o.overflow_event, clk_i, rst_ni)
  `MKB_COVER(superframe_dropped, status_o.sf_dropped, clk_i, rst_ni)

endmodule
