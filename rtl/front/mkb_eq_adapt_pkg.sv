package mkb_eq_adapt_pkg;

  import mkb_pkg::*;

  // beats and blocks
  localparam int unsigned BLOCK_BEATS = BLOCK_LEN / LANES;
  localparam int unsigned POSITION_W = (BLOCK_BEATS > 1) ? $clog2(BLOCK_BEATS) : 1;
  localparam int unsigned GRAD_PER_BLOCK = GRAD_LANES * BLOCK_BEATS;
  localparam int unsigned GRAD_FIRST_LANE = LANES - GRAD_LANES;

  // equalizer window, as in the filter
  localparam int unsigned CENTRE_OFFSET = ((NTAPS - 1) / 2) % 2;
  localparam int unsigned CENTRE_TAP = (NTAPS - 1) / 2;
  localparam int unsigned HISTORY = NTAPS - 1 - CENTRE_OFFSET;
  localparam int unsigned EQ_LATENCY = $clog2(POLS * NTAPS + 1) + 4;

  // error
  localparam int unsigned ERROR_W = 16;
  localparam int unsigned ERROR_ONE = 1024;
  localparam int unsigned RADIUS_W = 16;

  // gradient
  localparam int unsigned GRAD_PRODUCT_W = ERROR_W + SAMPLE_W;
  localparam int unsigned GRAD_TERM_W = GRAD_PRODUCT_W + 1;
  localparam int unsigned GRAD_W = GRAD_TERM_W + $clog2(GRAD_PER_BLOCK);

  // error register copies, one per input polarization and group of taps
  localparam int unsigned ERROR_GROUP_TAPS = 4;
  localparam int unsigned ERROR_TAP_GROUPS = (NTAPS + ERROR_GROUP_TAPS - 1) / ERROR_GROUP_TAPS;
  localparam int unsigned ERROR_COPIES = POLS * ERROR_TAP_GROUPS;

  // tap accumulators
  localparam int unsigned TAP_W = 32;
  localparam int unsigned TAP_FRAC = 22;
  localparam int unsigned MU_W = 16;
  localparam int unsigned MU_SHIFT = 8;
  localparam int unsigned LEAK_W = 5;

  // error power
  localparam int unsigned POWER_DROP = 4;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned POWER_OUT_W = 16;

  typedef struct packed {
    logic signed [ERROR_W-1:0] re;
    logic signed [ERROR_W-1:0] im;
  } error_t;

  typedef error_t [POLS-1:0] error_pair_t;
  typedef error_pair_t [GRAD_LANES-1:0] error_beat_t;

  typedef sym_t [POLS-1:0] sym_pair_t;
  typedef sym_pair_t [GRAD_LANES-1:0] grad_sym_t;

  typedef sample_t [NTAPS-1:0] window_row_t;
  typedef window_row_t [POLS-1:0] window_t;
  typedef window_t [GRAD_LANES-1:0] window_beat_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } gradient_t;

  typedef gradient_t [NTAPS-1:0] gradient_row_t;
  typedef gradient_row_t [3:0] gradient_bank_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  typedef tap_t [NTAPS-1:0] tap_row_t;
  typedef tap_row_t [3:0] tap_bank_t;

  typedef logic [RADIUS_W-1:0] radius_t;

  // half-band low-pass seed in coefficient units, by distance from the centre tap.
  // A reseed starts here rather than from the spike, because the adaptation
  // removes noise outside the signal band far more slowly than it learns the channel.
  localparam int unsigned SEED_REACH = 8;
  localparam int unsigned SEED_INDEX_W = $clog2(SEED_REACH);
  localparam int signed SEED_TAPS[SEED_REACH] = '{181, 115, 0, -38, 0, 23, 0, -16};

  // the same taps over the square root of two, rounded to nearest, for the turned seeds
  localparam int signed SEED_HALF_TAPS[SEED_REACH] = '{128, 81, 0, -27, 0, 16, 0, -11};

  function automatic tap_bank_t lowpass_seed();
    tap_bank_t bank;
    logic [SEED_INDEX_W-1:0] distance;
    bank = '0;
    for (int tap = 0; tap < NTAPS; tap++) begin
      distance = SEED_INDEX_W'(tap > CENTRE_TAP ? tap - CENTRE_TAP : CENTRE_TAP - tap);
      bank[FILT_XX][tap].re = TAP_W'(SEED_TAPS[distance]) <<< TAP_FRAC;
      bank[FILT_YY][tap].re = TAP_W'(SEED_TAPS[distance]) <<< TAP_FRAC;
    end
    return bank;
  endfunction

  typedef struct packed {
    logic    radius_directed;
    radius_t cma;
    radius_t inner;
    radius_t middle;
    radius_t outer;
    radius_t inner_threshold;
    radius_t outer_threshold;
  } radii_t;

endpackage
