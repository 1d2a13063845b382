`include "mkb_assert.svh"

module mkb_ted
  import mkb_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              srst_i,
    input  meta_t                    meta_i,
    input  sample_beat_t             sample_i,
    input  ted_cfg_t                 cfg_i,
    input  logic                              enable_i,
    output logic signed [FREQ_W-1:0] freq_word_o,
    output ted_status_t              status_o
);

  assign freq_word_o = '0;
  assign status_o = '0;

endmodule
