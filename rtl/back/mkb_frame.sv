`include "mkb_assert.svh"

module mkb_frame
  import mkb_pkg::*;
  import mkb_frame_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       srst_i,
    input  meta_t                      meta_i,
    input  sym_beat_t                  z_i,
    input  decision_beat_t             decision_i,
    input  meta_t                      cpr_in_meta_i,
    input  meta_t                      eq_meta_i,
    input  modulation_e                modulation_i,
    input  frame_cfg_t                 cfg_i,
    input  logic                       search_i,
    output meta_t                      meta_o,
    output sym_beat_t                  z_o,
    output decision_beat_t             decision_o,
    output logic           [LANES-1:0] cpr_sf_start_o,
    output logic                       cpr_framed_o,
    output modulation_e                eq_modulation_o,
    output logic                       preamble_quadrant_valid_o,
    output quadrant_t      [ POLS-1:0] preamble_quadrant_o,
    output frame_status_t              status_o
);

  localparam int unsigned WINDOW_BEATS = FRAME_WINDOW_BEATS;
  localparam int unsigned CORRELATOR_LATENCY = WINDOW_BEATS + 4;
  localparam int unsigned LATENCY = FRAME_LATENCY;
  localparam int unsigned DELAY = LATENCY - 1;
  localparam int unsigned CONTROL_STAGE = CORRELATOR_LATENCY;
  localparam int unsigned POSITION_W = SF_POS_W + 1;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned DISTANCE_W = 16;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [DISTANCE_W-1:0] distance_t;

  typedef struct packed {
    sym_beat_t z;
    decision_beat_t decision;
  } payload_t;

  localparam sf_pos_t LAST_START_POS = sf_pos_t'(SF_LEN - LANES);
  localparam position_t PREAMBLE_END = position_t'(PREAMBLE_LEN);
  localparam position_t SF_END = position_t'(SF_LEN);
  localparam tag_t SECOND_START = tag_t'(2 * SF_LEN);
  localparam tag_t GAP_OFFSET = tag_t'(1) << (DISTANCE_W - 1);
  localparam tag_t GAP_RANGE = tag_t'(1) << DISTANCE_W;

  // absolute quadrant of every decision, recorded Q removed
  quadrant_t [POLS-1:0][LANES-1:0] absolute_quadrant;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        absolute_quadrant[pol][lane] = sign_quadrant(
            decision_i[pol][lane].i_neg, decision_i[pol][lane].q_neg) + meta_i.quadrant[pol];
      end
    end
  end

  // correlator
  logic continuous;
  logic [LANES-1:0] direct;
  logic [LANES-1:0] swap;
  logic [LANES-1:0] check_x;
  logic [LANES-1:0] check_y;
  quadrant_t [LANES-1:0] hypothesis_x;
  quadrant_t [LANES-1:0] hypothesis_y;

  mkb_frame_correlator u_correlator (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .srst_i            (srst_i),
      .valid_i           (meta_i.valid),
      .restart_i         (meta_i.restart),
      .quadrant_i        (absolute_quadrant),
      .detect_threshold_i(cfg_i.detect_threshold),
      .check_threshold_i (cfg_i.check_threshold),
      .continuous_o      (continuous),
      .direct_o          (direct),
      .swap_o            (swap),
      .check_x_o         (check_x),
      .check_y_o         (check_y),
      .hypothesis_x_o    (hypothesis_x),
      .hypothesis_y_o    (hypothesis_y)
  );

  // delay line
  meta_t [DELAY-1:0] meta_q;
  payload_t [DELAY-1:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (srst_i) begin
      meta_q <= '0;
    end else begin
      meta_q <= {meta_q[DELAY-2:0], meta_i};
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q <= {payload_q[DELAY-2:0], {z_i, decision_i}};
  end

  // summary, first detecting lane and the results at the lock lane
  frame_state_e state_q;
  lane_t lane_q;
  lane_t first_lane;
  logic summary_continuous_q;
  logic any_direct_q;
  logic any_swap_q;
  lane_t first_lane_q;
  logic lane_direct_q;
  logic lane_check_q;
  quadrant_t [POLS-1:0] lane_quadrant_q;

  // lowest set lane by a tree, a node takes its lower half when that has a bit set
  always_comb begin
    logic [LANES-1:0] any;
    lane_t index[LANES];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      any[lane]   = direct[lane];
      index[lane] = lane_t'(lane);
    end
    for (int unsigned span = 1; span < LANES; span = 2 * span) begin
      for (int unsigned lane = 0; lane < LANES; lane += 2 * span) begin
        if (!any[lane]) begin
          index[lane] = index[lane+span];
        end
        any[lane] = any[lane] || any[lane+span];
      end
    end
    first_lane = index[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_continuous_q <= 1'b0;
    end else if (srst_i) begin
      summary_continuous_q <= 1'b0;
    end else begin
      summary_continuous_q <= continuous;
    end
  end

  always_ff @(posedge clk_i) begin
    any_direct_q <= |direct;
    any_swap_q <= |swap;
    first_lane_q <= first_lane;
    lane_direct_q <= direct[lane_q];
    lane_check_q <= check_x[lane_q] && check_y[lane_q];
    lane_quadrant_q <= {hypothesis_y[lane_q], hypothesis_x[lane_q]};
  end

  // search and lock control
  logic beat_valid;
  logic beat_restart;
  tag_t beat_tag;
  logic start_in_beat;
  logic miss_reached;
  sf_pos_t pos_q;
  sf_pos_t pos_d;
  sf_pos_t pos_advanced;
  logic [MISS_W-1:0] miss_q;
  logic [MISS_W-1:0] miss_d;
  tag_t candidate_tag_q;
  tag_t candidate_tag_d;
  frame_state_e state_d;
  lane_t lane_d;
  logic framed;
  logic quadrant_valid;
  logic miss;
  logic boundary;
  logic lock_taken;
  logic search_beat;

  assign beat_valid = meta_q[CONTROL_STAGE].valid;
  assign beat_restart = meta_q[CONTROL_STAGE].restart;
  assign beat_tag = meta_q[CONTROL_STAGE].tag;
  assign start_in_beat = (pos_q == '0) || (pos_q > LAST_START_POS);
  assign miss_reached = ({1'b0, miss_q} + 1'b1) >= {1'b0, cfg_i.miss_limit};

  always_comb begin
    if ({1'b0, pos_q} + POSITION_W'(LANES) >= SF_END) begin
      pos_advanced = pos_q + sf_pos_t'(LANES) - sf_pos_t'(SF_LEN);
    end else begin
      pos_advanced = pos_q + sf_pos_t'(LANES);
    end
  end

  always_comb begin
    state_d = state_q;
    lane_d = lane_q;
    pos_d = pos_q;
    miss_d = miss_q;
    candidate_tag_d = candidate_tag_q;
    framed = 1'b0;
    quadrant_valid = 1'b0;
    miss = 1'b0;
    boundary = 1'b0;
    lock_taken = 1'b0;
    search_beat = 1'b0;

    if (!search_i) begin
      state_d = FRAME_IDLE;
      miss_d  = '0;
    end else begin
      case (state_q)
        FRAME_IDLE: begin
          state_d = FRAME_SEARCH;
        end

        FRAME_SEARCH: begin
          search_beat = beat_valid;
        end

        FRAME_CONFIRM: begin
          if (beat_valid && beat_restart) begin
            search_beat = 1'b1;
          end else if (beat_valid) begin
            pos_d = pos_advanced;
            if (start_in_beat) begin
              if (summary_continuous_q && lane_direct_q) begin
                state_d = FRAME_LOCKED;
                framed = 1'b1;
                quadrant_valid = 1'b1;
                boundary = 1'b1;
                lock_taken = 1'b1;
                miss_d = '0;
              end else begin
                search_beat = 1'b1;
              end
            end
          end
        end

        FRAME_LOCKED: begin
          if (beat_valid && beat_restart) begin
            search_beat = 1'b1;
          end else if (beat_valid) begin
            framed = 1'b1;
            pos_d  = pos_advanced;
            if (start_in_beat) begin
              boundary = 1'b1;
              if (summary_continuous_q && lane_check_q) begin
                quadrant_valid = 1'b1;
                miss_d = '0;
              end else begin
                miss = 1'b1;
                if (miss_reached) begin
                  state_d = FRAME_SEARCH;
                  miss_d  = '0;
                end else begin
                  miss_d = miss_q + 1'b1;
                end
              end
            end
          end
        end

        FRAME_SWAPPED: begin
          state_d = FRAME_SWAPPED;
        end

        default: begin
          state_d = FRAME_IDLE;
        end
      endcase

      // a candidate, a swap, or nothing
      if (search_beat) begin
        state_d = FRAME_SEARCH;
        if (summary_continuous_q && any_swap_q) begin
          state_d = FRAME_SWAPPED;
        end else if (summary_continuous_q && any_direct_q) begin
          state_d = FRAME_CONFIRM;
          lane_d = first_lane_q;
          pos_d = sf_pos_t'(LANES) - sf_pos_t'(first_lane_q);
          candidate_tag_d = beat_tag + tag_t'(first_lane_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FRAME_IDLE;
      lane_q <= '0;
      pos_q <= '0;
      miss_q <= '0;
      candidate_tag_q <= '0;
    end else if (srst_i) begin
      state_q <= FRAME_IDLE;
      lane_q <= '0;
      pos_q <= '0;
      miss_q <= '0;
      candidate_tag_q <= '0;
    end else begin
      state_q <= state_d;
      lane_q <= lane_d;
      pos_q <= pos_d;
      miss_q <= miss_d;
      candidate_tag_q <= candidate_tag_d;
    end
  end

  // per-beat results for the annotation stage
  logic beat_framed_q;
  sf_pos_t beat_pos_q;
  logic beat_quadrant_valid_q;
  quadrant_t [POLS-1:0] beat_quadrant_q;
  logic beat_miss_q;
  logic beat_boundary_q;
  logic beat_locked_q;
  logic beat_swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_framed_q <= 1'b0;
      beat_pos_q <= '0;
      beat_quadrant_valid_q <= 1'b0;
      beat_quadrant_q <= '0;
      beat_miss_q <= 1'b0;
      beat_boundary_q <= 1'b0;
      beat_locked_q <= 1'b0;
      beat_swap_q <= 1'b0;
    end else if (srst_i) begin
      beat_framed_q <= 1'b0;
      beat_pos_q <= '0;
      beat_quadrant_valid_q <= 1'b0;
      beat_quadrant_q <= '0;
      beat_miss_q <= 1'b0;
      beat_boundary_q <= 1'b0;
      beat_locked_q <= 1'b0;
      beat_swap_q <= 1'b0;
    end else begin
      beat_framed_q <= framed;
      beat_pos_q <= framed ? pos_q : '0;
      beat_quadrant_valid_q <= quadrant_valid;
      beat_quadrant_q <= lane_quadrant_q;
      beat_miss_q <= miss;
      beat_boundary_q <= boundary;
      beat_locked_q <= framed || (state_d == FRAME_LOCKED);
      beat_swap_q <= state_d == FRAME_SWAPPED;
    end
  end

  // annotation
  logic [LANES-1:0] start_mask;
  logic [LANES-1:0] preamble_mask;
  logic [LANES-1:0] pilot_mask;
  logic locked_q;
  logic swap_detected_q;
  logic preamble_miss_q;
  logic sf_boundary_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      position_t position;
      position = position_t'(beat_pos_q) + position_t'(lane);
      start_mask[lane] = beat_framed_q && ((position == '0) || (position == SF_END));
      preamble_mask[lane] = beat_framed_q && ((position < PREAMBLE_END) || (position >= SF_END));
      pilot_mask[lane] = beat_framed_q && !preamble_mask[lane] &&
          (position[$clog2(PILOT_PERIOD)-1:0] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_o <= '0;
      preamble_quadrant_valid_o <= 1'b0;
      preamble_quadrant_o <= '0;
      locked_q <= 1'b0;
      swap_detected_q <= 1'b0;
      preamble_miss_q <= 1'b0;
      sf_boundary_q <= 1'b0;
    end else if (srst_i) begin
      meta_o <= '0;
      preamble_quadrant_valid_o <= 1'b0;
      preamble_quadrant_o <= '0;
      locked_q <= 1'b0;
      swap_detected_q <= 1'b0;
      preamble_miss_q <= 1'b0;
      sf_boundary_q <= 1'b0;
    end else begin
      meta_o <= meta_q[DELAY-1];
      meta_o.framed <= beat_framed_q;
      meta_o.sf_pos <= beat_pos_q;
      meta_o.sf_start <= start_mask;
      meta_o.preamble <= preamble_mask;
      meta_o.pilot <= pilot_mask;
      preamble_quadrant_valid_o <= beat_quadrant_valid_q;
      if (beat_quadrant_valid_q) begin
        preamble_quadrant_o <= beat_quadrant_q;
      end
      locked_q <= beat_locked_q;
      swap_detected_q <= beat_swap_q;
      preamble_miss_q <= beat_miss_q;
      sf_boundary_q <= beat_boundary_q;
    end
  end

  assign status_o = '{
          locked: locked_q,
          swap_detected: swap_detected_q,
          preamble_miss: preamble_miss_q,
          sf_boundary: sf_boundary_q,
          quadrant: preamble_quadrant_o
      };

  always_ff @(posedge clk_i) begin
    {z_o, decision_o} <= payload_q[DELAY-1];
  end

  // superframe starts at the carrier recovery input and at the equalizer output
  // Tags of consecutive valid beats differ by exactly LANES, so the mask of the
  // next valid beat is computed from the tag of this one and held in a register.
  // The expected start moves on one cycle after it was used, and the beat in
  // that cycle is not evaluated, which keeps the 32-bit add out of the tag path.
  localparam int unsigned POINT_CPR = 0;
  localparam int unsigned POINT_EQ = 1;
  localparam int unsigned POINTS = 2;

  tag_t first_start;
  logic [POINTS-1:0] point_valid;
  tag_t [POINTS-1:0] point_tag;
  logic [POINTS-1:0][LANES-1:0] point_start;
  logic [POINTS-1:0] point_framed;
  logic armed_q;

  assign first_start = candidate_tag_q + SECOND_START;
  assign point_valid = {eq_meta_i.valid, cpr_in_meta_i.valid};
  assign point_tag   = {eq_meta_i.tag, cpr_in_meta_i.tag};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (srst_i) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= state_d == FRAME_LOCKED;
    end
  end

  for (genvar point = 0; point < POINTS; point++) begin : g_point
    tag_t next_start_q;
    logic advance_q;
    logic predicting_q;
    logic [LANES-1:0] pending_q;
    distance_t start_distance;
    logic start_next;
    logic start_passed;

    assign start_distance = next_start_q[DISTANCE_W-1:0] - point_tag[point][DISTANCE_W-1:0]
        - distance_t'(LANES);
    assign start_next = !start_distance[DISTANCE_W-1] && (start_distance < distance_t'(LANES));
    assign start_passed = start_distance[DISTANCE_W-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_start_q <= '0;
        advance_q <= 1'b0;
        predicting_q <= 1'b0;
        pending_q <= '0;
      end else if (srst_i) begin
        next_start_q <= '0;
        advance_q <= 1'b0;
        predicting_q <= 1'b0;
        pending_q <= '0;
      end else begin
        advance_q <= 1'b0;
        if (lock_taken || !armed_q) begin
          predicting_q <= 1'b0;
          pending_q <= '0;
        end else if (point_valid[point]) begin
          pending_q <= '0;
          if (!advance_q) begin
            advance_q <= start_next || start_passed;
            if (start_next) begin
              predicting_q <= 1'b1;
              pending_q[start_distance[LANE_W-1:0]] <= 1'b1;
            end
          end
        end
        if (lock_taken) begin
          next_start_q <= first_start;
        end else if (advance_q) begin
          next_start_q <= next_start_q + tag_t'(SF_LEN);
        end
      end
    end

    assign point_start[point]  = (predicting_q && armed_q && point_valid[point]) ? pending_q : '0;
    assign point_framed[point] = predicting_q && armed_q;

    // invariants
    tag_t start_gap;
    tag_t expected_tag_q;

    assign start_gap = next_start_q - point_tag[point] - tag_t'(LANES);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expected_tag_q <= '0;
      end else if (point_valid[point]) begin
        expected_tag_q <= point_tag[point] + tag_t'(LANES);
      end
    end

    `MKB_ASSERT(start_gap_in_range,
                !(armed_q && point_valid[point]) || (start_gap + GAP_OFFSET < GAP_RANGE), clk_i,
                rst_ni)
    `MKB_ASSERT(point_start_onehot, $onehot0(point_start[point]), clk_i, rst_ni)
    `MKB_ASSERT(tags_consecutive,
                !(predicting_q && point_valid[point]) || (point_tag[point] == expected_tag_q),
                clk_i, rst_ni)
  end

  assign cpr_sf_start_o = point_start[POINT_CPR];
  assign cpr_framed_o   = point_framed[POINT_CPR];

  // modulation of the beat at the equalizer output
  // While locked, a new setting is taken only after a predicted start, so
  // that every payload symbol of a superframe has one modulation.
  modulation_e eq_modulation_q;
  logic modulation_take;

  assign modulation_take = srst_i || state_q != FRAME_LOCKED || (|point_start[POINT_EQ]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_modulation_q <= MOD_QPSK;
    end else if (modulation_take) begin
      eq_modulation_q <= modulation_i;
    end
  end

  assign eq_modulation_o = eq_modulation_q;

  // only the tag and the valid bit of the two inputs ahead of the unit are used
  logic unused_point_meta;
  assign unused_point_meta = ^{cpr_in_meta_i, eq_meta_i, point_framed[POINT_EQ]};

  `MKB_ASSERT_INIT(delay_covers_controller, DELAY > CONTROL_STAGE + 1)
  `MKB_ASSERT_INIT(superframe_whole_beats, SF_LEN % LANES == 0)
  `MKB_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(search_known, search_i, clk_i, rst_ni)
  `MKB_ASSERT(position_in_range, pos_q < sf_pos_t'(SF_LEN), clk_i, rst_ni)
  `MKB_ASSERT(lock_one_superframe_on,
              !lock_taken || (beat_tag + tag_t'(lane_q) == candidate_tag_q + tag_t'(SF_LEN)),
              clk_i, rst_ni)
  `MKB_ASSERT(modulation_after_start, !$past(modulation_take) |-> $stable(eq_modulation_q), clk_i,
              rst_ni)
  `MKB_ASSERT(start_onehot, $onehot0(meta_o.sf_start), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(pilot_in_preamble, |(meta_o.pilot & meta_o.preamble), clk_i, rst_ni)
  `MKB_ASSERT(quadrant_with_start,
              !preamble_quadrant_valid_o || (meta_o.valid && meta_o.framed && (|meta_o.sf_start)),
              clk_i, rst_ni)
  `MKB_ASSERT(framed_only_valid, !meta_o.framed || meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT(boundary_with_start, status_o.sf_boundary == (|meta_o.sf_start), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(lock_and_swap, status_o.locked && status_o.swap_detected, clk_i, rst_ni)

endmodule
