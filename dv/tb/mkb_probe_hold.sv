// Holds the I/Q and AGC loops of the ingress from a clock that the offset
// probe chooses. It is compiled only into a model built with PROBE_HOLD=1,
// because it forces the acquisition command that every unit reads.
module mkb_probe_hold (
    input logic clk_i
);

  import "DPI-C" function bit mkb_probe_hold_ingress(input bit held);

  bit hold;

  initial hold = 1'b0;

  always @(posedge clk_i) hold <= mkb_probe_hold_ingress(acq_cmd.iq_freeze && acq_cmd.agc_freeze);

  // never released, so the hold lasts to the end of the run
  always @(hold) begin
    if (hold) begin
      force acq_cmd.iq_freeze = 1'b1;
      force acq_cmd.agc_freeze = 1'b1;
    end
  end

endmodule

bind mkb_top mkb_probe_hold u_probe_hold (.clk_i);
