# =============================================================================
# triple.mk : triple-build testbench, random tests and upset campaign
# =============================================================================
# Included by the verification Makefile after model.mk.

TRIPLE_RTL_F    ?= rtl/ksl_triple.f rtl/ksl_sim.f rtl/ksl_sva_triple.f
TRIPLE_DIR      := $(abspath $(BUILD))/triple
TRIPLE_BIN      := $(TRIPLE_DIR)/Vksl_triple_top
TRIPLE_TB       := $(addprefix $(abspath $(TB_DIR))/,ksl_triple_tests.cc ksl_triple_tests_ports.cc ksl_triple_tests_errors.cc ksl_triple_tests_config.cc \
                   ksl_triple_tests_majority.cc ksl_triple_tests_escalate.cc ksl_triple_tests_resume.cc ksl_triple_harness.cc \
                   ksl_triple_probe.cc ksl_triple_traffic.cc ksl_traffic_core.cc ksl_core.cc ksl_trace.cc ksl_system.cc) \
                   $(addprefix $(abspath model)/,ksl_ref_model.cpp ksl_scoreboard.cpp ksl_triple_bench.cpp)
TRIPLE_SV       := $(abspath $(TB_DIR))/ksl_collector_probe.sv $(sort $(wildcard $(abspath faults/triple)/*.sv))
ifeq ($(COVERAGE),1)
TRIPLE_TB       += $(abspath $(TB_DIR))/ksl_coverage.cc
TRIPLE_SV       += $(abspath $(TB_DIR))/ksl_coverage_dump.sv
endif
TRIPLE_LIST     ?= $(TB_DIR)/triple_tests.list
TRIPLE_FLAGS     = $(subst --top-module ksl_dual_top,--top-module ksl_triple_top,$(VERILATOR_FLAGS))

# -----------------------------------------------------------------------------
# Directed tests
# -----------------------------------------------------------------------------
.PHONY: triple test-triple
triple: $(TRIPLE_BIN)

$(TRIPLE_BIN): $(TRIPLE_TB) $(TB_HEADERS) $(TRIPLE_SV) $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/include/*.vh) $(wildcard $(addprefix $(ROOT)/,$(TRIPLE_RTL_F)))
	@mkdir -p $(TRIPLE_DIR)
	cd $(ROOT) && $(VERILATOR) $(TRIPLE_FLAGS) $(addprefix -f ,$(TRIPLE_RTL_F)) $(TRIPLE_SV) --Mdir $(TRIPLE_DIR) \
	    -o Vksl_triple_top $(TRIPLE_TB) > $(TRIPLE_DIR)/verilator.log 2>&1 || (tail -n 40 $(TRIPLE_DIR)/verilator.log; exit 1)

test-triple: $(TRIPLE_BIN) progs
	$(call COV_RUN,test-triple) $(TRIPLE_BIN) --progs=$(abspath $(PROG_OUT)) --list=$(TRIPLE_LIST) +verilator+rand+reset+2 +verilator+seed+$(TEST_SEED) \
	    | tee $(abspath $(BUILD))/test-triple.log; test $${PIPESTATUS[0]} -eq 0

# -----------------------------------------------------------------------------
# Random tests and upset campaign
# -----------------------------------------------------------------------------
# Both link the harness objects of the directed-test build, without its runner.
TRIPLE_CAMPAIGN_SEEDS  ?= 201 202 203 204
TRIPLE_CAMPAIGN_BLOCKS ?= 12
TRIPLE_CAMPAIGN_PROGS  := $(foreach s,$(TRIPLE_CAMPAIGN_SEEDS),$(MODEL_PROGS)/tcamp_$(s))
TRIPLE_RANDOM_SEEDS    ?= 1 2 3 4
TRIPLE_RANDOM_PROGS    := $(foreach s,$(TRIPLE_RANDOM_SEEDS),$(MODEL_PROGS)/rand_$(s))
TRIPLE_UPSETS          ?= 10000
TRIPLE_UPSET_JOBS      ?= $(shell nproc)
TRIPLE_MODEL_FLAGS     := $(subst -I$(TOP_DIR),-I$(TRIPLE_DIR),$(MODEL_TOP_FLAGS)) -I$(abspath $(TB_DIR))
TRIPLE_LINK            := $(addprefix $(TRIPLE_DIR)/,ksl_triple_harness.o ksl_triple_probe.o ksl_core.o ksl_trace.o \
                          ksl_system.o verilated.o verilated_dpi.o verilated_threads.o $(COV_OBJECTS) Vksl_triple_top__ALL.a) -lpthread -latomic

$(MODEL_PROGS)/tcamp_%.S: $(MODEL_BUILD)/ksl_random_program
	@mkdir -p $(@D)
	$< $* $(TRIPLE_CAMPAIGN_BLOCKS) > $@

$(MODEL_BUILD)/ksl_triple_%.o: $(MODEL_DIR)/ksl_triple_%.cpp $(MODEL_HEADERS) $(TB_HEADERS) $(TRIPLE_BIN)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(TRIPLE_MODEL_FLAGS) -c $< -o $@

$(MODEL_BUILD)/ksl_triple_random: $(MODEL_BUILD)/ksl_triple_random.o $(MODEL_BUILD)/ksl_triple_bench.o $(MODEL_OBJECTS) $(TRIPLE_BIN)
	$(MODEL_CXX) $(TRIPLE_MODEL_FLAGS) $(filter %.o,$^) $(TRIPLE_LINK) -o $@

$(MODEL_BUILD)/ksl_triple_upset_campaign: $(MODEL_BUILD)/ksl_triple_upset_campaign.o $(MODEL_BUILD)/ksl_triple_bench.o $(MODEL_OBJECTS) $(TRIPLE_BIN)
	$(MODEL_CXX) $(TRIPLE_MODEL_FLAGS) $(filter %.o,$^) $(TRIPLE_LINK) -o $@

.PHONY: triple-random triple-upset-campaign
triple-random: $(MODEL_BUILD)/ksl_triple_random $(foreach p,$(TRIPLE_RANDOM_PROGS),$(p).elf $(p).sym $(p).log)
	$(call COV_RUN,triple-random) $(MODEL_BUILD)/ksl_triple_random --progs=$(MODEL_PROGS) $(notdir $(TRIPLE_RANDOM_PROGS)) +verilator+rand+reset+2 \
	    | tee $(abspath $(MODEL_BUILD))/triple-random.log; test $${PIPESTATUS[0]} -eq 0

triple-upset-campaign: $(MODEL_BUILD)/ksl_triple_upset_campaign $(foreach p,$(TRIPLE_CAMPAIGN_PROGS),$(p).elf $(p).sym $(p).log)
	$(MODEL_BUILD)/ksl_triple_upset_campaign --progs=$(MODEL_PROGS) --upsets=$(TRIPLE_UPSETS) --jobs=$(TRIPLE_UPSET_JOBS) \
	    --target="make -C dv triple-upset-campaign" $(notdir $(TRIPLE_CAMPAIGN_PROGS)) +verilator+rand+reset+2 \
	    | tee $(abspath $(MODEL_BUILD))/triple-upset-campaign.log; test $${PIPESTATUS[0]} -eq 0

# -----------------------------------------------------------------------------
# Planted stand-in faults
# -----------------------------------------------------------------------------
# Each must make its test fail with the contract check's report.
.PHONY: triple-plants
triple-plants: $(TRIPLE_BIN) progs
	$(TB_DIR)/ksl_triple_plants.sh $(abspath $(BUILD))
