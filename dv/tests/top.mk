# Top-level tests on fixed seeds, each run by its own target

TOP_NAMES := smoke planes backpressure input_errors rst_pipe rst_apb rst_axi dram_faults \
  flat depth_edge edge_offset eye_s delay_over reg_reset min_delay max_delay err_count \
  cut_short eye_stall eye_stall_frame eye_stall_line0 eye_stall_short cnt_saturate in_overrun in_cut_line \
  in_cut_line_early in_sof_mid_line axi_order reg_map apb_after_reset rst_axi_idle frame_done
TOP_NAMES += in_sof_early in_sof_early_mid in_open_left in_pause in_pause_long eye_ring_overrun frame_sizes min_frame \
  random_regs_1 random_regs_2 random_regs_3 random_regs_4 reg_access reg_measured
TOP_NAMES += cut_min_period cut_twice cut_twice_sizes cut_stop cut_mid_line
TOP_NAMES += cut_tiny_sizes cut_long_sizes cut_burst cut_random
TOP_NAMES += cut_hold_eye0 cut_hold_eye1 cut_hold_sweep cut_hold_random
TOP_NAMES += cut_chain cut_ring
TOP_NAMES += cut_line0_keep cut_w256_line0
TOP_NAMES += rst_axi_prior_sweep rst_axi_prior_sof rst_axi_prior_row rst_pipe_late_read
TOP_NAMES += frame_done_cut in_sof_skid_limit dram_err_same_cycle prior_late_write
TOP_NAMES += stress_period stress_small stress_dram stress_backpressure stress_regs stress_catchup
TOP_NAMES += scene_repeated_texture scene_mask_mixed scene_occluding_box scene_depth_edge_wide \
  scene_offset_pos scene_offset_neg scene_flat scene_tiled_wall scene_box scene_box_aligned scene_tiles \
  scene_slanted_box scene_stripes_box
TOP_SEED ?= 1
TOP_TESTS += $(addprefix top-,$(TOP_NAMES))

# make test builds the harness once and then runs these in parallel with
# TB_PREREQ empty, so that no test rebuilds it under another.
TB_PREREQ ?= $(TB_BIN)

.PHONY: $(addprefix top-,$(TOP_NAMES))
$(addprefix top-,$(TOP_NAMES)): top-%: $(TB_PREREQ)
	@mkdir -p $(BUILD)/harness/run
	$(TB_BIN) +test=$* +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# The wider sweep of top-cut_line0_keep (dv/tb/csd_tb_cut_late.cpp): hold
# lines 12 to 18 and releases in steps of 10 cycles, at W 64 and 128. Not part
# of make test or CI, because it runs far longer than the 4 minutes a test of
# make test may take.
.PHONY: top-cut_line0_keep_wide
top-cut_line0_keep_wide: $(TB_PREREQ)
	@mkdir -p $(BUILD)/harness/run
	$(TB_BIN) +test=cut_line0_keep +wide=1 +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# Full-size run through csd_top (dv/tb/csd_tb_full.cpp): W 1920, P 3148,
# FRAME_H 128, OUT_DELAY 46 P, two frames of each scene of
# dv/tests/cases/scenes_full.json. Not part of make test or CI: the full-size
# harness takes about 13 minutes to build with two compile jobs (FULL_JOBS)
# and the run 1.5 to 4 minutes. TOP_FULL_ARGS passes +scenes=A,B, +frames=N,
# +skew=N, +period=N, +height=N or +gap=N to the test.
TOP_FULL_ARGS ?=
.PHONY: top-full
top-full: $(TB_FULL_BIN)
	@mkdir -p $(BUILD)/harness/run_full
	$(TB_FULL_BIN) +test=full +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_full \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_FULL_ARGS)

# Full-size csd_top at W 64, P 128 and OUT_DELAY 47 P (dv/tb/csd_tb_cut_hold.cpp):
# frames cut in line 19, each eye in turn held across the check of the next
# frame's line 0 while the other is ready. Not part of make test or CI, on the
# harness of make top-full.
.PHONY: top-full-cut_hold
top-full-cut_hold: $(TB_FULL_BIN)
	@mkdir -p $(BUILD)/harness/run_full
	$(TB_FULL_BIN) +test=full_cut_hold +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_full \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# Full-size csd_top at W 64, P 128 and OUT_DELAY 47 P (dv/tb/csd_tb_cut_chain.cpp):
# runs of 10, 14, 18 and 24 one-line frames cut by tuser[0], each followed by a
# frame closed early with one eye held across the check of the next frame's
# line 0. Not part of make test or CI, on the harness of make top-full.
.PHONY: top-full-cut_chain
top-full-cut_chain: $(TB_FULL_BIN)
	@mkdir -p $(BUILD)/harness/run_full
	$(TB_FULL_BIN) +test=full_cut_chain +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_full \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# Full-size csd_top at W 128, P 293 and OUT_DELAY 49 P with both eye sinks
# ready (dv/tb/csd_tb_cut_ring.cpp): two whole frames, frames cut in their last
# line by the next tuser[0] after 20, 5, 7, 7 and 9 lines, then a whole frame.
# Not part of make test or CI, on the harness of make top-full.
.PHONY: top-full-cut_ring
top-full-cut_ring: $(TB_FULL_BIN)
	@mkdir -p $(BUILD)/harness/run_full
	$(TB_FULL_BIN) +test=full_cut_ring +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_full \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# The same run at the full height: FRAME_H 1440 with the least frame blanking
# of 50 line periods (frame period H + 46 + 4 lines) and two frames of each
# scene as above. It is 18.8 million cycles and took 21 minutes beside other
# jobs, and the scene generator needs 2.2 GB. TOP_FULL_HEIGHT_ARGS passes
# further plusargs, for example +scenes=full_bars for one scene.
TOP_FULL_HEIGHT_ARGS ?=
.PHONY: top-full-height
top-full-height: $(TB_FULL_BIN)
	@mkdir -p $(BUILD)/harness/run_full_height
	$(TB_FULL_BIN) +test=full +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_full_height \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +height=1440 +gap=50 $(TOP_FULL_HEIGHT_ARGS)

# Layout-build runs of both tops (dv/tb/csd_tb_layout.cpp and
# csd_tb_depth_layout.cpp): W 640, FRAME_H 80, OUT_DELAY 46 P and P 4115, the
# least line period at two lanes, with two frames each of slanted_planes,
# occluding_box, offset_pos and plane_dmax of dv/tests/cases/scenes.json and
# of layout_bars of scenes_layout.json, the depth build with its map on. Not
# part of make test or CI: each harness takes about 3 minutes to build with two
# compile jobs and each run 3 to 5 minutes.
# TOP_LAYOUT_ARGS passes +scenes=A,B, +frames=N, +height=N, +skew=N or
# +period=N to either test.
TOP_LAYOUT_ARGS ?=
.PHONY: top-layout top-depth-layout
top-layout: $(TB_LAYOUT_BIN)
	@mkdir -p $(BUILD)/harness/run_layout
	$(TB_LAYOUT_BIN) +test=layout +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_layout \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_LAYOUT_ARGS)

top-depth-layout: $(TB_DEPTH_LAYOUT_BIN)
	@mkdir -p $(BUILD)/harness/run_layout
	$(TB_DEPTH_LAYOUT_BIN) +test=depth_layout +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run_layout \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_LAYOUT_ARGS)

# Top-level tests of csd_depth_top, on the harness of make tb-depth
TOP_DEPTH_NAMES := depth_smoke depth_backpressure depth_stream_stall depth_stall_frame depth_stall_line0 \
  depth_stall_short depth_stall_hold depth_input_errors depth_cut_frame depth_cut_short \
  depth_rst_pipe depth_rst_pipe_sweep depth_rst_axi depth_rst_axi_sweep depth_rst_apb depth_dram_latency depth_offset depth_map \
  depth_map_overrun depth_late_path depth_over_max depth_over_max_band depth_axi_order
TOP_DEPTH_NAMES += depth_cut_min_period depth_cut_twice depth_cut_twice_sizes depth_cut_stop \
  depth_cut_mid_line
TOP_DEPTH_NAMES += depth_cut_tiny_sizes depth_cut_long_sizes depth_cut_burst depth_cut_random \
  depth_cut_plane
TOP_DEPTH_NAMES += depth_stress_period depth_stress_small depth_stress_dram depth_stress_backpressure \
  depth_stress_regs
TOP_DEPTH_NAMES += depth_reg_map depth_apb_after_reset depth_random_a depth_random_b depth_random_small \
  depth_rst_apb_sof depth_rst_axi_idle depth_rst_pipe_gap depth_rst_pipe_held \
  depth_frame_done depth_rst_axi_frame depth_reg_access depth_reg_measured
TOP_DEPTH_NAMES += depth_window_start depth_window_second depth_frame_done_cut depth_in_sof_skid_limit \
  depth_dram_err_same_cycle
TOP_DEPTH_NAMES += depth_cut_hold_cmd depth_cut_hold_disp depth_cut_one_line_run depth_cut_hold_sweep
TOP_DEPTH_NAMES += depth_cut_hold_random
TOP_DEPTH_NAMES += depth_cut_late_line0 depth_cut_ring
TOP_DEPTH_TESTS := $(addprefix top-,$(TOP_DEPTH_NAMES))
TOP_TESTS += $(TOP_DEPTH_TESTS)

# Emptied with TB_PREREQ by make test, which builds both harnesses first
TB_DEPTH_PREREQ ?= $(if $(TB_PREREQ),$(TB_DEPTH_BIN))

.PHONY: $(TOP_DEPTH_TESTS)
$(TOP_DEPTH_TESTS): top-%: $(TB_DEPTH_PREREQ)
	@mkdir -p $(BUILD)/harness/run
	$(TB_DEPTH_BIN) +test=$* +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# top-cut_hold_random and top-depth_cut_hold_random on more seeds, one process
# per seed and top, FUZZ_JOBS at a time. Not part of make test or CI. For
# example make fuzz-cut SEEDS="$$(seq 1 40)" FUZZ_TESTS=depth_cut_hold_random.
# Logs and a summary go to $(BUILD)/harness/fuzz.
SEEDS ?= $(shell seq 1 40)
FUZZ_JOBS ?= 2
FUZZ_TESTS ?= cut_hold_random depth_cut_hold_random
.PHONY: fuzz-cut
fuzz-cut: $(TB_BIN) $(TB_DEPTH_BIN)
	bash dv/tests/fuzz_cut.sh $(BUILD) $(FUZZ_JOBS) "$(FUZZ_TESTS)" "$(SEEDS)"
# Wider sweep of top-depth_cut_late_line0 (dv/tb/csd_tb_depth_cut_late.cpp):
# 260 cases at W 64, each on its own model. Not part of make test or CI,
# on the harness of make tb-depth.
.PHONY: top-depth_cut_late_line0_wide
top-depth_cut_late_line0_wide: $(TB_DEPTH_PREREQ)
	@mkdir -p $(BUILD)/harness/run
	$(TB_DEPTH_BIN) +test=depth_cut_late_line0_wide +seed=$(TOP_SEED) +run_dir=$(BUILD)/harness/run \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)
