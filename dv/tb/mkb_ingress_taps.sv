// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_ingress_taps
  import mkb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input logic            adc_valid_i,
    input adc_rail_t       adc_xi_i,
    input adc_rail_t       adc_xq_i,
    input adc_rail_t       adc_yi_i,
    input adc_rail_t       adc_yq_i,
    input ingress_cfg_t    cfg_i,
    input acq_cmd_t        cmd_i,
    input meta_t           meta_o,
    input sample_beat_t    sample_o,
    input ingress_status_t status_o
);

  import "DPI-C" function void mkb_ingress_tap(
    input bit                            hw_reset,
    input bit                            srst,
    input bit                            adc_valid,
    input bit [   $bits(adc_rail_t)-1:0] adc_xi,
    input bit [   $bits(adc_rail_t)-1:0] adc_xq,
    input bit [   $bits(adc_rail_t)-1:0] adc_yi,
    input bit [   $bits(adc_rail_t)-1:0] adc_yq,
    input int unsigned                   int_delay_xi,
    input int unsigned                   int_delay_xq,
    input int unsigned                   int_delay_yi,
    input int unsigned                   int_delay_yq,
    input int unsigned                   frac_xi,
    input int unsigned                   frac_xq,
    input int unsigned                   frac_yi,
    input int unsigned                   frac_yq,
    input int unsigned                   dc_leak_shift,
    input int unsigned                   iq_step_shift,
    input int unsigned                   agc_step_shift,
    input int unsigned                   agc_target,
    input int unsigned                   los_threshold,
    input int unsigned                   los_window_shift,
    input int unsigned                   los_set_windows,
    input int unsigned                   los_clear_windows,
    input bit                            dc_freeze,
    input bit                            iq_freeze,
    input bit                            agc_freeze,
    input bit                            ingress_restart,
    input bit [       $bits(meta_t)-1:0] out_meta,
    input bit [$bits(sample_beat_t)-1:0] out_sample,
    input bit                            los,
    input int unsigned                   power_x,
    input int unsigned                   power_y
  );

  always @(posedge clk_i) begin
    mkb_ingress_tap(!rst_ni, srst_i, adc_valid_i, adc_xi_i, adc_xq_i, adc_yi_i, adc_yq_i,
                    32'(cfg_i.int_delay_xi), 32'(cfg_i.int_delay_xq), 32'(cfg_i.int_delay_yi),
                    32'(cfg_i.int_delay_yq), 32'(cfg_i.frac_xi), 32'(cfg_i.frac_xq),
                    32'(cfg_i.frac_yi), 32'(cfg_i.frac_yq), 32'(cfg_i.dc_leak_shift),
                    32'(cfg_i.iq_step_shift), 32'(cfg_i.agc_step_shift), 32'(cfg_i.agc_target),
                    32'(cfg_i.los_threshold), 32'(cfg_i.los_window_shift),
                    32'(cfg_i.los_set_windows), 32'(cfg_i.los_clear_windows), cmd_i.dc_freeze, cmd_i.iq_freeze, cmd_i.agc_freeze,
                    cmd_i.ingress_restart,
                    meta_o, sample_o, status_o.los, 32'(status_o.power_x), 32'(status_o.power_y));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_ingress mkb_ingress_taps u_ingress_taps (.*);
