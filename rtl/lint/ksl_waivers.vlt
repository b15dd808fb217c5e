// =============================================================================
// ksl_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The alarm network and the self-test land later, so the top leaves the
// alarm pins, the loopback port and the self-test hit flag unread.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*alarm_i*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*fc_alarm_ack*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*fc_loopback*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cmp_st_hit*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cfg_selftest_period*"

// Status nets kept for debug visibility at the top; nothing reads them yet.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cmp_mm_multi*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*sh_commit_pc*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*sh_commit_count*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*fan_nmi_pending*"

// Only CTRL bits 0, 1 and 3 have a consumer in the dual build.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cfg_ctrl*"
