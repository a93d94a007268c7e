# csd_csr unit test, run from the repository root
CSD_CSR_BUILD := build/in_csr/csd_csr
UNIT_TESTS += test-csd_csr

CSD_CSR_SRCS := rtl/csd_pkg.sv rtl/csd_csr.sv rtl/csd_csr_chk.sv dv/unit/csd_csr/tb_csd_csr.sv

.PHONY: test-csd_csr

test-csd_csr:
	@mkdir -p $(CSD_CSR_BUILD)
	@status=0; \
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DCSD_CFG_TEST --timescale 1ns/1ps \
	  --top-module tb_csd_csr --Mdir $(CSD_CSR_BUILD) -o tb $(CSD_CSR_SRCS) > $(CSD_CSR_BUILD)/build.log 2>&1 || status=1; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $(CSD_CSR_BUILD)/build.log; \
	else \
	  $(CSD_CSR_BUILD)/tb > $(CSD_CSR_BUILD)/run.log 2>&1; \
	  grep -q '^PASS tb_csd_csr' $(CSD_CSR_BUILD)/run.log || status=1; \
	  grep -q -E '(^FAIL|%Error)' $(CSD_CSR_BUILD)/run.log && status=1; \
	  grep -E '^(ERROR|PASS|FAIL|%Error)' $(CSD_CSR_BUILD)/run.log | tail -40; \
	fi; \
	python3 dv/unit/csd_csr/check_regs_h.py || status=1; \
	for define in -DCSD_CFG_TEST -DCSD_CFG_LAYOUT -UCSD_CFG_TEST; do \
	  gcc -fsyntax-only -Wall -Wextra -Werror $$define -x c sw/csd_regs.h || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-csd_csr"; else echo "FAIL test-csd_csr"; exit 1; fi
