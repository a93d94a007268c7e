// Coverage waivers: points of the RTL that no test can reach

`verilator_config
