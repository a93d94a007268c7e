`verilator_config
// The shared package serves every unit, so one unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*/csd_pkg.sv"
