// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_cpr_taps
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       srst_i,
    input meta_t                      meta_i,
    input sym_beat_t                  sym_i,
    input quadrant_t      [ POLS-1:0] quadrant_i,
    input logic           [LANES-1:0] sf_start_i,
    input logic                       framed_i,
    input cpr_cfg_t                   cfg_i,
    input logic                       joint_allowed_i,
    input meta_t                      meta_o,
    input sym_beat_t                  z_o,
    input decision_beat_t             decision_o,
    input decision_beat_t             tentative_o,
    input phasor_beat_t               phasor_o,
    input logic                       v_tap_valid,
    input tag_t                       v_tap_tag,
    input logic           [LANES-1:0] v_tap_restart,
    input logic           [LANES-1:0] v_tap_joint_lanes,
    input vsum_lanes_t                v_tap_x,
    input vsum_lanes_t                v_tap_y,
    input vsum_lanes_t                v_tap_joint
);

  import "DPI-C" function void mkb_cpr_tap(
    input bit                                       in_reset,
    input bit                                       in_valid,
    input bit                                       in_restart,
    input int unsigned                              in_tag,
    input bit          [                2*POLS-1:0] in_quadrant,
    input bit          [     $bits(sym_beat_t)-1:0] in_symbols,
    input bit                                       in_qam16,
    input bit                                       in_joint_allowed,
    input int unsigned                              in_alpha,
    input int unsigned                              in_window,
    input bit                                       in_joint,
    input int unsigned                              in_floor,
    input int unsigned                              in_leak_shift,
    input bit                                       in_framed,
    input longint unsigned                          in_sf_start,
    input bit                                       out_valid,
    input int unsigned                              out_tag,
    input bit          [                2*POLS-1:0] out_quadrant,
    input bit          [     $bits(sym_beat_t)-1:0] out_z,
    input bit          [$bits(decision_beat_t)-1:0] out_decision,
    input bit          [$bits(decision_beat_t)-1:0] out_tentative,
    input bit          [  $bits(phasor_beat_t)-1:0] out_phasor
  );

  import "DPI-C" function void mkb_cpr_vtap(
    input bit                                    in_reset,
    input bit                                    in_valid,
    input int unsigned                           in_tag,
    input int unsigned                           in_nco_phase,
    input int unsigned                           in_nco_step,
    input bit                                    in_framed,
    input longint unsigned                       in_sf_start,
    input bit                                    v_valid,
    input int unsigned                           v_tag,
    input longint unsigned                       v_restart,
    input longint unsigned                       v_joint_lanes,
    input bit          [$bits(vsum_lanes_t)-1:0] v_x,
    input bit          [$bits(vsum_lanes_t)-1:0] v_y,
    input bit          [$bits(vsum_lanes_t)-1:0] v_joint
  );

  always @(posedge clk_i) begin
    mkb_cpr_vtap(!rst_ni || srst_i, meta_i.valid, meta_i.tag, 32'(meta_i.nco_phase),
                 32'(meta_i.nco_step), framed_i, 64'(sf_start_i), v_tap_valid, v_tap_tag,
                 64'(v_tap_restart), 64'(v_tap_joint_lanes), v_tap_x, v_tap_y, v_tap_joint);
  end

  always @(posedge clk_i) begin
    mkb_cpr_tap(!rst_ni || srst_i, meta_i.valid, meta_i.restart, meta_i.tag, quadrant_i, sym_i,
                meta_i.modulation == MOD_QAM16, joint_allowed_i, 32'(cfg_i.alpha), 32'(cfg_i.window),
                cfg_i.joint, 32'(cfg_i.magnitude_floor), 32'(cfg_i.relative_leak_shift), framed_i,
                64'(sf_start_i), meta_o.valid, meta_o.tag, meta_o.quadrant, z_o, decision_o,
                tentative_o, phasor_o);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_cpr mkb_cpr_taps u_cpr_taps (.*);
