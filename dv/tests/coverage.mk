# Line, branch and cover point coverage of the RTL over the top-level tests

VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := $(BUILD)/coverage
override COV_GOAL := 90
COV_VLT := dv/tests/coverage.vlt
COV_PLAN := dv/tests/cover_plan.tsv
COV_SV := dv/tb/csd_tb_cov.sv
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)

# Coverage builds of both harnesses
# make test runs every top-level test on these builds, so the plain harnesses
# of dv/tb/tb.mk serve only the single top-* targets.
COV_TB_DIR := $(BUILD)/harness/cov
COV_TB_BIN := $(COV_TB_DIR)/csd_tb
COV_DEPTH_DIR := $(BUILD)/harness/cov_depth
COV_DEPTH_BIN := $(COV_DEPTH_DIR)/csd_tb

# The counts of one test run are kept until its harness or the seed changes.
# The stamp carries the seed in its name, and a new seed removes the old
# stamp, so that going back to an earlier seed also runs the tests again.
COV_SEED_STAMP := $(COV_DIR)/seed.$(TOP_SEED)

.PHONY: cov-tb cov-tb-depth
cov-tb: $(COV_TB_BIN) $(COV_SEED_STAMP)
cov-tb-depth: $(COV_DEPTH_BIN) $(COV_SEED_STAMP)

$(COV_SEED_STAMP):
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/seed.*
	@touch $@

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
# Every top-level test runs with the seed and arguments of its top-* target.
# A run leaves its counts, its output and its exit status, which is the
# test's verdict. A run that writes no counts, or dies on a signal, fails.
# The cov-top-* targets always run and exit with the verdict (make test runs
# them with TB_PREREQ empty, so that no test rebuilds a harness under
# another). The data files are the targets of make coverage, which therefore
# runs only the tests whose counts are missing or older than their harness.
COV_TOP_NAMES := $(patsubst top-%,%,$(filter-out $(TOP_DEPTH_TESTS),$(TOP_TESTS)))
COV_DEPTH_NAMES := $(patsubst top-%,%,$(TOP_DEPTH_TESTS))
COV_TOP_DAT := $(COV_TOP_NAMES:%=$(COV_DIR)/dat/%.dat)
COV_DEPTH_DAT := $(COV_DEPTH_NAMES:%=$(COV_DIR)/dat/%.dat)
COV_TOP_RUNS := $(COV_TOP_NAMES:%=cov-top-%)
COV_DEPTH_RUNS := $(COV_DEPTH_NAMES:%=cov-top-%)
COV_TB_PREREQ := $(if $(TB_PREREQ),$(COV_TB_BIN) $(COV_SEED_STAMP))
COV_DEPTH_PREREQ := $(if $(TB_PREREQ),$(COV_DEPTH_BIN) $(COV_SEED_STAMP))

# Exit status: that of the test, or 1 without counts
define cov_run
mkdir -p $(COV_DIR)/dat $(COV_DIR)/log; \
dat=$(COV_DIR)/dat/$2.dat; \
log=$(COV_DIR)/log/$2.log; \
rm -f $$dat $(COV_DIR)/log/$2.status; \
$1 +test=$2 +seed=$(TOP_SEED) +run_dir=$(COV_DIR)/run +verilator+rand+reset+2 \
  +verilator+seed+$(TOP_SEED) +verilator+coverage+file+$$dat.part > $$log 2>&1; \
status=$$?; \
if [ $$status -ge 128 ] || [ ! -s $$dat.part ]; then \
  rm -f $$dat.part; \
  echo "FAIL top-$2 left no coverage data (exit $$status, $$log)"; exit 1; \
fi; \
echo $$status > $(COV_DIR)/log/$2.status; \
mv $$dat.part $$dat; \
if [ $$status -eq 0 ]; then echo "PASS top-$2"; else echo "FAIL top-$2 (exit $$status)"; fi; \
exit $$status
endef

$(COV_TOP_DAT): $(COV_DIR)/dat/%.dat: $(COV_TB_BIN) $(COV_SEED_STAMP)
	@($(call cov_run,$(COV_TB_BIN),$*)); test -s $@

$(COV_DEPTH_DAT): $(COV_DIR)/dat/%.dat: $(COV_DEPTH_BIN) $(COV_SEED_STAMP)
	@($(call cov_run,$(COV_DEPTH_BIN),$*)); test -s $@

.PHONY: $(COV_TOP_RUNS) $(COV_DEPTH_RUNS)
$(COV_TOP_RUNS): cov-top-%: $(COV_TB_PREREQ)
	@mkdir -p $(COV_DIR)/log; ($(call cov_run,$(COV_TB_BIN),$*)) > $(COV_DIR)/log/$*.verdict; status=$$?; \
	cat $(COV_DIR)/log/$*.log $(COV_DIR)/log/$*.verdict; exit $$status

$(COV_DEPTH_RUNS): cov-top-%: $(COV_DEPTH_PREREQ)
	@mkdir -p $(COV_DIR)/log; ($(call cov_run,$(COV_DEPTH_BIN),$*)) > $(COV_DIR)/log/$*.verdict; status=$$?; \
	cat $(COV_DIR)/log/$*.log $(COV_DIR)/log/$*.verdict; exit $$status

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
# --report summary counts them. Cover points are its points of type user.
# The report runs even when a test left no counts, and then fails.
.PHONY: coverage
coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "FAIL coverage: $(VERILATOR_COVERAGE) not found"; exit 1; }
	@COV_VLT=$(COV_VLT) bash dv/tests/coverage_report.sh --waivers
	@$(MAKE) -s --no-print-directory cov-tb cov-tb-depth
	@$(MAKE) -s --no-print-directory -k -j $(JOBS) $(COV_TOP_DAT) $(COV_DEPTH_DAT); \
	COV_UNIT_MAP="$(COV_UNIT_MAP)" COV_GOAL=$(COV_GOAL) COV_VLT=$(COV_VLT) COV_PLAN=$(COV_PLAN) \
	  VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) \
	  bash dv/tests/coverage_report.sh $(COV_DIR) $(COV_TOP_NAMES) $(COV_DEPTH_NAMES)
