# One 425 MHz clock; ASAP7 works in picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Jitter does not move a hold check, which launches and captures on one
# edge, so hold keeps only a margin for skew that the flow does not see.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port clock
# The registers of the neighbouring units hang on the same clock tree, so the
# ports are timed against a virtual copy of clk with an estimated source
# latency of 150 ps, below the 350 ps insertion delay of csd_dense. Against
# the ideal edge every input would arrive some 300 ps early for hold, and
# the flow would fill the inputs and the reset with hold buffers.
create_clock -name clk_io -period $clk_period
set_clock_latency -source 150 [get_clocks clk_io]
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

# Unit ports face registers of the neighbouring units: 30% of the period
# is allowed outside for setup, and a small positive minimum for hold.
# The reset ports are included. They come from the synchronizers of the top
# level, and the flow buffers them here, so their recovery and removal
# checks are timed like any other input.
set_input_delay -clock clk_io -max [expr {$clk_period * 0.3}] [all_inputs -no_clocks]
set_input_delay -clock clk_io -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk_io -max [expr {$clk_period * 0.3}] [all_outputs]
set_output_delay -clock clk_io -min -20 [all_outputs]
