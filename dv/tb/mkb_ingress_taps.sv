module mkb_ingress_taps
  import mkb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input meta_t           meta_o,
    input sample_beat_t    sample_o,
    input ingress_status_t status_o
);

  import "DPI-C" function void mkb_ingress_tap(
    input bit                            in_reset,
    input bit [       $bits(meta_t)-1:0] out_meta,
    input bit [$bits(sample_beat_t)-1:0] out_sample,
    input bit                            los,
    input int unsigned                   power_x,
    input int unsigned                   power_y
  );

  always @(posedge clk_i) begin
    mkb_ingress_tap(!rst_ni || srst_i, meta_o, sample_o, status_o.los, 32'(status_o.power_x),
                    32'(status_o.power_y));
  end

endmodule

bind mkb_ingress mkb_ingress_taps u_ingress_taps (.*);
