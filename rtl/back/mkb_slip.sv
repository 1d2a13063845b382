`include "mkb_assert.svh"

module mkb_slip
  import mkb_pkg::*;
  import mkb_frame_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      srst_i,
    input  meta_t                     meta_i,
    input  sym_beat_t                 z_i,
    input  decision_beat_t            decision_i,
    input  logic                      preamble_quadrant_valid_i,
    input  quadrant_t      [POLS-1:0] preamble_quadrant_i,
    input  slip_cfg_t                 cfg_i,
    output quadrant_t      [POLS-1:0] quadrant_o,
    output meta_t                     meta_o,
    output sym_beat_t                 z_o,
    output decision_beat_t            decision_o,
    output slip_status_t              status_o
);

  localparam int unsigned LATENCY = SLIP_LATENCY;
  localparam int unsigned SEGMENTS = PILOTS_PER_BEAT;
  localparam int unsigned SEGMENT_LANES = LANES / SEGMENTS;
  localparam int unsigned PERIOD_W = $clog2(PILOT_PERIOD);
  localparam int unsigned ERRORS_W = 3;
  localparam sf_pos_t INDEX_OFFSET = sf_pos_t'(PREAMBLE_LEN - PILOT_PERIOD + 1);

  typedef logic [PILOT_INDEX_W-1:0] pilot_index_t;
  typedef logic [ERRORS_W-1:0] errors_t;
  typedef quadrant_t [POLS-1:0][LANES-1:0] turns_beat_t;

  typedef struct packed {
    sym_beat_t z;
    decision_beat_t decision;
  } payload_t;

  function automatic errors_t bit_errors(input quadrant_t error);
    case (error)
      2'd0: return errors_t'(0);
      2'd2: return errors_t'(2);
      default: return errors_t'(1);
    endcase
  endfunction

  // every lane at or above the lowest set lane, in log2(LANES) levels
  function automatic logic [LANES-1:0] prefix_or(input logic [LANES-1:0] mask);
    logic [LANES-1:0] onward;
    onward = mask;
    for (int unsigned span = 1; span < LANES; span = 2 * span) begin
      onward = onward | (onward << span);
    end
    return onward;
  endfunction

  // quadrant of the one lane set in the mask, by an OR tree
  function automatic quadrant_t select_lane(input logic [LANES-1:0] mask,
                                            input quadrant_t [LANES-1:0] values);
    quadrant_t node[LANES];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      node[lane] = mask[lane] ? values[lane] : '0;
    end
    for (int unsigned span = 1; span < LANES; span = 2 * span) begin
      for (int unsigned lane = 0; lane < LANES; lane += 2 * span) begin
        node[lane] = node[lane] | node[lane+span];
      end
    end
    return node[0];
  endfunction

  // stage 1, pilot errors against the absolute quadrant and lane masks
  quadrant_t [POLS-1:0][LANES-1:0] absolute_quadrant;
  logic [SEGMENTS-1:0][LANES-1:0] segment_pilot;
  logic [SEGMENTS-1:0] has_pilot;
  pilot_index_t [SEGMENTS-1:0] pilot_index;
  quadrant_t [POLS-1:0][SEGMENTS-1:0] pilot_error;
  logic [SEGMENTS-1:0][LANES-1:0] pilot_onward;
  logic [LANES-1:0] start_onward;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        absolute_quadrant[pol][lane] = sign_quadrant(
            decision_i[pol][lane].i_neg, decision_i[pol][lane].q_neg) + meta_i.quadrant[pol];
      end
    end

    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        segment_pilot[segment][lane] = meta_i.valid && meta_i.pilot[lane]
            && (lane / SEGMENT_LANES == segment);
      end
      has_pilot[segment] = |segment_pilot[segment];

      // index of the pilot at the first multiple of 32 in the segment
      pilot_index[segment] = pilot_index_t'(
          (meta_i.sf_pos + sf_pos_t'(segment * SEGMENT_LANES) - INDEX_OFFSET) >> PERIOD_W);

      for (int unsigned pol = 0; pol < POLS; pol++) begin
        pilot_error[pol][segment] = select_lane(segment_pilot[segment], absolute_quadrant[pol]) -
            pilot_quadrant((pol == 0) ? PRBS_X : PRBS_Y, int'(pilot_index[segment]));
      end

      pilot_onward[segment] = prefix_or(segment_pilot[segment]);
    end
  end

  assign start_onward = preamble_quadrant_valid_i ? prefix_or(meta_i.sf_start) : '0;

  meta_t meta1_q;
  payload_t payload1_q;
  logic [SEGMENTS-1:0] has_pilot_q;
  quadrant_t [POLS-1:0][SEGMENTS-1:0] pilot_error_q;
  logic [SEGMENTS-1:0][LANES-1:0] pilot_onward_q;
  logic [LANES-1:0] start_onward_q;
  logic preamble_valid_q;
  quadrant_t [POLS-1:0] preamble_quadrant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      has_pilot_q <= '0;
      preamble_valid_q <= 1'b0;
    end else if (srst_i) begin
      meta1_q <= '0;
      has_pilot_q <= '0;
      preamble_valid_q <= 1'b0;
    end else begin
      meta1_q <= meta_i;
      has_pilot_q <= has_pilot;
      preamble_valid_q <= preamble_quadrant_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    payload1_q <= {z_i, decision_i};
    pilot_error_q <= pilot_error;
    pilot_onward_q <= pilot_onward;
    start_onward_q <= start_onward;
    preamble_quadrant_q <= preamble_quadrant_i;
  end

  // stage 2, slip decisions in lane order and the turns per lane
  quadrant_t [POLS-1:0] quadrant_q;
  quadrant_t [POLS-1:0] quadrant_d;
  quadrant_t [POLS-1:0] last_error_q;
  quadrant_t [POLS-1:0] last_error_d;
  quadrant_t [POLS-1:0][SEGMENTS-1:0] quadrant_after;
  logic [POLS-1:0][SEGMENTS-1:0] confirmed;
  logic [POLS-1:0] slip;
  errors_t [POLS-1:0] errors;
  turns_beat_t turns;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      quadrant_t quadrant;
      quadrant_t last_error;
      quadrant = quadrant_q[pol];
      last_error = last_error_q[pol];
      slip[pol] = 1'b0;
      errors[pol] = '0;

      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        quadrant_t error;
        error = pilot_error_q[pol][segment] - quadrant;
        confirmed[pol][segment] = 1'b0;
        if (has_pilot_q[segment]) begin
          if (cfg_i.enable && (error != '0) && (error == last_error)) begin
            quadrant = quadrant + error;
            last_error = '0;
            confirmed[pol][segment] = 1'b1;
            slip[pol] = 1'b1;
          end else begin
            last_error  = error;
            errors[pol] = errors[pol] + bit_errors(error);
          end
        end
        quadrant_after[pol][segment] = quadrant;
      end

      // an unframed beat or the preamble ends any pending pilot error
      if (meta1_q.valid && !meta1_q.framed) begin
        last_error = '0;
      end
      if (preamble_valid_q) begin
        quadrant   = preamble_quadrant_q[pol];
        last_error = '0;
      end
      quadrant_d[pol]   = quadrant;
      last_error_d[pol] = last_error;

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        quadrant_t applied;
        applied = quadrant_q[pol];
        for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
          if (confirmed[pol][segment] && pilot_onward_q[segment][lane]) begin
            applied = quadrant_after[pol][segment];
          end
        end
        if (start_onward_q[lane]) begin
          applied = preamble_quadrant_q[pol];
        end
        turns[pol][lane] = applied - meta1_q.quadrant[pol];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q   <= '0;
      last_error_q <= '0;
    end else if (srst_i) begin
      quadrant_q   <= '0;
      last_error_q <= '0;
    end else begin
      quadrant_q   <= quadrant_d;
      last_error_q <= last_error_d;
    end
  end

  assign quadrant_o = quadrant_q;

  logic [PILOTS_PER_BEAT_W-1:0] pilot_count;

  always_comb begin
    pilot_count = '0;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      pilot_count = pilot_count + PILOTS_PER_BEAT_W'(has_pilot_q[segment]);
    end
  end

  meta_t meta2_q;
  payload_t payload2_q;
  turns_beat_t turns_q;
  slip_status_t status2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta2_q   <= '0;
      status2_q <= '0;
    end else if (srst_i) begin
      meta2_q   <= '0;
      status2_q <= '0;
    end else begin
      meta2_q <= meta1_q;
      status2_q.slip_event <= slip;
      status2_q.pilot_seen <= {POLS{|has_pilot_q}};
      status2_q.pilot_count <= pilot_count;
      status2_q.pilot_bit_errors <= errors;
    end
  end

  always_ff @(posedge clk_i) begin
    payload2_q <= payload1_q;
    turns_q <= turns;
  end

  // stage 3, rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_o   <= '0;
      status_o <= '0;
    end else if (srst_i) begin
      meta_o   <= '0;
      status_o <= '0;
    end else begin
      meta_o   <= meta2_q;
      status_o <= status2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        z_o[pol][lane] <= rotate_symbol(payload2_q.z[pol][lane], turns_q[pol][lane]);
        decision_o[pol][lane] <= rotate_decision(
            payload2_q.decision[pol][lane], turns_q[pol][lane]
        );
      end
    end
  end

  // invariants
  `MKB_ASSERT_INIT(two_pilots_at_most, SEGMENTS <= 2)
  `MKB_ASSERT_INIT(segment_holds_one_pilot, SEGMENT_LANES <= PILOT_PERIOD)
  `MKB_ASSERT_KNOWN(preamble_valid_known, preamble_quadrant_valid_i, clk_i, rst_ni)
  `MKB_ASSERT(preamble_on_start,
              !preamble_quadrant_valid_i || (meta_i.valid && meta_i.framed && (|meta_i.sf_start)),
              clk_i, rst_ni)
  `MKB_ASSERT(pilots_framed, !(meta_i.valid && (|meta_i.pilot)) || meta_i.framed, clk_i, rst_ni)
  `MKB_ASSERT(one_pilot_per_segment, $onehot0(segment_pilot[0]) && $onehot0
              (segment_pilot[SEGMENTS-1]), clk_i, rst_ni)
  `MKB_ASSERT(quadrant_known, !$isunknown(quadrant_q), clk_i, rst_ni)
  `MKB_ASSERT(tag_order, !meta_o.valid || (meta_o.tag == $past(meta_i.tag, LATENCY)), clk_i, rst_ni)

endmodule
