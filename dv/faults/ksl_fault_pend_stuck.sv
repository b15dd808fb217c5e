// =============================================================================
// ksl_fault_pend_stuck.sv : latent fault, leaf alarm pending bit stuck low
// =============================================================================

// With +ksl_fault_pend_leaf=<leaf>, that leaf's alarm pending bit is held at
// 0, so the leaf never offers a packet. Test-only, bound into the dual top by
// the testbench build.

`include "ksl_defs.vh"

module ksl_fault_pend_stuck;

  genvar leaf;
  generate
    for (leaf = 0; leaf < `KSL_ALARM_N; leaf = leaf + 1) begin : g_leaf
      initial begin : apply
        integer chosen;
        if ($value$plusargs("ksl_fault_pend_leaf=%d", chosen) && (chosen == leaf)) begin
          force ksl_dual_top.u_alarm_tree.g_leaf[leaf].u_leaf.pend_reg = 1'b0;
        end
      end
    end
  endgenerate

endmodule

bind ksl_dual_top ksl_fault_pend_stuck u_fault_pend_stuck ();
