`verilator_config

// assertion disable conditions read the asynchronous reset, and synthesis leaves them out
lint_off -rule SYNCASYNCNET

// the tentative decisions are read by the testbench through a bind
lint_off -rule UNUSEDSIGNAL -file "*rtl/mkb_top.sv" -match "*cpr_tentative*"
