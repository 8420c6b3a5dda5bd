# ============================================================================
# timing.tcl
# Slow-corner timing of a synthesized netlist
# ============================================================================

# Run in openroad with DESIGN_NAME, NETLIST, SDC_FILE and REPORT_DIR set

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM
set design       $::env(DESIGN_NAME)
set report_dir   $::env(REPORT_DIR)
file mkdir $report_dir

# ----------------------------------------------------------------------------
# Libraries and netlist
# ----------------------------------------------------------------------------

read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform_dir/lef/fakeram7_*.lef $platform_dir/lef/fakeregfile_*.lef] {
  read_lef $lef
}

foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] \
                    [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}

read_verilog $::env(NETLIST)
link_design $design
read_sdc $::env(SDC_FILE)
source $platform_dir/setRC.tcl

set cell_count [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]

# Cell area from the LEF outlines, macros included
set block [ord::get_db_block]
set dbu   [[$block getDataBase] getDbuPerMicron]
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# ----------------------------------------------------------------------------
# Drive strength
# ----------------------------------------------------------------------------

# Without placement repair_design only resizes cells. Data nets arrive already
# buffered by ABC, while the reset nets stay unbuffered and are left untimed.
repair_design

# Recovery of the unbuffered resets is left to the placed design
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

set worst      [sta::time_sta_ui [sta::worst_slack_cmd max]]
set total      [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set endpoints  [sta::endpoint_violation_count max]

set fields {fanout cap slew input_pins}
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields $fields > $report_dir/setup_paths.rpt
report_checks -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack -fields $fields \
  > $report_dir/reg2reg_paths.rpt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -sort_by_slack -format end > $report_dir/setup_endpoints.rpt
report_checks -path_delay min -group_path_count 3 > $report_dir/hold_paths.rpt
check_setup -verbose > $report_dir/check_setup.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $report_dir/drv.rpt

# Worst register-to-register path, with its logic depth
set reg_paths [find_timing_paths -path_delay max -from [all_registers] \
  -to [all_registers] -sort_by_slack -group_path_count 1]
set reg_line "no register-to-register path"
if {[llength $reg_paths] > 0} {
  set path_end   [lindex $reg_paths 0]
  set reg_slack  [get_property $path_end slack]
  set start_pin  [get_full_name [get_property $path_end startpoint]]
  set end_pin    [get_full_name [get_property $path_end endpoint]]
  set depth      -1
  foreach point [get_property $path_end points] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr depth
    }
  }
  set reg_line   [format "reg2reg slack %9.1f ps  depth %3d  %s -> %s" \
    $reg_slack $depth $start_pin $end_pin]
}

set summary [open $report_dir/summary.txt w]
puts $summary [format "%-20s cells %8d  wns %9.1f ps  tns %12.1f ps  failing %6d" \
  $design $cell_count [expr {min($worst, 0.0)}] $total $endpoints]
puts $summary [format "%-20s worst setup slack %9.1f ps  area %10.1f um2" $design $worst $area]
puts $summary [format "%-20s %s" $design $reg_line]
close $summary
puts [exec cat $report_dir/summary.txt]
