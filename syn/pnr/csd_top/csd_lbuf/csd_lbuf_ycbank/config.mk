# One camera's five Y/C banks, placed twice in csd_lbuf
export DESIGN_NAME = csd_lbuf_ycbank
export DESIGN_NICKNAME = csd_top_csd_lbuf_csd_lbuf_ycbank
export CSD_LEVEL = leaf

# Die around three rows of nine macro columns, 454 by 920 steps of 0.576 um, with a
# band above them for the pins
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 261.504 529.92
export CORE_AREA = 2 2 259.504 527.92
export MACRO_PLACEMENT_TCL = $(CSD_ROOT)/syn/pnr/csd_top/csd_lbuf/csd_lbuf_ycbank/macro_place.tcl
# Pins on the top edge only. The block routes up to M5, which crosses the macros only
# vertically, so a register in a channel reaches the top edge but not a side edge.
# Camera 1 takes the block mirrored, with its pins still on top.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:*
# Each macro takes its clock 50 ps ahead of the registers that write it
# (syn/pnr/cts_setup.tcl). Clocked with them, every input pin of the 25
# macros needed hold buffers, and the channels overflowed in global routing.
export CSD_MACRO_CLOCK_LEAD = 50
export SDC_FILE = $(CSD_ROOT)/syn/pnr/csd_top/csd_lbuf/csd_lbuf_ycbank/constraint.sdc
include $(CSD_ROOT)/syn/pnr/common.mk
