// =============================================================================
// ksl_fault_st_busy.sv : self-test waits kept from ending
// =============================================================================

// With +ksl_fault_st_instr_busy, the compare reports the instruction channel
// as never idle, as a fetch stream without a gap would. With
// +ksl_fault_st_ecc_busy, the shadow state never takes a self-test ECC
// request, as under a store stream that keeps its write queue busy. Test-only,
// bound into the dual top by the testbench build.

`include "ksl_defs.vh"

module ksl_fault_st_busy;

  initial begin
    if ($test$plusargs("ksl_fault_st_instr_busy")) begin
      force ksl_dual_top.u_compare.st_idle_o[`KSL_ST_IDLE_INSTR] = 1'b0;
    end
    if ($test$plusargs("ksl_fault_st_ecc_busy")) begin
      force ksl_dual_top.u_shadow.u_store.st_ready = 1'b0;
    end
  end

endmodule

bind ksl_dual_top ksl_fault_st_busy u_fault_st_busy ();
