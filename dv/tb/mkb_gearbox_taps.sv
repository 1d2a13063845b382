// a tap reads only the fields its model needs
// verilator lint_off UNUSEDSIGNAL
module mkb_gearbox_taps
  import mkb_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         srst_i,
    input meta_t                        meta_i,
    input llr_beat_t                    llr_i,
    input logic                         locked_i,
    input logic                         skid_full_i,
    input logic                         skid_reserve_free_i,
    input logic                         push_o,
    input logic           [TDATA_W-1:0] push_data_o,
    input logic                         push_last_o,
    input logic           [TUSER_W-1:0] push_user_o,
    input logic                         push_close_o,
    input output_status_t               status_o
);

  import "DPI-C" function void mkb_gearbox_tap(
    input bit                         in_reset,
    input bit                         in_srst,
    input bit [    $bits(meta_t)-1:0] in_meta,
    input bit [$bits(llr_beat_t)-1:0] in_llr,
    input bit                         in_locked,
    input bit                         skid_full,
    input bit                         skid_reserve_free,
    input bit                         push,
    input bit [          TDATA_W-1:0] push_data,
    input bit                         push_last,
    input bit [          TUSER_W-1:0] push_user,
    input bit                         push_close,
    input bit                         overflow_event,
    input bit                         abort_event,
    input bit                         sf_dropped
  );

  always @(posedge clk_i) begin
    mkb_gearbox_tap(!rst_ni, srst_i, meta_i, llr_i, locked_i,
                    skid_full_i, skid_reserve_free_i, push_o, push_data_o, push_last_o, push_user_o,
                    push_close_o, status_o.overflow_event, status_o.abort_event,
                    status_o.sf_dropped);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_gearbox mkb_gearbox_taps u_gearbox_taps (.*);
