// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_monitor_taps
  import mkb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input meta_t           frame_meta_i,
    input sym_beat_t       frame_z_i,
    input decision_beat_t  frame_decision_i,
    input monitor_status_t status_o
);

  import "DPI-C" function void mkb_monitor_tap(
    input bit                                in_reset,
    input int unsigned                       meta_bits,
    input bit [         $bits(meta_t)-1:0]   in_meta,
    input bit [     $bits(sym_beat_t)-1:0]   in_z,
    input bit [$bits(decision_beat_t)-1:0]   in_decision,
    input bit                                update
  );

  always @(posedge clk_i) begin
    mkb_monitor_tap(!rst_ni || srst_i, $bits(meta_t), frame_meta_i, frame_z_i, frame_decision_i,
                    status_o.update);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_monitor mkb_monitor_taps u_monitor_taps (.*);
