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

.PHONY: all lint elab test test-unit test-top coverage mutants model formal synth synth-units area pnr pnr-check pnr-latency pnr-clean gls clean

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
# Synthesis of one build
# -----------------------------------------------------------------------------
# No output may depend combinationally on an input, so the run fails when
# io_paths.txt lists a path. CONFIG=split synthesizes the split-lock
# configuration of the dual top. The last step checks the flat cell count
# against the build's target.
CONFIG    ?=
PDK_CHECK := test -d "$$PDK_ROOT/ihp-sg13g2/libs.ref" || \
             { echo "PDK_ROOT must name the PDK folder holding ihp-sg13g2 (PDK_ROOT='$$PDK_ROOT')"; exit 1; }

synth:
	@$(PDK_CHECK)
	mkdir -p $(BUILD_ABS)/syn
	BUILD=$(BUILD_ABS)/syn CONFIG=$(CONFIG) yosys -l $(BUILD_ABS)/syn/synth.log -c syn/synth.tcl
	BUILD=$(BUILD_ABS)/syn sta -exit syn/sta.tcl > $(BUILD_ABS)/syn/sta.log 2>&1; \
	  status=$$?; cat $(BUILD_ABS)/syn/sta.log; exit $$status
	BUILD=$(BUILD_ABS)/syn yosys -q -l $(BUILD_ABS)/syn/io_paths.log -c syn/io_paths.tcl
	@if [ -s $(BUILD_ABS)/syn/io_paths.txt ]; then cat $(BUILD_ABS)/syn/io_paths.txt; \
	  echo "combinational input-to-output paths found"; exit 1; fi
	scripts/check_area.py $(BUILD_ABS)/syn/stat.txt $(TOP) $(CONFIG)

# Cells of each unit by function, from the hierarchy-kept netlist of the last
# make synth of the same BUILD and TOP
synth-units:
	scripts/unit_cells.py $(BUILD_ABS)/syn/units.json $(TOP)

# -----------------------------------------------------------------------------
# Area of the dual and triple builds
# -----------------------------------------------------------------------------
# Both syntheses run at once, each in its own folder with its own log, and
# the target fails if either fails.
AREA_DIR = $(BUILD_ABS)/area/$(1)

area:
	@$(PDK_CHECK)
	@mkdir -p $(call AREA_DIR,ksl_dual_top) $(call AREA_DIR,ksl_triple_top)
	@$(MAKE) --no-print-directory synth TOP=ksl_dual_top CONFIG= BUILD=$(call AREA_DIR,ksl_dual_top) \
	  > $(call AREA_DIR,ksl_dual_top)/synth.out 2>&1 & dual_pid=$$!; \
	$(MAKE) --no-print-directory synth TOP=ksl_triple_top CONFIG= BUILD=$(call AREA_DIR,ksl_triple_top) \
	  > $(call AREA_DIR,ksl_triple_top)/synth.out 2>&1 & triple_pid=$$!; \
	wait $$dual_pid; dual=$$?; wait $$triple_pid; triple=$$?; \
	grep -h -E '^(PASS|FAIL) +area ' $(call AREA_DIR,ksl_dual_top)/synth.out $(call AREA_DIR,ksl_triple_top)/synth.out; \
	test $$dual -eq 0 || echo "make synth TOP=ksl_dual_top failed, see $(call AREA_DIR,ksl_dual_top)/synth.out"; \
	test $$triple -eq 0 || echo "make synth TOP=ksl_triple_top failed, see $(call AREA_DIR,ksl_triple_top)/synth.out"; \
	test $$dual -eq 0 -a $$triple -eq 0

# -----------------------------------------------------------------------------
# Layout with the OpenROAD flow, outside CI
# -----------------------------------------------------------------------------
# The flow writes into a folder beside the clone, set by PNR_HOME, and keeps
# the builds apart by name: ksl_dual_top, ksl_dual_split for CONFIG=split and
# ksl_triple_top. Each build can also have a folder of its own, which
# pnr-check then takes from DUAL_PNR_HOME, SPLIT_PNR_HOME and
# TRIPLE_PNR_HOME. A run that stopped is taken up again by the same command.
TOP             ?= ksl_dual_top
PNR_HOME        ?= ../$(notdir $(CURDIR))-runs
PNR_ABS         := $(abspath $(PNR_HOME))
DUAL_PNR_HOME   ?= $(PNR_HOME)
SPLIT_PNR_HOME  ?= $(PNR_HOME)
TRIPLE_PNR_HOME ?= $(PNR_HOME)
NUM_CORES       ?= 4
PNR_NAME        := $(if $(filter split,$(CONFIG)),ksl_dual_split,$(TOP))
PNR_FLOW        := $(MAKE) -C $(PNR_ABS) -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_ABS) \
                   TOP=$(TOP) CONFIG=$(CONFIG) NUM_CORES=$(NUM_CORES)

pnr:
	mkdir -p $(PNR_ABS)
	$(PNR_FLOW)
	scripts/check_pnr.py $(PNR_ABS) $(TOP) $(PNR_NAME)

pnr-check:
	scripts/check_pnr.py $(abspath $(DUAL_PNR_HOME)) ksl_dual_top; dual=$$?; \
	scripts/check_pnr.py $(abspath $(SPLIT_PNR_HOME)) ksl_dual_top ksl_dual_split; split=$$?; \
	scripts/check_pnr.py $(abspath $(TRIPLE_PNR_HOME)) ksl_triple_top; triple=$$?; \
	test $$dual -eq 0 -a $$split -eq 0 -a $$triple -eq 0

# Mean clock latency at the registers per corner after the clock tree, for
# the insertion delays in ksl.sdc.
pnr-latency:
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/clock_latency.tcl) RUN_LOG_NAME_STEM=4_clock_latency

pnr-clean:
	$(PNR_FLOW) clean_all

# -----------------------------------------------------------------------------
# Gate-level checks of the routed netlist from PNR_HOME
# -----------------------------------------------------------------------------
# The Verilator netlist keeps the SRAM model and runs one top-level test of
# the build. Icarus starts the netlist from unknown values with the cell
# models and no timing, and checks that the control outputs leave reset known.
# The split-lock configuration takes the reset check twice, with the mode
# strap high and low. Another netlist of the same build, such as the flow's
# 1_2_yosys.v or the netlist of make synth, can be given as GLS_NETLIST.
GLS_DIR     := $(BUILD_ABS)/gls/$(PNR_NAME)
GLS_NETLIST ?= $(PNR_ABS)/results/ihp-sg13g2/$(PNR_NAME)/base/6_final.v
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
	test -f $(GLS_NETLIST)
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

clean:
	rm -rf $(BUILD)
