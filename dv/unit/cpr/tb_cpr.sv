module tb_cpr
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              srst_i,
    input  logic                              valid_i,
    input  logic                              restart_i,
    input  logic                              stop_i,
    input  logic [                 TAG_W-1:0] tag_i,
    input  logic [     $bits(sym_beat_t)-1:0] sym_i,
    input  logic [                2*POLS-1:0] quadrant_i,
    input  logic [                 LANES-1:0] sf_start_i,
    input  logic                              framed_i,
    input  logic [               ALPHA_W-1:0] alpha_i,
    input  logic [              WINDOW_W-1:0] window_i,
    input  logic                              joint_i,
    input  logic [                      15:0] floor_i,
    input  logic [                       3:0] leak_shift_i,
    input  logic                              qam16_i,
    input  logic                              joint_allowed_i,
    output logic                              valid_o,
    output logic                              restart_o,
    output logic                              stop_o,
    output logic [                 TAG_W-1:0] tag_o,
    output logic [                2*POLS-1:0] quadrant_o,
    output logic [     $bits(sym_beat_t)-1:0] z_o,
    output logic [$bits(decision_beat_t)-1:0] decision_o,
    output logic [$bits(decision_beat_t)-1:0] tentative_o,
    output logic [  $bits(phasor_beat_t)-1:0] phasor_o,
    output logic [                       2:0] status_o,
    output logic                              tap_valid_o,
    output logic [                 TAG_W-1:0] tap_tag_o,
    output logic [                 LANES-1:0] tap_restart_o,
    output logic [                 LANES-1:0] tap_joint_o,
    output logic [   $bits(vsum_lanes_t)-1:0] tap_x_o,
    output logic [   $bits(vsum_lanes_t)-1:0] tap_y_o,
    output logic [   $bits(vsum_lanes_t)-1:0] tap_v_joint_o
);

  meta_t meta_in;
  meta_t meta_out;
  cpr_cfg_t cfg;
  cpr_status_t status;
  sym_beat_t z;
  decision_beat_t decision;
  decision_beat_t tentative;
  phasor_beat_t phasor;

  always_comb begin
    meta_in = '0;
    meta_in.valid = valid_i;
    meta_in.restart = restart_i;
    meta_in.stop = stop_i;
    meta_in.tag = tag_i;
    meta_in.modulation = qam16_i ? MOD_QAM16 : MOD_QPSK;
    cfg = '0;
    cfg.alpha = alpha_i;
    cfg.window = window_i;
    cfg.joint = joint_i;
    cfg.magnitude_floor = floor_i;
    cfg.relative_leak_shift = leak_shift_i;
  end

  mkb_cpr u_cpr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .srst_i         (srst_i),
      .meta_i         (meta_in),
      .sym_i          (sym_beat_t'(sym_i)),
      .quadrant_i     (quadrant_i),
      .sf_start_i     (sf_start_i),
      .framed_i       (framed_i),
      .cfg_i          (cfg),
      .joint_allowed_i(joint_allowed_i),
      .meta_o         (meta_out),
      .z_o            (z),
      .decision_o     (decision),
      .tentative_o    (tentative),
      .phasor_o       (phasor),
      .status_o       (status)
  );

  assign valid_o = meta_out.valid;
  assign restart_o = meta_out.restart;
  assign stop_o = meta_out.stop;
  assign tag_o = meta_out.tag;
  assign quadrant_o = meta_out.quadrant;
  assign z_o = z;
  assign decision_o = decision;
  assign tentative_o = tentative;
  assign phasor_o = phasor;
  assign status_o = status;

  assign tap_valid_o = u_cpr.v_tap_valid;
  assign tap_tag_o = u_cpr.v_tap_tag;
  assign tap_restart_o = u_cpr.v_tap_restart;
  assign tap_joint_o = u_cpr.v_tap_joint_lanes;
  assign tap_x_o = u_cpr.v_tap_x;
  assign tap_y_o = u_cpr.v_tap_y;
  assign tap_v_joint_o = u_cpr.v_tap_joint;

  logic unused;
  assign unused = ^{meta_out};

endmodule
