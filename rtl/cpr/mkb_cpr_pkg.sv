package mkb_cpr_pkg;

  import mkb_pkg::*;

  // sub-blocks of the tentative pass
  localparam int unsigned SUB_LEN = 4;
  localparam int unsigned SUBS = LANES / SUB_LEN;
  localparam int unsigned WINDOW_BEFORE = 6;
  localparam int unsigned WINDOW_AFTER = 6;
  localparam int unsigned SIDE_BEATS = (WINDOW_BEFORE + LANES - 1) / LANES;
  localparam int unsigned EXT_LEN = LANES + WINDOW_BEFORE + WINDOW_AFTER;

  // fourth power
  localparam int unsigned POWER_W = 2 * SYM_W;
  localparam int unsigned SQUARE_W = 16;
  localparam int unsigned SQUARE_SHIFT = 8;
  localparam int unsigned FOURTH_W = 20;
  localparam int unsigned FOURTH_SHIFT = 6;
  localparam int unsigned WINSUM_W = 24;
  localparam logic [POWER_W-1:0] RING_INNER_LIMIT = POWER_W'(34340);
  localparam logic [POWER_W-1:0] RING_OUTER_LIMIT = POWER_W'(98304);

  // angles and phases
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned QUARTER_W = ANGLE_W - 2;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned CORDIC_LATENCY = ANGLE_W + 1;
  localparam int unsigned ROM_LATENCY = 2;
  localparam int unsigned RELATIVE_IN_W = 18;

  // terms and sums
  localparam int unsigned TERM_W = 16;
  localparam int unsigned TERM_SHIFT = 6;
  localparam int unsigned HISTORY = 32;
  localparam int unsigned WINDOW_MAX = 32;
  localparam int unsigned SINCE_W = 6;
  localparam int unsigned V_W = 24;
  localparam int unsigned V_FRAC = 2;
  localparam int unsigned ALPHA_FRAC = 15;
  localparam int unsigned LEVEL_W = 9;

  // alpha-power table: entries 1..LANES, then alpha^(L+1) and alpha^(2N)
  localparam int unsigned POWERS = LANES + 2;
  localparam int unsigned POWER_L1 = LANES;
  localparam int unsigned POWER_2N = LANES + 1;
  localparam int unsigned CHAIN_MAX = (2 * LANES > WINDOW_MAX + 1) ? 2 * LANES : WINDOW_MAX + 1;
  localparam int unsigned CHAIN_W = $clog2(CHAIN_MAX + 1);

  // normalization
  localparam int unsigned NORM_W = 16;
  localparam int unsigned NORM_MSB = NORM_W - 2;
  localparam int unsigned MSB_W = $clog2(V_W);
  localparam int unsigned NORM_SQ_W = 32;
  localparam int unsigned RSQRT_OUT_W = 16;
  localparam int unsigned RSQRT_LATENCY = 8;
  localparam int unsigned FLOOR_SHIFT = 14;
  localparam int unsigned PHASOR_SHIFT = 20;

  // relative phase average
  localparam int unsigned RELATIVE_W = 30;
  localparam int unsigned RELATIVE_FRAC = 16;
  localparam int unsigned RELATIVE_SHIFT = 12;
  localparam int unsigned CROSS_W = 13;

  // pipeline depths in cycles
  localparam int unsigned FOURTH_LATENCY = 4;
  localparam int unsigned WINSUM_LATENCY = 3;
  localparam int unsigned JOINT_SUM_LATENCY = 2;
  localparam int unsigned UNWRAP_LATENCY = 3;
  localparam int unsigned DEROTATE_LATENCY = 3;
  localparam int unsigned TENTATIVE_LATENCY = FOURTH_LATENCY + SIDE_BEATS + WINSUM_LATENCY
      + JOINT_SUM_LATENCY + CORDIC_LATENCY + UNWRAP_LATENCY + ROM_LATENCY + DEROTATE_LATENCY;
  localparam int unsigned TERMS_LATENCY = 5;
  localparam int unsigned SCAN_LEVELS = 2 * $clog2(LANES) - 1;
  localparam int unsigned SCAN_LATENCY = 2 * SCAN_LEVELS;
  localparam int unsigned JOIN_LATENCY = 4;
  localparam int unsigned NORMALIZE_LATENCY = 4 + RSQRT_LATENCY + 2;
  localparam int unsigned JOINT_V_LATENCY = 3;
  localparam int unsigned HOLD_LATENCY = 1;
  localparam int unsigned JOINT_Y_LATENCY = 2;
  localparam int unsigned FINAL_LATENCY = 3;
  localparam int unsigned GATE_LATENCY = 1;

  // stage of each step, counted from the input register (stage 0)
  localparam int unsigned STAGE_TENTATIVE = 0;
  localparam int unsigned STAGE_TERMS = STAGE_TENTATIVE + TENTATIVE_LATENCY;
  localparam int unsigned STAGE_SCAN = STAGE_TERMS + TERMS_LATENCY;
  localparam int unsigned STAGE_JOIN = STAGE_SCAN + SCAN_LATENCY;
  localparam int unsigned STAGE_V = STAGE_JOIN + JOIN_LATENCY;
  localparam int unsigned STAGE_NORMALIZE = STAGE_V + JOINT_V_LATENCY;
  localparam int unsigned STAGE_HOLD_X = STAGE_NORMALIZE + NORMALIZE_LATENCY;
  localparam int unsigned STAGE_JOINT_Y = STAGE_HOLD_X + HOLD_LATENCY;
  localparam int unsigned STAGE_HOLD_Y = STAGE_JOINT_Y + JOINT_Y_LATENCY;
  localparam int unsigned STAGE_FINAL = STAGE_HOLD_Y + HOLD_LATENCY;
  localparam int unsigned STAGE_GATE = STAGE_FINAL + FINAL_LATENCY;
  localparam int unsigned STAGE_OUT = STAGE_GATE + GATE_LATENCY;

  // beats in flight that may still read a table after it is replaced
  localparam int unsigned TABLE_GUARD = STAGE_V + 2;

  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
  } term_t;

  typedef struct packed {
    logic signed [V_W-1:0] re;
    logic signed [V_W-1:0] im;
  } vsum_t;

  typedef struct packed {
    logic signed [FOURTH_W-1:0] re;
    logic signed [FOURTH_W-1:0] im;
  } fourth_t;

  typedef struct packed {
    logic signed [WINSUM_W-1:0] re;
    logic signed [WINSUM_W-1:0] im;
  } winsum_t;

  typedef struct packed {
    logic signed [LEVEL_W-1:0] re;
    logic signed [LEVEL_W-1:0] im;
  } level_t;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [ALPHA_W-1:0] power_t;
  typedef logic [WINDOW_W-1:0] window_t;

  typedef term_t [LANES-1:0] term_lanes_t;
  typedef vsum_t [LANES-1:0] vsum_lanes_t;
  typedef vsum_lanes_t [POLS-1:0] vsum_beat_t;
  typedef level_t [LANES-1:0] level_lanes_t;
  typedef level_lanes_t [POLS-1:0] level_beat_t;

  // one bank of the alpha-power table with the settings it was made for
  typedef struct packed {
    power_t [POWERS-1:0] power;
    alpha_t alpha;
    window_t window;
    logic joint;
  } table_t;

  typedef table_t [1:0] tables_t;

  // table switch inside a beat
  typedef struct packed {
    logic switched;
    logic [LANE_W-1:0] lane;
  } switch_t;

  // control that travels with a beat
  typedef struct packed {
    logic valid;
    logic restart;
    switch_t switch_at;
    logic bank;
    logic [LANES-1:0] joint;
    modulation_e modulation;
    phase_t relative;
  } beat_ctrl_t;

  // per-lane views of the beat control
  function automatic logic lane_bank(switch_t switch_at, logic bank, int unsigned lane);
    if (switch_at.switched && lane >= int'(switch_at.lane)) begin
      return !bank;
    end
    return bank;
  endfunction

  // restart is set only with valid, and a switch happens only in a valid beat
  function automatic logic lane_restart(logic restart, switch_t switch_at, int unsigned lane);
    return (restart && lane == 0) || (switch_at.switched && lane == int'(switch_at.lane));
  endfunction


  // slicer: decision bits of one component pair
  localparam int SLICE_THRESHOLD = QAM16_THRESHOLD;

  function automatic logic component_outer(logic signed [15:0] value);
    logic [15:0] magnitude;
    magnitude = value[15] ? 16'(-value) : 16'(value);
    return magnitude >= 16'(SLICE_THRESHOLD);
  endfunction

  function automatic decision_t slice(logic signed [15:0] re, logic signed [15:0] im,
                                      modulation_e modulation);
    decision_t decision;
    decision.i_neg   = re[15];
    decision.q_neg   = im[15];
    decision.i_outer = (modulation == MOD_QAM16) && component_outer(re);
    decision.q_outer = (modulation == MOD_QAM16) && component_outer(im);
    return decision;
  endfunction

  // constellation value of a decision
  function automatic logic signed [LEVEL_W-1:0] component_level(logic neg, logic outer,
                                                                modulation_e modulation);
    logic signed [LEVEL_W-1:0] magnitude;
    if (modulation == MOD_QPSK) begin
      magnitude = LEVEL_W'(QPSK_LEVEL);
    end else if (outer) begin
      magnitude = LEVEL_W'(QAM16_OUTER);
    end else begin
      magnitude = LEVEL_W'(QAM16_INNER);
    end
    return neg ? -magnitude : magnitude;
  endfunction

  function automatic level_t decision_level(decision_t decision, modulation_e modulation);
    level_t level;
    level.re = component_level(decision.i_neg, decision.i_outer, modulation);
    level.im = component_level(decision.q_neg, decision.q_outer, modulation);
    return level;
  endfunction

endpackage
