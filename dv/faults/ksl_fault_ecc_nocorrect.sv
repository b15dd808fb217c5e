// =============================================================================
// ksl_fault_ecc_nocorrect.sv : latent fault, SRAM decoder never corrects
// =============================================================================

// With +ksl_fault_ecc_nocorrect, the shadow SRAM decoder hands on the stored
// codeword and data as read. Its error flags still work, so only a check of
// the decoded data can see the fault. Test-only, bound into the dual top by
// the testbench build.

`include "ksl_defs.vh"

module ksl_fault_ecc_nocorrect;

  initial begin
    if ($test$plusargs("ksl_fault_ecc_nocorrect")) begin
      force ksl_dual_top.u_shadow.u_store.u_ram_dec.code_o =
          ksl_dual_top.u_shadow.u_store.u_ram_dec.code_i;
      force ksl_dual_top.u_shadow.u_store.u_ram_dec.data_o =
          ksl_dual_top.u_shadow.u_store.u_ram_dec.code_i[`KSL_ECC_DATA_W-1:0];
    end
  end

endmodule

bind ksl_dual_top ksl_fault_ecc_nocorrect u_fault_ecc_nocorrect ();
