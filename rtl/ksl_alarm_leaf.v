// =============================================================================
// ksl_alarm_leaf.v : alarm pin synchronizer, edge and pending bit
// =============================================================================

`include "ksl_defs.vh"

module ksl_alarm_leaf (
    input  wire clk,
    input  wire clear_i,
    input  wire pin_i,
    input  wire test_i,
    input  wire test_value_i,
    output wire level_o,
    output wire out_valid_o,
    input  wire out_ack_i
);

  // ---------------------------------------------------------------------------
  // Synchronizer and edge
  // ---------------------------------------------------------------------------
  // The tree drives test_i for a loopback sample, for an injection and
  // through reset, so the chain is cleared and tested through its own input
  // and needs no reset.
  wire sync_in;
  wire level;
  reg  level_last_reg;
  wire rise;

  assign sync_in = test_i ? test_value_i : pin_i;

  ksl_sync #(
      .WIDTH (1),
      .STAGES(`KSL_ALM_SYNC_STAGES),
      .RESET (0)
  ) u_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d_i  (sync_in),
      .q_o  (level)
  );

  always @(posedge clk) begin
    level_last_reg <= level;
  end

  assign rise = level & ~level_last_reg;

  // ---------------------------------------------------------------------------
  // Pending bit
  // ---------------------------------------------------------------------------
  reg pend_reg;

  // Reset reaches the pending bit as the tree's clear line
  always @(posedge clk) begin
    if (clear_i) begin
      pend_reg <= 1'b0;
    end else begin
      pend_reg <= (pend_reg & ~out_ack_i) | rise;
    end
  end

  assign level_o     = level;
  assign out_valid_o = pend_reg;

endmodule
