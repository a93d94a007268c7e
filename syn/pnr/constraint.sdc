# One 425 MHz clock; ASAP7 works in picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Unit ports face registers of the neighbouring units: 30% of the period
# is allowed outside for setup, and a small positive minimum for hold.
set data_inputs [lsearch -inline -all -not -glob [all_inputs -no_clocks] *rst_n*]
set_input_delay -clock clk -max [expr $clk_period * 0.3] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr $clk_period * 0.3] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# The resets come from synchronizers outside the unit and are not buffered
# before placement, so only their arrival at the unit is timed here.
foreach reset_port [get_ports *rst_n*] {
  set_input_delay -clock clk -max [expr $clk_period * 0.3] $reset_port
  set_input_delay -clock clk -min 20 $reset_port
}
