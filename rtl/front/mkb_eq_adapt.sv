`include "mkb_assert.svh"

module mkb_eq_adapt
  import mkb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    srst_i,
    input  meta_t          eq_in_meta_i,
    input  sample_beat_t   eq_in_sample_i,
    input  meta_t          eq_out_meta_i,
    input  sym_beat_t      eq_out_sym_i,
    input  meta_t          cpr_meta_i,
    input  sym_beat_t      cpr_z_i,
    input  decision_beat_t cpr_decision_i,
    input  phasor_beat_t   cpr_phasor_i,
    input  logic                    bank_swap_i,
    input  adapt_cfg_t     cfg_i,
    input  modulation_e    modulation_i,
    input  acq_cmd_t       cmd_i,
    output logic                    coef_load_o,
    output coef_bank_t     coef_o,
    output adapt_status_t  status_o
);

  assign coef_load_o = '0;
  assign coef_o = '0;
  assign status_o = '0;

endmodule
