+define+KSL_SVA_TOP
rtl/sva/ksl_fanout_sva.sv
rtl/sva/ksl_compare_sva.sv
rtl/sva/ksl_commit_gate_sva.sv
rtl/sva/ksl_io_log_sva.sv
rtl/sva/ksl_shadow_sva.sv
rtl/sva/ksl_rollback_sva.sv
rtl/sva/ksl_alarm_sva.sv
rtl/sva/ksl_fault_collector_sva.sv
rtl/sva/ksl_selftest_sva.sv
rtl/sva/ksl_config_sva.sv
rtl/sva/ksl_cover_sva.sv
rtl/sva/ksl_core_reset_sva.sv
rtl/sva/ksl_halt_ready_sva.sv
