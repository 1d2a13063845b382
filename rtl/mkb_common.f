+incdir+rtl/common
rtl/pkg/mkb_pkg.sv
rtl/common/mkb_rst_sync.sv
rtl/common/mkb_ram_sp.sv
rtl/common/mkb_ram_1r1w.sv
rtl/front/mkb_ingress.sv
rtl/front/mkb_ted.sv
rtl/front/mkb_mimo_eq.sv
rtl/front/mkb_eq_adapt.sv
rtl/front/mkb_foe.sv
rtl/cpr/mkb_cpr.sv
rtl/back/mkb_frame.sv
rtl/back/mkb_slip.sv
rtl/back/mkb_demap.sv
rtl/back/mkb_gearbox.sv
rtl/back/mkb_skid.sv
rtl/ctrl/mkb_acq.sv
rtl/ctrl/mkb_monitor.sv
rtl/ctrl/mkb_capture.sv
rtl/ctrl/mkb_regs.sv
rtl/mkb_top.sv
