// a tap reads only the fields its model and trace need
// verilator lint_off UNUSEDSIGNAL
module mkb_acq_taps
  import mkb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            srst_i,
    input acq_cfg_t        cfg_i,
    input modulation_e     modulation_i,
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

  // the scope tells the two DUT copies of the smoke test apart
  import "DPI-C" context function void mkb_acq_tap(
    input bit          in_reset,
    input bit          in_srst,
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
    input int unsigned pilot_count,
    input int unsigned pilot_errors,
    input bit          qam16,
    input bit          manual,
    input int unsigned manual_state,
    input int unsigned timeout_timing,
    input int unsigned timeout_cma,
    input int unsigned timeout_foe,
    input int unsigned timeout_rde,
    input int unsigned timeout_frame,
    input int unsigned timeout_dd,
    input int unsigned cma_blocks,
    input int unsigned foe_settle_blocks,
    input int unsigned rde_blocks,
    input int unsigned dd_blocks,
    input int unsigned pilot_error_limit,
    input int unsigned pilot_window_log2,
    input int unsigned guard_restarts,
    input int unsigned frame_returns,
    input bit          ted_enable,
    input bit          dc_freeze,
    input bit          iq_freeze,
    input bit          agc_freeze,
    input bit          ingress_restart,
    input bit          adapt_freeze,
    input int unsigned adapt_mode,
    input bit          reseed,
    input bit          swap_rows,
    input bit          foe_freeze,
    input bit          frame_search,
    input bit          joint_allowed,
    input bit          locked,
    input bit          foe_restart,
    input bit          seed_estimate,
    input bit          seed_restart,
    input bit          shift_seed,
    input int unsigned orientation,
    input bit          lock_lost,
    input bit          relock,
    input bit          timeout,
    input bit          guard_limit,
    input bit          return_limit,
    input bit          early_loss
  );

  always @(posedge clk_i) begin
    mkb_acq_tap(!rst_ni, srst_i, 32'(status_o.state), block_i, ingress_status_i.los,
                ted_status_i.locked, 32'(ted_status_i.freq_word), 32'(adapt_status_i.error_power),
                adapt_status_i.singular_event, 32'(foe_status_i.step), frame_status_i.locked,
                frame_status_i.swap_detected, frame_status_i.preamble_miss,
                frame_status_i.sf_boundary, 32'(frame_status_i.quadrant),
                32'(slip_status_i.pilot_count), 32'(slip_status_i.pilot_bit_errors),
                modulation_i == MOD_QAM16, cfg_i.manual, 32'(cfg_i.manual_state),
                32'(cfg_i.timeout_timing), 32'(cfg_i.timeout_cma), 32'(cfg_i.timeout_foe),
                32'(cfg_i.timeout_rde), 32'(cfg_i.timeout_frame), 32'(cfg_i.timeout_dd),
                32'(cfg_i.cma_blocks), 32'(cfg_i.foe_settle_blocks), 32'(cfg_i.rde_blocks),
                32'(cfg_i.dd_blocks), 32'(cfg_i.pilot_error_limit), 32'(cfg_i.pilot_window_log2),
                32'(cfg_i.guard_restarts), 32'(cfg_i.frame_returns), cmd_o.ted_enable,
                cmd_o.dc_freeze, cmd_o.iq_freeze, cmd_o.agc_freeze, cmd_o.ingress_restart,
                cmd_o.adapt_freeze,
                32'(cmd_o.adapt_mode), cmd_o.adapt_reseed, cmd_o.adapt_swap_rows, cmd_o.foe_freeze,
                cmd_o.frame_search, cmd_o.cpr_joint_allowed, cmd_o.locked, cmd_o.foe_restart,
                cmd_o.seed_estimate, cmd_o.seed_restart, cmd_o.adapt_shift_seed, 32'(cmd_o.seed_orientation),
                status_o.lock_lost, status_o.relock, status_o.timeout, status_o.guard_limit,
                status_o.return_limit, status_o.early_loss);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind mkb_acq mkb_acq_taps u_acq_taps (.*);
