# ============================================================================
# constraints.sdc
# Clocks, port delays and exceptions for ASAP7
# ============================================================================

# The same file constrains ivm_top and each unit synthesized on its own, so
# every port, cell and clock below is looked up with -quiet.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period        2713
set bus_period        10000

# The register port is taken as a 100 MHz host bus. Its period only sets the
# budget of the s_axil ports, because every crossing is limited to one core
# period below.
create_clock -name clk -period $clk_period [get_ports clk]
if {[llength [get_ports -quiet s_axil_aclk]] > 0} {
  create_clock -name s_axil_aclk -period $bus_period [get_ports s_axil_aclk]
}

# The apply array synthesized alone takes its gated column clocks on ports.
# In ivm_top they come from clock gates on clk, so they are declared with the
# same period and edges, and paths from clk into a column are timed as one
# clock.
set column_clock_ports [get_ports -quiet column_clk_i*]
if {[llength $column_clock_ports] > 0} {
  create_clock -name column_clk -period $clk_period $column_clock_ports
}

# Gated clocks
# Each integrated clock gate drives a clock generated from clk with the same
# edges, so paths between clk and a gated clock are timed as synchronous and
# the gate enable is checked against the clock gate's own setup and hold.
set gate_index 0
foreach gate [get_cells -hierarchical -quiet -filter "ref_name == ICGx1_ASAP7_75t_R" *] {
  set gate_source {}
  set gate_output {}
  foreach pin [get_pins -quiet -of_objects $gate] {
    switch [get_property $pin lib_pin_name] {
      CLK  { set gate_source $pin }
      GCLK { set gate_output $pin }
    }
  }
  create_generated_clock -name gated_clk_$gate_index -source $gate_source \
    -master_clock clk -divide_by 1 -add $gate_output
  incr gate_index
}

# Clock tree estimate
# Inputs are referred to virtual clocks whose source latency stands for the
# clock tree of the far launching flop. Without it the placed clock tree
# delays every capture by its insertion delay and each input fails hold by
# that much. Outputs are referred to virtual clocks without latency, which
# takes the far capturing flop at the clock root. This costs the outputs our
# own insertion delay in setup and keeps the hold check of a unit with a short
# tree from demanding the estimate. Before the clock tree exists the on-chip
# clocks carry the estimate as ideal latency, which the flow replaces with the
# propagated one.
set tree_latency      250

set on_chip_clocks [all_clocks]
set_clock_latency $tree_latency $on_chip_clocks

create_clock -name clk_in -period $clk_period
create_clock -name clk_out -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_in]
if {[llength [get_clocks -quiet s_axil_aclk]] > 0} {
  create_clock -name s_axil_in -period $bus_period
  create_clock -name s_axil_out -period $bus_period
  set_clock_latency -source $tree_latency [get_clocks s_axil_in]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Outside logic gets 30 percent of each period. The far flop is given a
# 20 ps hold requirement.
set core_in_max       800
set core_in_min       50
set core_out_max      800
set core_out_min      -20
set bus_in_max        3000
set bus_in_min        100
set bus_out_max       3000
set bus_out_min       -20

set clock_ports       {clk s_axil_aclk}
set reset_ports       {rst_n s_axil_aresetn}
set core_inputs       {}
set bus_inputs        {}
set core_outputs      {}
set bus_outputs       {}

foreach port [get_ports -quiet *] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0 || [string match column_clk_i* $name]
      || [lsearch -exact $reset_ports $name] >= 0} {
    continue
  }
  set on_bus [string match s_axil_* $name]
  if {[get_property $port direction] == "input"} {
    if {$on_bus} { lappend bus_inputs $port } else { lappend core_inputs $port }
  } else {
    if {$on_bus} { lappend bus_outputs $port } else { lappend core_outputs $port }
  }
}

if {[llength $core_inputs] > 0} {
  set_input_delay  -clock clk_in -max $core_in_max  $core_inputs
  set_input_delay  -clock clk_in -min $core_in_min  $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk_out -max $core_out_max $core_outputs
  set_output_delay -clock clk_out -min $core_out_min $core_outputs
}
if {[llength $bus_inputs] > 0} {
  set_input_delay  -clock s_axil_in -max $bus_in_max  $bus_inputs
  set_input_delay  -clock s_axil_in -min $bus_in_min  $bus_inputs
}
if {[llength $bus_outputs] > 0} {
  set_output_delay -clock s_axil_out -max $bus_out_max $bus_outputs
  set_output_delay -clock s_axil_out -min $bus_out_min $bus_outputs
}

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

# Resets are asserted asynchronously and released through ivm_reset_sync. In
# a top, rst_n and s_axil_aresetn reach only the reset synchronizers, whose
# stages take them asynchronously by design, so they are false paths. The
# release from the last stage to every flop is then timed as recovery and
# removal on clk. A unit synthesized alone takes the synchronized release on
# rst_n, so that port gets the core port delays and its release is timed the
# same way.
set top_reset_sync [get_cells -hierarchical -quiet *u_core_reset_sync.stage_q*]
foreach name $reset_ports {
  set port [get_ports -quiet $name]
  if {[llength $port] == 0} {
    continue
  }
  if {$name == "rst_n" && [llength $top_reset_sync] == 0} {
    set_input_delay -clock clk_in -max $core_in_max $port
    set_input_delay -clock clk_in -min $core_in_min $port
  } else {
    # A raw reset still gets port delays, and its paths are then cut
    set reset_clock [expr {$name == "rst_n" ? "clk_in" : "s_axil_in"}]
    if {[llength [get_clocks -quiet $reset_clock]] > 0} {
      set_input_delay -clock $reset_clock -max [expr {$name == "rst_n" ? $core_in_max : $bus_in_max}] $port
      set_input_delay -clock $reset_clock -min [expr {$name == "rst_n" ? $core_in_min : $bus_in_min}] $port
    }
    set_false_path -from $port
  }
}

# A reset synchronizer takes its own reset asynchronously by design
set reset_sync_pins [get_pins -hierarchical -quiet {*reset_sync.stage_q*/RESETN}]
if {[llength $reset_sync_pins] > 0} {
  set_false_path -to $reset_sync_pins
}

# ----------------------------------------------------------------------------
# Register bridge crossings
# ----------------------------------------------------------------------------

# clk and s_axil_aclk are asynchronous. They are not declared as clock groups
# because OpenSTA then drops the limits below as well. Every intended crossing
# is listed instead, so an unlisted one shows up as a setup failure.
# OpenSTA has no -datapath_only, and -ignore_clock_latency is its equivalent.
if {[llength [get_clocks -quiet s_axil_aclk]] > 0} {

  # Hold has no meaning between unrelated edges
  set_false_path -hold -from [get_clocks clk] -to [get_clocks s_axil_aclk]
  set_false_path -hold -from [get_clocks s_axil_aclk] -to [get_clocks clk]

  # Request fields are held from the toggle until the answer
  set request_cells  [get_cells -hierarchical -quiet \
    {*request_write_q* *request_addr_q* *request_wdata_q* *request_wstrb_q*}]
  set core_cells     [get_cells -hierarchical -quiet \
    {*core_write_q* *core_addr_q* *core_wdata_q* *core_wstrb_q*}]
  if {[llength $request_cells] > 0 && [llength $core_cells] > 0} {
    set_max_delay -ignore_clock_latency $clk_period -from $request_cells -to $core_cells
  }

  # Response fields are held from the ack until the next request. The bus-side
  # flops can take the names of the ports they drive, so the clock is the target.
  set response_cells [get_cells -hierarchical -quiet {*response_rdata_q* *response_err_q*}]
  if {[llength $response_cells] > 0} {
    set_max_delay -ignore_clock_latency $clk_period -from $response_cells \
      -to [get_clocks s_axil_aclk]
  }

  # First stage of each synchronizer
  set to_core_sync   [get_cells -hierarchical -quiet {*u_request_sync.stage_q[0]*}]
  set to_bus_sync    [get_cells -hierarchical -quiet {*u_ack_sync.stage_q[0]* *u_ready_sync.stage_q[0]*}]
  if {[llength $to_core_sync] > 0} {
    set_max_delay -ignore_clock_latency $clk_period \
      -from [get_clocks s_axil_aclk] -to $to_core_sync
  }
  if {[llength $to_bus_sync] > 0} {
    set_max_delay -ignore_clock_latency $clk_period \
      -from [get_clocks clk] -to $to_bus_sync
  }
}
