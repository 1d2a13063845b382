`include "mkb_assert.svh"

module tb_frame_slip
  import mkb_pkg::*;
#(
    localparam int unsigned Z_W = POLS * LANES * 2 * SYM_W,
    localparam int unsigned DECISION_W = POLS * LANES * BITS_PER_SYM,
    localparam int unsigned QUADRANTS_W = 2 * POLS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   srst_i,
    input  logic                   search_i,
    input  logic [            6:0] detect_threshold_i,
    input  logic [            6:0] check_threshold_i,
    input  logic [            3:0] miss_limit_i,
    input  logic                   slip_enable_i,
    input  logic                   modulation_i,
    // carrier recovery input
    input  logic                   cpr_in_valid_i,
    input  logic [      TAG_W-1:0] cpr_in_tag_i,
    output logic [      LANES-1:0] cpr_sf_start_o,
    output logic                   cpr_framed_o,
    output logic [QUADRANTS_W-1:0] quadrant_o,
    // equalizer output
    input  logic                   eq_valid_i,
    input  logic [      TAG_W-1:0] eq_tag_i,
    output logic                   eq_modulation_o,
    // carrier recovery output
    input  logic                   in_valid_i,
    input  logic                   in_restart_i,
    input  logic                   in_stop_i,
    input  logic [      TAG_W-1:0] in_tag_i,
    input  logic [      NCO_W-1:0] in_nco_phase_i,
    input  logic [QUADRANTS_W-1:0] in_quadrant_i,
    input  logic                   in_lock_lost_i,
    input  logic [        Z_W-1:0] in_z_i,
    input  logic [ DECISION_W-1:0] in_decision_i,
    // frame output
    output logic                   frame_valid_o,
    output logic [      TAG_W-1:0] frame_tag_o,
    output logic                   frame_framed_o,
    output logic [   SF_POS_W-1:0] frame_sf_pos_o,
    output logic [      LANES-1:0] frame_sf_start_o,
    output logic [      LANES-1:0] frame_preamble_o,
    output logic [      LANES-1:0] frame_pilot_o,
    output logic                   preamble_quadrant_valid_o,
    output logic [QUADRANTS_W-1:0] preamble_quadrant_o,
    output logic                   locked_o,
    output logic                   swap_detected_o,
    output logic                   preamble_miss_o,
    output logic                   sf_boundary_o,
    output logic [QUADRANTS_W-1:0] status_quadrant_o,
    // slip output
    output logic                   out_valid_o,
    output logic                   out_restart_o,
    output logic                   out_stop_o,
    output logic [      TAG_W-1:0] out_tag_o,
    output logic [      NCO_W-1:0] out_nco_phase_o,
    output logic [      NCO_W-1:0] out_nco_step_o,
    output logic [QUADRANTS_W-1:0] out_quadrant_o,
    output logic                   out_framed_o,
    output logic                   out_lock_lost_o,
    output logic [   SF_POS_W-1:0] out_sf_pos_o,
    output logic [      LANES-1:0] out_sf_start_o,
    output logic [      LANES-1:0] out_preamble_o,
    output logic [      LANES-1:0] out_pilot_o,
    output logic [        Z_W-1:0] out_z_o,
    output logic [ DECISION_W-1:0] out_decision_o,
    output logic [       POLS-1:0] slip_event_o,
    output logic [       POLS-1:0] pilot_seen_o,
    output logic [     3*POLS-1:0] pilot_bit_errors_o
);

  meta_t cpr_in_meta;
  meta_t eq_meta;
  meta_t in_meta;
  modulation_e eq_modulation;
  meta_t frame_meta;
  meta_t slip_meta;
  sym_beat_t frame_z;
  sym_beat_t slip_z;
  decision_beat_t frame_decision;
  decision_beat_t slip_decision;
  frame_cfg_t frame_cfg;
  slip_cfg_t slip_cfg;
  frame_status_t frame_status;
  slip_status_t slip_status;
  logic preamble_quadrant_valid;
  quadrant_t [POLS-1:0] preamble_quadrant;
  quadrant_t [POLS-1:0] slip_quadrant;

  always_comb begin
    cpr_in_meta = '0;
    cpr_in_meta.valid = cpr_in_valid_i;
    cpr_in_meta.tag = cpr_in_tag_i;
    // unused fields carry changing values the frame unit must ignore
    cpr_in_meta.nco_phase = in_nco_phase_i;
    cpr_in_meta.sf_start = in_tag_i[LANES-1:0];

    eq_meta = '0;
    eq_meta.valid = eq_valid_i;
    eq_meta.tag = eq_tag_i;
    eq_meta.nco_step = in_nco_phase_i;

    in_meta = '0;
    in_meta.valid = in_valid_i;
    in_meta.restart = in_restart_i;
    in_meta.stop = in_stop_i;
    in_meta.tag = in_tag_i;
    in_meta.nco_phase = in_nco_phase_i;
    in_meta.nco_step = ~in_nco_phase_i;
    in_meta.quadrant = in_quadrant_i;
    in_meta.lock_lost = in_lock_lost_i;
    // stale annotations on the input must be replaced
    in_meta.framed = in_tag_i[0];
    in_meta.sf_pos = in_tag_i[SF_POS_W-1:0];
    in_meta.sf_start = in_nco_phase_i[LANES-1:0];
    in_meta.preamble = ~in_nco_phase_i[LANES-1:0];
    in_meta.pilot = in_tag_i[LANES-1:0];

    frame_cfg.detect_threshold = detect_threshold_i;
    frame_cfg.check_threshold = check_threshold_i;
    frame_cfg.miss_limit = miss_limit_i;
    slip_cfg.enable = slip_enable_i;
  end

  mkb_frame u_frame (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .srst_i                   (srst_i),
      .meta_i                   (in_meta),
      .z_i                      (sym_beat_t'(in_z_i)),
      .decision_i               (decision_beat_t'(in_decision_i)),
      .cpr_in_meta_i            (cpr_in_meta),
      .eq_meta_i                (eq_meta),
      .modulation_i             (modulation_e'(modulation_i)),
      .cfg_i                    (frame_cfg),
      .search_i                 (search_i),
      .meta_o                   (frame_meta),
      .z_o                      (frame_z),
      .decision_o               (frame_decision),
      .cpr_sf_start_o           (cpr_sf_start_o),
      .cpr_framed_o             (cpr_framed_o),
      .eq_modulation_o          (eq_modulation),
      .preamble_quadrant_valid_o(preamble_quadrant_valid),
      .preamble_quadrant_o      (preamble_quadrant),
      .status_o                 (frame_status)
  );

  mkb_slip u_slip (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .srst_i                   (srst_i),
      .meta_i                   (frame_meta),
      .z_i                      (frame_z),
      .decision_i               (frame_decision),
      .preamble_quadrant_valid_i(preamble_quadrant_valid),
      .preamble_quadrant_i      (preamble_quadrant),
      .cfg_i                    (slip_cfg),
      .quadrant_o               (slip_quadrant),
      .meta_o                   (slip_meta),
      .z_o                      (slip_z),
      .decision_o               (slip_decision),
      .status_o                 (slip_status)
  );

  assign quadrant_o = slip_quadrant;
  assign eq_modulation_o = eq_modulation == MOD_QAM16;

  assign frame_valid_o = frame_meta.valid;
  assign frame_tag_o = frame_meta.tag;
  assign frame_framed_o = frame_meta.framed;
  assign frame_sf_pos_o = frame_meta.sf_pos;
  assign frame_sf_start_o = frame_meta.sf_start;
  assign frame_preamble_o = frame_meta.preamble;
  assign frame_pilot_o = frame_meta.pilot;
  assign preamble_quadrant_valid_o = preamble_quadrant_valid;
  assign preamble_quadrant_o = preamble_quadrant;
  assign locked_o = frame_status.locked;
  assign swap_detected_o = frame_status.swap_detected;
  assign preamble_miss_o = frame_status.preamble_miss;
  assign sf_boundary_o = frame_status.sf_boundary;
  assign status_quadrant_o = frame_status.quadrant;

  assign out_valid_o = slip_meta.valid;
  assign out_restart_o = slip_meta.restart;
  assign out_stop_o = slip_meta.stop;
  assign out_tag_o = slip_meta.tag;
  assign out_nco_phase_o = slip_meta.nco_phase;
  assign out_nco_step_o = slip_meta.nco_step;
  assign out_quadrant_o = slip_meta.quadrant;
  assign out_framed_o = slip_meta.framed;
  assign out_lock_lost_o = slip_meta.lock_lost;
  assign out_sf_pos_o = slip_meta.sf_pos;
  assign out_sf_start_o = slip_meta.sf_start;
  assign out_preamble_o = slip_meta.preamble;
  assign out_pilot_o = slip_meta.pilot;
  assign out_z_o = slip_z;
  assign out_decision_o = slip_decision;
  assign slip_event_o = slip_status.slip_event;
  assign pilot_seen_o = slip_status.pilot_seen;
  assign pilot_bit_errors_o = slip_status.pilot_bit_errors;

endmodule
