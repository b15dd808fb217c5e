# =============================================================================
# Makefile : unit testbenches of the hardest units
# =============================================================================
BUILD      ?= build
ROOT       ?= ../..
VERILATOR  ?= verilator
SEED       ?= 1
TIMEOUT    ?= 300

BUILD_ABS  := $(abspath $(BUILD))
ROOT_ABS   := $(abspath $(ROOT))
COMMON     := $(abspath common)

# -----------------------------------------------------------------------------
# Units, tops and tests
# -----------------------------------------------------------------------------
UNITS            := compare gate log shadow collector config config_split fanout rollback \
                    router_level1 router_through router_buffered router_root tree selftest selftest3 voter skid \
                    restore split_port
ROUTER_UNITS     := router_level1 router_through router_buffered router_root

TOP_compare      := ksl_compare
TOP_gate         := ksl_commit_gate
TOP_log          := ksl_io_log
TOP_shadow       := ksl_shadow
TOP_collector    := ksl_fault_collector
TOP_config       := ksl_config
TOP_config_split := ksl_config
TOP_fanout       := ksl_fanout
TOP_rollback     := ksl_rollback
TOP_selftest     := ksl_selftest
TOP_selftest3    := ksl_selftest
TOP_voter        := ksl_voter
TOP_skid         := ksl_gate_skid
TOP_restore      := ksl_voter_restore
TOP_tree         := ksl_alarm_tree
TOP_split_port   := ksl_split_port

TESTS_compare    := compare_basic compare_r9_inject compare_flush compare_split
TESTS_gate       := gate_release_rules gate_r4_w_after_aw gate_ld_st_order gate_forwarding \
                    gate_same_id_order gate_device_order gate_freeze_drain gate_fetch_window \
                    gate_fetch_overlap gate_random gate_seq_window gate_committed_held_read \
                    gate_load_rate gate_store_rate gate_split_store gate_r27_aw_full gate_r27_lw_sw \
                    gate_refuse_held_read gate_refuse_hold_full gate_refuse_reads_full gate_fetch_rate \
                    gate_clash gate_refuse_read_queue gate_refuse_bresp_full gate_replay_departure \
                    gate_committed_read_log gate_load_err_reuse \
                    gate_load_err_early_fault gate_load_err_rollback gate_load_err_late \
                    gate_load_err_late_half_range gate_freeze_shown_response gate_freeze_after_resume
TESTS_log        := log_fifo log_replay log_second_rollback log_replay_hold log_resume_mask
TESTS_shadow     := shadow_commit shadow_restore shadow_r2_scrub_race \
                    shadow_r2_scrub_test_words shadow_wq_watermark shadow_st_ecc \
                    shadow_flop_upset shadow_r18_retire_ahead shadow_r18_overflow \
                    shadow_sealed_at_mismatch
TESTS_collector  := collector_reactions collector_capture collector_disabled_and_repeat \
                    collector_watchdog collector_failsafe collector_split collector_info_words
TESTS_config     := config_regs config_key config_integrity config_injection \
                    config_map_changes config_mode_status_dual
TESTS_config_split := config_split_reset config_split_refusals config_split_mode_count \
                    config_split_random
TESTS_fanout     := fanout_delay fanout_split
TESTS_rollback   := rollback_sequence rollback_restart rollback_escalation rollback_restore_timeout \
                    rollback_split rollback_disabled_mismatch
TESTS_router_level1 := router_level1_saturate router_level1_random router_level1_reset \
                    router_level1_heartbeat
TESTS_router_through := router_through_saturate router_through_random router_through_reset
TESTS_router_buffered := router_buffered_saturate router_buffered_random router_buffered_reset
TESTS_router_root := router_root_saturate router_root_random router_root_reset
TESTS_tree       := tree_alarm_sources tree_heartbeat tree_loopback
TESTS_selftest   := selftest_round selftest_period selftest_faults selftest_abort selftest_idle \
                    selftest_reset selftest_wait_bound selftest_split
TESTS_selftest3  := selftest3_round selftest3_faults selftest3_wait_bound
TESTS_voter      := voter_vote voter_nomajority voter_record voter_selftest voter_once \
                    voter_restore voter_reset
TESTS_skid       := skid_rate skid_random
TESTS_restore    := restore_trigger_nomaj restore_nomaj_disabled restore_nomaj_running
TESTS_split_port := split_port_random split_port_core_backpressure split_port_device \
                    split_port_same_address split_port_reset split_port_rate split_port_lock \
                    split_port_mode_change split_port_window_shown_load split_port_window_shown_store \
                    split_port_window_random split_port_reset_open

ALL_TESTS        := $(foreach u,$(UNITS),$(addprefix $(u):,$(TESTS_$(u))))

# Test-only SystemVerilog compiled with a unit
EXTRA_shadow     := shadow/ksl_shadow_upset.sv

# Benches shared by two builds, parameters and triple-build sources
BENCH_selftest3  := selftest/tb_selftest.cpp
PARAMS_selftest3 := -GCOPIES=3 -CFLAGS -DKSL_ST_COPIES=3
BENCH_config_split := config/tb_config.cpp
PARAMS_config_split := -GSPLIT_LOCK=1 -CFLAGS -DKSL_SPLIT_LOCK=1
RTL_voter        := $(ROOT_ABS)/rtl/ksl_voter.v
BENCH_skid       := voter/tb_skid.cpp
RTL_skid         := $(ROOT_ABS)/rtl/ksl_gate_skid.v
SVA_skid         := $(ROOT_ABS)/rtl/sva/ksl_voter_sva.sv
BENCH_restore    := voter/tb_restore.cpp
RTL_restore      := $(ROOT_ABS)/rtl/ksl_voter_restore.v
SVA_restore      := $(ROOT_ABS)/rtl/sva/ksl_voter_sva.sv
SVA_tree         := $(ROOT_ABS)/rtl/sva/ksl_alarm_sva.sv
RTL_split_port   := $(ROOT_ABS)/rtl/ksl_split_port.v

# -----------------------------------------------------------------------------
# Design sources, taken from the file lists of the dual build
# -----------------------------------------------------------------------------
LIST_FILES := $(shell cat $(ROOT_ABS)/rtl/ksl_dual.f $(ROOT_ABS)/rtl/ksl_sim.f 2>/dev/null)
RTL_FILES  := $(addprefix $(ROOT_ABS)/,$(filter-out rtl/ksl_dual_top.v,$(filter %.v,$(LIST_FILES))))

VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
          +incdir+$(ROOT_ABS)/rtl/include -CFLAGS -I$(COMMON) -CFLAGS -std=c++17 \
          -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# Coverage of lines, branches and cover points. A test writes its data only
# when COVERAGE_DIR is set.
COVERAGE     ?= 0
COVERAGE_DIR ?=
ifeq ($(COVERAGE),1)
VFLAGS       += --coverage-line --coverage-user
COV_SOURCES  := $(ROOT_ABS)/rtl/sva/ksl_cover_sva.sv $(ROOT_ABS)/dv/tb/ksl_coverage_dump.sv \
                $(ROOT_ABS)/dv/tb/ksl_coverage.cc
endif

.PHONY: unit build one clean $(addprefix build-,$(UNITS))

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
build: $(addprefix build-,$(UNITS))

define unit_build
build-$(1): $(BUILD_ABS)/$(1)/tb_$(1)

$(BUILD_ABS)/$(1)/tb_$(1): $(or $(BENCH_$(1)),$(1)/tb_$(1).cpp) $(COMMON)/ksl_unit.h $(RTL_FILES) $(RTL_$(1)) $(or $(SVA_$(1)),$(ROOT_ABS)/rtl/sva/$(TOP_$(1))_sva.sv) $(EXTRA_$(1)) $(COV_SOURCES)
	@mkdir -p $(BUILD_ABS)/$(1)
	$(VERILATOR) $(VFLAGS) $(PARAMS_$(1)) --top-module $(TOP_$(1)) -Mdir $(BUILD_ABS)/$(1)/obj \
	  -o $(BUILD_ABS)/$(1)/tb_$(1) $(RTL_FILES) $(RTL_$(1)) $(or $(SVA_$(1)),$(ROOT_ABS)/rtl/sva/$(TOP_$(1))_sva.sv) \
	  $(abspath $(EXTRA_$(1))) $(COV_SOURCES) $(abspath $(or $(BENCH_$(1)),$(1)/tb_$(1).cpp))
endef
$(foreach u,$(filter-out $(ROUTER_UNITS),$(UNITS)),$(eval $(call unit_build,$(u))))

# The router builds share one bench, with the parameters of a level-1 router
# (leaf links, heartbeat), a level-2 router (passed through), a level-3 router
# (registered, labelled and sealed) and the root.
ROUTER_RTL           := $(filter-out $(ROOT_ABS)/rtl/ksl_alarm_router.v,$(RTL_FILES)) $(ROOT_ABS)/rtl/ksl_alarm_router.v
ROUTER_SVA           := $(ROOT_ABS)/rtl/sva/ksl_alarm_sva.sv
router_params         = $(foreach p,INPUTS IN_W SRC_IN LEVEL1 BUFFERED SEAL ROUTER_ID,-G$(p)=$($(p)_$(1)) -CFLAGS -DKSL_ROUTER_$(p)=$($(p)_$(1)))
INPUTS_level1 := 4
IN_W_level1 := 1
SRC_IN_level1 := 0
LEVEL1_level1 := 1
BUFFERED_level1 := 0
SEAL_level1 := 0
ROUTER_ID_level1 := 0
INPUTS_through := 4
IN_W_through := 4
SRC_IN_through := 2
LEVEL1_through := 0
BUFFERED_through := 0
SEAL_through := 0
ROUTER_ID_through := 0
INPUTS_buffered := 4
IN_W_buffered := 6
SRC_IN_buffered := 4
LEVEL1_buffered := 0
BUFFERED_buffered := 1
SEAL_buffered := 1
ROUTER_ID_buffered := 1
INPUTS_root := 2
IN_W_root := 9
SRC_IN_root := 6
LEVEL1_root := 0
BUFFERED_root := 1
SEAL_root := 0
ROUTER_ID_root := 0
PARAMS_router_level1   := $(call router_params,level1)
PARAMS_router_through  := $(call router_params,through)
PARAMS_router_buffered := $(call router_params,buffered)
PARAMS_router_root     := $(call router_params,root)

define router_build
build-$(1): $(BUILD_ABS)/$(1)/tb_$(1)

$(BUILD_ABS)/$(1)/tb_$(1): alarm_router/tb_alarm_router.cpp $(COMMON)/ksl_unit.h $(ROUTER_RTL) $(ROUTER_SVA) $(COV_SOURCES)
	@mkdir -p $(BUILD_ABS)/$(1)
	$(VERILATOR) $(VFLAGS) $(PARAMS_$(1)) --top-module ksl_alarm_router -Mdir $(BUILD_ABS)/$(1)/obj \
	  -o $(BUILD_ABS)/$(1)/tb_$(1) $(ROUTER_RTL) $(ROUTER_SVA) $(COV_SOURCES) $(abspath alarm_router/tb_alarm_router.cpp)
endef
$(foreach u,$(ROUTER_UNITS),$(eval $(call router_build,$(u))))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A unit whose build fails counts every one of its tests as failed.
unit:
	@mkdir -p $(BUILD_ABS); pass=0; fail=0; \
	for u in $(UNITS); do \
	  if $(MAKE) --no-print-directory build-$$u > $(BUILD_ABS)/$$u.build.log 2>&1; then \
	    echo "built $$u"; else echo "BUILD FAILED $$u (see $(BUILD_ABS)/$$u.build.log)"; fi; \
	done; \
	for entry in $(ALL_TESTS); do \
	  u=$${entry%%:*}; t=$${entry#*:}; bin=$(BUILD_ABS)/$$u/tb_$$u; \
	  $(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR)/unit/$$t;) \
	  if [ -x $$bin ] && $(if $(COVERAGE_DIR),KSL_COVERAGE_DIR=$(COVERAGE_DIR)/unit/$$t) timeout $(TIMEOUT) $$bin +test=$$t +seed=$(SEED) \
	       +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(BUILD_ABS)/$$t.log 2>&1; then \
	    pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	  grep -E "^(PASS|FAIL) " $(BUILD_ABS)/$$t.log || echo "FAIL $$t (no result line, see $(BUILD_ABS)/$$t.log)"; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# One test of one unit, used by the mutant runs.
one:
	@test -n "$(UNIT)" -a -n "$(TEST)" || { echo "set UNIT and TEST"; exit 2; }
	@mkdir -p $(BUILD_ABS)
	@$(MAKE) --no-print-directory build-$(UNIT) > $(BUILD_ABS)/$(UNIT).build.log 2>&1 || \
	  { echo "BUILD FAILED $(UNIT)"; exit 3; }
	@$(BUILD_ABS)/$(UNIT)/tb_$(UNIT) +test=$(TEST) +seed=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) $(ARGS)

clean:
	rm -rf $(BUILD_ABS)
