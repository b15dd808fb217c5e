// =============================================================================
// ksl_fault_alarm_parity.sv : test fault, one corrupted root input packet
// =============================================================================
// +ksl_alarm_parity=<n> inverts source bit 0 of the packet on root input 0
// for the first transfer on that link at or after clock edge n. The force is
// applied at the falling edge before the transfer and released at the falling
// edge after it, so exactly one packet is corrupted.

module ksl_fault_alarm_parity (
    input wire clk
);

  integer arm_edge;
  integer edge_count;
  reg     armed;
  reg     forced;
  reg     flipped;

  initial begin
    arm_edge   = -1;
    edge_count = 0;
    armed      = 1'b0;
    forced     = 1'b0;
    flipped    = 1'b0;
    if (!$value$plusargs("ksl_alarm_parity=%d", arm_edge)) begin
      arm_edge = -1;
    end
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (arm_edge >= 0 && edge_count == arm_edge) begin
      armed <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (forced) begin
      release ksl_alarm_tree.l3_pkt[0];
      forced = 1'b0;
      armed  = 1'b0;
      arm_edge = -1;
    end else if (armed && ksl_alarm_tree.l3_valid[0] && ksl_alarm_tree.l3_ack[0]) begin
      flipped = ~ksl_alarm_tree.l3_pkt[0];
      force ksl_alarm_tree.l3_pkt[0] = flipped;
      forced = 1'b1;
    end
  end

endmodule

bind ksl_alarm_tree ksl_fault_alarm_parity u_ksl_fault_alarm_parity (.clk(clk));
