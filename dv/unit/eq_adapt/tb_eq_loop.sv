`include "mkb_assert.svh"

// equalizer and adaptation connected as in the top level, the carrier
// recovery output coming from the harness
module tb_eq_loop
  import mkb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           srst_i,
    input  meta_t          meta_i,
    input  sample_beat_t   sample_i,
    input  adapt_cfg_t     cfg_i,
    input  acq_cmd_t       cmd_i,
    input  meta_t          cpr_meta_i,
    input  sym_beat_t      cpr_z_i,
    input  decision_beat_t cpr_decision_i,
    input  phasor_beat_t   cpr_phasor_i,
    output meta_t          meta_o,
    output sym_beat_t      sym_o,
    output logic           bank_swap_o,
    output logic           block_o,
    output logic           coef_load_o,
    output coef_bank_t     coef_o,
    output adapt_status_t  status_o
);

  mkb_mimo_eq u_mimo_eq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .srst_i     (srst_i),
      .meta_i     (meta_i),
      .sample_i   (sample_i),
      .coef_load_i(coef_load_o),
      .coef_i     (coef_o),
      .bank_swap_o(bank_swap_o),
      .block_o    (block_o),
      .meta_o     (meta_o),
      .sym_o      (sym_o)
  );

  mkb_eq_adapt u_eq_adapt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .srst_i        (srst_i),
      .eq_in_meta_i  (meta_i),
      .eq_in_sample_i(sample_i),
      .eq_out_meta_i (meta_o),
      .eq_out_sym_i  (sym_o),
      .cpr_meta_i    (cpr_meta_i),
      .cpr_z_i       (cpr_z_i),
      .cpr_decision_i(cpr_decision_i),
      .cpr_phasor_i  (cpr_phasor_i),
      .bank_swap_i   (bank_swap_o),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .coef_load_o   (coef_load_o),
      .coef_o        (coef_o),
      .status_o      (status_o)
  );

endmodule
