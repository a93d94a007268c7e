# One 425 MHz clock, before placement; ASAP7 works in picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budget, the same as in the unit layouts
set_input_delay -clock clk -max [expr {$clk_period * 0.3}] [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {$clk_period * 0.3}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# Resets
# Every unit reset comes from a synchronizer and fans out to every flop of
# the unit without a buffer tree until placement, so its delay here would be
# one huge unbuffered net. Paths from the reset ports are cut in synthesis
# and timed in the unit layouts, after the flow has buffered them.
set_false_path -from [get_ports -quiet {*rst_n* *resetn*}]
