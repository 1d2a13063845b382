// a tap reads only the fields its trace needs
// verilator lint_off UNUSEDSIGNAL
module mkb_acq_taps
  import mkb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input acq_cfg_t        cfg_i,
    input logic            block_i,
    input ingress_status_t ingress_status_i,
    input ted_status_t     ted_status_i,
    input adapt_status_t   adapt_status_i,
    input foe_status_t     foe_status_i,
    input frame_status_t   frame_status_i,
    input slip_status_t    slip_status_i,
    input acq_cmd_t        cmd_o,
    input acq_status_t     status_o
);

  import "DPI-C" function void mkb_acq_tap(
    input bit          in_reset,
    input int unsigned state,
    input bit          block,
    input bit          los,
    input bit          ted_locked,
    input int          ted_freq_word,
    input int unsigned error_power,
    input bit          singular_event,
    input int          foe_step,
    input bit          frame_locked,
    input bit          frame_swap,
    input bit          frame_miss,
    input bit          frame_boundary,
    input int unsigned frame_quadrant,
    input int unsigned pilot_errors,
    input bit          frame_search,
    input bit          swap_rows,
    input bit          reseed,
    input bit          foe_restart,
    input int unsigned adapt_mode,
    input bit          timeout,
    input bit          lock_lost,
    input bit          relock,
    input bit          guard_limit,
    input bit          locked,
    input bit          manual,
    input int unsigned guard_restarts
  );

  always @(posedge clk_i) begin
    mkb_acq_tap(!rst_ni || srst_i, 32'(status_o.state), block_i, ingress_status_i.los,
                ted_status_i.locked, 32'(ted_status_i.freq_word), 32'(adapt_status_i.error_power),
                adapt_status_i.singular_event, 32'(foe_status_i.step), frame_status_i.locked,
                frame_status_i.swap_detected, frame_status_i.preamble_miss,
                frame_status_i.sf_boundary, 32'(frame_status_i.quadrant),
                32'(slip_status_i.pilot_bit_errors), cmd_o.frame_search, cmd_o.adapt_swap_rows,
                cmd_o.adapt_reseed, cmd_o.foe_restart, 32'(cmd_o.adapt_mode), status_o.timeout,
                status_o.lock_lost, status_o.relock, status_o.guard_limit, cmd_o.locked,
                cfg_i.manual, 32'(cfg_i.guard_restarts));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_acq mkb_acq_taps u_acq_taps (.*);
