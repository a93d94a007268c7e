# csd_path unit test, run from the repository root
PATH_BUILD := build/dense_path/csd_path
PATH_SEEDS ?= 1 2 3 4
UNIT_TESTS += test-csd_path

PATH_SRCS := rtl/csd_pkg.sv rtl/csd_ram_sp.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv rtl/csd_path_interp.sv rtl/csd_path_base.sv rtl/csd_path_ibuf.sv \
             rtl/csd_path.sv rtl/csd_path_chk.sv dv/unit/csd_path/tb_csd_path.sv

.PHONY: test-csd_path

test-csd_path:
	@mkdir -p $(PATH_BUILD)
	@status=0; \
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DCSD_CFG_TEST --timescale 1ns/1ps \
	  --top-module tb_csd_path --Mdir $(PATH_BUILD) -o tb $(PATH_SRCS) > $(PATH_BUILD)/build.log 2>&1 || status=1; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $(PATH_BUILD)/build.log; \
	else \
	  for seed in $(PATH_SEEDS); do \
	    mkdir -p $(PATH_BUILD)/seed_$$seed; \
	    python3 dv/unit/csd_path/gen_path.py --seed $$seed --out $(PATH_BUILD)/seed_$$seed || status=1; \
	    $(PATH_BUILD)/tb +dir=$(PATH_BUILD)/seed_$$seed +verilator+seed+$$seed > $(PATH_BUILD)/run_$$seed.log 2>&1; \
	    grep -q '^PASS test-csd_path' $(PATH_BUILD)/run_$$seed.log || status=1; \
	    grep -q -E '^(FAIL|%Error)' $(PATH_BUILD)/run_$$seed.log && status=1; \
	    echo "seed $$seed"; grep -E '^(ERROR|PASS|FAIL|%Error|csd_path:)' $(PATH_BUILD)/run_$$seed.log | tail -20; \
	  done; \
	fi; \
	if [ $$status -eq 0 ]; then echo "PASS test-csd_path"; else echo "FAIL test-csd_path"; exit 1; fi
