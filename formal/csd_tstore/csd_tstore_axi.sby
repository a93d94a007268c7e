# Prior store AXI channel logic with a four-word data queue per source and
# bursts of up to four beats. The proof is bounded at 14 cycles, which
# carries one burst end to end with another behind it; each further cycle
# roughly doubles the solver time.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 14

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
