set clock_period 1739

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# A budget is the time of the cycle that a module spends on its side of a
# port: from the clock edge at the port to an output, or from an input to its
# registers. The maximum delay of the port is the period less its budget.
# Every unit and part registers its outputs, so an output takes 20 % of the
# period for the clock tree of its module and the clock-to-output delay of a
# register. An input takes 70 %, which leaves 10 % for the wire and glue
# between two units. The ports of the block take 70 % on either side and
# leave 30 % to the chip.
set register_budget [expr {0.20 * $clock_period}]
set input_budget [expr {0.70 * $clock_period}]
set block_budget [expr {0.70 * $clock_period}]

# The read data of the register-file macro leaves 218 ps after the clock at
# the macro, which sits behind a clock tree of up to 304 ps like a register.
set macro_budget [expr {0.30 * $clock_period}]

# The glue of the equalizer passes the outputs of its filters straight to its
# own output, because a register there would add a clock to the adaptation
# loop. That output takes the budget of the filter's register and 5 % for the
# wire and port buffer in the glue.
set glue_budget [expr {0.25 * $clock_period}]

# The ADC inputs of the ingress are wired to pins of the block and take the
# block's budget less 10 % for the wire to the pin.
set pin_budget [expr {0.60 * $clock_period}]

# Some inputs of the parts of the carrier recovery are driven in place by a
# register or a macro with no logic before the port, and take the rest of the
# cycle after that driver.
set after_register_budget [expr {0.80 * $clock_period}]
set after_macro_budget [expr {0.70 * $clock_period}]
set input_budgets [dict create \
  mkb_cpr_tentative [list ctrl_i $after_register_budget sym_i $after_register_budget \
    sym_cross_i $after_register_budget sym_late_i $after_macro_budget] \
  mkb_cpr_phasor [list ctrl_i $after_register_budget relative_early_i $after_register_budget \
    v_i $after_register_budget sym_i $after_macro_budget] \
  mkb_ingress [list adc_valid_i $pin_budget adc_xi_i $pin_budget adc_xq_i $pin_budget \
    adc_yi_i $pin_budget adc_yq_i $pin_budget]]

set output_budgets [dict create \
  mkb_mimo_eq [list sym_o $glue_budget] \
  mkb_cpr [list meta_o $macro_budget]]

# timed in place
# These units are built inside the top run and timed there with their real
# neighbours, so a path through one of them from an input to an output is
# allowed. Their own runs give area and internal paths only, with 30 % of the
# period outside every port.
set in_place_units [list mkb_rst_sync mkb_regs mkb_acq mkb_frame mkb_gearbox mkb_skid mkb_capture]
set in_place_budget [expr {0.70 * $clock_period}]

set input_min [expr {0.05 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# some tools return the design as an object, others by its name
set design [current_design]
catch {set design [get_name $design]}
set input_default $input_budget
set output_default $register_budget
if {$design eq "mkb_top"} {
  set output_default $block_budget
} elseif {$design in $in_place_units} {
  set input_default $in_place_budget
  set output_default $in_place_budget
}

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {$clock_period - $input_default}] $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max [expr {$clock_period - $output_default}] [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

if {[dict exists $input_budgets $design]} {
  foreach {port budget} [dict get $input_budgets $design] {
    set_input_delay -clock clk_i -max [expr {$clock_period - $budget}] [get_ports $port*]
  }
}
if {[dict exists $output_budgets $design]} {
  foreach {port budget} [dict get $output_budgets $design] {
    set_output_delay -clock clk_i -max [expr {$clock_period - $budget}] [get_ports $port*]
  }
}

# At the top rst_ni is asynchronous and reaches only the reset synchronizer.
# A unit's rst_ni is the synchronized reset, which the layout of the unit
# times once it has buffered the net. Synthesis leaves it untimed, because
# the unbuffered net would set the slack of the whole unit.
set reset_port [get_ports -quiet rst_ni]
if {![info exists ::env(TIME_UNIT_RESET)] && [llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
