# ============================================================================
# pnr_corners.tcl
# Per-corner slack, routing and power of a finished layout
# ============================================================================

# Run through the flow's run target, which sets the flow variables

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_corners: $spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Cells and routing
# ----------------------------------------------------------------------------

set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

# A signal net with two or more pins and no routed wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out [format "cells %d" $cells]
puts $out [format "macros %d" $macros]
puts $out [format "unrouted_nets %d" $unrouted]
foreach corner $::env(CORNERS) {
  set setup_ws  [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_ws   [worst_slack -min -corner $corner]
  set hold_tns  [total_negative_slack -min -corner $corner]
  set scene     [sta::find_scene $corner]
  if {$scene == "NULL"} {
    error "pnr_corners: no scene $corner"
  }
  set power     [lindex [sta::design_power $scene] 3]
  puts $out [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f power_w %.6e" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns $power]
}
close $out

# Worst paths at each corner, for reading
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    > $::env(REPORTS_DIR)/6_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    > $::env(REPORTS_DIR)/6_${corner}_hold.rpt
}
