// =============================================================================
// ksl_gls.vlt : Verilator settings for netlist builds
// =============================================================================
`verilator_config

public_flat_rd -module "ksl_dual_top" -var "mismatch_valid"
public_flat_rd -module "ksl_dual_top" -var "mismatch_code"
public_flat_rd -module "ksl_dual_top" -var "rollback_busy"
