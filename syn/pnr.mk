# make pnr: unit-by-unit layout of the layout build (W_MAX 640) on ASAP7
PNR_UNITS ?= csd_csr csd_in csd_interest csd_path csd_dense csd_tstore csd_synth csd_gmatch csd_lmatch csd_lbuf
PNR_BUILD := $(CURDIR)/build/pnr
PNR_FILES = $(filter-out %csd_top.sv,$(addprefix $(CURDIR)/,$(shell cat rtl/csd_top.f)))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_BUILD)/$*
	cd $(PNR_BUILD)/$* && TMPDIR=/tmp TERM=xterm $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$* CSD_ROOT=$(CURDIR) \
	  CSD_FILES="$(PNR_FILES)" WORK_HOME=$(PNR_BUILD)/$* > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$*/flow.log; echo "FAIL pnr-$*"; exit 1; }
	@python3 syn/pnr_report.py $(PNR_BUILD)/$* $*
