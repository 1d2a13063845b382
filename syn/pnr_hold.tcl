# The flow's own repair stops at a cap of 20 % more cells, which the
# registers and feedthroughs that drive the outputs of a unit can reach at the
# fast corner, so hold is repaired again here without that cap. The repair
# covers both corners and keeps setup met at each.
proc repair_hold_both_corners {margin} {
  repair_timing -hold -hold_margin $margin -max_buffer_percent 100 -verbose
}

if {[design_is_routed]} {
  # after detailed routing, on extracted wires, so a slack moved by the
  # routing is mended before the fill
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/5_2_hold.spef
  read_spef $::env(RESULTS_DIR)/5_2_hold.spef
  repair_hold_both_corners $::env(ROUTED_HOLD_SLACK_MARGIN)
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
  file delete $::env(RESULTS_DIR)/5_2_hold.spef
} elseif {[grt::have_routes]} {
  estimate_parasitics -global_routing
  repair_hold_both_corners $::env(HOLD_SLACK_MARGIN)
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
} else {
  estimate_parasitics -placement
  repair_hold_both_corners $::env(HOLD_SLACK_MARGIN)
  detailed_placement
  check_placement -verbose
}
