`verilator_config

// assertion disable conditions read the asynchronous reset, and synthesis leaves them out
lint_off -rule SYNCASYNCNET

// the tentative decisions are read by the testbench through a bind
lint_off -rule UNUSEDSIGNAL -file "*rtl/mkb_top.sv" -match "*cpr_tentative*"

// These shifters and lane chains keep their levels or lanes in one array, so
// each element reading its neighbour looks circular to the simulator at word
// level. Synthesis elaboration checks for real combinational loops.
lint_off -rule UNOPTFLAT -file "*rtl/back/mkb_gearbox*"
lint_off -rule UNOPTFLAT -file "*rtl/cpr/mkb_cpr_hold.sv"
lint_off -rule UNOPTFLAT -file "*rtl/front/mkb_ingress_deskew.sv"

// the monitor checks the slip unit's delay on the beat tags, a $past of 10 to 27 cycles
lint_off -rule TICKCOUNT -file "*rtl/ctrl/mkb_monitor.sv"

// the chosen seed orientation is read by the testbench through a bind
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/mkb_eq_adapt.sv" -match "*best_orientation*"
