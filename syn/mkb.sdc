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
