# =============================================================================
# Makefile : lint, test, elab, coverage, model and synth
# =============================================================================
BUILD      ?= build
BUILD_ABS  := $(abspath $(BUILD))
DUAL_F     := rtl/ksl_dual.f
TRIPLE_F   := rtl/ksl_triple.f
SVA_F      := rtl/ksl_sva.f
SVA3_F     := rtl/ksl_sva_triple.f
SIM_F      := rtl/ksl_sim.f
WAIVERS    := rtl/lint/ksl_waivers.vlt

.PHONY: all lint elab test test-unit test-top coverage mutants model formal synth clean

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
# Synthesis of the dual build
# -----------------------------------------------------------------------------
synth:
	mkdir -p $(BUILD_ABS)/syn
	BUILD=$(BUILD_ABS)/syn yosys -l $(BUILD_ABS)/syn/synth.log -c syn/synth.tcl
	BUILD=$(BUILD_ABS)/syn sta -exit syn/sta.tcl | tee $(BUILD_ABS)/syn/sta.log

clean:
	rm -rf $(BUILD)
