# Timing repair after clock tree synthesis, in place of the flow's own
# The clock pins of the RAM macros sit at the ends of long clock wires and
# see the edge up to about 250 ps after the flops, so every macro input
# needs hold buffers. The flow's limit of 20% added buffers stops short of
# that in csd_path, so the limit is raised here and nothing else changes.
repair_timing_helper -max_buffer_percent 60

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "Detailed placement failed after timing repair: $msg"
}
check_placement -verbose
