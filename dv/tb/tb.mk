# Verilator build of the top-level harness (test build of csd_top)

TB_DIR := $(BUILD)/harness/tb
TB_BIN := $(TB_DIR)/csd_tb
TB_SV := dv/tb/csd_tb_mon.sv
TB_CPP := $(filter-out dv/tb/csd_tb_depth%,$(sort $(wildcard dv/tb/*.cpp)))
TB_HDR := $(wildcard dv/tb/*.h)
CHK_SV := $(filter-out rtl/csd_depth%,$(sort $(wildcard rtl/*_chk.sv)))

# The reference model, without any file that has its own main
MAIN_RE := ^[[:space:]]*int[[:space:]]+main[[:space:]]*[(]
MODEL_CPP := $(sort $(shell grep -L -E '$(MAIN_RE)' dv/model/*.cpp 2> /dev/null))
MODEL_HDR := $(wildcard dv/model/*.h)

TB_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -DCSD_CFG_TEST \
  --x-assign unique --x-initial unique --top-module csd_top

# Simulation sources: the shipped list, then any unit package or module that
# the list does not name yet. make lint fails on a list that misses a file, so
# the simulation does not have to. The depth top's own units are left out.
RTL_EXTRA := $(filter-out $(RTL_SRCS) rtl/csd_depth%,$(sort $(wildcard rtl/*.sv)))
RTL_EXTRA_PKG := $(filter %_pkg.sv,$(RTL_EXTRA))
RTL_EXTRA_MOD := $(filter-out %_pkg.sv %_chk.sv,$(RTL_EXTRA))
TB_RTL := $(firstword $(RTL_SRCS)) $(RTL_EXTRA_PKG) $(wordlist 2,999,$(RTL_SRCS)) $(RTL_EXTRA_MOD)

# The same harness around csd_depth_top, in its own folder. Verilator names
# its model Vcsd_top too (--prefix), so the shared agents compile unchanged,
# and CSD_TB_DEPTH selects the few lines that touch the output ports.
# TB_TOP=csd_depth_top makes the tb target build this one.
TB_TOP ?= csd_top
TB_DEPTH_DIR := $(BUILD)/harness/depth
TB_DEPTH_BIN := $(TB_DEPTH_DIR)/csd_tb
TB_DEPTH_SV := dv/tb/csd_tb_mon.sv dv/tb/csd_tb_depth_mon.sv
# The tests of csd_top and their registry stay out of the depth build, which
# has its own test table
TB_TOP_ONLY_CPP := $(addprefix dv/tb/csd_tb_,tests.cpp registry.cpp scenes.cpp full.cpp \
  min_delay.cpp err_count.cpp extra.cpp cut_short.cpp layout.cpp eye_stall.cpp eye_stall_frame.cpp \
  cnt_saturate.cpp axi_order.cpp cut_run.cpp)
TB_DEPTH_CPP := $(filter-out $(TB_TOP_ONLY_CPP),$(sort $(wildcard dv/tb/*.cpp)))
CHK_DEPTH_SV := $(filter-out rtl/csd_synth%,$(sort $(wildcard rtl/*_chk.sv)))
RTL_DEPTH_F := rtl/csd_depth_top.f
RTL_DEPTH_SRCS := $(shell cat $(RTL_DEPTH_F) 2> /dev/null)
RTL_DEPTH_EXTRA := $(filter-out $(RTL_DEPTH_SRCS) rtl/csd_synth% rtl/csd_top.sv,$(sort $(wildcard rtl/*.sv)))
TB_DEPTH_RTL := $(firstword $(RTL_DEPTH_SRCS)) $(filter %_pkg.sv,$(RTL_DEPTH_EXTRA)) \
  $(wordlist 2,999,$(RTL_DEPTH_SRCS)) $(filter-out %_pkg.sv %_chk.sv,$(RTL_DEPTH_EXTRA))
TB_DEPTH_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -DCSD_CFG_TEST \
  --x-assign unique --x-initial unique --top-module csd_depth_top --prefix Vcsd_top

.PHONY: tb tb-depth
tb: $(if $(filter csd_depth_top,$(TB_TOP)),$(TB_DEPTH_BIN),$(TB_BIN))
tb-depth: $(TB_DEPTH_BIN)

$(TB_BIN): $(RTL_F) $(TB_RTL) $(CHK_SV) $(TB_SV) $(TB_CPP) $(TB_HDR) $(MODEL_CPP) $(MODEL_HDR) dv/tb/tb.mk
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_FLAGS) $(TB_RTL) $(CHK_SV) $(TB_SV) \
	  $(abspath $(TB_CPP) $(MODEL_CPP)) \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(TB_DIR) -o csd_tb > $(TB_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TB_DIR)/build.log; exit 1; }

# Full-size build of the same harness (shipped csd_top: no CSD_CFG_ define,
# W_MAX 1920, H_MAX 1440, D_MAX 255, eight lanes), for make top-full and make
# top-full-height. It is not part of make test or CI, because it takes long:
# verilation about 20 s, the model's C++ about 11.5 minutes with two jobs on a
# busy 8-core machine, the harness under a minute. Verilation depends on the
# RTL only, and the C++ step recompiles only the files that changed, so a
# harness edit does not rebuild the model. FULL_JOBS sets the number of compile
# jobs.
FULL_JOBS ?= 2
TB_FULL_DIR := $(BUILD)/harness/full
TB_FULL_BIN := $(TB_FULL_DIR)/csd_tb
TB_FULL_MK := $(TB_FULL_DIR)/Vcsd_top.mk
TB_USER_CPP := $(abspath $(TB_CPP) $(MODEL_CPP))
TB_FULL_FLAGS := --cc --exe --assert -Wno-fatal --x-assign unique --x-initial unique \
  --top-module csd_top

.PHONY: tb-full
tb-full: $(TB_FULL_BIN)

$(TB_FULL_MK): $(RTL_F) $(TB_RTL) $(CHK_SV) $(TB_SV)
	@mkdir -p $(TB_FULL_DIR)
	$(VERILATOR) $(TB_FULL_FLAGS) \
	  $(TB_RTL) $(CHK_SV) $(TB_SV) $(TB_USER_CPP) \
	  -CFLAGS "-O2 -std=c++17 -DCSD_TB_FULL -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(TB_FULL_DIR) -o csd_tb > $(TB_FULL_DIR)/verilate.log 2>&1 \
	  || { tail -n 30 $(TB_FULL_DIR)/verilate.log; exit 1; }

$(TB_FULL_BIN): $(TB_FULL_MK) $(TB_CPP) $(TB_HDR) $(MODEL_CPP) $(MODEL_HDR)
	$(MAKE) --no-print-directory -C $(TB_FULL_DIR) -j $(FULL_JOBS) -f Vcsd_top.mk \
	  VM_USER_CLASSES="$(basename $(notdir $(TB_USER_CPP)))" \
	  VM_USER_DIR="$(sort $(dir $(TB_USER_CPP)))" csd_tb > $(TB_FULL_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TB_FULL_DIR)/build.log; exit 1; }

# Layout builds of both harnesses (CSD_CFG_LAYOUT: W_MAX 640, H_MAX 480, D_MAX
# 63, two lanes), the configuration that make pnr lays out, for make
# top-layout and make top-depth-layout. Built in two steps as the full-size
# harness is, so that a harness edit recompiles only its own files.
# LAYOUT_JOBS sets the number of compile jobs.
LAYOUT_JOBS ?= 2
TB_LAYOUT_DIR := $(BUILD)/harness/layout
TB_LAYOUT_BIN := $(TB_LAYOUT_DIR)/csd_tb
TB_LAYOUT_MK := $(TB_LAYOUT_DIR)/Vcsd_top.mk
TB_LAYOUT_FLAGS := --cc --exe --assert -Wno-fatal -DCSD_CFG_LAYOUT --x-assign unique \
  --x-initial unique --top-module csd_top

# The depth harness adds the schedule report and plusargs of csd_tb_extra.cpp
TB_DEPTH_LAYOUT_DIR := $(BUILD)/harness/depth_layout
TB_DEPTH_LAYOUT_BIN := $(TB_DEPTH_LAYOUT_DIR)/csd_tb
TB_DEPTH_LAYOUT_MK := $(TB_DEPTH_LAYOUT_DIR)/Vcsd_top.mk
TB_DEPTH_LAYOUT_CPP := $(abspath $(TB_DEPTH_CPP) dv/tb/csd_tb_extra.cpp $(MODEL_CPP))
TB_DEPTH_LAYOUT_FLAGS := --cc --exe --assert -Wno-fatal -DCSD_CFG_LAYOUT --x-assign unique \
  --x-initial unique --top-module csd_depth_top --prefix Vcsd_top

.PHONY: tb-layout tb-depth-layout
tb-layout: $(TB_LAYOUT_BIN)
tb-depth-layout: $(TB_DEPTH_LAYOUT_BIN)

$(TB_LAYOUT_MK): $(RTL_F) $(TB_RTL) $(CHK_SV) $(TB_SV)
	@mkdir -p $(TB_LAYOUT_DIR)
	$(VERILATOR) $(TB_LAYOUT_FLAGS) \
	  $(TB_RTL) $(CHK_SV) $(TB_SV) $(TB_USER_CPP) \
	  -CFLAGS "-O2 -std=c++17 -DCSD_TB_LAYOUT -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(TB_LAYOUT_DIR) -o csd_tb > $(TB_LAYOUT_DIR)/verilate.log 2>&1 \
	  || { tail -n 30 $(TB_LAYOUT_DIR)/verilate.log; exit 1; }

$(TB_LAYOUT_BIN): $(TB_LAYOUT_MK) $(TB_CPP) $(TB_HDR) $(MODEL_CPP) $(MODEL_HDR)
	$(MAKE) --no-print-directory -C $(TB_LAYOUT_DIR) -j $(LAYOUT_JOBS) -f Vcsd_top.mk \
	  VM_USER_CLASSES="$(basename $(notdir $(TB_USER_CPP)))" \
	  VM_USER_DIR="$(sort $(dir $(TB_USER_CPP)))" csd_tb > $(TB_LAYOUT_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TB_LAYOUT_DIR)/build.log; exit 1; }

$(TB_DEPTH_LAYOUT_MK): $(RTL_DEPTH_F) $(TB_DEPTH_RTL) $(CHK_DEPTH_SV) $(TB_DEPTH_SV)
	@mkdir -p $(TB_DEPTH_LAYOUT_DIR)
	$(VERILATOR) $(TB_DEPTH_LAYOUT_FLAGS) \
	  $(TB_DEPTH_RTL) $(CHK_DEPTH_SV) $(TB_DEPTH_SV) $(TB_DEPTH_LAYOUT_CPP) \
	  -CFLAGS "-O2 -std=c++17 -DCSD_TB_DEPTH -DCSD_TB_LAYOUT -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(TB_DEPTH_LAYOUT_DIR) -o csd_tb > $(TB_DEPTH_LAYOUT_DIR)/verilate.log 2>&1 \
	  || { tail -n 30 $(TB_DEPTH_LAYOUT_DIR)/verilate.log; exit 1; }
	@if grep -E '%Warning-IMPLICIT.*csd_tb' $(TB_DEPTH_LAYOUT_DIR)/verilate.log; then \
	  rm -f $@; echo "a monitor bind names a net that csd_depth_top lacks"; exit 1; fi

$(TB_DEPTH_LAYOUT_BIN): $(TB_DEPTH_LAYOUT_MK) $(TB_DEPTH_CPP) dv/tb/csd_tb_extra.cpp $(TB_HDR) \
    $(MODEL_CPP) $(MODEL_HDR)
	$(MAKE) --no-print-directory -C $(TB_DEPTH_LAYOUT_DIR) -j $(LAYOUT_JOBS) -f Vcsd_top.mk \
	  VM_USER_CLASSES="$(basename $(notdir $(TB_DEPTH_LAYOUT_CPP)))" \
	  VM_USER_DIR="$(sort $(dir $(TB_DEPTH_LAYOUT_CPP)))" csd_tb > $(TB_DEPTH_LAYOUT_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TB_DEPTH_LAYOUT_DIR)/build.log; exit 1; }

# A monitor bind that names a net csd_depth_top lacks would only leave an
# implicit wire and a warning behind, so that warning fails the build.
$(TB_DEPTH_BIN): $(RTL_DEPTH_F) $(TB_DEPTH_RTL) $(CHK_DEPTH_SV) $(TB_DEPTH_SV) $(TB_DEPTH_CPP) $(TB_HDR) \
    $(MODEL_CPP) $(MODEL_HDR) dv/tb/tb.mk
	@mkdir -p $(TB_DEPTH_DIR)
	$(VERILATOR) $(TB_DEPTH_FLAGS) $(TB_DEPTH_RTL) $(CHK_DEPTH_SV) $(TB_DEPTH_SV) \
	  $(abspath $(TB_DEPTH_CPP) $(MODEL_CPP)) \
	  -CFLAGS "-O2 -std=c++17 -DCSD_TB_DEPTH -I$(abspath dv/tb) -I$(abspath dv/model)" \
	  --Mdir $(TB_DEPTH_DIR) -o csd_tb > $(TB_DEPTH_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TB_DEPTH_DIR)/build.log; exit 1; }
	@if grep -E '%Warning-IMPLICIT.*csd_tb' $(TB_DEPTH_DIR)/build.log; then \
	  rm -f $@; echo "a monitor bind names a net that csd_depth_top lacks"; exit 1; fi
