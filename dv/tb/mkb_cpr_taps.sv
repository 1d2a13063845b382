// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_cpr_taps
  import mkb_pkg::*;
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
    input modulation_e                modulation_i,
    input logic                       joint_allowed_i,
    input meta_t                      meta_o,
    input sym_beat_t                  z_o,
    input decision_beat_t             decision_o,
    input decision_beat_t             tentative_o,
    input phasor_beat_t               phasor_o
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
    input bit                                       in_framed,
    input int unsigned                              in_sf_start,
    input bit                                       out_valid,
    input int unsigned                              out_tag,
    input bit          [                2*POLS-1:0] out_quadrant,
    input bit          [     $bits(sym_beat_t)-1:0] out_z,
    input bit          [$bits(decision_beat_t)-1:0] out_decision,
    input bit          [$bits(decision_beat_t)-1:0] out_tentative,
    input bit          [  $bits(phasor_beat_t)-1:0] out_phasor
  );

  always @(posedge clk_i) begin
    mkb_cpr_tap(!rst_ni || srst_i, meta_i.valid, meta_i.restart, meta_i.tag, quadrant_i, sym_i,
                modulation_i == MOD_QAM16, joint_allowed_i, 32'(cfg_i.alpha), 32'(cfg_i.window),
                cfg_i.joint, 32'(cfg_i.magnitude_floor), framed_i, 32'(sf_start_i), meta_o.valid,
                meta_o.tag, meta_o.quadrant, z_o, decision_o, tentative_o, phasor_o);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_cpr mkb_cpr_taps u_cpr_taps (.*);
