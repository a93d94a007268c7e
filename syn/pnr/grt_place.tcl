# Legalization after the repairs of global routing
# Buffers that repair_design puts on long wires between macros can land over
# a macro, farther from a free row than the placer's default reach, and
# legalization then fails. The reach is widened for this step only.
rename detailed_placement csd_detailed_placement
proc detailed_placement {args} {
  csd_detailed_placement -max_displacement {2000 400} {*}$args
}
