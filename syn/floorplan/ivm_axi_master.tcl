# ============================================================================
# ivm_axi_master.tcl
# Gain RAM columns, row cuts and clock pin of the AXI4 master
# ============================================================================

# The twelve fakeregfile_128x64 of the gain RAM carry every pin on the west
# edge. Each column tile stacks its two rows, and the tiles are paired back
# to back (R0 beside MY), so every pin edge faces a wide channel and no cell
# sits in a narrow gap between macros.

set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set die        [$block getDieArea]
set core       [$block getCoreArea]
set core_lx    [$core xMin]
set core_ly    [$core yMin]
set core_ux    [$core xMax]
set core_uy    [$core yMax]
set core_w     [expr {$core_ux - $core_lx}]
set core_h     [expr {$core_uy - $core_ly}]

# M4 and M5 tracks repeat every 48 nm from the die origin
set track_step   [expr {round(0.048 * $dbu)}]
set track_offset [expr {round(0.012 * $dbu)}]
set pin_keepout  [expr {round(5.0 * $dbu)}]
set edge_keepout [expr {round(4.0 * $dbu)}]
set row_gap      [expr {round(2.0 * $dbu)}]

# ----------------------------------------------------------------------------
# Tiles by column
# ----------------------------------------------------------------------------

set columns 6
set rows    2
set tiles   [dict create]
foreach inst [find_macros] {
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {g_row\[(\d+)\]\.g_col\[(\d+)\]} $name -> row column]} {
    error "ivm_axi_master: unexpected macro $name"
  }
  dict set tiles $column $row $inst
}

if {[llength [find_macros]] != $columns * $rows} {
  error "ivm_axi_master: expected [expr {$columns * $rows}] macros, found [llength [find_macros]]"
}

# ----------------------------------------------------------------------------
# Three pairs of column tiles
# ----------------------------------------------------------------------------

set master     [[lindex [find_macros] 0] getMaster]
set macro_w    [$master getWidth]
set macro_h    [$master getHeight]
set pairs      [expr {$columns / 2}]
set pair_w     [expr {2 * $macro_w}]
set stack_h    [expr {$rows * $macro_h + ($rows - 1) * $row_gap}]
set channel_x  [expr {($core_w - $pairs * $pair_w) / ($pairs + 1)}]
set stack_y    [expr {$core_ly + ($core_h - $stack_h) / 2}]

if {$channel_x < 3 * $pin_keepout} {
  error "ivm_axi_master: channels of [expr {double($channel_x) / $dbu}] um are too narrow"
}

for {set column 0} {$column < $columns} {incr column} {
  set pair   [expr {$column / 2}]
  set x      [expr {$core_lx + $channel_x + $pair * ($pair_w + $channel_x)}]
  set x      [expr {($x / $track_step) * $track_step}]
  set orient R0
  if {$column % 2} {
    set x      [expr {$x + $macro_w}]
    set orient MY
  }
  for {set row 0} {$row < $rows} {incr row} {
    set inst [dict get $tiles $column $row]
    set y    [expr {$stack_y + $row * ($macro_h + $row_gap)}]
    set y    [expr {($y / $track_step) * $track_step}]
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    puts [format "ivm_axi_master: %-64s %9.3f %9.3f %s" [$inst getName] \
            [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $orient]
  }
}

# ----------------------------------------------------------------------------
# Row cuts
# ----------------------------------------------------------------------------

# The unit has over 4,000 ports, so the rows stop 4 um inside the core edge,
# to keep the port wires apart from the pin access of the cells. Placement
# blockages there would cover the endcaps of the tapcell step, so the rows
# themselves are shortened.
foreach row [$block getRows] {
  set box [$row getBBox]
  if {[$box yMin] < $core_ly + $edge_keepout || [$box yMax] > $core_uy - $edge_keepout} {
    odb::dbRow_destroy $row
    continue
  }
  set site   [$row getSite]
  set site_w [$site getWidth]
  set skip   [expr {($edge_keepout + $site_w - 1) / $site_w}]
  lassign [$row getOrigin] origin_x origin_y
  set name   [$row getName]
  set orient [$row getOrient]
  set count  [expr {[$row getSiteCount] - 2 * $skip}]
  odb::dbRow_destroy $row
  odb::dbRow_create $block $name $site [expr {$origin_x + $skip * $site_w}] $origin_y \
    $orient HORIZONTAL $count $site_w
}

# Rows also stop 5 um from every macro side, not at the 2 um halo, so no
# cell blocks the macro pin access
cut_rows -halo_width_x [expr {double($pin_keepout) / $dbu}] \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y)

# ----------------------------------------------------------------------------
# Clock pin
# ----------------------------------------------------------------------------

set die_mid    [expr {([$die xMin] + [$die xMax]) / 2}]
set clock_x    [expr {(($die_mid - $track_offset) / $track_step) * $track_step + $track_offset}]
place_pin -pin_name clk -layer M5 -location [list [expr {double($clock_x) / $dbu}] 0] \
  -force_to_die_boundary
