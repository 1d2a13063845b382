+incdir+rtl/common
rtl/pkg/mkb_pkg.sv
rtl/common/mkb_rst_sync.sv
rtl/common/mkb_ram_sp.sv
rtl/common/mkb_ram_1r1w.sv
rtl/common/mkb_cordic_atan_pkg.sv
rtl/common/mkb_phasor_table_pkg.sv
rtl/common/mkb_cordic.sv
rtl/common/mkb_phasor_rom.sv
rtl/front/mkb_sum_tree.sv
rtl/front/mkb_ingress_deskew.sv
rtl/front/mkb_farrow.sv
rtl/front/mkb_ingress_dc.sv
rtl/front/mkb_ingress_gain.sv
rtl/front/mkb_ingress_loops.sv
rtl/front/mkb_ingress_los.sv
rtl/front/mkb_ingress.sv
rtl/front/mkb_ted_loop.sv
rtl/front/mkb_ted.sv
rtl/front/mkb_adder_tree.sv
rtl/front/mkb_eq_fir.sv
rtl/front/mkb_mimo_eq.sv
rtl/front/mkb_eq_adapt_pkg.sv
rtl/front/mkb_eq_adapt_error.sv
rtl/front/mkb_eq_delay_line.sv
rtl/front/mkb_eq_adapt_grad.sv
rtl/front/mkb_eq_adapt_update.sv
rtl/front/mkb_eq_adapt_power.sv
rtl/front/mkb_eq_adapt_dd.sv
rtl/front/mkb_eq_guard.sv
rtl/front/mkb_eq_seed.sv
rtl/front/mkb_eq_adapt.sv
rtl/front/mkb_foe_term.sv
rtl/front/mkb_foe_estimator.sv
rtl/front/mkb_nco.sv
rtl/front/mkb_derotate.sv
rtl/front/mkb_derotate_join.sv
rtl/front/mkb_foe.sv
rtl/common/mkb_rsqrt.sv
rtl/cpr/mkb_cpr_pkg.sv
rtl/cpr/mkb_cpr_delay.sv
rtl/cpr/mkb_cpr_rotate.sv
rtl/cpr/mkb_cpr_fourth.sv
rtl/cpr/mkb_cpr_unwrap.sv
rtl/cpr/mkb_cpr_tentative.sv
rtl/cpr/mkb_cpr_terms.sv
rtl/cpr/mkb_cpr_scan.sv
rtl/cpr/mkb_cpr_recursion.sv
rtl/cpr/mkb_cpr_normalize.sv
rtl/cpr/mkb_cpr_hold.sv
rtl/cpr/mkb_cpr_relative.sv
rtl/cpr/mkb_cpr_phasor.sv
rtl/cpr/mkb_cpr_alpha_table.sv
rtl/cpr/mkb_cpr.sv
rtl/back/mkb_frame_pkg.sv
rtl/back/mkb_popcount.sv
rtl/back/mkb_frame_correlator.sv
rtl/back/mkb_frame.sv
rtl/back/mkb_slip.sv
rtl/back/mkb_demap.sv
rtl/back/mkb_gearbox_compact.sv
rtl/back/mkb_gearbox.sv
rtl/back/mkb_skid.sv
rtl/ctrl/mkb_regs_pkg.sv
rtl/ctrl/mkb_acq.sv
rtl/ctrl/mkb_serial_divide.sv
rtl/ctrl/mkb_monitor_accum.sv
rtl/ctrl/mkb_monitor_table_pkg.sv
rtl/ctrl/mkb_monitor_multiply.sv
rtl/ctrl/mkb_monitor_divide.sv
rtl/ctrl/mkb_monitor_moment.sv
rtl/ctrl/mkb_monitor_angles.sv
rtl/ctrl/mkb_monitor_phase_results.sv
rtl/ctrl/mkb_monitor_phase.sv
rtl/ctrl/mkb_monitor.sv
rtl/ctrl/mkb_capture.sv
rtl/ctrl/mkb_regs_status.sv
rtl/ctrl/mkb_regs.sv
rtl/mkb_top.sv
