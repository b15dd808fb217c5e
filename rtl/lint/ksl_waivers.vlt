// =============================================================================
// ksl_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The dual build has one checked copy, so the self-test copy number has no
// reader.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*st_inj_copy*"

// Status nets kept for debug visibility at the top; nothing reads them yet.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cmp_mm_multi*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*sh_commit_pc*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*sh_commit_count*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*fan_nmi_pending*"

// Only CTRL bits 0 to 3 have a consumer in the dual build.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_dual_top.v" -match "*cfg_ctrl*"

// Routers above level 1 insert no heartbeat, and the root uses two of its
// four inputs.
lint_off -rule UNUSEDSIGNAL -file "*/ksl_alarm_router.v" -match "*hb_slot_i*"
lint_off -rule UNUSEDSIGNAL -file "*/ksl_alarm_tree.v" -match "*root_in_ack*"
