# =============================================================================
# model.mk : reference model, self-check, random and upset tests
# =============================================================================
# Included by the verification Makefile from the dv folder.

MODEL_DIR      ?= model
MODEL_BUILD    ?= $(BUILD)/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
OBJCOPY        ?= riscv64-unknown-elf-objcopy
SPIKE          ?= spike
RAM_BASE       ?= 0x80000000
RAM_SIZE       ?= 0x10000
SPIKE_LOG_FLAGS ?= -l --log-commits
PROG_ELFS      ?= $(foreach p,$(PROGRAMS),$(PROG_OUT)/$(p).elf)
MODEL_PLUGIN   ?= $(PROG_OUT)/ksl_spike_device.so

MODEL_SOURCES  := ksl_ref_model.cpp ksl_scoreboard.cpp ksl_device_replay.cpp
MODEL_HEADERS  := $(wildcard $(MODEL_DIR)/*.h) tb/ksl_devices.h
MODEL_OBJECTS  := $(addprefix $(MODEL_BUILD)/,$(MODEL_SOURCES:.cpp=.o))

# -----------------------------------------------------------------------------
# Model library and self-check
# -----------------------------------------------------------------------------
$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD)/ksl_model_selfcheck: $(MODEL_OBJECTS) $(MODEL_BUILD)/ksl_model_selfcheck.o
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

.PHONY: model model-selfcheck
model: $(MODEL_BUILD)/ksl_model_selfcheck

# Runs Spike again on every program with the whole RAM dumped at exit, and
# compares the model's image and device order against that run.
model-selfcheck: $(MODEL_BUILD)/ksl_model_selfcheck $(PROG_ELFS) $(PROG_ELFS:.elf=.log) $(MODEL_PLUGIN)
	@mkdir -p $(MODEL_BUILD)/selfcheck
	$(MODEL_BUILD)/ksl_model_selfcheck --spike=$(SPIKE) --objcopy=$(OBJCOPY) \
	    --spike-flags="$(SPIKE_FLAGS)" --work=$(MODEL_BUILD)/selfcheck \
	    --ram-base=$(RAM_BASE) --ram-size=$(RAM_SIZE) $(PROG_ELFS)

# -----------------------------------------------------------------------------
# Random programs
# -----------------------------------------------------------------------------
RANDOM_SEEDS    ?= 1 2 3 4 5 6 7 8
CAMPAIGN_SEEDS  ?= 101 102 103 104
RANDOM_BLOCKS   ?= 150
CAMPAIGN_BLOCKS ?= 40
MODEL_PROGS     := $(abspath $(MODEL_BUILD))/progs
RANDOM_PROGS    := $(foreach s,$(RANDOM_SEEDS),$(MODEL_PROGS)/rand_$(s))
CAMPAIGN_PROGS  := $(foreach s,$(CAMPAIGN_SEEDS),$(MODEL_PROGS)/camp_$(s))

$(MODEL_BUILD)/ksl_random_program: $(MODEL_DIR)/ksl_random_program.cpp
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< -o $@

$(MODEL_PROGS)/rand_%.S: $(MODEL_BUILD)/ksl_random_program
	@mkdir -p $(@D)
	$< $* $(RANDOM_BLOCKS) > $@

$(MODEL_PROGS)/camp_%.S: $(MODEL_BUILD)/ksl_random_program
	@mkdir -p $(@D)
	$< $* $(CAMPAIGN_BLOCKS) > $@

$(MODEL_PROGS)/%.elf: $(MODEL_PROGS)/%.S $(CASES_DIR)/crt.S $(CASES_DIR)/ksl_test.h $(CASES_DIR)/ksl_link.ld
	$(RISCV_CC) $(PROG_FLAGS) $(CASES_DIR)/crt.S $< -o $@

$(MODEL_PROGS)/%.sym: $(MODEL_PROGS)/%.elf
	$(RISCV_NM) $< > $@

$(MODEL_PROGS)/%.log: $(MODEL_PROGS)/%.elf $(PROG_OUT)/ksl_spike_device.so
	timeout 120 $(SPIKE) $(SPIKE_FLAGS) $(SPIKE_LOG_FLAGS) $< > $@.tmp 2>&1
	grep -q "core   0: 3 " $@.tmp
	mv $@.tmp $@

.PHONY: model-progs
model-progs: $(foreach p,$(RANDOM_PROGS) $(CAMPAIGN_PROGS),$(p).elf $(p).sym $(p).log)

# -----------------------------------------------------------------------------
# Top-level random and upset tests
# -----------------------------------------------------------------------------
# Both link the harness objects and the design model that the top build made.
VERILATOR_ROOT  ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
MODEL_TOP_FLAGS := $(MODEL_CXXFLAGS) -Wno-unused-parameter -faligned-new -I$(TOP_DIR) -isystem $(VERILATOR_ROOT)/include \
                   -isystem $(VERILATOR_ROOT)/include/vltstd -DVM_COVERAGE=0 -DVM_SC=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 \
                   -DVM_TRACE_VCD=0
MODEL_TOP_LINK  := $(addprefix $(TOP_DIR)/,ksl_harness.o ksl_core.o ksl_trace.o ksl_system.o ksl_probe.o \
                   verilated.o verilated_dpi.o verilated_threads.o $(COV_OBJECTS) Vksl_dual_top__ALL.a) -lpthread -latomic
MODEL_RANDOM    := $(MODEL_BUILD)/ksl_top_random
MODEL_CAMPAIGN  := $(MODEL_BUILD)/ksl_top_upset_campaign
UPSETS          ?= 10000
UPSET_JOBS      ?= $(shell nproc)

$(MODEL_BUILD)/ksl_bench.o $(MODEL_BUILD)/ksl_alarm_traffic.o: $(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS) $(TB_HEADERS) $(TOP_BIN)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_TOP_FLAGS) -c $< -o $@

$(MODEL_BUILD)/ksl_top_%.o: $(MODEL_DIR)/ksl_top_%.cpp $(MODEL_HEADERS) $(TB_HEADERS) $(TOP_BIN)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_TOP_FLAGS) -c $< -o $@

$(MODEL_BUILD)/ksl_top_%: $(MODEL_BUILD)/ksl_top_%.o $(MODEL_BUILD)/ksl_bench.o $(MODEL_BUILD)/ksl_alarm_traffic.o $(MODEL_OBJECTS) $(TOP_BIN)
	$(MODEL_CXX) $(MODEL_TOP_FLAGS) $(filter %.o,$^) $(MODEL_TOP_LINK) -o $@

.PHONY: top-random top-upset-campaign
top-random: $(MODEL_RANDOM) $(foreach p,$(RANDOM_PROGS),$(p).elf $(p).sym $(p).log)
	$(call COV_RUN,top-random) $(MODEL_RANDOM) --progs=$(MODEL_PROGS) --seeds=$(words $(RANDOM_SEEDS)) --first-seed=$(firstword $(RANDOM_SEEDS)) \
	    +verilator+rand+reset+2 | tee $(abspath $(MODEL_BUILD))/top-random.log; test $${PIPESTATUS[0]} -eq 0

top-upset-campaign: $(MODEL_CAMPAIGN) $(foreach p,$(CAMPAIGN_PROGS),$(p).elf $(p).sym $(p).log)
	$(MODEL_CAMPAIGN) --progs=$(MODEL_PROGS) --upsets=$(UPSETS) --jobs=$(UPSET_JOBS) \
	    --target="make -C dv top-upset-campaign UPSETS=$(UPSETS)" $(notdir $(CAMPAIGN_PROGS)) \
	    +verilator+rand+reset+2 | tee $(abspath $(MODEL_BUILD))/top-upset-campaign.log; test $${PIPESTATUS[0]} -eq 0
