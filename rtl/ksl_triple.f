+incdir+rtl/include
rtl/ksl_sync.v
rtl/ksl_clock_gate.v
rtl/ksl_ram_sp.v
rtl/ksl_secded_enc.v
rtl/ksl_secded_dec.v
rtl/ksl_fanout.v
rtl/ksl_voter.v
rtl/ksl_gate_fifo.v
rtl/ksl_gate_skid.v
rtl/ksl_gate_fetch.v
rtl/ksl_gate_hold.v
rtl/ksl_gate_reads.v
rtl/ksl_commit_gate.v
rtl/ksl_shadow_store.v
rtl/ksl_shadow_commit.v
rtl/ksl_shadow.v
rtl/ksl_voter_restore.v
rtl/ksl_alarm_leaf.v
rtl/ksl_alarm_router.v
rtl/ksl_alarm_tree.v
rtl/ksl_fault_collector.v
rtl/ksl_selftest.v
rtl/ksl_config_regs.v
rtl/ksl_config.v
rtl/ksl_triple_top.v
