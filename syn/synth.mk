# make synth: full-size synthesis (W_MAX 1920, D_MAX 255, LANES 8) and
# slow-corner timing at 425 MHz, one unit at a time
# Largest first, so that the long runs start together
SYN_UNITS ?= csd_lmatch csd_gmatch csd_lbuf csd_synth csd_path csd_dense csd_tstore csd_in \
  csd_interest csd_csr
SYN_JOBS ?= 2
SYN_BUILD := build/synth/asap7
# Another build, for example SYN_DEFINES="-D CSD_CFG_LAYOUT" SYN_BUILD=build/synth/asap7_layout
SYN_DEFINES ?=
SYN_REPORT := build/synth/report.txt
SYN_COMMON := rtl/csd_pkg.sv rtl/csd_rst_sync.sv rtl/csd_ram_sp.sv rtl/csd_fifo.sv
SYN_YOSYS_SCRIPTS := $(addprefix syn/synth/,synth.tcl abc.script abc.constr)
SYN_STA_SCRIPTS := $(addprefix syn/synth/,sta.tcl constraint.sdc)

SYN_NLDM := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := $(SYN_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYN_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_MACRO_LIBS := $(SYN_NLDM)/fakeram7_64x256.lib $(SYN_NLDM)/fakeram7_256x32.lib \
  $(SYN_NLDM)/fakeram7_2048x39.lib

syn_files = $(SYN_COMMON) $(wildcard rtl/$(1)_pkg.sv) \
  $(filter-out %_chk.sv %_pkg.sv,$(wildcard rtl/$(1).sv rtl/$(1)_*.sv))

# Environment of the Yosys and OpenSTA scripts
syn_env = SYNTH_TOP=$(1) SYNTH_OUT=$(SYN_BUILD)/$(1) SYNTH_FILES="$(call syn_files,$(1))" \
  SYNTH_DEFINES="$(SYN_DEFINES)" \
  SYNTH_LIBS="$(SYN_LIBS)" SYNTH_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
  SYNTH_DFF_LIB=$(SYN_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib SYNTH_PERIOD=2353 \
  SYNTH_ABC_SCRIPT=syn/synth/abc.script SYNTH_ABC_CONSTR=syn/synth/abc.constr \
  SYNTH_SDC=syn/synth/constraint.sdc TMPDIR=/tmp

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS))

# A unit that fails leaves no timing report, which the summary counts as a
# failure, so the other units still run.
synth:
	-@$(MAKE) --no-print-directory -k -j$(SYN_JOBS) -f syn/synth.mk synth-units
	@mkdir -p $(dir $(SYN_REPORT))
	@python3 syn/synth/report.py $(SYN_BUILD) $(SYN_REPORT) $(SYN_UNITS)

synth-units: $(addprefix synth-,$(SYN_UNITS))

$(addprefix synth-,$(SYN_UNITS)): synth-%: $(SYN_BUILD)/%/worst.txt

# Netlist, rebuilt when one of the unit's own sources changes
$(foreach unit,$(SYN_UNITS),$(eval $(SYN_BUILD)/$(unit)/netlist.v: $(call syn_files,$(unit))))

$(SYN_BUILD)/%/netlist.v: $(SYN_YOSYS_SCRIPTS)
	@rm -rf $(SYN_BUILD)/$* && mkdir -p $(SYN_BUILD)/$*
	@echo "synth $* (full size)"
	@export $(call syn_env,$*); \
	/usr/bin/time -o $(SYN_BUILD)/$*/yosys.time -f "%e s, %M kB" \
	  yosys -q -l $(SYN_BUILD)/$*/yosys.log -c syn/synth/synth.tcl > /dev/null 2>&1 \
	  || { rm -f $@; echo "FAIL synth $*: yosys, see $(SYN_BUILD)/$*/yosys.log"; exit 1; }

# Timing
$(SYN_BUILD)/%/worst.txt: $(SYN_BUILD)/%/netlist.v $(SYN_STA_SCRIPTS)
	@rm -f $@
	@export $(call syn_env,$*); \
	sta -no_init -no_splash -exit syn/synth/sta.tcl > $(SYN_BUILD)/$*/sta.log 2>&1 \
	  || { rm -f $@; echo "FAIL synth $*: sta, see $(SYN_BUILD)/$*/sta.log"; exit 1; }
