# csd_csr unit test, run from the repository root, with and without the map
CSD_CSR_BUILD := build/in_csr/csd_csr
UNIT_TESTS += test-csd_csr

CSD_CSR_SRCS := rtl/csd_pkg.sv rtl/csd_csr.sv rtl/csd_csr_chk.sv dv/unit/csd_csr/tb_csd_csr.sv

.PHONY: test-csd_csr

test-csd_csr:
	@status=0; \
	for has_map in 1 0; do \
	  dir=$(CSD_CSR_BUILD)/map$$has_map; mkdir -p $$dir; \
	  echo "csd_csr with HAS_MAP $$has_map"; \
	  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DCSD_CFG_TEST \
	       --timescale 1ns/1ps -GHAS_MAP=$$has_map --top-module tb_csd_csr --Mdir $$dir -o tb \
	       $(CSD_CSR_SRCS) > $$dir/build.log 2>&1; then \
	    tail -30 $$dir/build.log; status=1; \
	  else \
	    $$dir/tb > $$dir/run.log 2>&1; \
	    grep -q '^PASS tb_csd_csr' $$dir/run.log || status=1; \
	    grep -q -E '(^FAIL|%Error)' $$dir/run.log && status=1; \
	    grep -E '^(ERROR|PASS|FAIL|%Error)' $$dir/run.log | tail -40; \
	  fi; \
	done; \
	python3 dv/unit/csd_csr/check_regs_h.py || status=1; \
	for define in -DCSD_CFG_TEST -DCSD_CFG_LAYOUT -UCSD_CFG_TEST; do \
	  gcc -fsyntax-only -Wall -Wextra -Werror $$define -x c sw/csd_regs.h || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-csd_csr"; else echo "FAIL test-csd_csr"; exit 1; fi
