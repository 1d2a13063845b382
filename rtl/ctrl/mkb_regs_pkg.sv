package mkb_regs_pkg;

  import mkb_pkg::*;

  localparam logic [7:0] VERSION = 8'h01;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // identification and control
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_CTRL = 12'h004;
  localparam addr_t ADDR_STATUS = 12'h008;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h00C;
  localparam addr_t ADDR_STATE = 12'h010;
  localparam addr_t ADDR_TED_FREQ = 12'h014;
  localparam addr_t ADDR_FOE_STEP_STATUS = 12'h018;
  localparam addr_t ADDR_INGRESS_POWER = 12'h01C;
  localparam addr_t ADDR_ADAPT_ERROR = 12'h020;

  // counters
  localparam addr_t ADDR_COUNTER_BASE = 12'h040;
  localparam int unsigned COUNTERS = 15;
  localparam int unsigned CNT_SLIP_X = 0;
  localparam int unsigned CNT_SLIP_Y = 1;
  localparam int unsigned CNT_PILOT_ERRORS_X = 2;
  localparam int unsigned CNT_PILOT_ERRORS_Y = 3;
  localparam int unsigned CNT_DROPPED_SF = 4;
  localparam int unsigned CNT_ABORTS = 5;
  localparam int unsigned CNT_OVERFLOWS = 6;
  localparam int unsigned CNT_PREAMBLE_MISSES = 7;
  localparam int unsigned CNT_LOCK_LOSSES = 8;
  localparam int unsigned CNT_RELOCKS = 9;
  localparam int unsigned CNT_TIMEOUTS = 10;
  localparam int unsigned CNT_SINGULAR = 11;
  localparam int unsigned CNT_GUARD_LIMIT = 12;
  localparam int unsigned CNT_RETURN_LIMIT = 13;
  localparam int unsigned CNT_EARLY_LOSSES = 14;
  localparam int unsigned COUNT_STEP_W = 3;

  // monitor results
  localparam addr_t ADDR_MON_EVM = 12'h080;
  localparam addr_t ADDR_MON_SNR = 12'h084;
  localparam addr_t ADDR_MON_NOISE_VAR = 12'h088;
  localparam addr_t ADDR_MON_PHASE_VAR = 12'h08C;
  localparam addr_t ADDR_MON_OFFSET = 12'h090;
  localparam addr_t ADDR_MON_LLR_SCALE = 12'h094;
  localparam addr_t ADDR_MON_SIGMA_P = 12'h098;
  localparam addr_t ADDR_MON_SIGMA_N = 12'h09C;
  localparam addr_t ADDR_MON_IMPLIED_L = 12'h0A0;
  localparam addr_t ADDR_MON_IMPLIED_ALPHA = 12'h0A4;

  // capture
  localparam addr_t ADDR_CAPTURE_CMD = 12'h304;
  localparam addr_t ADDR_CAPTURE_STATUS = 12'h308;
  localparam addr_t ADDR_CAPTURE_ADDR = 12'h30C;
  localparam addr_t ADDR_CAPTURE_DATA = 12'h310;
  localparam int unsigned CAPTURE_ADDR_W = 12;
  localparam int unsigned CMD_ARM = 0;
  localparam int unsigned CMD_TRIGGER = 1;

  // sticky status bits
  localparam int unsigned STATUS_BITS = 18;
  localparam int unsigned ST_OVERFLOW = 0;
  localparam int unsigned ST_ABORT = 1;
  localparam int unsigned ST_SLIP_X = 2;
  localparam int unsigned ST_SLIP_Y = 3;
  localparam int unsigned ST_PREAMBLE_MISS = 4;
  localparam int unsigned ST_LOCK_LOST = 5;
  localparam int unsigned ST_RELOCK = 6;
  localparam int unsigned ST_SINGULAR = 7;
  localparam int unsigned ST_TIMEOUT = 8;
  localparam int unsigned ST_CAPTURE_DONE = 9;
  localparam int unsigned ST_LOS = 10;
  localparam int unsigned ST_LOCKED = 11;
  localparam int unsigned ST_MONITOR = 12;
  localparam int unsigned ST_SF_DROPPED = 13;
  localparam int unsigned ST_SNR_LOW = 14;
  localparam int unsigned ST_PHASE_VAR_HIGH = 15;
  localparam int unsigned ST_GUARD_LIMIT = 16;
  localparam int unsigned ST_RETURN_LIMIT = 17;

  // settings, stored in one table of words
  localparam int unsigned SETTINGS = 50;
  localparam int unsigned SET_MODULATION = 0;
  localparam int unsigned SET_INGRESS_DELAY = 1;
  localparam int unsigned SET_INGRESS_FRAC = 2;
  localparam int unsigned SET_INGRESS_LOOP = 3;
  localparam int unsigned SET_INGRESS_AGC = 4;
  localparam int unsigned SET_INGRESS_LOS = 5;
  localparam int unsigned SET_TED_GAIN = 6;
  localparam int unsigned SET_TED_LOCK_ERROR = 7;
  localparam int unsigned SET_TED_LOCK_DRIFT = 8;
  localparam int unsigned SET_TED_LOCK_WINDOW = 9;
  localparam int unsigned SET_ADAPT_MU = 10;
  localparam int unsigned SET_ADAPT_LEAK = 11;
  localparam int unsigned SET_ADAPT_BYPASS = 12;
  localparam int unsigned SET_ADAPT_CMA_RADIUS = 13;
  localparam int unsigned SET_ADAPT_RDE_INNER = 14;
  localparam int unsigned SET_ADAPT_RDE_MIDDLE = 15;
  localparam int unsigned SET_ADAPT_RDE_OUTER = 16;
  localparam int unsigned SET_ADAPT_SINGULAR = 17;
  localparam int unsigned SET_FOE_LEAK = 18;
  localparam int unsigned SET_FOE_RING_INNER = 19;
  localparam int unsigned SET_FOE_RING_OUTER = 20;
  localparam int unsigned SET_FOE_STEP = 21;
  localparam int unsigned SET_CPR_ALPHA = 22;
  localparam int unsigned SET_CPR_WINDOW = 23;
  localparam int unsigned SET_CPR_FLOOR = 24;
  localparam int unsigned SET_CPR_RELATIVE_LEAK = 25;
  localparam int unsigned SET_FRAME_THRESHOLD = 26;
  localparam int unsigned SET_SLIP_ENABLE = 27;
  localparam int unsigned SET_DEMAP_CTRL = 28;
  localparam int unsigned SET_DEMAP_SCALE = 29;
  localparam int unsigned SET_MONITOR_WINDOW = 30;
  localparam int unsigned SET_ACQ_CTRL = 31;
  localparam int unsigned SET_ACQ_TIMEOUT_TIMING = 32;
  localparam int unsigned SET_ACQ_TIMEOUT_CMA = 33;
  localparam int unsigned SET_ACQ_TIMEOUT_FOE = 34;
  localparam int unsigned SET_ACQ_TIMEOUT_RDE = 35;
  localparam int unsigned SET_ACQ_TIMEOUT_FRAME = 36;
  localparam int unsigned SET_ACQ_TIMEOUT_DD = 37;
  localparam int unsigned SET_ACQ_CMA_BLOCKS = 38;
  localparam int unsigned SET_ACQ_FOE_BLOCKS = 39;
  localparam int unsigned SET_ACQ_RDE_BLOCKS = 40;
  localparam int unsigned SET_ACQ_DD_BLOCKS = 41;
  localparam int unsigned SET_ACQ_PILOT_LIMIT = 42;
  localparam int unsigned SET_ACQ_PILOT_WINDOW = 43;
  localparam int unsigned SET_CAPTURE_CTRL = 44;
  localparam int unsigned SET_IRQ_ENABLE = 45;
  localparam int unsigned SET_CTRL = 46;
  localparam int unsigned SET_MONITOR_LIMITS = 47;
  localparam int unsigned SET_ACQ_GUARD = 48;
  localparam int unsigned SET_ACQ_RETURNS = 49;

  // field positions
  localparam int unsigned CTRL_SRST = 0;
  localparam int unsigned CTRL_HOLD = 1;
  localparam int unsigned CTRL_COMMIT = 2;
  localparam int unsigned DELAY_FIELD_W = 5;
  localparam int unsigned DELAY_MAX = 16;
  localparam int unsigned CPR_JOINT_BIT = 8;
  localparam int unsigned SINGULAR_ENABLE_BIT = 16;
  localparam int unsigned ACQ_STATE_LSB = 8;
  localparam int unsigned ACQ_STATE_W = 4;
  localparam int unsigned CAP_SOURCE_CPR = 4;
  localparam int unsigned CAP_TRIGGER_SOFTWARE = 8;
  localparam int unsigned CAP_TRIGGER_SLIP = 9;
  localparam int unsigned CAP_TRIGGER_LOCK_LOSS = 10;
  localparam int unsigned WINDOW_MAX = 32;
  localparam int unsigned SHIFT_FIELD_W = 4;
  localparam int unsigned IQ_STEP_LSB = 8;
  localparam int unsigned AGC_STEP_LSB = 16;
  localparam int unsigned IQ_STEP_MIN = 3;
  // With these limits no update can take the AGC gain to its floor. At the
  // floor gain a beat has a power of at most 36 LSB^2, whatever the I/Q loops.
  localparam int unsigned AGC_STEP_MIN = 6;
  localparam int unsigned AGC_TARGET_MIN = 36;
  localparam int unsigned LOS_WINDOW_SHIFT_LSB = 16;
  localparam int unsigned LOS_SET_WINDOWS_LSB = 20;
  localparam int unsigned LOS_CLEAR_WINDOWS_LSB = 24;
  localparam int unsigned LOS_COUNT_W = 4;

  typedef struct packed {
    addr_t addr;
    word_t mask;
    logic  shadowed;
  } setting_desc_t;

  function automatic setting_desc_t setting_desc(int unsigned index);
    case (index)
      SET_MODULATION: return '{12'h100, 32'h0000_0001, 1'b1};
      SET_INGRESS_DELAY: return '{12'h110, 32'h1F1F_1F1F, 1'b0};
      SET_INGRESS_FRAC: return '{12'h114, 32'hFFFF_FFFF, 1'b0};
      SET_INGRESS_LOOP: return '{12'h118, 32'h000F_0F0F, 1'b0};
      SET_INGRESS_AGC: return '{12'h11C, 32'h0000_FFFF, 1'b0};
      SET_INGRESS_LOS: return '{12'h120, 32'h0FFF_FFFF, 1'b0};
      SET_TED_GAIN: return '{12'h130, 32'h0000_1F0F, 1'b0};
      SET_TED_LOCK_ERROR: return '{12'h134, 32'h0000_FFFF, 1'b0};
      SET_TED_LOCK_DRIFT: return '{12'h138, 32'h0000_FFFF, 1'b0};
      SET_TED_LOCK_WINDOW: return '{12'h13C, 32'h0000_FFFF, 1'b0};
      SET_ADAPT_MU: return '{12'h140, 32'hFFFF_FFFF, 1'b1};
      SET_ADAPT_LEAK: return '{12'h144, 32'h0000_001F, 1'b1};
      SET_ADAPT_BYPASS: return '{12'h148, 32'h0000_0001, 1'b0};
      SET_ADAPT_CMA_RADIUS: return '{12'h14C, 32'h0000_FFFF, 1'b0};
      SET_ADAPT_RDE_INNER: return '{12'h150, 32'h0000_FFFF, 1'b0};
      SET_ADAPT_RDE_MIDDLE: return '{12'h154, 32'h0000_FFFF, 1'b0};
      SET_ADAPT_RDE_OUTER: return '{12'h158, 32'h0000_FFFF, 1'b0};
      SET_ADAPT_SINGULAR: return '{12'h15C, 32'h0001_FFFF, 1'b0};
      SET_FOE_LEAK: return '{12'h160, 32'h0000_000F, 1'b0};
      SET_FOE_RING_INNER: return '{12'h164, 32'hFFFF_FFFF, 1'b0};
      SET_FOE_RING_OUTER: return '{12'h168, 32'hFFFF_FFFF, 1'b0};
      SET_FOE_STEP: return '{12'h16C, 32'h800F_FFFF, 1'b0};
      SET_CPR_ALPHA: return '{12'h180, 32'h0000_FFFF, 1'b1};
      SET_CPR_WINDOW: return '{12'h184, 32'h0000_013F, 1'b1};
      SET_CPR_FLOOR: return '{12'h188, 32'h0000_FFFF, 1'b0};
      SET_CPR_RELATIVE_LEAK: return '{12'h18C, 32'h0000_000F, 1'b0};
      SET_FRAME_THRESHOLD: return '{12'h1A0, 32'h000F_7F7F, 1'b1};
      SET_SLIP_ENABLE: return '{12'h1B0, 32'h0000_0001, 1'b0};
      SET_DEMAP_CTRL: return '{12'h1C0, 32'h0000_0001, 1'b1};
      SET_DEMAP_SCALE: return '{12'h1C4, 32'hFFFF_FFFF, 1'b1};
      SET_MONITOR_WINDOW: return '{12'h1D0, 32'h0000_000F, 1'b0};
      SET_MONITOR_LIMITS: return '{12'h1D4, 32'hFFFF_FFFF, 1'b0};
      SET_ACQ_CTRL: return '{12'h200, 32'h0000_0F01, 1'b0};
      SET_ACQ_TIMEOUT_TIMING: return '{12'h204, 32'h000F_FFFF, 1'b0};
      SET_ACQ_TIMEOUT_CMA: return '{12'h208, 32'h000F_FFFF, 1'b0};
      SET_ACQ_TIMEOUT_FOE: return '{12'h20C, 32'h000F_FFFF, 1'b0};
      SET_ACQ_TIMEOUT_RDE: return '{12'h210, 32'h000F_FFFF, 1'b0};
      SET_ACQ_TIMEOUT_FRAME: return '{12'h214, 32'h000F_FFFF, 1'b0};
      SET_ACQ_TIMEOUT_DD: return '{12'h218, 32'h000F_FFFF, 1'b0};
      SET_ACQ_CMA_BLOCKS: return '{12'h220, 32'h0000_FFFF, 1'b0};
      SET_ACQ_FOE_BLOCKS: return '{12'h224, 32'h0000_FFFF, 1'b0};
      SET_ACQ_RDE_BLOCKS: return '{12'h228, 32'h0000_FFFF, 1'b0};
      SET_ACQ_DD_BLOCKS: return '{12'h22C, 32'h0000_FFFF, 1'b0};
      SET_ACQ_PILOT_LIMIT: return '{12'h230, 32'h0000_FFFF, 1'b0};
      SET_ACQ_PILOT_WINDOW: return '{12'h234, 32'h0000_000F, 1'b0};
      SET_ACQ_GUARD: return '{12'h238, 32'h0000_00FF, 1'b0};
      SET_ACQ_RETURNS: return '{12'h23C, 32'h0000_00FF, 1'b0};
      SET_CAPTURE_CTRL: return '{12'h300, 32'h0000_0711, 1'b0};
      SET_IRQ_ENABLE: return '{ADDR_IRQ_ENABLE, word_t'((1 << STATUS_BITS) - 1), 1'b0};
      SET_CTRL: return '{ADDR_CTRL, 32'h0000_0003, 1'b0};
      default: return '{12'hFFF, 32'h0, 1'b0};
    endcase
  endfunction

  // build-dependent defaults, the large build from 64 lanes up
  localparam bit BUILD_LARGE = LANES >= 64;
  localparam bit BUILD_SMALL = !BUILD_LARGE && LANES >= 16;

  function automatic word_t by_build(word_t test_value, word_t small_value, word_t large_value);
    if (BUILD_LARGE) return large_value;
    if (BUILD_SMALL) return small_value;
    return test_value;
  endfunction

  function automatic word_t setting_reset(int unsigned index);
    case (index)
      SET_INGRESS_LOOP: return by_build(32'h0008_090A, 32'h0006_0908, 32'h0006_0906);
      SET_INGRESS_AGC: return 32'd32768;
      SET_INGRESS_LOS: return by_build(32'h0246_0040, 32'h0244_0040, 32'h0242_0040);
      SET_TED_GAIN: return by_build(32'h0D04, 32'h0F07, 32'h130B);
      SET_TED_LOCK_ERROR: return 32'd2048;
      SET_TED_LOCK_DRIFT: return by_build(32'd16384, 32'd8192, 32'd2048);
      SET_TED_LOCK_WINDOW: return by_build(32'd1024, 32'd512, 32'd256);
      SET_ADAPT_MU: return by_build(32'h0400_0400, 32'h0200_0200, 32'h0200_0400);
      SET_ADAPT_CMA_RADIUS: return 32'd256;
      SET_ADAPT_RDE_INNER: return 32'd51;
      SET_ADAPT_RDE_MIDDLE: return 32'd256;
      SET_ADAPT_RDE_OUTER: return 32'd461;
      SET_ADAPT_SINGULAR: return 32'h0001_0400;
      SET_FOE_LEAK: return by_build(32'd12, 32'd10, 32'd8);
      SET_FOE_RING_INNER: return 32'h0861_0000;
      SET_FOE_RING_OUTER: return 32'hFFFF_15EF;
      SET_CPR_ALPHA: return 32'h7333;
      SET_CPR_WINDOW: return 32'd10;
      SET_CPR_RELATIVE_LEAK: return 32'd4;
      SET_FRAME_THRESHOLD: return 32'h0002_2130;
      SET_SLIP_ENABLE: return 32'd1;
      SET_DEMAP_CTRL: return 32'd1;
      SET_DEMAP_SCALE: return 32'h0A00_0A00;
      SET_MONITOR_WINDOW: return 32'd12;
      SET_MONITOR_LIMITS: return 32'hFFFF_0000;
      SET_ACQ_TIMEOUT_TIMING: return by_build(32'd8192, 32'd4096, 32'd2048);
      SET_ACQ_TIMEOUT_CMA: return by_build(32'd2048, 32'd512, 32'd128);
      SET_ACQ_TIMEOUT_FOE: return by_build(32'd12288, 32'd3072, 32'd768);
      SET_ACQ_TIMEOUT_RDE: return by_build(32'd2048, 32'd512, 32'd128);
      SET_ACQ_TIMEOUT_FRAME: return by_build(32'd6240, 32'd1560, 32'd520);
      SET_ACQ_TIMEOUT_DD: return by_build(32'd2400, 32'd784, 32'd650);
      SET_ACQ_CMA_BLOCKS: return 32'd64;
      SET_ACQ_FOE_BLOCKS: return 32'd384;
      SET_ACQ_RDE_BLOCKS: return 32'd64;
      SET_ACQ_DD_BLOCKS: return by_build(32'd64, 32'd64, 32'd192);
      SET_ACQ_PILOT_LIMIT: return 32'd100;
      SET_ACQ_PILOT_WINDOW: return 32'd8;
      SET_ACQ_GUARD: return 32'd8;
      SET_ACQ_RETURNS: return 32'd4;
      SET_CAPTURE_CTRL: return 32'h0000_0101;
      default: return 32'h0;
    endcase
  endfunction

  // value checks, PSLVERR when false
  function automatic logic setting_legal(int unsigned index, word_t value);
    logic legal;
    legal = 1'b1;
    case (index)
      SET_INGRESS_DELAY: begin
        for (int rail = 0; rail < 4; rail++) begin
          if (value[8*rail+:DELAY_FIELD_W] > DELAY_FIELD_W'(DELAY_MAX)) legal = 1'b0;
        end
      end
      SET_INGRESS_LOOP:
      legal = value[IQ_STEP_LSB+:SHIFT_FIELD_W] >= SHIFT_FIELD_W'(IQ_STEP_MIN) &&
          value[AGC_STEP_LSB+:SHIFT_FIELD_W] >= SHIFT_FIELD_W'(AGC_STEP_MIN);
      SET_INGRESS_AGC: legal = value[15:0] >= 16'(AGC_TARGET_MIN);
      SET_INGRESS_LOS:
      legal = value[LOS_SET_WINDOWS_LSB+:LOS_COUNT_W] != '0 &&
          value[LOS_CLEAR_WINDOWS_LSB+:LOS_COUNT_W] != '0;
      SET_CPR_ALPHA: legal = value[ALPHA_W-1:0] >= ALPHA_MIN && value[ALPHA_W-1:0] <= ALPHA_ONE;
      SET_CPR_WINDOW:
      legal = value[WINDOW_W-1:0] != '0 && value[WINDOW_W-1:0] <= WINDOW_W'(WINDOW_MAX);
      SET_ACQ_CTRL: legal = value[ACQ_STATE_LSB+:ACQ_STATE_W] <= ACQ_STATE_W'(ACQ_LOCKED);
      SET_MONITOR_WINDOW: legal = value[3:0] >= 4'(LANE_W);
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

endpackage
