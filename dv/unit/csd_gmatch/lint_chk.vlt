`verilator_config
// Checkers only: Verilator counts disable iff (!rst_n) as a synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "*/csd_gmatch.sv"
