# ============================================================================
# ivm_chan_ingest_slice.tcl
# Macro pairs and clock pin of the ingest slice
# ============================================================================

# Every pin of fakeram7_64x256 sits on its west edge at a 96 nm pitch, and
# all four entry RAMs share their write and read bit nets. The west column is
# flipped (MY) so that both columns face one wide middle channel, where a bit
# of the two columns lies on the same M4 track.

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
set edge_margin  [expr {round(12.0 * $dbu)}]
set row_gap      [expr {round(6.0 * $dbu)}]

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
              [find_macros]]
if {[llength $macros] != 4} {
  error "ivm_chan_ingest_slice: expected 4 macros, found [llength $macros]"
}

# ----------------------------------------------------------------------------
# Two columns facing the middle channel
# ----------------------------------------------------------------------------

set master     [[lindex $macros 0] getMaster]
set macro_w    [$master getWidth]
set macro_h    [$master getHeight]
set channel    [expr {$core_w - 2 * $edge_margin - 2 * $macro_w}]

if {$channel < 8 * $pin_keepout} {
  error "ivm_chan_ingest_slice: middle channel of [expr {double($channel) / $dbu}] um is too narrow"
}

set west_x     [expr {$core_lx + $edge_margin}]
set east_x     [expr {$core_lx + $core_w - $edge_margin - $macro_w}]
set bottom_y   [expr {$core_ly + $core_h / 2 - $row_gap / 2 - $macro_h}]
set top_y      [expr {$core_ly + $core_h / 2 + $row_gap / 2}]

# Entries 0 and 1 on the west, 2 and 3 on the east
set slots [list \
  [list $west_x $bottom_y MY] \
  [list $west_x $top_y    MY] \
  [list $east_x $bottom_y R0] \
  [list $east_x $top_y    R0]]

foreach inst $macros slot $slots {
  lassign $slot x y orient
  set x [expr {($x / $track_step) * $track_step}]
  set y [expr {($y / $track_step) * $track_step}]
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts [format "ivm_chan_ingest_slice: %-72s %9.3f %9.3f %s" [$inst getName] \
          [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $orient]
}

# Rows are cut 5 um from every macro side, not at the 2 um halo, so no cell
# blocks the pin access
cut_rows -halo_width_x [expr {double($pin_keepout) / $dbu}] \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y)

# ----------------------------------------------------------------------------
# Clock pin
# ----------------------------------------------------------------------------

# clk sits at the middle of the south edge, at the foot of the middle channel
# that holds the clock pins of all four macros
set die_mid    [expr {([$die xMin] + [$die xMax]) / 2}]
set clock_x    [expr {(($die_mid - $track_offset) / $track_step) * $track_step + $track_offset}]
place_pin -pin_name clk -layer M5 -location [list [expr {double($clock_x) / $dbu}] 0] \
  -force_to_die_boundary
