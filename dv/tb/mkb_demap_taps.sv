// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_demap_taps
  import mkb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  srst_i,
    input meta_t                 meta_i,
    input sym_beat_t             z_i,
    input decision_beat_t        decision_i,
    input demap_cfg_t            cfg_i,
    input logic           [15:0] scale_x_i,
    input logic           [15:0] scale_y_i,
    input meta_t                 meta_o,
    input llr_beat_t             llr_o
);

  import "DPI-C" function void mkb_demap_tap(
    input bit                                       in_reset,
    input bit                                       in_valid,
    input int unsigned                              in_tag,
    input bit          [     $bits(sym_beat_t)-1:0] in_z,
    input bit          [$bits(decision_beat_t)-1:0] in_decision,
    input bit                                       in_qam16,
    input bit                                       in_override,
    input int unsigned                              in_scale_x,
    input int unsigned                              in_scale_y,
    input int unsigned                              in_monitor_x,
    input int unsigned                              in_monitor_y,
    input bit                                       out_valid,
    input int unsigned                              out_tag,
    input bit          [     $bits(llr_beat_t)-1:0] out_llr
  );

  always @(posedge clk_i) begin
    mkb_demap_tap(!rst_ni || srst_i, meta_i.valid, meta_i.tag, z_i, decision_i,
                  meta_i.modulation == MOD_QAM16, cfg_i.scale_override, 32'(cfg_i.scale_x),
                  32'(cfg_i.scale_y), 32'(scale_x_i), 32'(scale_y_i), meta_o.valid, meta_o.tag,
                  llr_o);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_demap mkb_demap_taps u_demap_taps (.*);
