// =============================================================================
// ksl_fault_alarm_parity.sv : test fault, one corrupted root input packet
// =============================================================================
// +ksl_alarm_parity=<n> inverts source bit 0 of the first packet offered on
// root input 0 at or after clock edge n, for the whole time it is offered.
// The force starts at the falling edge of the first offer cycle and ends at
// the falling edge after the transfer, so the sender still holds a stable
// packet as the link rules require and exactly one packet is corrupted.

module ksl_fault_alarm_parity (
    input wire clk
);

  integer arm_edge;
  integer edge_count;
  reg     armed;
  reg     forcing;
  reg     sent;
  reg     done;
  reg     flipped;
  reg     valid_last;
  reg     transfer_last;
  reg     valid_now;
  reg     transfer_now;

  initial begin
    arm_edge      = -1;
    edge_count    = 0;
    armed         = 1'b0;
    forcing       = 1'b0;
    sent          = 1'b0;
    done          = 1'b0;
    flipped       = 1'b0;
    valid_last    = 1'b0;
    transfer_last = 1'b0;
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
    valid_now    = ksl_alarm_tree.l3_valid[0];
    transfer_now = valid_now & ksl_alarm_tree.l3_ack[0];

    if (forcing && sent) begin
      release ksl_alarm_tree.l3_pkt[0];
      forcing = 1'b0;
      done    = 1'b1;
    end else if (forcing) begin
      sent = transfer_now;
    end else if (armed && !done && valid_now && (!valid_last || transfer_last)) begin
      flipped = ~ksl_alarm_tree.l3_pkt[0];
      force ksl_alarm_tree.l3_pkt[0] = flipped;
      forcing = 1'b1;
      sent    = transfer_now;
    end

    valid_last    = valid_now;
    transfer_last = transfer_now;
  end

endmodule

bind ksl_alarm_tree ksl_fault_alarm_parity u_ksl_fault_alarm_parity (.clk(clk));
