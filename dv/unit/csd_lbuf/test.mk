# csd_lbuf unit test, run from the repository root

CSD_LBUF_DIR := build/lbuf_interest/csd_lbuf
CSD_LBUF_SRC := rtl/csd_pkg.sv rtl/csd_ram_sp.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv \
                rtl/csd_lbuf_ycring.sv rtl/csd_lbuf_decring.sv rtl/csd_lbuf.sv \
                rtl/csd_lbuf_chk.sv dv/unit/csd_lbuf/tb_csd_lbuf.sv
CSD_LBUF_SEED ?= 1

UNIT_TESTS += test-csd_lbuf

.PHONY: test-csd_lbuf
test-csd_lbuf:
	@mkdir -p $(CSD_LBUF_DIR)
	@verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style -DCSD_CFG_TEST \
	  -j 2 --top-module tb_csd_lbuf -Mdir $(CSD_LBUF_DIR)/obj $(CSD_LBUF_SRC) \
	  > $(CSD_LBUF_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(CSD_LBUF_DIR)/build.log; echo "FAIL csd_lbuf"; exit 1; }
	@$(CSD_LBUF_DIR)/obj/Vtb_csd_lbuf +seed=$(CSD_LBUF_SEED) +verilator+rand+reset+2 \
	  > $(CSD_LBUF_DIR)/run.log 2>&1; \
	  status=$$?; tail -n 20 $(CSD_LBUF_DIR)/run.log | grep -v '^- \|^PASS \|^FAIL '; \
	  if [ $$status -ne 0 ] || grep -q '^%Error\|^ERROR\|Assertion failed' $(CSD_LBUF_DIR)/run.log \
	    || ! tail -n 5 $(CSD_LBUF_DIR)/run.log | grep -q '^PASS csd_lbuf'; then \
	    echo "FAIL csd_lbuf"; exit 1; fi
	@echo "PASS csd_lbuf"
