`ifndef MKB_LANES
`define MKB_LANES 4
`endif
`ifndef MKB_NTAPS
`define MKB_NTAPS 15
`endif
`ifndef MKB_GRAD_LANES
`define MKB_GRAD_LANES 4
`endif

package mkb_pkg;

  // build
  localparam int unsigned LANES = `MKB_LANES;
  localparam int unsigned NTAPS = `MKB_NTAPS;
  localparam int unsigned GRAD_LANES = `MKB_GRAD_LANES;
  localparam int unsigned SAMPLES = 2 * LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned POLS = 2;

  // frequency-offset pairs per polarization and beat
  localparam int unsigned FOE_PAIRS = (LANES > 4) ? LANES / 2 : LANES;

  // widths
  localparam int unsigned ADC_W = 8;
  localparam int unsigned SAMPLE_W = 10;
  localparam int unsigned SYM_W = 12;
  localparam int unsigned COEF_W = 10;
  localparam int unsigned PHASOR_W = 12;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned BITS_PER_SYM = 4;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned NCO_W = 20;
  localparam int unsigned NCO_PHASOR_W = 10;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned ALPHA_W = 16;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned COUNT_W = 32;

  // fixed-point units
  localparam int SYM_ONE = 256;
  localparam int COEF_ONE = 256;
  localparam int PHASOR_ONE = 1024;
  localparam logic [ALPHA_W-1:0] ALPHA_ONE = 16'h8000;
  localparam logic [ALPHA_W-1:0] ALPHA_MIN = 16'h2000;

  // constellation at SYM_ONE, unit mean power
  localparam int QPSK_LEVEL = 181;
  localparam int QAM16_INNER = 81;
  localparam int QAM16_OUTER = 243;
  localparam int QAM16_THRESHOLD = 162;

  // frame
  localparam int unsigned SF_LEN = 4160;
  localparam int unsigned PREAMBLE_LEN = 64;
  localparam int unsigned PILOT_PERIOD = 32;
  localparam int unsigned PILOTS_PER_SF = 128;
  localparam int unsigned PILOTS_PER_BEAT = (LANES > PILOT_PERIOD) ? LANES / PILOT_PERIOD : 1;
  localparam int unsigned PILOTS_PER_BEAT_W = $clog2(PILOTS_PER_BEAT + 1);
  localparam int unsigned PAYLOAD_LEN = 3968;
  localparam int unsigned SF_POS_W = 13;
  localparam int unsigned BLOCK_LEN = 64;
  localparam int unsigned PRBS_W = 15;

  // output stream
  localparam int unsigned LLRS_PER_BEAT = 8 * LANES;
  localparam int unsigned TDATA_W = LLR_W * LLRS_PER_BEAT;
  localparam int unsigned TUSER_W = TAG_W + 2;
  localparam int unsigned TUSER_ABORT = TAG_W;
  localparam int unsigned TUSER_LOCK_LOST = TAG_W + 1;
  localparam int unsigned SKID_DEPTH = 8;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // scalar types
  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic [1:0] quadrant_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [NCO_W-1:0] nco_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef logic [SF_POS_W-1:0] sf_pos_t;
  typedef logic [COUNT_W-1:0] count_t;

  // complex types
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [PHASOR_W-1:0] re;
    logic signed [PHASOR_W-1:0] im;
  } phasor_t;

  // A derotated symbol before the join. Each component is held as the sums of
  // its products with the high and the low half of the phasor, split at bit 6.
  localparam int unsigned DEROTATE_HALF_W = SYM_W + PHASOR_W / 2 + 1;

  typedef struct packed {
    logic signed [DEROTATE_HALF_W-1:0] re_high;
    logic signed [DEROTATE_HALF_W-1:0] re_low;
    logic signed [DEROTATE_HALF_W-1:0] im_high;
    logic signed [DEROTATE_HALF_W-1:0] im_low;
  } derotate_halves_t;

  // hard decision, also the Gray bits b0..b3 of the symbol
  typedef struct packed {
    logic q_outer;
    logic q_neg;
    logic i_outer;
    logic i_neg;
  } decision_t;

  // beat arrays, index [pol][lane or sample]
  typedef adc_t [SAMPLES-1:0] adc_rail_t;
  typedef sample_t [SAMPLES-1:0] sample_lanes_t;
  typedef sample_lanes_t [POLS-1:0] sample_beat_t;
  typedef sym_t [LANES-1:0] sym_lanes_t;
  typedef sym_lanes_t [POLS-1:0] sym_beat_t;
  typedef phasor_t [LANES-1:0] phasor_lanes_t;
  typedef phasor_lanes_t [POLS-1:0] phasor_beat_t;
  typedef derotate_halves_t [LANES-1:0] derotate_halves_lanes_t;
  typedef derotate_halves_lanes_t [POLS-1:0] derotate_halves_beat_t;
  typedef decision_t [LANES-1:0] decision_lanes_t;
  typedef decision_lanes_t [POLS-1:0] decision_beat_t;
  typedef llr_t [BITS_PER_SYM-1:0] llr_sym_t;
  typedef llr_sym_t [LANES-1:0] llr_lanes_t;
  typedef llr_lanes_t [POLS-1:0] llr_beat_t;
  typedef coef_t [NTAPS-1:0] coef_row_t;
  // filter index: 0 xx, 1 xy, 2 yx, 3 yy (output, input)
  typedef coef_row_t [3:0] coef_bank_t;

  typedef enum logic [1:0] {
    FILT_XX = 2'd0,
    FILT_XY = 2'd1,
    FILT_YX = 2'd2,
    FILT_YY = 2'd3
  } filter_e;

  typedef enum logic {
    MOD_QPSK  = 1'b0,
    MOD_QAM16 = 1'b1
  } modulation_e;

  // beat metadata, filled in as the beat moves down the chain
  // Every unit forwards the metadata every cycle through its fixed latency,
  // invalid beats included, so the stop mark of a gap reaches the output.
  typedef struct packed {
    modulation_e modulation;
    logic valid;
    logic restart;
    logic stop;
    tag_t tag;
    nco_t nco_phase;
    nco_t nco_step;
    quadrant_t [POLS-1:0] quadrant;
    logic framed;
    logic lock_lost;
    sf_pos_t sf_pos;
    logic [LANES-1:0] sf_start;
    logic [LANES-1:0] preamble;
    logic [LANES-1:0] pilot;
  } meta_t;

  localparam meta_t META_IDLE = '0;

  // acquisition
  typedef enum logic [3:0] {
    ACQ_LOS = 4'd0,
    ACQ_TIMING = 4'd1,
    ACQ_CMA = 4'd2,
    ACQ_FOE = 4'd3,
    ACQ_RDE = 4'd4,
    ACQ_FRAME = 4'd5,
    ACQ_DD = 4'd6,
    ACQ_LOCKED = 4'd7
  } acq_state_e;

  // equalizer seed orientation, taken in turn by the attempts after a failed one
  typedef enum logic [1:0] {
    SEED_DIAGONAL = 2'd0,
    SEED_REAL = 2'd1,
    SEED_COMPLEX = 2'd2
  } seed_orientation_e;

  typedef enum logic [1:0] {
    ADAPT_CMA = 2'd0,
    ADAPT_RDE = 2'd1,
    ADAPT_DD  = 2'd2
  } adapt_mode_e;

  // commands from acquisition control
  typedef struct packed {
    seed_orientation_e seed_orientation;
    logic seed_estimate;
    logic seed_restart;
    logic adapt_shift_seed;
    logic ted_enable;
    logic dc_freeze;
    logic iq_freeze;
    logic agc_freeze;
    logic ingress_restart;
    logic adapt_freeze;
    adapt_mode_e adapt_mode;
    logic adapt_reseed;
    logic adapt_swap_rows;
    logic foe_freeze;
    logic frame_search;
    logic cpr_joint_allowed;
    logic locked;
    logic foe_restart;
  } acq_cmd_t;

  // settings per unit
  typedef struct packed {
    logic [4:0]  int_delay_xi;
    logic [4:0]  int_delay_xq;
    logic [4:0]  int_delay_yi;
    logic [4:0]  int_delay_yq;
    logic [7:0]  frac_xi;
    logic [7:0]  frac_xq;
    logic [7:0]  frac_yi;
    logic [7:0]  frac_yq;
    logic [3:0]  dc_leak_shift;
    logic [3:0]  iq_step_shift;
    logic [3:0]  agc_step_shift;
    logic [15:0] agc_target;
    logic [15:0] los_threshold;
    logic [3:0]  los_window_shift;
    logic [3:0]  los_set_windows;
    logic [3:0]  los_clear_windows;
  } ingress_cfg_t;

  typedef struct packed {
    logic [15:0] threshold;
    logic [3:0]  window_shift;
    logic [3:0]  set_windows;
    logic [3:0]  clear_windows;
  } los_cfg_t;

  typedef struct packed {
    logic [3:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [15:0] lock_error_limit;
    logic [15:0] lock_drift_limit;
    logic [15:0] lock_window;
  } ted_cfg_t;

  typedef struct packed {
    logic [15:0] mu_dd;
    logic [15:0] mu;
    logic [4:0] leak_shift;
    logic [15:0] cma_radius;
    logic [15:0] rde_radius_inner;
    logic [15:0] rde_radius_middle;
    logic [15:0] rde_radius_outer;
    logic [15:0] singular_threshold;
    logic singular_enable;
    logic bypass;
  } adapt_cfg_t;

  typedef struct packed {
    logic [3:0] leak_shift;
    logic [15:0] ring_inner_low;
    logic [15:0] ring_inner_high;
    logic [15:0] ring_outer_low;
    logic [15:0] ring_outer_high;
    logic step_override;
    logic [NCO_W-1:0] step_value;
  } foe_cfg_t;

  typedef struct packed {
    alpha_t alpha;
    logic [WINDOW_W-1:0] window;
    logic joint;
    logic [15:0] magnitude_floor;
    logic [3:0] relative_leak_shift;
  } cpr_cfg_t;

  typedef struct packed {
    logic [6:0] detect_threshold;
    logic [6:0] check_threshold;
    logic [3:0] miss_limit;
  } frame_cfg_t;

  typedef struct packed {logic enable;} slip_cfg_t;

  typedef struct packed {
    logic scale_override;
    logic [15:0] scale_x;
    logic [15:0] scale_y;
  } demap_cfg_t;

  typedef struct packed {
    logic [3:0]  window_log2;
    logic [15:0] snr_low;
    logic [15:0] phase_var_high;
  } monitor_cfg_t;

  typedef struct packed {
    logic manual;
    acq_state_e manual_state;
    logic [19:0] timeout_timing;
    logic [19:0] timeout_cma;
    logic [19:0] timeout_foe;
    logic [19:0] timeout_rde;
    logic [19:0] timeout_frame;
    logic [19:0] timeout_dd;
    logic [15:0] cma_blocks;
    logic [15:0] foe_settle_blocks;
    logic [15:0] rde_blocks;
    logic [15:0] dd_blocks;
    logic [15:0] pilot_error_limit;
    logic [3:0] pilot_window_log2;
    logic [7:0] guard_restarts;
    logic [7:0] frame_returns;
  } acq_cfg_t;

  typedef struct packed {
    logic arm;
    logic source_cpr;
    logic trigger_software;
    logic trigger_slip;
    logic trigger_lock_loss;
  } capture_cfg_t;

  typedef struct packed {
    modulation_e modulation;
    ingress_cfg_t ingress;
    ted_cfg_t ted;
    adapt_cfg_t adapt;
    foe_cfg_t foe;
    cpr_cfg_t cpr;
    frame_cfg_t frame;
    slip_cfg_t slip;
    demap_cfg_t demap;
    monitor_cfg_t monitor;
    acq_cfg_t acq;
  } cfg_t;

  // software reset, one copy per unit
  typedef struct packed {
    logic acq;
    logic ingress;
    logic ted;
    logic mimo_eq;
    logic eq_adapt;
    logic foe;
    logic cpr;
    logic frame;
    logic slip;
    logic demap;
    logic gearbox;
    logic monitor;
    logic capture;
  } srst_t;

  // status per unit
  typedef struct packed {
    logic los;
    logic [15:0] power_x;
    logic [15:0] power_y;
  } ingress_status_t;

  typedef struct packed {
    logic locked;
    logic signed [FREQ_W-1:0] freq_word;
  } ted_status_t;

  typedef struct packed {
    logic singular_event;
    logic bank_swap;
    logic [15:0] error_power;
  } adapt_status_t;

  typedef struct packed {logic signed [NCO_W-1:0] step;} foe_status_t;

  typedef struct packed {
    logic pending;
    logic joint_active;
    logic floor_hold;
  } cpr_status_t;

  typedef struct packed {
    logic locked;
    logic swap_detected;
    logic preamble_miss;
    logic sf_boundary;
    quadrant_t [POLS-1:0] quadrant;
  } frame_status_t;

  typedef struct packed {
    logic [POLS-1:0] slip_event;
    logic [POLS-1:0] pilot_seen;
    logic [PILOTS_PER_BEAT_W-1:0] pilot_count;
    logic [POLS-1:0][2:0] pilot_bit_errors;
  } slip_status_t;

  typedef struct packed {
    logic overflow_event;
    logic abort_event;
    logic sf_dropped;
  } output_status_t;

  typedef struct packed {
    logic [15:0] evm_x;
    logic [15:0] evm_y;
    logic [15:0] snr_x;
    logic [15:0] snr_y;
    logic [15:0] noise_var_x;
    logic [15:0] noise_var_y;
    logic [15:0] phase_var_x;
    logic [15:0] phase_var_y;
    logic signed [15:0] residual_offset;
    logic [15:0] llr_scale_x;
    logic [15:0] llr_scale_y;
    logic [15:0] sigma_p_x;
    logic [15:0] sigma_p_y;
    logic [15:0] sigma_n_x;
    logic [15:0] sigma_n_y;
    logic [5:0] length_x;
    logic [5:0] length_y;
    alpha_t alpha_x;
    alpha_t alpha_y;
    logic update;
    logic snr_low;
    logic phase_var_high;
  } monitor_status_t;

  typedef struct packed {
    acq_state_e state;
    logic lock_lost;
    logic relock;
    logic timeout;
    logic guard_limit;
    logic return_limit;
    logic early_loss;
  } acq_status_t;

endpackage
