# csd_synth unit test, run from the repository root
# test-synth runs the test build; test-synth-full runs the same testbench on the full-size build.

SYNTH_BUILD := build/synth
SYNTH_RTL := rtl/csd_pkg.sv rtl/csd_synth_pkg.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv \
  rtl/csd_ram_sp.sv rtl/csd_synth_walk.sv rtl/csd_synth_recq.sv rtl/csd_synth_fetch.sv \
  rtl/csd_synth_out.sv rtl/csd_synth_eye.sv rtl/csd_synth.sv rtl/csd_synth_chk.sv
SYNTH_TB := dv/unit/csd_synth/tb_csd_synth.sv
SYNTH_SEED ?= 1
SYNTH_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
  --top-module tb_csd_synth --build-jobs $(JOBS)

UNIT_TESTS += test-synth

# $(1) target, $(2) build folder, $(3) extra flags
define synth_run
	@mkdir -p $(2)
	@rm -f $(2)/run.log
	@if verilator $(SYNTH_VFLAGS) $(3) -Mdir $(2)/obj -o tb_csd_synth \
	    $(SYNTH_RTL) $(SYNTH_TB) > $(2)/build.log 2>&1 \
	  && $(2)/obj/tb_csd_synth +verilator+seed+$(SYNTH_SEED) > $(2)/run.log 2>&1; then :; fi
	@grep -v '^-' $(2)/run.log 2>/dev/null | tail -n 40 || true
	@if grep -q '^TB PASS' $(2)/run.log 2>/dev/null \
	    && ! grep -qE '%Error|%Warning|^ERROR|Assertion failed' $(2)/run.log; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 $(2)/build.log; echo "FAIL $(1)"; exit 1; \
	fi
endef

.PHONY: test-synth test-synth-full
test-synth:
	$(call synth_run,test-synth,$(SYNTH_BUILD)/test,+define+CSD_CFG_TEST)

test-synth-full:
	$(call synth_run,test-synth-full,$(SYNTH_BUILD)/full,)
