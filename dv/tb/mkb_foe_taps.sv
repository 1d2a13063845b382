// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_foe_taps
  import mkb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        srst_i,
    input meta_t       meta_i,
    input sym_beat_t   sym_i,
    input foe_cfg_t    cfg_i,
    input logic        freeze_i,
    input logic        average_restart_i,
    input meta_t       meta_o,
    input sym_beat_t   sym_o,
    input foe_status_t status_o
);

  import "DPI-C" function void mkb_foe_tap(
    input bit                         in_reset,
    input bit                         in_srst,
    input bit [    $bits(meta_t)-1:0] in_meta,
    input bit [$bits(sym_beat_t)-1:0] in_sym,
    input int unsigned                leak_shift,
    input int unsigned                ring_inner_low,
    input int unsigned                ring_inner_high,
    input int unsigned                ring_outer_low,
    input int unsigned                ring_outer_high,
    input bit                         step_override,
    input int unsigned                step_value,
    input bit                         freeze,
    input bit                         average_restart,
    input bit [    $bits(meta_t)-1:0] out_meta,
    input bit [$bits(sym_beat_t)-1:0] out_sym,
    input int unsigned                status_step
  );

  always @(posedge clk_i) begin
    mkb_foe_tap(!rst_ni, srst_i, meta_i, sym_i, 32'(cfg_i.leak_shift), 32'(cfg_i.ring_inner_low),
                32'(cfg_i.ring_inner_high), 32'(cfg_i.ring_outer_low), 32'(cfg_i.ring_outer_high),
                cfg_i.step_override, 32'(cfg_i.step_value), freeze_i,
                average_restart_i, meta_o, sym_o, 32'(status_o.step));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_foe mkb_foe_taps u_foe_taps (.*);
