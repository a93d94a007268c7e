# Line and branch coverage of the RTL over the top-level tests

VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := $(BUILD)/coverage
override COV_GOAL := 90
COV_VLT := dv/tests/coverage.vlt
COV_SV := dv/tb/csd_tb_cov.sv
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)

# Coverage builds of both harnesses
COV_TB_DIR := $(BUILD)/harness/cov
COV_TB_BIN := $(COV_TB_DIR)/csd_tb
COV_DEPTH_DIR := $(BUILD)/harness/cov_depth
COV_DEPTH_BIN := $(COV_DEPTH_DIR)/csd_tb

$(COV_TB_BIN): $(RTL_F) $(TB_RTL) $(CHK_SV) $(TB_SV) $(COV_SV) $(COV_VLT) $(TB_CPP) $(TB_HDR) \
    $(MODEL_CPP) $(MODEL_HDR) dv/tb/tb.mk dv/tests/coverage.mk
	@mkdir -p $(COV_TB_DIR)
	$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) -DCSD_COV_TOP=csd_top $(TB_RTL) $(CHK_SV) $(TB_SV) $(COV_SV) \
	  $(abspath $(TB_CPP) $(MODEL_CPP)) \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(COV_TB_DIR) -o csd_tb > $(COV_TB_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(COV_TB_DIR)/build.log; exit 1; }

$(COV_DEPTH_BIN): $(RTL_DEPTH_F) $(TB_DEPTH_RTL) $(CHK_DEPTH_SV) $(TB_DEPTH_SV) $(COV_SV) $(COV_VLT) \
    $(TB_DEPTH_CPP) $(TB_HDR) $(MODEL_CPP) $(MODEL_HDR) dv/tb/tb.mk dv/tests/coverage.mk
	@mkdir -p $(COV_DEPTH_DIR)
	$(VERILATOR) $(TB_DEPTH_FLAGS) $(COV_FLAGS) -DCSD_COV_TOP=csd_depth_top $(TB_DEPTH_RTL) \
	  $(CHK_DEPTH_SV) $(TB_DEPTH_SV) $(COV_SV) $(abspath $(TB_DEPTH_CPP) $(MODEL_CPP)) \
	  -CFLAGS "-O2 -std=c++17 -DCSD_TB_DEPTH -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(COV_DEPTH_DIR) -o csd_tb > $(COV_DEPTH_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(COV_DEPTH_DIR)/build.log; exit 1; }
	@if grep -E '%Warning-IMPLICIT.*csd_tb' $(COV_DEPTH_DIR)/build.log; then \
	  rm -f $@; echo "a monitor bind names a net that csd_depth_top lacks"; exit 1; fi

# Test runs
# Every top-level test of make test runs with its usual seed and arguments.
# A failing test still leaves its counts, and its exit status is kept for the
# report. A run that writes no counts, or dies on a signal, fails the target.
COV_TOP_NAMES := $(patsubst top-%,%,$(filter-out $(TOP_DEPTH_TESTS),$(TOP_TESTS)))
COV_DEPTH_NAMES := $(patsubst top-%,%,$(TOP_DEPTH_TESTS))
COV_TOP_DAT := $(COV_TOP_NAMES:%=$(COV_DIR)/dat/%.dat)
COV_DEPTH_DAT := $(COV_DEPTH_NAMES:%=$(COV_DIR)/dat/%.dat)

define cov_run
mkdir -p $(COV_DIR)/dat $(COV_DIR)/log; \
rm -f $@ $(COV_DIR)/log/$2.status; \
$1 +test=$2 +seed=$(TOP_SEED) +run_dir=$(COV_DIR)/run +verilator+rand+reset+2 \
  +verilator+seed+$(TOP_SEED) +verilator+coverage+file+$@.part > $(COV_DIR)/log/$2.log 2>&1; \
status=$$?; \
if [ $$status -ge 128 ] || [ ! -s $@.part ]; then \
  echo "FAIL top-$2 left no coverage data (exit $$status, $(COV_DIR)/log/$2.log)"; exit 1; \
fi; \
echo $$status > $(COV_DIR)/log/$2.status; \
mv $@.part $@; \
if [ $$status -eq 0 ]; then echo "PASS top-$2"; else echo "FAIL top-$2 (exit $$status)"; fi
endef

$(COV_TOP_DAT): $(COV_DIR)/dat/%.dat: $(COV_TB_BIN)
	@$(call cov_run,$(COV_TB_BIN),$*)

$(COV_DEPTH_DAT): $(COV_DIR)/dat/%.dat: $(COV_DEPTH_BIN)
	@$(call cov_run,$(COV_DEPTH_BIN),$*)

# Units
# A file belongs to the unit of dv/unit/ whose name it carries (csd_in_cam.sv
# to csd_in), and any other file is a unit of its own. Checkers, the monitors
# and the coverage writer are not RTL and never count.
COV_UNIT_DIRS := $(notdir $(wildcard dv/unit/*))
COV_FILES := $(basename $(notdir $(filter-out %_chk.sv,$(sort $(TB_RTL) $(TB_DEPTH_RTL)))))
cov_unit = $(or $(firstword $(foreach unit,$(COV_UNIT_DIRS),$(if $(filter $(unit) $(unit)_%,$1),$(unit)))),$1)
COV_UNITS := $(sort $(foreach file,$(COV_FILES),$(call cov_unit,$(file))))
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_bar := |
cov_unit_files = $(subst $(cov_space),$(cov_bar),$(strip $(foreach file,$(COV_FILES),$(if $(filter $1,$(call cov_unit,$(file))),$(file)))))
COV_UNIT_MAP := $(foreach unit,$(COV_UNITS),$(unit):$(call cov_unit_files,$(unit)))

# Report
# Line points are Verilator's statement blocks and case items, branch points
# the two arms of every if and of every ?: operator, as verilator_coverage
# --report summary counts them.
.PHONY: coverage
coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "FAIL coverage: $(VERILATOR_COVERAGE) not found"; exit 1; }
	@if grep -E '^[[:space:]]*coverage_off' $(COV_VLT) | grep -v -E '//[[:space:]]*[[:alpha:]]'; then \
	  echo "FAIL coverage: the waivers above in $(COV_VLT) give no reason"; exit 1; fi
	@$(MAKE) --no-print-directory $(COV_TB_BIN) && $(MAKE) --no-print-directory $(COV_DEPTH_BIN)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(COV_TOP_DAT) $(COV_DEPTH_DAT)
	@COV_UNIT_MAP="$(COV_UNIT_MAP)" COV_GOAL=$(COV_GOAL) COV_VLT=$(COV_VLT) \
	  VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) \
	  bash dv/tests/coverage_report.sh $(COV_DIR) $(COV_TOP_NAMES) $(COV_DEPTH_NAMES)
