# ============================================================================
# Makefile : test programs, Spike logs and top-level testbench
# ============================================================================

BUILD      ?= build
ROOT       := $(abspath ..)
CASES_DIR  := tests/cases
TB_DIR     := tb

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
RISCV_CC   ?= riscv64-unknown-elf-gcc
RISCV_NM   ?= riscv64-unknown-elf-nm
RISCV_DUMP ?= riscv64-unknown-elf-objdump
SPIKE      ?= spike
VERILATOR  ?= verilator
PYTHON     ?= python3
SHELL      := /bin/bash

# The Spike wheel carries its headers; the plugin must match its C++ ABI.
SPIKE_DATA  = $(shell $(PYTHON) -c 'import riscv, os; print(os.path.join(os.path.dirname(riscv.__file__), "data"))')
PLUGIN_ABI  = -D_GLIBCXX_USE_CXX11_ABI=0

ARCH_FLAGS  = -march=rv32imc_zicsr_zifencei -mabi=ilp32
PROG_FLAGS  = $(ARCH_FLAGS) -nostdlib -nostartfiles -static -I$(CASES_DIR) -T $(CASES_DIR)/ksl_link.ld
RAM_BASE    = 0x80000000
RAM_SIZE    = 0x10000
SPIKE_FLAGS = --isa=rv32imc_xkslirqen --priv=m -m$(RAM_BASE):$(RAM_SIZE) \
              --extlib=$(abspath $(BUILD))/progs/ksl_spike_device.so --device=ksl_device
SPIKE_LOG_FLAGS = -l --log-commits --instructions=2000000

PROGRAMS   := arith ldst device trap irq smc protocol irqlines stream fetch_store replay_x0 fetch_age log_depth load_err log_frozen resume_mask
PROG_OUT   := $(BUILD)/progs
PROG_ELFS  := $(foreach p,$(PROGRAMS),$(PROG_OUT)/$(p).elf)

# ----------------------------------------------------------------------------
# Programs and Spike logs
# ----------------------------------------------------------------------------
.PHONY: progs
.SECONDARY:
progs: $(foreach p,$(PROGRAMS),$(PROG_OUT)/$(p).elf $(PROG_OUT)/$(p).log $(PROG_OUT)/$(p).sym $(PROG_OUT)/$(p).dump)

$(PROG_OUT)/ksl_spike_device.so: $(TB_DIR)/ksl_spike_device.cc $(TB_DIR)/ksl_devices.h
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -fPIC -shared $(PLUGIN_ABI) -I$(SPIKE_DATA)/include -I$(TB_DIR) $< -o $@

$(PROG_OUT)/%.elf: $(CASES_DIR)/%.S $(CASES_DIR)/crt.S $(CASES_DIR)/ksl_test.h $(CASES_DIR)/ksl_link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(PROG_FLAGS) $(CASES_DIR)/crt.S $< -o $@

$(PROG_OUT)/%.sym: $(PROG_OUT)/%.elf
	$(RISCV_NM) $< > $@

$(PROG_OUT)/%.dump: $(PROG_OUT)/%.elf
	$(RISCV_DUMP) -d $< > $@

# Spike stops on the HTIF write; a time-out or a missing exit is an error.
$(PROG_OUT)/%.log: $(PROG_OUT)/%.elf $(PROG_OUT)/ksl_spike_device.so
	timeout 120 $(SPIKE) $(SPIKE_FLAGS) $(SPIKE_LOG_FLAGS) $< > $@.tmp 2>&1
	grep -q "core   0: 3 " $@.tmp
	mv $@.tmp $@

# ----------------------------------------------------------------------------
# Top-level testbench
# ----------------------------------------------------------------------------
# Verilator reads the file lists from the repository root, where their paths start.
# The design list is joined by the SRAM simulation model and the bound checkers.
RTL_F      ?= rtl/ksl_dual.f rtl/ksl_sim.f rtl/ksl_sva.f
TOP_DIR    := $(abspath $(BUILD))/top
TOP_BIN    := $(TOP_DIR)/Vksl_dual_top
TB_SOURCES := $(addprefix $(abspath $(TB_DIR))/,ksl_main.cc ksl_tests.cc ksl_harness.cc ksl_core.cc ksl_trace.cc ksl_system.cc \
              ksl_probe.cc ksl_tests_alarm.cc ksl_tests_selftest.cc ksl_tests_fetchbound.cc ksl_traffic.cc ksl_tests_rate.cc \
              ksl_tests_replay.cc ksl_tests_load_err.cc ksl_tests_log_frozen.cc ksl_model_check.cc ksl_tests_sequencer.cc \
              ksl_tests_fault_report.cc \
              ksl_tests_resume_freeze.cc ksl_tests_reset_response.cc ksl_tests_escalate_resume.cc \
              ksl_tests_resume_causes.cc) \
              $(abspath model)/ksl_ref_model.cpp $(abspath model)/ksl_scoreboard.cpp
# Test-only SystemVerilog: the collector probe and the faults that tests switch on by plusarg
TB_SV      := $(abspath $(TB_DIR))/ksl_collector_probe.sv $(sort $(wildcard $(abspath faults)/*.sv))
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) model/ksl_ref_model.h model/ksl_scoreboard.h model/ksl_output_compare.h \
              model/ksl_system_observe.h
TEST_LIST  ?= $(TB_DIR)/top_tests.list
TEST_SEED  ?= 1

# The NMI vector is the shared trap handler of the test programs and the reset vector their start
# (ksl_link.ld).
VERILATOR_FLAGS = --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
                  --top-module ksl_dual_top -GNMI_VECTOR=32\'h80000100 -GRESET_VECTOR=32\'h80000000 \
                  -CFLAGS "-O2 -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath model)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

# Coverage of lines, branches and cover points, shared with the tests: the
# models are built instrumented, and a run writes its data only when
# COVERAGE_DIR is set (COV_RUN, with the folder of one step).
COVERAGE     ?= 0
COVERAGE_DIR ?=
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-line --coverage-user
TB_SV           += $(abspath $(TB_DIR))/ksl_coverage_dump.sv
TB_SOURCES      += $(abspath $(TB_DIR))/ksl_coverage.cc
COV_OBJECTS     := ksl_coverage.o verilated_cov.o
endif
COV_RUN = $(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR)/$(1) && KSL_COVERAGE_DIR=$(COVERAGE_DIR)/$(1))

.PHONY: top test-top
top: $(TOP_BIN)

$(TOP_BIN): $(TB_SOURCES) $(TB_HEADERS) $(TB_SV) $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/include/*.vh) $(wildcard $(addprefix $(ROOT)/,$(RTL_F)))
	@mkdir -p $(TOP_DIR)
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) $(addprefix -f ,$(RTL_F)) $(TB_SV) --Mdir $(TOP_DIR) -o Vksl_dual_top $(TB_SOURCES) \
	    > $(TOP_DIR)/verilator.log 2>&1 || (tail -n 40 $(TOP_DIR)/verilator.log; exit 1)

# Every run is seeded, including the random initial state of the design.
test-top: $(TOP_BIN) progs
	$(call COV_RUN,test-top) $(TOP_BIN) --progs=$(abspath $(PROG_OUT)) --list=$(TEST_LIST) +verilator+rand+reset+2 +verilator+seed+$(TEST_SEED) \
	    | tee $(abspath $(BUILD))/test-top.log; test $${PIPESTATUS[0]} -eq 0


# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
.PHONY: unit
unit:
	$(MAKE) -C unit unit BUILD=$(abspath $(BUILD))/unit

# ----------------------------------------------------------------------------
# Reference model, random and upset tests
# ----------------------------------------------------------------------------
-include model/model.mk

# ----------------------------------------------------------------------------
# Campaign program of the directed hang test
# ----------------------------------------------------------------------------
# Generated by the campaign's generator with the campaign's seed and length.
HANG_PROGRAM := camp_101
progs: $(addprefix $(PROG_OUT)/$(HANG_PROGRAM),.elf .log .sym .dump)

$(PROG_OUT)/camp_%.S: $(MODEL_BUILD)/ksl_random_program
	@mkdir -p $(@D)
	$< $* $(CAMPAIGN_BLOCKS) > $@

$(PROG_OUT)/camp_%.elf: $(PROG_OUT)/camp_%.S $(CASES_DIR)/crt.S $(CASES_DIR)/ksl_test.h $(CASES_DIR)/ksl_link.ld
	$(RISCV_CC) $(PROG_FLAGS) $(CASES_DIR)/crt.S $< -o $@

# ----------------------------------------------------------------------------
# Triple build
# ----------------------------------------------------------------------------
-include model/triple.mk

# ----------------------------------------------------------------------------
# Split-lock configuration
# ----------------------------------------------------------------------------
-include model/split.mk
