# csd_in unit test, run from the repository root
CSD_IN_BUILD := build/in_csr/csd_in
CSD_IN_SEEDS ?= 1 2 3
UNIT_TESTS += test-csd_in

CSD_IN_SRCS := rtl/csd_pkg.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv rtl/csd_in_cam.sv rtl/csd_in_cam_chk.sv \
           rtl/csd_in.sv rtl/csd_in_chk.sv dv/unit/csd_in/tb_csd_in.sv

.PHONY: test-csd_in

test-csd_in:
	@mkdir -p $(CSD_IN_BUILD)
	@status=0; \
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DCSD_CFG_TEST --timescale 1ns/1ps \
	  --top-module tb_csd_in --Mdir $(CSD_IN_BUILD) -o tb $(CSD_IN_SRCS) > $(CSD_IN_BUILD)/build.log 2>&1 || status=1; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $(CSD_IN_BUILD)/build.log; \
	else \
	  for seed in $(CSD_IN_SEEDS); do \
	    $(CSD_IN_BUILD)/tb +seed=$$seed > $(CSD_IN_BUILD)/run_$$seed.log 2>&1; \
	    grep -q '^PASS tb_csd_in' $(CSD_IN_BUILD)/run_$$seed.log || status=1; \
	    grep -q -E '(^FAIL|%Error)' $(CSD_IN_BUILD)/run_$$seed.log && status=1; \
	    echo "seed $$seed"; grep -E '^(ERROR|PASS|FAIL|%Error)' $(CSD_IN_BUILD)/run_$$seed.log | tail -20; \
	  done; \
	fi; \
	if [ $$status -eq 0 ]; then echo "PASS test-csd_in"; else echo "FAIL test-csd_in"; exit 1; fi
