# Macro placement of csd_synth
# The flow's macro placer found no balanced partition for two blocks of one
# size, so the eyes are placed side by side, centred on the die, with the
# glue of csd_synth in the channel between them. Origins are multiples of
# 0.576 um, the common multiple of the M3 to M7 track pitches.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set die_w [expr {double([$die xMax]) / $dbu}]
set die_h [expr {double([$die yMax]) / $dbu}]
set step 0.576
set margin 4.608

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  if {![regexp {g_eye\[(\d+)\]} $name -> eye]} {
    error "macro_place.tcl: no place for macro $name"
  }
  set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
  set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
  if {$eye == 0} {
    set x $margin
  } else {
    set x [expr {floor(($die_w - $margin - $width) / $step) * $step}]
  }
  set y [expr {round(($die_h - $height) / 2 / $step) * $step}]
  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED
  incr placed
}
if {$placed != 2} {
  error "macro_place.tcl: placed $placed macros, expected 2"
}
puts "macro_place.tcl: placed $placed macros"
