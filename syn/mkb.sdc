set clock_period 1739
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $input_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# At the top rst_ni is asynchronous and reaches only the reset synchronizer.
# A unit's rst_ni is the synchronized reset, which the layout of the unit
# times once it has buffered the net. Synthesis leaves it untimed, because
# the unbuffered net would set the slack of the whole unit.
set reset_port [get_ports -quiet rst_ni]
if {![info exists ::env(TIME_UNIT_RESET)] && [llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

# Some parts of a unit are synthesized alone, and a port that a register or
# a RAM macro of the unit drives has no logic before it in place. Such a port
# takes the clock-to-output delay of its driver as its maximum delay: 10 % of
# the period for a register, and 15 % for the register-file macro, whose read
# data leaves 218 ps after the clock. The carrier recovery passes its reset
# and settings straight to its parts, so these inputs of the unit take 20 %,
# the delay of a register of the register file and its wire across the top,
# which leaves the unit time to buffer them.
set register_delay [expr {0.10 * $clock_period}]
set macro_delay [expr {0.15 * $clock_period}]
set settings_delay [expr {0.20 * $clock_period}]
set driven_ports [dict create \
  mkb_cpr_tentative [list ctrl_i $register_delay sym_i $register_delay \
    sym_cross_i $register_delay sym_late_i $macro_delay] \
  mkb_cpr_phasor [list ctrl_i $register_delay relative_early_i $register_delay \
    v_i $register_delay sym_i $macro_delay] \
  mkb_cpr [list srst_i $settings_delay cfg_i $settings_delay]]

# some tools return the design as an object, others by its name
set design [current_design]
catch {set design [get_name $design]}
if {[dict exists $driven_ports $design]} {
  foreach {port delay} [dict get $driven_ports $design] {
    set_input_delay -clock clk_i -max $delay [get_ports $port*]
  }
}
