# Prior store AXI channel logic with a four-word data queue per source and
# bursts of up to four beats, bounded at 24 cycles: enough for both sources
# to push, issue and finish several bursts each.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 24

[engines]
bmc: smtbmc yices

[script]
read_slang -DCSD_CFG_TEST csd_pkg.sv csd_fifo.sv csd_tstore_axi.sv csd_tstore_axi_fv.sv --top csd_tstore_axi_fv
prep -top csd_tstore_axi_fv

[files]
../../rtl/csd_pkg.sv
../../rtl/csd_fifo.sv
../../rtl/csd_tstore_axi.sv
csd_tstore_axi_fv.sv
