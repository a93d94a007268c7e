# Whole tops only: the reset synchronizers drive every flop of their domain,
# reset and quiesce alike, through one unbuffered net until placement. Paths
# from them are cut here, as the reset ports are in the unit runs, and are
# timed in the layouts after the flow has buffered them.
foreach sync {u_pipe_rst u_axi_rst u_reg_rst} {
  set chain [get_cells -quiet "$sync.*"]
  if {[llength $chain] == 0} {
    error "no cells of the reset synchronizer $sync"
  }
  set_false_path -from $chain
  foreach cell [get_cells -quiet "$sync.lead_chain_q\\\[2\\\]*"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      foreach load [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
                      -filter "direction == input"] {
        set_false_path -from [get_cells -of_objects $load]
      }
    }
  }
}
