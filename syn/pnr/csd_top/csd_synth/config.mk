# View synthesis, assembled from two copies of csd_synth_eye
export DESIGN_NAME = csd_synth
export DESIGN_NICKNAME = csd_top_csd_synth
export CSD_LEVEL = unit
export BLOCKS = csd_synth_eye
# The eyes stand side by side (macro_place.tcl)
export MACRO_PLACEMENT_TCL = $(CSD_ROOT)/syn/pnr/csd_top/csd_synth/macro_place.tcl
include $(CSD_ROOT)/syn/pnr/common.mk
