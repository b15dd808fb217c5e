// =============================================================================
// ksl_fault_sync_stuck.sv : latent fault, leaf synchronizer output stuck low
// =============================================================================

// With +ksl_fault_sync_leaf=<leaf>, the output of that leaf's synchronizer is
// held at 0, so neither a pin edge nor a loopback reaches its edge register.
// Test-only, bound into the dual top by the testbench build.

`include "ksl_defs.vh"

module ksl_fault_sync_stuck;

  genvar leaf;
  generate
    for (leaf = 0; leaf < `KSL_ALARM_N; leaf = leaf + 1) begin : g_leaf
      initial begin : apply
        integer chosen;
        if ($value$plusargs("ksl_fault_sync_leaf=%d", chosen) && (chosen == leaf)) begin
          force ksl_dual_top.u_alarm_tree.g_leaf[leaf].u_leaf.level = 1'b0;
        end
      end
    end
  endgenerate

endmodule

bind ksl_dual_top ksl_fault_sync_stuck u_fault_sync_stuck ();
