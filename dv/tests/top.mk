# Top-level tests on fixed seeds, each run by its own target

TOP_NAMES := smoke planes backpressure input_errors rst_pipe rst_apb rst_axi dram_faults \
  flat depth_edge edge_offset eye_s delay_over reg_reset
TOP_NAMES += scene_repeated_texture scene_mask_mixed scene_occluding_box scene_depth_edge_wide \
  scene_offset_pos scene_offset_neg scene_flat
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
