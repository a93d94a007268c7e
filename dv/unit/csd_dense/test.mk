# csd_dense unit test, run from the repository root
DENSE_BUILD := build/dense_path/csd_dense
DENSE_SEEDS ?= 1 2 3 4
UNIT_TESTS += test-csd_dense

DENSE_SRCS := rtl/csd_pkg.sv rtl/csd_ram_sp.sv rtl/csd_dense_fill.sv rtl/csd_dense_median.sv rtl/csd_dense_fuse.sv \
              rtl/csd_dense.sv rtl/csd_dense_chk.sv dv/unit/csd_dense/tb_csd_dense.sv

.PHONY: test-csd_dense

test-csd_dense:
	@mkdir -p $(DENSE_BUILD)
	@status=0; \
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DCSD_CFG_TEST --timescale 1ns/1ps \
	  --top-module tb_csd_dense --Mdir $(DENSE_BUILD) -o tb $(DENSE_SRCS) > $(DENSE_BUILD)/build.log 2>&1 || status=1; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $(DENSE_BUILD)/build.log; \
	else \
	  for seed in $(DENSE_SEEDS); do \
	    mkdir -p $(DENSE_BUILD)/seed_$$seed; \
	    python3 dv/unit/csd_dense/gen_dense.py --seed $$seed --out $(DENSE_BUILD)/seed_$$seed || status=1; \
	    $(DENSE_BUILD)/tb +dir=$(DENSE_BUILD)/seed_$$seed +verilator+seed+$$seed > $(DENSE_BUILD)/run_$$seed.log 2>&1; \
	    grep -q '^PASS test-csd_dense' $(DENSE_BUILD)/run_$$seed.log || status=1; \
	    grep -q -E '^(FAIL|%Error)' $(DENSE_BUILD)/run_$$seed.log && status=1; \
	    echo "seed $$seed"; grep -E '^(ERROR|PASS|FAIL|%Error|csd_dense:)' $(DENSE_BUILD)/run_$$seed.log | tail -20; \
	  done; \
	fi; \
	if [ $$status -eq 0 ]; then echo "PASS test-csd_dense"; else echo "FAIL test-csd_dense"; exit 1; fi
