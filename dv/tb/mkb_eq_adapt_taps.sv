// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_eq_adapt_taps
  import mkb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              srst_i,
    input meta_t             eq_in_meta_i,
    input sample_beat_t      eq_in_sample_i,
    input meta_t             eq_out_meta_i,
    input meta_t             cpr_meta_i,
    input sym_beat_t         cpr_z_i,
    input decision_beat_t    cpr_decision_i,
    input phasor_beat_t      cpr_phasor_i,
    input adapt_cfg_t        cfg_i,
    input acq_cmd_t          cmd_i,
    input adapt_status_t     status_o,
    input seed_orientation_e best_orientation
);

  import "DPI-C" function void mkb_eq_adapt_tap(
    input bit                                       in_reset,
    input bit                                       in_srst,
    input bit          [         $bits(meta_t)-1:0] in_meta,
    input bit          [  $bits(sample_beat_t)-1:0] in_sample,
    input bit          [         $bits(meta_t)-1:0] cpr_meta,
    input bit          [     $bits(sym_beat_t)-1:0] cpr_z,
    input bit          [$bits(decision_beat_t)-1:0] cpr_decision,
    input bit          [  $bits(phasor_beat_t)-1:0] cpr_phasor,
    input int unsigned                              mode,
    input bit                                       eq_out_qam16,
    input int unsigned                              cma_radius,
    input int unsigned                              radius_inner,
    input int unsigned                              radius_middle,
    input int unsigned                              radius_outer,
    input int unsigned                              mu,
    input int unsigned                              mu_dd,
    input int unsigned                              leak_shift,
    input bit                                       freeze,
    input bit                                       reseed,
    input bit                                       shift_seed,
    input int unsigned                              orientation,
    input bit                                       seed_estimate,
    input bit                                       seed_restart,
    input bit                                       swap_rows,
    input bit                                       bypass,
    input bit                                       singular_enable,
    input int unsigned                              singular_threshold,
    input int unsigned                              error_power,
    input bit                                       singular_event,
    input int unsigned                              best
  );

  always @(posedge clk_i) begin
    mkb_eq_adapt_tap(!rst_ni, srst_i, eq_in_meta_i, eq_in_sample_i, cpr_meta_i, cpr_z_i,
                     cpr_decision_i, cpr_phasor_i, 32'(cmd_i.adapt_mode), eq_out_meta_i.modulation == MOD_QAM16,
                     32'(cfg_i.cma_radius), 32'(cfg_i.rde_radius_inner),
                     32'(cfg_i.rde_radius_middle), 32'(cfg_i.rde_radius_outer), 32'(cfg_i.mu),
                     32'(cfg_i.mu_dd), 32'(cfg_i.leak_shift), cmd_i.adapt_freeze,
                     cmd_i.adapt_reseed, cmd_i.adapt_shift_seed, 32'(cmd_i.seed_orientation),
                     cmd_i.seed_estimate, cmd_i.seed_restart, cmd_i.adapt_swap_rows, cfg_i.bypass,
                     cfg_i.singular_enable, 32'(cfg_i.singular_threshold),
                     32'(status_o.error_power), status_o.singular_event, 32'(best_orientation));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_eq_adapt mkb_eq_adapt_taps u_eq_adapt_taps (.*);
