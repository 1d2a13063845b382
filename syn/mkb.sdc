set clock_period 1739

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# A budget is the time of the cycle that a module spends on its side of a
# port, counted from the clock edge at the port. The maximum delay of the port
# is the period less its budget. Along every connection the budget of the
# driver, the wire and glue between the two modules and the budget of the
# receiver must fit in the period, and the top run checks the middle part.
#
# Every unit and part registers its outputs. A register launches at the end
# of its module's clock tree (up to 299 ps at the large build), and its
# output leaves through a port buffer of about 32 ps, 121 to 233 ps after
# that edge and at most 497 ps after the clock at the port, so an output
# takes 30 %. An input driven by another unit or part takes 60 %, which
# leaves 10 % for the wire and glue between the two. The block takes 70 % on
# either side of its pins and leaves 30 % to the chip.
set output_budget [expr {0.30 * $clock_period}]
set input_budget [expr {0.60 * $clock_period}]
set block_budget [expr {0.70 * $clock_period}]

# The adaptation has the deepest clock tree of the boxed units, about 305 ps,
# and its coefficient registers leave up to 164 ps after its end, so its
# outputs take 33 %, which leaves 7 % for the wire to an input of 60 %.
set late_output_budget [expr {0.33 * $clock_period}]

# The filters of the equalizer sit behind a tree of about 190 ps and their
# outputs take 25 %. The glue of the equalizer passes them straight to its
# own output within the 30 % of that output, because a register there would
# add a clock to the adaptation loop.
set filter_budget [expr {0.25 * $clock_period}]

set module_output_budgets [dict create \
  mkb_eq_adapt $late_output_budget \
  mkb_eq_fir $filter_budget]

# An input that a register drives with no logic before the port, where that
# register shares the clock tree of the run that holds both, takes 80 %. The
# register leaves within 10 % and the wire takes the other 10 %. This holds
# for the glue registers in front of the filters of the equalizer and the
# parts of the carrier recovery, and at the top for the settings and resets
# of the register file and the registered outputs of the frame unit. The read
# data of a macro leaves 218 ps after its clock, so an input that a macro
# drives takes 70 %.
set after_register_budget [expr {0.80 * $clock_period}]
set after_macro_budget [expr {0.70 * $clock_period}]

# The modulation setting is one register whose net reaches every unit, 179
# pins at the top, so modulation_i takes 75 % and leaves 15 % for that tree.
set broadcast_budget [expr {0.75 * $clock_period}]

# The glue of the phasor step passes its floor_i straight to its 128
# normalizations, so their floor_i takes 50 % and leaves 10 % of the 60 % of
# the step for the net that spreads it.
set spread_budget [expr {0.50 * $clock_period}]

set common_input_budgets [list srst_i $after_register_budget cfg_i $after_register_budget \
  cpr_window_i $after_register_budget modulation_i $broadcast_budget]
set input_budgets [dict create \
  mkb_eq_fir [list window_i $after_register_budget coef_i $after_register_budget] \
  mkb_cpr_tentative [list clear_i $after_register_budget ctrl_i $after_register_budget \
    sym_i $after_register_budget sym_cross_i $after_register_budget sym_late_i $after_macro_budget] \
  mkb_cpr_terms [list clear_i $after_register_budget ctrl_i $after_register_budget \
    tables_i $after_register_budget sym_i $after_macro_budget] \
  mkb_cpr_scan [list clear_i $after_register_budget ctrl_i $after_register_budget \
    tables_i $after_register_budget] \
  mkb_cpr_recursion [list clear_i $after_register_budget ctrl_i $after_register_budget \
    tables_i $after_register_budget] \
  mkb_cpr_relative [list clear_i $after_register_budget valid_i $after_register_budget \
    restart_i $after_register_budget] \
  mkb_cpr_phasor [list clear_i $after_register_budget ctrl_i $after_register_budget \
    relative_early_i $after_register_budget sym_i $after_macro_budget] \
  mkb_cpr_normalize [list floor_i $spread_budget] \
  mkb_slip [list meta_i $after_register_budget z_i $after_register_budget \
    decision_i $after_register_budget preamble_quadrant_valid_i $after_register_budget \
    preamble_quadrant_i $after_register_budget] \
  mkb_monitor [list frame_meta_i $after_register_budget frame_z_i $after_register_budget \
    frame_decision_i $after_register_budget] \
  mkb_cpr [list framed_i $after_register_budget]]

# timed in place
# These units are built inside the top run and timed there with their real
# neighbours, so a path through one of them from an input to an output is
# allowed. Their own runs give area and internal paths only, with 30 % of the
# period, the budget of an output, outside every port.
set in_place_units [list mkb_rst_sync mkb_regs mkb_acq mkb_frame mkb_gearbox mkb_skid mkb_capture]
set in_place_budget [expr {0.70 * $clock_period}]

# A glue laid out with its parts cut out has a port for every pin of a part,
# named after the part. A path from an input of the unit through the glue to
# a part is timed in the synthesis run of the unit, so the glue takes 70 % on
# every port, as a unit timed in place does.
set cut_pins [get_ports -quiet box_*]

# hold budgets
# Every input is credited with data that holds 5 % of the period after the
# clock edge at its module's clock port. An output must hold its value that
# long and 30 ps more, because the clock pins of two units whose trees are
# built separately may differ by that much at the top. Its minimum delay is
# therefore minus the sum, and each run checks its own side of a connection
# between units, or between a glue and its parts. The block's pins take the
# same credit and hold from the chip.
set hold_credit [expr {0.05 * $clock_period}]
set tree_skew 30
set input_min $hold_credit
set output_min [expr {-($hold_credit + $tree_skew)}]

# clock uncertainty
# Setup takes 35 ps, 2 % of the period, for the cycle jitter of the clock.
# Hold takes 15 ps of margin for variation along the trees, because no derate
# is set. The skew between separately built trees is in the port minimum
# delays above, since inside one run the propagated tree gives it exactly.
set_clock_uncertainty -setup 35 [get_clocks clk_i]
set_clock_uncertainty -hold 15 [get_clocks clk_i]

# port drive and load
# Every input but the clock is driven as if by the output port buffer of
# another unit, and every output drives the input of such a buffer (0.51 fF)
# and about 20 um of wire at 0.17 fF/um before the first repeater of the top.
# The chip is taken to drive and load the block's pins alike. The cell is
# named without its library, so each corner takes its own.
set port_buffer BUFx2_ASAP7_75t_R
set port_load 4

# some tools return the design as an object, others by its name
set design [current_design]
catch {set design [get_name $design]}
set input_default $input_budget
set output_default $output_budget
if {$design eq "mkb_top"} {
  set input_default $block_budget
  set output_default $block_budget
} elseif {$design in $in_place_units || [llength $cut_pins] > 0} {
  set input_default $in_place_budget
  set output_default $in_place_budget
}
if {[dict exists $module_output_budgets $design] && [llength $cut_pins] == 0} {
  set output_default [dict get $module_output_budgets $design]
}

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {$clock_period - $input_default}] $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max [expr {$clock_period - $output_default}] [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]
set_driving_cell -lib_cell $port_buffer -pin Y $inputs
set_load $port_load [all_outputs]

set port_budgets {}
if {$design ne "mkb_top"} {
  set port_budgets $common_input_budgets
}
if {[dict exists $input_budgets $design]} {
  lappend port_budgets {*}[dict get $input_budgets $design]
}
foreach {port budget} $port_budgets {
  set ports [get_ports -quiet $port*]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk_i -max [expr {$clock_period - $budget}] $ports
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
