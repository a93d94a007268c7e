`verilator_config
// The shared package declares parameters for every unit, most of them unused by csd_lmatch
lint_off -rule UNUSEDPARAM -file "*/csd_pkg.sv"
