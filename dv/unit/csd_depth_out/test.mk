# csd_depth_out unit test, run from the repository root. The test build is the
# default; DEPTH_OUT_DEFINE= with its own DEPTH_OUT_BUILD runs the full size.
# Seeds 12 and 29 once delayed a line after a right-step run across the seam
# between two lines, so they run on every pass. A second bench drives the
# disparity walker alone and checks the map words of lines cut by a drop, a
# third drops the disparity stream at the least line period, and a fourth lets
# a held stream take up again after a frame closed early, with the line it
# finishes after the drop ending before and after the check of the next frame's
# line 0. The disparity stream runs at each of DEPTH_OUT_TAIL_ENDS, and the
# command stream at DEPTH_OUT_CMD_TAIL_ENDS, where its zero beats span that check.
# A fifth does the same with a run of one-line frames after the cut, the line
# ending at times relative to the release of the run's first line 0, and also
# holds line 17 so that it ends DEPTH_OUT_RUN_CHECKS cycles after the check
# that drops it, which waits for that line to be due. A sixth
# drops one stream at a check that comes a few cycles before the next frame's
# line 0 is due, beside a twin whose sinks are both ready, once for each of
# DEPTH_OUT_LATE_CHK_RUNS. A seventh holds the command sink from a line near the
# end of a frame closed early, so that its drop moves the stream's need over a
# run of one-line frames, and checks that the path hold enters every frame.

DEPTH_OUT_DEFINE ?= +define+CSD_CFG_TEST
DEPTH_OUT_BUILD ?= build/depth/unit
DEPTH_OUT_RTL := rtl/csd_pkg.sv rtl/csd_depth_out_pkg.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv \
  rtl/csd_ram_sp.sv rtl/csd_depth_out_walk.sv rtl/csd_depth_out_disp.sv \
  rtl/csd_depth_out_rel.sv rtl/csd_depth_out_window.sv rtl/csd_depth_out_cmd.sv \
  rtl/csd_depth_out.sv rtl/csd_depth_out_chk.sv
DEPTH_OUT_TB := dv/unit/csd_depth_out/tb_csd_depth_out.sv
DEPTH_OUT_WALK_RTL := rtl/csd_pkg.sv rtl/csd_depth_out_pkg.sv rtl/csd_fifo.sv rtl/csd_fifo_chk.sv \
  rtl/csd_depth_out_walk.sv
DEPTH_OUT_WALK_TB := dv/unit/csd_depth_out/tb_csd_depth_out_walk.sv
DEPTH_OUT_DROP_TB := dv/unit/csd_depth_out/tb_csd_depth_out_drop.sv
DEPTH_OUT_TAKEUP_TB := dv/unit/csd_depth_out/tb_csd_depth_out_takeup.sv
DEPTH_OUT_TAIL_ENDS ?= 120 -50
DEPTH_OUT_CMD_TAIL_ENDS ?= 42
DEPTH_OUT_TAKEUP_RUN_TB := dv/unit/csd_depth_out/tb_csd_depth_out_takeup_run.sv
DEPTH_OUT_RUN_ENDS ?= -250 -140 -85 -30
DEPTH_OUT_RUN_CHECKS ?= 1 2
DEPTH_OUT_LATE_CHK_TB := dv/unit/csd_depth_out/tb_csd_depth_out_late_chk.sv
DEPTH_OUT_LATE_CHK_RUNS ?= held=1:path_lag=4 held=0 held=0:path_lag=4
DEPTH_OUT_HOLD_RUN_TB := dv/unit/csd_depth_out/tb_csd_depth_out_hold_run.sv
DEPTH_OUT_HOLD_RUNS ?= held_line=18:hold_len=896 held_line=18:hold_len=600 held_line=14:hold_len=896
DEPTH_OUT_SEEDS ?= 1 12 29

UNIT_TESTS += test-depth_out

.PHONY: test-depth_out
test-depth_out:
	@mkdir -p $(DEPTH_OUT_BUILD)
	@rm -f $(DEPTH_OUT_BUILD)/run_*.log
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out \
	    -Mdir $(DEPTH_OUT_BUILD)/obj -o tb_csd_depth_out --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_TB) > $(DEPTH_OUT_BUILD)/build.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build.log; echo "FAIL test-depth_out (build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_walk \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_walk -o tb_csd_depth_out_walk --build-jobs $(JOBS) \
	    $(DEPTH_OUT_WALK_RTL) $(DEPTH_OUT_WALK_TB) > $(DEPTH_OUT_BUILD)/build_walk.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_walk.log; echo "FAIL test-depth_out (walker build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_drop \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_drop -o tb_csd_depth_out_drop --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_DROP_TB) > $(DEPTH_OUT_BUILD)/build_drop.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_drop.log; echo "FAIL test-depth_out (drop build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_takeup \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_takeup -o tb_csd_depth_out_takeup --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_TAKEUP_TB) > $(DEPTH_OUT_BUILD)/build_takeup.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_takeup.log; echo "FAIL test-depth_out (take-up build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_takeup_run \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_takeup_run -o tb_csd_depth_out_takeup_run --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_TAKEUP_RUN_TB) > $(DEPTH_OUT_BUILD)/build_takeup_run.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_takeup_run.log; echo "FAIL test-depth_out (take-up run build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_late_chk \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_late_chk -o tb_csd_depth_out_late_chk --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_LATE_CHK_TB) > $(DEPTH_OUT_BUILD)/build_late_chk.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_late_chk.log; echo "FAIL test-depth_out (late check build)"; exit 1; \
	fi
	@if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    $(DEPTH_OUT_DEFINE) --top-module tb_csd_depth_out_hold_run \
	    -Mdir $(DEPTH_OUT_BUILD)/obj_hold_run -o tb_csd_depth_out_hold_run --build-jobs $(JOBS) \
	    $(DEPTH_OUT_RTL) $(DEPTH_OUT_HOLD_RUN_TB) > $(DEPTH_OUT_BUILD)/build_hold_run.log 2>&1; then \
	  tail -n 20 $(DEPTH_OUT_BUILD)/build_hold_run.log; echo "FAIL test-depth_out (hold run build)"; exit 1; \
	fi
	@failed=""; \
	log=$(DEPTH_OUT_BUILD)/run_walk.log; \
	$(DEPTH_OUT_BUILD)/obj_walk/tb_csd_depth_out_walk > $$log 2>&1; \
	if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	  echo "walker map words around a drop: PASS"; \
	else \
	  tail -n 20 $$log; echo "walker map words around a drop: FAIL"; failed=" walker"; \
	fi; \
	log=$(DEPTH_OUT_BUILD)/run_drop.log; \
	$(DEPTH_OUT_BUILD)/obj_drop/tb_csd_depth_out_drop > $$log 2>&1; \
	if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	  echo "disparity drop at the least line period: $$(grep -E '^line control held' $$log) PASS"; \
	else \
	  tail -n 20 $$log; echo "disparity drop at the least line period: FAIL"; failed="$$failed drop"; \
	fi; \
	for run in $(addprefix 0:,$(DEPTH_OUT_TAIL_ENDS)) $(addprefix 1:,$(DEPTH_OUT_CMD_TAIL_ENDS)); do \
	  held=$${run%%:*}; tail_end=$${run#*:}; stream=$$([ $$held = 0 ] && echo disparity || echo command); \
	  log=$(DEPTH_OUT_BUILD)/run_takeup_$${held}_$$tail_end.log; \
	  $(DEPTH_OUT_BUILD)/obj_takeup/tb_csd_depth_out_takeup +held=$$held +tail_end=$$tail_end > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "take-up after a frame closed early, $$stream stream, tail_end $$tail_end: $$(grep -E '^line 9 ended' $$log) PASS"; \
	  else \
	    tail -n 20 $$log; echo "take-up after a frame closed early, $$stream stream, tail_end $$tail_end: FAIL"; failed="$$failed take-up $$stream $$tail_end"; \
	  fi; \
	done; \
	for tail_end in $(DEPTH_OUT_RUN_ENDS); do \
	  log=$(DEPTH_OUT_BUILD)/run_takeup_run_$$tail_end.log; \
	  $(DEPTH_OUT_BUILD)/obj_takeup_run/tb_csd_depth_out_takeup_run +tail_end=$$tail_end > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "take-up after one-line frames, tail_end $$tail_end: $$(grep -E '^line 9 ended' $$log) PASS"; \
	  else \
	    tail -n 20 $$log; echo "take-up after one-line frames, tail_end $$tail_end: FAIL"; failed="$$failed take-up run $$tail_end"; \
	  fi; \
	done; \
	for chk_after in $(DEPTH_OUT_RUN_CHECKS); do \
	  log=$(DEPTH_OUT_BUILD)/run_takeup_run_chk_$$chk_after.log; \
	  $(DEPTH_OUT_BUILD)/obj_takeup_run/tb_csd_depth_out_takeup_run +chk_after=$$chk_after > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "take-up after one-line frames, line 17 ending $$chk_after after its check: $$(grep -E '^line 17 ended at' $$log) PASS"; \
	  else \
	    tail -n 20 $$log; echo "take-up after one-line frames, line 17 ending $$chk_after after its check: FAIL"; failed="$$failed take-up run check+$$chk_after"; \
	  fi; \
	done; \
	for run in $(DEPTH_OUT_LATE_CHK_RUNS); do \
	  log=$(DEPTH_OUT_BUILD)/run_late_chk_$$(echo $$run | tr ':=' '__').log; \
	  $(DEPTH_OUT_BUILD)/obj_late_chk/tb_csd_depth_out_late_chk $$(echo $$run | tr ':' ' ' | sed 's/[^ ]*/+&/g') > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "late check before the next line 0, $$run: $$(grep -E '^check of' $$log) PASS"; \
	  else \
	    tail -n 20 $$log; echo "late check before the next line 0, $$run: FAIL"; failed="$$failed late-check $$run"; \
	  fi; \
	done; \
	for run in $(DEPTH_OUT_HOLD_RUNS); do \
	  log=$(DEPTH_OUT_BUILD)/run_hold_run_$$(echo $$run | tr ':=' '__').log; \
	  $(DEPTH_OUT_BUILD)/obj_hold_run/tb_csd_depth_out_hold_run $$(echo $$run | tr ':' ' ' | sed 's/[^ ]*/+&/g') > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "path hold over one-line frames, $$run: $$(grep -E '^path hold entered' $$log) PASS"; \
	  else \
	    tail -n 20 $$log; echo "path hold over one-line frames, $$run: FAIL"; failed="$$failed hold-run $$run"; \
	  fi; \
	done; \
	for seed in $(DEPTH_OUT_SEEDS); do \
	  log=$(DEPTH_OUT_BUILD)/run_$$seed.log; \
	  $(DEPTH_OUT_BUILD)/obj/tb_csd_depth_out +verilator+seed+$$seed > $$log 2>&1; \
	  if grep -q '^TB PASS' $$log && ! grep -qiE '%Error|%Warning|ERROR|Assertion failed' $$log; then \
	    echo "seed $$seed: $$(grep -E '^exact releases' $$log) PASS"; \
	  else \
	    tail -n 40 $$log; echo "seed $$seed: FAIL"; failed="$$failed seed $$seed"; \
	  fi; \
	done; \
	if [ -z "$$failed" ]; then \
	  echo "PASS test-depth_out (seeds $(DEPTH_OUT_SEEDS))"; \
	else \
	  echo "FAIL test-depth_out ($$failed)"; exit 1; \
	fi
