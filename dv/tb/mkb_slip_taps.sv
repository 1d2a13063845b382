// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_slip_taps
  import mkb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      srst_i,
    input meta_t                     meta_i,
    input sym_beat_t                 z_i,
    input decision_beat_t            decision_i,
    input logic                      preamble_quadrant_valid_i,
    input quadrant_t      [POLS-1:0] preamble_quadrant_i,
    input slip_cfg_t                 cfg_i,
    input quadrant_t      [POLS-1:0] quadrant_o,
    input meta_t                     meta_o,
    input sym_beat_t                 z_o,
    input decision_beat_t            decision_o,
    input slip_status_t              status_o
);

  import "DPI-C" function void mkb_slip_tap(
    input bit                              in_reset,
    input bit [         $bits(meta_t)-1:0] in_meta,
    input bit [     $bits(sym_beat_t)-1:0] in_z,
    input bit [$bits(decision_beat_t)-1:0] in_decision,
    input bit                              in_quadrant_valid,
    input bit [                2*POLS-1:0] in_quadrant,
    input bit                              enable,
    input bit [                2*POLS-1:0] out_quadrant,
    input bit [         $bits(meta_t)-1:0] out_meta,
    input bit [     $bits(sym_beat_t)-1:0] out_z,
    input bit [$bits(decision_beat_t)-1:0] out_decision,
    input bit [                  POLS-1:0] slip_event,
    input bit [                  POLS-1:0] pilot_seen,
    input bit [     PILOTS_PER_BEAT_W-1:0] pilot_count,
    input bit [                3*POLS-1:0] pilot_bit_errors
  );

  always @(posedge clk_i) begin
    mkb_slip_tap(!rst_ni || srst_i, meta_i, z_i, decision_i, preamble_quadrant_valid_i,
                 preamble_quadrant_i, cfg_i.enable, quadrant_o, meta_o, z_o, decision_o,
                 status_o.slip_event, status_o.pilot_seen, status_o.pilot_count,
                 status_o.pilot_bit_errors);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_slip mkb_slip_taps u_slip_taps (.*);
