// =============================================================================
// ksl_fault_cmp_stuck.sv : latent fault, one compare bit stuck equal
// =============================================================================

// With +ksl_fault_cmp_field=<index>, the lowest-bit compare of that field
// reports no difference from time zero on, whatever the two copies present.
// Test-only, bound into the dual top by the testbench build.

`include "ksl_defs.vh"

module ksl_fault_cmp_stuck;

  genvar field;
  generate
    for (field = 0; field < `KSL_FIELD_N; field = field + 1) begin : g_field
      initial begin : apply
        integer chosen;
        if ($value$plusargs("ksl_fault_cmp_field=%d", chosen) && (chosen == field)) begin
          force ksl_dual_top.u_compare.g_field[field].bit_diff[0] = 1'b0;
        end
      end
    end
  endgenerate

endmodule

bind ksl_dual_top ksl_fault_cmp_stuck u_fault_cmp_stuck ();
