# =============================================================================
# Makefile : lint, test, elab, coverage, model, synth, layout, gate level
# =============================================================================
BUILD      ?= build
BUILD_ABS  := $(abspath $(BUILD))
DUAL_F     := rtl/ksl_dual.f
TRIPLE_F   := rtl/ksl_triple.f
SPLIT_F    := rtl/ksl_dual_split.f
SVA_F      := rtl/ksl_sva.f
SVA3_F     := rtl/ksl_sva_triple.f
SVA_SPLIT_F := rtl/ksl_sva_split.f
SIM_F      := rtl/ksl_sim.f
WAIVERS    := rtl/lint/ksl_waivers.vlt

.PHONY: all lint elab test test-unit test-top coverage mutants model formal synth synth-build synth-units area \
        pnr pnr-build pnr-check pnr-latency pnr-clean gls gls-build clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Checkers bind to whole port lists, so they may leave inputs unread.
lint:
	verilator --lint-only -Wall --top-module ksl_dual_top \
	  $(WAIVERS) -f $(DUAL_F) -f $(SIM_F)
	verilator --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL --assert --top-module ksl_dual_top \
	  $(WAIVERS) -f $(DUAL_F) -f $(SIM_F) -f $(SVA_F)
	slang --quiet --top ksl_dual_top -f $(DUAL_F) -f $(SIM_F)
	verilator --lint-only -Wall --top-module ksl_dual_top \
	  $(WAIVERS) -f $(SPLIT_F) -f $(SIM_F)
	verilator --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL --assert --top-module ksl_dual_top \
	  $(WAIVERS) -f $(SPLIT_F) -f $(SIM_F) -f $(SVA_F) -f $(SVA_SPLIT_F)
	slang --quiet --top ksl_dual_top -f $(SPLIT_F) -f $(SIM_F)
	verilator --lint-only -Wall --top-module ksl_triple_top \
	  $(WAIVERS) -f $(TRIPLE_F) -f $(SIM_F)
	verilator --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL --assert --top-module ksl_triple_top \
	  $(WAIVERS) -f $(TRIPLE_F) -f $(SIM_F) -f $(SVA3_F)
	slang --quiet --top ksl_triple_top -f $(TRIPLE_F) -f $(SIM_F)

# -----------------------------------------------------------------------------
# Structural elaboration
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD_ABS)
	yosys -q -l $(BUILD_ABS)/elab.log -s syn/elab.ys
	yosys -q -l $(BUILD_ABS)/elab_triple.log -s syn/elab_triple.ys
	yosys -q -l $(BUILD_ABS)/elab_split.log -s syn/elab_split.ys

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	scripts/run_tests.sh $(BUILD_ABS)

test-unit:
	$(MAKE) -C dv/unit unit BUILD=$(BUILD_ABS)/unit

# -----------------------------------------------------------------------------
# Coverage of the last make test
# -----------------------------------------------------------------------------
# Lines and branches of each build's design files and the cover points of the
# test plan, from the instrumented runs of make test. Exclusions are in
# dv/coverage_exclusions.txt.
coverage:
	scripts/coverage.sh $(BUILD_ABS)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults applied to copies of the design
# -----------------------------------------------------------------------------
mutants:
	scripts/run_mutants.sh $(BUILD_ABS)/mutants

test-top:
	$(MAKE) -C dv test-top BUILD=$(BUILD_ABS)/dv

# -----------------------------------------------------------------------------
# Formal proofs of the gate and the log
# -----------------------------------------------------------------------------
# SymbiYosys exits non-zero on a failed, errored or undecided task, and a
# task past FORMAL_TIMEOUT seconds is stopped and fails. Every task of every
# file runs (the proof and its cover check).
FORMAL_SBY     := $(wildcard formal/*.sby)
FORMAL_TIMEOUT ?= 300

formal:
	@test -n "$(FORMAL_SBY)" || { echo "no formal tasks found"; exit 1; }
	@mkdir -p $(BUILD_ABS)/formal; fail=0; \
	for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  tasks=$$(cd formal && sby --dumptasks $$n.sby); \
	  test -n "$$tasks" || { echo "FAIL $$n (no tasks)"; fail=1; }; \
	  for t in $$tasks; do \
	    if (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD_ABS)/formal/$${n}_$$t $$n.sby $$t) > $(BUILD_ABS)/formal/$${n}_$$t.log 2>&1; \
	    then echo "PASS $$n $$t"; else echo "FAIL $$n $$t (see $(BUILD_ABS)/formal/$${n}_$$t.log)"; fail=1; fi; \
	    grep -E "summary: (Elapsed clock|engine_|successful)" $(BUILD_ABS)/formal/$${n}_$$t.log; \
	  done; \
	done; \
	[ $$fail -eq 0 ]

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	$(MAKE) -C model BUILD=$(BUILD_ABS)/model

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Three builds are synthesized and laid out: the dual top, its split-lock
# configuration and the triple top. TOP, with CONFIG=split for the split-lock
# configuration, names one of them. Without either, synth, pnr and gls take
# all three, run side by side.
BUILDS := ksl_dual_top ksl_dual_split ksl_triple_top
CONFIG ?=
ifeq ($(origin TOP)$(CONFIG),undefined)
SELECTED := $(BUILDS)
endif
TOP      ?= ksl_dual_top
SELECTED ?= $(if $(filter split,$(CONFIG)),ksl_dual_split,$(TOP))

ifneq ($(filter-out split,$(CONFIG)),)
$(error unknown CONFIG $(CONFIG))
endif
ifeq ($(CONFIG)$(TOP),splitksl_triple_top)
$(error CONFIG=split applies to ksl_dual_top only)
endif
ifeq ($(strip $(SELECTED)),)
$(error no build named: TOP is ksl_dual_top or ksl_triple_top)
endif
ifneq ($(filter-out $(BUILDS),$(SELECTED)),)
$(error unknown build $(filter-out $(BUILDS),$(SELECTED)))
endif

build_top    = $(if $(filter ksl_triple_top,$(1)),ksl_triple_top,ksl_dual_top)
build_config = $(if $(filter ksl_dual_split,$(1)),split)
build_args   = TOP=$(call build_top,$(1)) CONFIG=$(call build_config,$(1))

# Runs target $(1) once per build of $(2) at once, with the further
# arguments $(5), each with its output in its own file $(3)/<build>.out, and
# fails if any run failed. Lines of the outputs that match $(4) are printed
# at the end.
define run_builds
@mkdir -p $(3); fail=0; \
$(foreach name,$(2),$(MAKE) --no-print-directory $(1) $(call build_args,$(name)) $(5) \
  > $(3)/$(name).out 2>&1 & pid_$(name)=$$!; ) \
$(foreach name,$(2),wait $$pid_$(name) || { fail=1; \
  echo "FAIL  make $(1) $(call build_args,$(name)): see $(3)/$(name).out"; }; ) \
for name in $(2); do grep -h -E '$(4)' $(3)/$$name.out | sed "s/^/$$name: /"; done; \
test $$fail -eq 0
endef

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# No output may depend combinationally on an input, so a build fails when
# io_paths.txt lists a path. The last step checks the flat cell count
# against the build's target. Each build has its own folder under
# $(BUILD)/syn.
PDK_CHECK := test -d "$$PDK_ROOT/ihp-sg13g2/libs.ref" || \
             { echo "PDK_ROOT must name the PDK folder holding ihp-sg13g2 (PDK_ROOT='$$PDK_ROOT')"; exit 1; }
SYN_ROOT  := $(BUILD_ABS)/syn
SYN_DIR   := $(SYN_ROOT)/$(firstword $(SELECTED))
SYN_LINES := ^(PASS|FAIL|INFO) +area |^worst slack |^combinational

synth:
	@$(PDK_CHECK)
	$(call run_builds,synth-build,$(SELECTED),$(SYN_ROOT),$(SYN_LINES))

# The area targets of the dual and the triple build, as CI runs them
area:
	@$(PDK_CHECK)
	$(call run_builds,synth-build,ksl_dual_top ksl_triple_top,$(SYN_ROOT),$(SYN_LINES))

synth-build:
	mkdir -p $(SYN_DIR)
	BUILD=$(SYN_DIR) TOP=$(TOP) CONFIG=$(CONFIG) yosys -q -l $(SYN_DIR)/synth.log -c syn/synth.tcl
	BUILD=$(SYN_DIR) TOP=$(TOP) sta -exit syn/sta.tcl > $(SYN_DIR)/sta.log 2>&1; \
	  status=$$?; cat $(SYN_DIR)/sta.log; exit $$status
	BUILD=$(SYN_DIR) TOP=$(TOP) yosys -q -l $(SYN_DIR)/io_paths.log -c syn/io_paths.tcl
	@if [ -s $(SYN_DIR)/io_paths.txt ]; then cat $(SYN_DIR)/io_paths.txt; \
	  echo "combinational input-to-output paths found"; exit 1; fi
	scripts/check_area.py $(SYN_DIR)/stat.txt $(TOP) $(CONFIG)

# Cells of each unit by function, from the hierarchy-kept netlist of the last
# make synth of the same BUILD
synth-units:
	$(foreach name,$(SELECTED),scripts/unit_cells.py $(SYN_ROOT)/$(name)/units.json $(call build_top,$(name)) &&) true

# -----------------------------------------------------------------------------
# Layout with the OpenROAD flow, outside CI
# -----------------------------------------------------------------------------
# Every build is laid out whole, from its full-size netlist. The flow writes
# into PNR_HOME and keeps the builds apart by name (ksl_dual_top,
# ksl_dual_split, ksl_triple_top). Each build's run then takes the sign-off
# check and the gate-level checks of its routed netlist, and the target
# fails if any of them fails. The cores are shared out among the builds run
# at once. A run that stopped is taken up again by the same command.
PNR_HOME        ?= $(BUILD)/pnr
PNR_ABS         := $(abspath $(PNR_HOME))
DUAL_PNR_HOME   ?= $(PNR_HOME)
SPLIT_PNR_HOME  ?= $(PNR_HOME)
TRIPLE_PNR_HOME ?= $(PNR_HOME)
CPUS            := $(shell nproc 2>/dev/null || echo 2)
NUM_CORES       ?= $(shell echo $$(( ($(CPUS) + $(words $(SELECTED)) - 1) / $(words $(SELECTED)) )))
PNR_NAME        := $(firstword $(SELECTED))
PNR_RESULTS     := $(PNR_ABS)/results/ihp-sg13g2/$(PNR_NAME)/base
PNR_LINES       := ^(PASS|FAIL) +(layout|gls) |^FAIL {2}
pnr_flow         = $(MAKE) -C $(PNR_ABS) -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_ABS) \
                   $(call build_args,$(1)) NUM_CORES=$(NUM_CORES)

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow folder (FLOW_HOME='$(FLOW_HOME)')"; exit 1; }
	@$(PDK_CHECK)
	$(call run_builds,pnr-build,$(SELECTED),$(PNR_ABS),$(PNR_LINES),NUM_CORES=$(NUM_CORES))

# The flow does not track its own settings, so a run that holds no record of
# them, or whose settings have changed since it started, is cleared and
# begins again. The record covers the files of syn/ and the file lists and
# includes without their comment lines, the flow and PDK folders and the
# settings that the command line may override. The check and the gate-level
# run are both taken, so that a failing check still shows what the netlist
# does.
PNR_STAMP    := $(PNR_ABS)/$(PNR_NAME).settings
PNR_SETTINGS := $(FLOW_HOME) $(PDK_ROOT) $(CORE_UTILIZATION) $(PLACE_DENSITY) $(HOLD_SLACK_MARGIN)

pnr-build:
	mkdir -p $(PNR_ABS)
	@settings=$$( { echo '$(PNR_SETTINGS)'; cat syn/config.mk syn/ksl.sdc syn/*.tcl rtl/*.f rtl/include/*; } | \
	  grep -v -E '^[[:space:]]*(#|//|$$)' | md5sum | cut -d ' ' -f 1); \
	if [ "$$(cat $(PNR_STAMP) 2>/dev/null)" != "$$settings" ]; then \
	  echo "no record of the flow settings of $(PNR_NAME), or they changed: starting it again"; \
	  $(call pnr_flow,$(PNR_NAME)) clean_all || exit 1; \
	fi; \
	echo $$settings > $(PNR_STAMP)
	$(call pnr_flow,$(PNR_NAME))
	scripts/check_pnr.py $(PNR_ABS) $(TOP) $(PNR_NAME); check=$$?; \
	$(MAKE) --no-print-directory gls-build GLS_NETLIST=$(PNR_RESULTS)/6_final.v; gls=$$?; \
	test $$gls -eq 0 || echo "FAIL  gls $(PNR_NAME)"; \
	test $$check -eq 0 -a $$gls -eq 0 && \
	  echo "PASS  layout $(PNR_NAME): $(PNR_RESULTS)/6_final.gds" || \
	  { echo "FAIL  layout $(PNR_NAME)"; exit 1; }

pnr-check:
	scripts/check_pnr.py $(abspath $(DUAL_PNR_HOME)) ksl_dual_top; dual=$$?; \
	scripts/check_pnr.py $(abspath $(SPLIT_PNR_HOME)) ksl_dual_top ksl_dual_split; split=$$?; \
	scripts/check_pnr.py $(abspath $(TRIPLE_PNR_HOME)) ksl_triple_top; triple=$$?; \
	test $$dual -eq 0 -a $$split -eq 0 -a $$triple -eq 0

# Mean clock latency at the registers per corner after the clock tree, for
# the insertion delays in ksl.sdc.
pnr-latency:
	$(foreach name,$(SELECTED),$(call pnr_flow,$(name)) run RUN_SCRIPT=$(abspath syn/clock_latency.tcl) \
	  RUN_LOG_NAME_STEM=4_clock_latency &&) true

pnr-clean:
	$(foreach name,$(SELECTED),$(call pnr_flow,$(name)) clean_all &&) true

# -----------------------------------------------------------------------------
# Gate-level checks of the routed netlist from PNR_HOME
# -----------------------------------------------------------------------------
# The Verilator netlist keeps the SRAM model and runs one top-level test of
# the build. Icarus starts the netlist from unknown values with the cell
# models and no timing, and checks that the control outputs leave reset known.
# The split-lock configuration takes the reset check twice, with the mode
# strap high and low. Another netlist of one build, such as the flow's
# 1_2_yosys.v or the netlist of make synth, can be given as GLS_NETLIST.
ifneq ($(origin GLS_NETLIST),undefined)
ifneq ($(words $(SELECTED)),1)
$(error GLS_NETLIST needs one build, named by TOP and CONFIG)
endif
endif
GLS_DIR     := $(BUILD_ABS)/gls/$(PNR_NAME)
GLS_NETLIST ?= $(PNR_RESULTS)/6_final.v
GLS_CELLS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_FLAGS   := --cc --exe --build -j 2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               --top-module $(TOP) $(abspath dv/gls/ksl_gls.vlt) \
               -CFLAGS "-O2 -std=c++17 -DKSL_GLS -I$(abspath dv/tb) -I$(abspath dv/model)" \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1"
ifeq ($(TOP),ksl_triple_top)
GLS_TEST    := triple_smoke
GLS_DEFINES := -DKSL_TRIPLE
GLS_RUN      = $(MAKE) -C dv test-triple BUILD=$(GLS_DIR) TRIPLE_RTL_F=$(GLS_DIR)/netlist.f \
               TRIPLE_SV=$(abspath dv/gls/ksl_gls_dpi.sv) TRIPLE_LIST=$(GLS_DIR)/tests.list \
               TRIPLE_FLAGS='$(GLS_FLAGS)'
else ifeq ($(CONFIG),split)
GLS_TEST    := split_mode_after_reset
GLS_DEFINES := -DKSL_SPLIT_LOCK
GLS_RUN      = $(MAKE) -C dv test-split BUILD=$(GLS_DIR) SPLIT_RTL_F=$(GLS_DIR)/netlist.f \
               TB_SV=$(abspath dv/gls/ksl_gls_dpi.sv) SPLIT_LIST=$(GLS_DIR)/tests.list \
               VERILATOR_FLAGS='$(GLS_FLAGS)'
else
GLS_TEST    := top_r10_rollback_time
GLS_DEFINES :=
GLS_RUN      = $(MAKE) -C dv test-top BUILD=$(GLS_DIR) RTL_F=$(GLS_DIR)/netlist.f \
               TB_SV=$(abspath dv/gls/ksl_gls_dpi.sv) TEST_LIST=$(GLS_DIR)/tests.list \
               VERILATOR_FLAGS='$(GLS_FLAGS)'
endif

gls:
	$(call run_builds,gls-build,$(SELECTED),$(BUILD_ABS)/gls,^(PASS|FAIL) +gls )

# The harness does not rebuild its model when the netlist changes, so every
# run starts from an empty folder.
gls-build:
	test -f $(GLS_NETLIST)
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)
	NETLIST=$(GLS_NETLIST) OUTPUT=$(GLS_DIR)/netlist_flat.v TOP=$(TOP) \
	  yosys -q -l $(GLS_DIR)/netlist.log -c dv/gls/gls_netlist.tcl
	printf '%s\n' $(GLS_DIR)/netlist_flat.v rtl/sim/RM_IHPSG13_1P_64x64_c2_bm_bist.v > $(GLS_DIR)/netlist.f
	echo $(GLS_TEST) > $(GLS_DIR)/tests.list
	$(GLS_RUN)
	iverilog -g2012 -gno-specify $(GLS_DEFINES) -I rtl/include -o $(GLS_DIR)/reset.vvp \
	  dv/gls/ksl_gls_reset_tb.v $(GLS_NETLIST) rtl/sim/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
	  $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_CELLS)/sg13g2_udp.v > $(GLS_DIR)/iverilog.log 2>&1
	vvp -n $(GLS_DIR)/reset.vvp | tee $(GLS_DIR)/reset.log
	grep -q '^PASS gate-level reset' $(GLS_DIR)/reset.log
ifeq ($(CONFIG),split)
	vvp -n $(GLS_DIR)/reset.vvp +split_lock=0 | tee $(GLS_DIR)/reset_lock.log
	grep -q '^PASS gate-level reset' $(GLS_DIR)/reset_lock.log
endif
	@echo "PASS  gls $(PNR_NAME): $(GLS_TEST) and reset from X on $(GLS_NETLIST)"

clean:
	rm -rf $(BUILD)
