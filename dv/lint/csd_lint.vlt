// Lint waivers for the shipped file list

`verilator_config

// Package constants are shared by every unit and build size, so each build
// leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/csd_pkg.sv"

// The tile arbiter's burst owner and burst end are read only by the bound
// checker of csd_lmatch.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csd_lmatch.sv" -match "*tile_owner*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csd_lmatch.sv" -match "*tile_burst_end*"

// The last stage of each reset synchronizer is a plain flop that drives the
// asynchronous resets of its domain, which is what a synchronizer is for.
lint_off -rule SYNCASYNCNET -file "*rtl/csd_rst_sync.sv"
