# Hold repair after detailed routing

# Report hold at each corner
proc report_routed_hold { when } {
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    set slack [expr {[sta::worst_slack_scene $scene min] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e12}]
    puts [format "routed hold %s %s: worst %.1f ps, total %.1f ps" $when $corner $slack $tns]
  }
}

# Extract the routed wires for timing
# Without -for_timing the extraction reaches timing only through SPEF
# (LPN-0014), and the reports would see no wires at all.
define_process_corner -ext_model_index 0 X
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
report_routed_hold before
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -scenes $corner -format full_clock_expanded
}

# Repair hold, and setup where hold repair costs it, then route again
repair_routed_timing -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

# Extract again for the reports
# The repair leaves its own working parasitics in the session (RCX-0916).
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
report_routed_hold after
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -scenes $corner -format full_clock_expanded
}
