// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_frame_taps
  import mkb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       srst_i,
    input meta_t                      meta_i,
    input sym_beat_t                  z_i,
    input decision_beat_t             decision_i,
    input meta_t                      cpr_in_meta_i,
    input meta_t                      eq_meta_i,
    input modulation_e                modulation_i,
    input frame_cfg_t                 cfg_i,
    input logic                       search_i,
    input meta_t                      meta_o,
    input sym_beat_t                  z_o,
    input decision_beat_t             decision_o,
    input logic           [LANES-1:0] cpr_sf_start_o,
    input logic                       cpr_framed_o,
    input modulation_e                eq_modulation_o,
    input logic                       preamble_quadrant_valid_o,
    input quadrant_t      [ POLS-1:0] preamble_quadrant_o,
    input frame_status_t              status_o
);

  import "DPI-C" function void mkb_frame_tap(
    input bit                                           in_reset,
    input bit                                           in_srst,
    input int unsigned                                  meta_bits,
    input bit              [         $bits(meta_t)-1:0] in_meta,
    input bit              [     $bits(sym_beat_t)-1:0] in_z,
    input bit              [$bits(decision_beat_t)-1:0] in_decision,
    input bit                                           cpr_in_valid,
    input int unsigned                                  cpr_in_tag,
    input bit                                           eq_valid,
    input int unsigned                                  eq_tag,
    input bit                                           qam16,
    input int unsigned                                  detect_threshold,
    input int unsigned                                  check_threshold,
    input int unsigned                                  miss_limit,
    input bit                                           search,
    input bit              [         $bits(meta_t)-1:0] out_meta,
    input bit              [     $bits(sym_beat_t)-1:0] out_z,
    input bit              [$bits(decision_beat_t)-1:0] out_decision,
    input longint unsigned                              out_cpr_sf_start,
    input bit                                           out_cpr_framed,
    input bit                                           out_eq_qam16,
    input bit                                           out_quadrant_valid,
    input bit              [                2*POLS-1:0] out_quadrant,
    input bit                                           status_locked,
    input bit                                           status_swap,
    input bit                                           status_miss,
    input bit                                           status_boundary,
    input bit              [                2*POLS-1:0] status_quadrant
  );

  always @(posedge clk_i) begin
    mkb_frame_tap(!rst_ni || srst_i, rst_ni && srst_i, $bits(meta_t), meta_i, z_i, decision_i,
                  cpr_in_meta_i.valid, cpr_in_meta_i.tag, eq_meta_i.valid, eq_meta_i.tag,
                  modulation_i == MOD_QAM16, 32'(cfg_i.detect_threshold), 32'(cfg_i.check_threshold),
                  32'(cfg_i.miss_limit), search_i, meta_o, z_o, decision_o, 64'(cpr_sf_start_o),
                  cpr_framed_o, eq_modulation_o == MOD_QAM16, preamble_quadrant_valid_o, preamble_quadrant_o, status_o.locked,
                  status_o.swap_detected, status_o.preamble_miss, status_o.sf_boundary,
                  status_o.quadrant);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_frame mkb_frame_taps u_frame_taps (.*);
