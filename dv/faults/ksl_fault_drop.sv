// =============================================================================
// ksl_fault_drop.sv : test fault, one alarm packet dropped in flight
// =============================================================================
// +ksl_drop_leaf=<leaf> clears the level-3 register that holds the first
// alarm packet of that leaf, for the one cycle after it was loaded, so the
// packet never reaches the root.

module ksl_fault_drop (
    input wire clk
);

  integer leaf;
  reg     armed;
  reg     forcing;

  initial begin
    leaf    = -1;
    armed   = 1'b0;
    forcing = 1'b0;
    if ($value$plusargs("ksl_drop_leaf=%d", leaf)) armed = 1'b1;
  end

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_router
      always @(negedge clk) begin
        if (forcing && leaf / 64 == r) begin
          release ksl_alarm_tree.g_level3[r].u_router.g_register.valid_reg;
          forcing = 1'b0;
        end else if (armed && leaf / 64 == r && ksl_alarm_tree.g_level3[r].u_router.g_register.valid_reg &&
                     ksl_alarm_tree.g_level3[r].u_router.g_register.pkt_reg[5:0] == leaf[5:0] &&
                     ksl_alarm_tree.g_level3[r].u_router.g_register.pkt_reg[7:6] == 2'd0) begin
          force ksl_alarm_tree.g_level3[r].u_router.g_register.valid_reg = 1'b0;
          forcing = 1'b1;
          armed   = 1'b0;
        end
      end
    end
  endgenerate

endmodule

bind ksl_alarm_tree ksl_fault_drop u_ksl_fault_drop (.clk(clk));
