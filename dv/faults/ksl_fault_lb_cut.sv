// =============================================================================
// ksl_fault_lb_cut.sv : latent fault, one alarm leaf loses its loopback
// =============================================================================

// With +ksl_fault_lb_leaf=<leaf>, that leaf's test line is held low, so a
// loopback there never reaches its synchronizer. Its real alarm path still
// works. Test-only, bound into the dual top by the testbench build.

`include "ksl_defs.vh"

module ksl_fault_lb_cut;

  genvar leaf;
  generate
    for (leaf = 0; leaf < `KSL_ALARM_N; leaf = leaf + 1) begin : g_leaf
      initial begin : apply
        integer chosen;
        if ($value$plusargs("ksl_fault_lb_leaf=%d", chosen) && (chosen == leaf)) begin
          force ksl_dual_top.u_alarm_tree.g_leaf[leaf].u_leaf.test_i = 1'b0;
        end
      end
    end
  endgenerate

endmodule

bind ksl_dual_top ksl_fault_lb_cut u_fault_lb_cut ();
