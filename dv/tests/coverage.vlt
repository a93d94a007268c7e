// Coverage waivers: one coverage_off per unreachable range, its reason on the same line

`verilator_config
