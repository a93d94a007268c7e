# Macro placement of csd_path
# Every macro has its pins on its left edge. The four image buffer RAMs have 256-bit
# words, and when the macro placer put them side by side their read buses met in one
# channel that global routing could not clear. We put eye 0's two slots on the left
# edge, mirrored so that their pins face the core, and eye 1's on the right edge, so
# the buses spread over the whole core. The eight base ring RAMs stand in a row along
# the top edge. Every origin is a multiple of 0.576 um, the common multiple of the M3
# to M7 track pitches.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

set ibuf_x {2.304 148.608}
set ibuf_y {18.432 92.16}
set base_x0 32.256
set base_pitch 16.128
set base_y 139.392

proc csd_lock_macro {inst x y orient dbu} {
  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED
}

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  if {[regexp {u_ibuf\.g_eye\[(\d+)\]\.g_slot\[(\d+)\]} $name -> eye slot]} {
    set orient [expr {$eye == 0 ? "MY" : "R0"}]
    csd_lock_macro $inst [lindex $ibuf_x $eye] [lindex $ibuf_y $slot] $orient $dbu
  } elseif {[regexp {u_base\.g_ring\[(\d+)\]\.g_bank\[(\d+)\]} $name -> ring bank]} {
    # Ring 0 (commands) has four banks, rings 1 (flags) and 2 (near bits) two each
    set column [expr {$ring == 0 ? $bank : 2 * $ring + 2 + $bank}]
    csd_lock_macro $inst [expr {$base_x0 + $column * $base_pitch}] $base_y R0 $dbu
  } else {
    error "macro_place.tcl: no place for macro $name"
  }
  incr placed
}
if {$placed != 12} {
  error "macro_place.tcl: placed $placed macros, expected 12"
}
puts "macro_place.tcl: placed $placed macros"
