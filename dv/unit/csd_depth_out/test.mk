# csd_depth_out unit test, run from the repository root. The test build is the
# default; DEPTH_OUT_DEFINE= with its own DEPTH_OUT_BUILD runs the full size.

DEPTH_OUT_DEFINE ?= +define+CSD_CFG_TEST
DEPTH_OUT_BUILD ?= build/depth/unit
DEPTH_OUT_RTL := rtl/csd_pkg.sv rtl/csd_depth_out_pkg.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv \
  rtl/csd_ram_sp.sv rtl/csd_depth_out_walk.sv rtl/csd_depth_out_disp.sv \
  rtl/csd_depth_out_rel.sv rtl/csd_depth_out_cmd.sv rtl/csd_depth_out.sv rtl/csd_depth_out_chk.sv
DEPTH_OUT_TB := dv/unit/csd_depth_out/tb_csd_depth_out.sv
DEPTH_OUT_SEED ?= 1

UNIT_TESTS += test-depth_out

.PHONY: test-depth_out
test-depth_out:
	@mkdir -p $(DEPTH_OUT_BUILD)
	@rm -f $(DEPTH_OUT_BUILD)/run.log
	@if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out \
	    -Mdir $(DEPTH_OUT_BUILD)/obj -o tb_csd_depth_out --build-jobs 8 \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_TB) > $(DEPTH_OUT_BUILD)/build.log 2>&1 \
	  && $(DEPTH_OUT_BUILD)/obj/tb_csd_depth_out +verilator+seed+$(DEPTH_OUT_SEED) \
	    > $(DEPTH_OUT_BUILD)/run.log 2>&1; then :; fi
	@tail -n 40 $(DEPTH_OUT_BUILD)/run.log 2>/dev/null || true
	@if grep -q '^TB PASS' $(DEPTH_OUT_BUILD)/run.log 2>/dev/null \
	    && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $(DEPTH_OUT_BUILD)/run.log; then \
	  echo "PASS test-depth_out"; \
	else \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build.log; echo "FAIL test-depth_out"; exit 1; \
	fi
