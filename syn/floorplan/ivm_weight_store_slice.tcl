# ============================================================================
# ivm_weight_store_slice.tcl
# Macro rows and clock pin of the weight store slice
# ============================================================================

# Every pin of fakeram7_256x256 sits on its west edge, so each macro is
# placed R0 with an open channel on its west side.

set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set die        [$block getDieArea]
set core       [$block getCoreArea]
set core_lx    [$core xMin]
set core_ly    [$core yMin]
set core_w     [expr {[$core xMax] - $core_lx}]
set core_h     [expr {[$core yMax] - $core_ly}]

# M4 and M5 tracks repeat every 48 nm from the die origin
set track_step   [expr {round(0.048 * $dbu)}]
set track_offset [expr {round(0.012 * $dbu)}]
set pin_keepout  [expr {round(5.0 * $dbu)}]

# ----------------------------------------------------------------------------
# Groups by column tile
# ----------------------------------------------------------------------------

# Column tile 0 of both direction RAMs holds bits 0 to 255 of the word and
# tile 1 the rest, so each tile gets a row of its own. The side RAM ends the
# row of tile 0.
set tile_0 {}
set tile_1 {}
set side   {}
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
                [find_macros]] {
  set name [string map {\\ {}} [$inst getName]]
  if {[string match {*g_side\[*} $name]} {
    lappend side $inst
  } elseif {[string match {*g_col\[1\]*} $name]} {
    lappend tile_1 $inst
  } else {
    lappend tile_0 $inst
  }
}

if {[llength $tile_0] != 4 || [llength $tile_1] != 4 || [llength $side] != 1} {
  error "ivm_weight_store_slice: expected 4, 4 and 1 macros, found\
    [llength $tile_0], [llength $tile_1] and [llength $side]"
}

# ----------------------------------------------------------------------------
# Two rows of five columns
# ----------------------------------------------------------------------------

set columns    5
set rows       2
set master     [[lindex $tile_0 0] getMaster]
set macro_w    [$master getWidth]
set macro_h    [$master getHeight]
set channel_x  [expr {($core_w - $columns * $macro_w) / ($columns + 1)}]
set channel_y  [expr {($core_h - $rows * $macro_h) / ($rows + 1)}]

if {$channel_x < 2 * $pin_keepout || $channel_y < 2 * $pin_keepout} {
  error "ivm_weight_store_slice: channels of [expr {double($channel_x) / $dbu}] and\
    [expr {double($channel_y) / $dbu}] um are too narrow"
}

set slots {}
foreach inst [concat $tile_0 $side] column {0 1 2 3 4} {
  lappend slots [list $inst $column 0]
}
foreach inst $tile_1 column {0 1 2 3} {
  lappend slots [list $inst $column 1]
}

foreach slot $slots {
  lassign $slot inst column row
  set x [expr {$core_lx + $channel_x + $column * ($macro_w + $channel_x)}]
  set y [expr {$core_ly + $channel_y + $row * ($macro_h + $channel_y)}]
  set x [expr {($x / $track_step) * $track_step}]
  set y [expr {($y / $track_step) * $track_step}]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts [format "ivm_weight_store_slice: %-72s %9.3f %9.3f R0" [$inst getName] \
          [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
}

# Rows are cut 5 um from every macro side, not at the 2 um halo, so no cell
# blocks the pin access. A placement blockage there would also cover the
# endcaps that the tapcell step puts at the row ends, which fails the row
# check of detailed placement.
cut_rows -halo_width_x [expr {double($pin_keepout) / $dbu}] \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y)

# ----------------------------------------------------------------------------
# Clock pin
# ----------------------------------------------------------------------------

# clk sits at the middle of the west edge, which is the middle of the channel
# between the two rows, so the trunk of the tree runs between the rows and
# reaches the clock pins of both rows equally.
set die_mid    [expr {([$die yMin] + [$die yMax]) / 2}]
set clock_y    [expr {(($die_mid - $track_offset) / $track_step) * $track_step + $track_offset}]
place_pin -pin_name clk -layer M4 -location [list 0 [expr {double($clock_y) / $dbu}]] \
  -force_to_die_boundary
