# One 425 MHz clock; ASAP7 works in picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Jitter does not move a hold check, which launches and captures on one
# edge, so hold keeps only a margin for skew that the flow does not see.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port reference
# The ports face registers of the neighbouring units, which hang on the same
# clock tree as our own. Port delays are therefore taken from the clock pin
# of one of our flops, so that after clock tree synthesis a neighbour sees
# the clock when our registers do, at each corner. An ideal port clock would
# make every input some 200 to 400 ps early for hold.
set port_ref_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    set port_ref_pin $pin
    break
  }
}
if {$port_ref_pin eq ""} {
  error "no flop to refer the port delays to"
}

# Unit ports face registers of the neighbouring units: 30% of the period
# is allowed outside for setup, and a small positive minimum for hold.
# The reset ports are included. They come from the synchronizers of the top
# level, and the flow buffers them here, so their recovery and removal
# checks are timed like any other input.
set port_inputs [all_inputs -no_clocks]
set port_outputs [all_outputs]
set_input_delay -clock clk -reference_pin $port_ref_pin -max [expr {$clk_period * 0.3}] $port_inputs
set_input_delay -clock clk -reference_pin $port_ref_pin -min 20 $port_inputs
set_output_delay -clock clk -reference_pin $port_ref_pin -max [expr {$clk_period * 0.3}] $port_outputs
set_output_delay -clock clk -reference_pin $port_ref_pin -min -20 $port_outputs
