set clock_period 1739

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# A budget is the time of the cycle that a module spends on its side of a
# port: from the clock edge to an output, or from an input to its registers.
# The maximum delay of the port is the period less its budget. Every unit and
# part registers its outputs, so an output takes the clock-to-output delay of
# a register, or 15 % of the period where the register-file macro drives it
# (its read data leaves 218 ps after the clock). An input takes 70 % of the
# period, which leaves 20 % for the wire and glue between two units. The
# ports of the block take 70 % on either side and leave 30 % to the chip.
set register_budget [expr {0.10 * $clock_period}]
set macro_budget [expr {0.15 * $clock_period}]
set input_budget [expr {0.70 * $clock_period}]
set block_budget [expr {0.70 * $clock_period}]

# Ports of the units that are wired to pins of the block (the ADC samples, the
# APB and the stream) take the block's budget less 10 % for the wire to the
# pin.
set pin_budget [expr {0.60 * $clock_period}]

# Some inputs of the parts of the carrier recovery are driven in place by a
# register or a macro with no logic before the port, and take the rest of the
# cycle after that driver. The carrier recovery passes its reset and settings
# straight to its parts, so these inputs of the unit take the cycle after a
# register of the register file and its wire across the top, which leaves the
# unit time to buffer them.
set after_register_budget [expr {0.90 * $clock_period}]
set after_macro_budget [expr {0.85 * $clock_period}]
set settings_budget [expr {0.80 * $clock_period}]
set input_budgets [dict create \
  mkb_cpr_tentative [list ctrl_i $after_register_budget sym_i $after_register_budget \
    sym_cross_i $after_register_budget sym_late_i $after_macro_budget] \
  mkb_cpr_phasor [list ctrl_i $after_register_budget relative_early_i $after_register_budget \
    v_i $after_register_budget sym_i $after_macro_budget] \
  mkb_cpr [list srst_i $settings_budget cfg_i $settings_budget] \
  mkb_ingress [list adc_valid_i $pin_budget adc_xi_i $pin_budget adc_xq_i $pin_budget \
    adc_yi_i $pin_budget adc_yq_i $pin_budget] \
  mkb_regs [list psel_i $pin_budget penable_i $pin_budget pwrite_i $pin_budget paddr_i $pin_budget \
    pwdata_i $pin_budget pstrb_i $pin_budget pprot_i $pin_budget] \
  mkb_skid [list m_axis_tready_i $pin_budget]]

set output_budgets [dict create \
  mkb_regs [list prdata_o $pin_budget pready_o $pin_budget pslverr_o $pin_budget irq_o $pin_budget] \
  mkb_skid [list m_axis_tdata_o $pin_budget m_axis_tvalid_o $pin_budget m_axis_tlast_o $pin_budget \
    m_axis_tuser_o $pin_budget]]

set input_min [expr {0.05 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# some tools return the design as an object, others by its name
set design [current_design]
catch {set design [get_name $design]}
set output_default $register_budget
if {$design eq "mkb_top"} {
  set output_default $block_budget
}

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {$clock_period - $input_budget}] $inputs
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
