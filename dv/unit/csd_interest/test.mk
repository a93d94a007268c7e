# csd_interest unit test, run from the repository root

CSD_INTEREST_DIR := build/lbuf_interest/csd_interest
CSD_INTEREST_SRC := rtl/csd_pkg.sv rtl/csd_interest_op.sv rtl/csd_interest.sv \
                    rtl/csd_interest_chk.sv dv/unit/csd_interest/tb_csd_interest.sv
CSD_INTEREST_SEED ?= 1

UNIT_TESTS += test-csd_interest

.PHONY: test-csd_interest
test-csd_interest:
	@mkdir -p $(CSD_INTEREST_DIR)
	@verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style -DCSD_CFG_TEST \
	  -j 2 --top-module tb_csd_interest -Mdir $(CSD_INTEREST_DIR)/obj $(CSD_INTEREST_SRC) \
	  > $(CSD_INTEREST_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(CSD_INTEREST_DIR)/build.log; echo "FAIL csd_interest"; exit 1; }
	@$(CSD_INTEREST_DIR)/obj/Vtb_csd_interest +seed=$(CSD_INTEREST_SEED) +verilator+rand+reset+2 \
	  > $(CSD_INTEREST_DIR)/run.log 2>&1; \
	  status=$$?; tail -n 20 $(CSD_INTEREST_DIR)/run.log | grep -v '^- \|^PASS \|^FAIL '; \
	  if [ $$status -ne 0 ] || grep -q '^%Error\|^ERROR\|Assertion failed' $(CSD_INTEREST_DIR)/run.log \
	    || ! tail -n 5 $(CSD_INTEREST_DIR)/run.log | grep -q '^PASS csd_interest'; then \
	    echo "FAIL csd_interest"; exit 1; fi
	@echo "PASS csd_interest"
