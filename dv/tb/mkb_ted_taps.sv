// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_ted_taps
  import mkb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      srst_i,
    input meta_t                     meta_i,
    input sample_beat_t              sample_i,
    input ted_cfg_t                  cfg_i,
    input logic                      enable_i,
    input logic signed  [FREQ_W-1:0] freq_word_o,
    input ted_status_t               status_o
);

  import "DPI-C" function void mkb_ted_tap(
    input bit                                     hw_reset,
    input bit                                     srst,
    input bit          [       $bits(meta_t)-1:0] in_meta,
    input bit          [$bits(sample_beat_t)-1:0] in_sample,
    input int unsigned                            kp_shift,
    input int unsigned                            ki_shift,
    input int unsigned                            lock_error_limit,
    input int unsigned                            lock_drift_limit,
    input int unsigned                            lock_window,
    input bit                                     enable,
    input int unsigned                            freq_word,
    input int unsigned                            status_word,
    input bit                                     locked
  );

  always @(posedge clk_i) begin
    mkb_ted_tap(!rst_ni, srst_i, meta_i, sample_i, 32'(cfg_i.kp_shift), 32'(cfg_i.ki_shift),
                32'(cfg_i.lock_error_limit), 32'(cfg_i.lock_drift_limit), 32'(cfg_i.lock_window),
                enable_i, 32'(unsigned'(freq_word_o)), 32'(unsigned'(status_o.freq_word)),
                status_o.locked);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_ted mkb_ted_taps u_ted_taps (.*);
