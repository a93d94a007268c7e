# Frame-end logic of csd_path at W = 32 and H of 16 or 32 lines, with the
# base ring and the interval buffer reduced to their control
# An unbounded proof only: a frame of 16 lines takes over 100 cycles, and a
# bounded run reaches no further than 25 cycles in minutes.
[tasks]
order
intervals
lines
bases
finish
no_bases
render

[options]
mode prove
# An undecided group ends as a failure after 40 minutes instead of holding up make formal
timeout 2400
# The order group is inductive at depth 8 with its helper invariants
order: depth 8

[engines]
order: smtbmc yices
~order: abc pdr

[script]
order: read_slang -DCSD_CFG_TEST -DFV_ORDER csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
intervals: read_slang -DCSD_CFG_TEST -DFV_INTERVALS csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
finish: read_slang -DCSD_CFG_TEST -DFV_FINISH -DFV_USE_BASES csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
no_bases: read_slang -DCSD_CFG_TEST -DFV_NO_BASES -DFV_USE_BASES csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
lines: read_slang -DCSD_CFG_TEST -DFV_LINES csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
bases: read_slang -DCSD_CFG_TEST -DFV_BASES csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
render: read_slang -DCSD_CFG_TEST -DFV_RENDER -DFV_USE_BASES csd_pkg.sv csd_path_interp.sv csd_path_base_stub.sv csd_path_ibuf_stub.sv csd_path.sv csd_path_frame_fv.sv --top csd_path_frame_fv
prep -top csd_path_frame_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/csd_pkg.sv
../../rtl/csd_path_interp.sv
../../rtl/csd_path.sv
csd_path_base_stub.sv
csd_path_ibuf_stub.sv
csd_path_frame_fv.sv
