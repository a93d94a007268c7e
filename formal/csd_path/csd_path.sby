# Interpolator lane at W = 4. The bmc task is bounded at 24 cycles (eight
# whole lines); the prove task runs abc pdr for an unbounded proof.
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -DCSD_CFG_TEST csd_pkg.sv csd_path_interp.sv csd_path_interp_fv.sv --top csd_path_interp_fv
prep -top csd_path_interp_fv

[files]
../../rtl/csd_pkg.sv
../../rtl/csd_path_interp.sv
csd_path_interp_fv.sv
