// =============================================================================
// ksl_gls_dpi.sv : collector probe import for netlist builds
// =============================================================================

// The netlist has no collector to bind the probe to, so the harness's probe
// function is imported here without a caller and no probe events arrive.
import "DPI-C" function void ksl_probe_event(
  input longint edge_count,
  input int     kind,
  input int     value,
  input int     info
);
