// =============================================================================
// ksl_alarm_leaf.v : alarm pin synchronizer and leaf link
// =============================================================================

`include "ksl_defs.vh"

module ksl_alarm_leaf (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           pin_i,
    input  wire                           inj_i,
    input  wire                           lb_i,
    output wire                           out_valid_o,
    input  wire                           out_ack_i,
    output wire [`KSL_ALM_LEAF_PKT_W-1:0] out_pkt_o
);

  // ---------------------------------------------------------------------------
  // Pin synchronizer and edge
  // ---------------------------------------------------------------------------
  wire pin_sync;
  reg  pin_last_reg;
  wire pin_rise;

  ksl_sync #(
      .WIDTH (1),
      .STAGES(`KSL_ALM_SYNC_STAGES)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (pin_i),
      .q_o  (pin_sync)
  );

  // No reset on the previous value. Reset holds the synchronizer output at 0,
  // which masks the edge until this flop has taken that 0.
  always @(posedge clk) begin
    pin_last_reg <= pin_sync;
  end

  assign pin_rise = pin_sync & ~pin_last_reg;

  // ---------------------------------------------------------------------------
  // Pending bits and link
  // ---------------------------------------------------------------------------
  reg  alarm_pend_reg;
  reg  lb_pend_reg;
  reg  lb_offer_reg;
  wire offer_lb;
  wire sent_alarm;
  wire sent_lb;

  // A loopback on offer keeps the link payload until its transfer, so an
  // alarm that arrives meanwhile waits behind it. The offer flop is only set
  // while the loopback bit is, so the valid term is left out of the updates.
  assign offer_lb    = lb_offer_reg | (lb_pend_reg & ~alarm_pend_reg);
  assign out_valid_o = alarm_pend_reg | lb_pend_reg;
  assign sent_alarm  = out_ack_i & ~offer_lb;
  assign sent_lb     = out_ack_i & offer_lb;

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_pend_reg <= 1'b0;
      lb_pend_reg    <= 1'b0;
      lb_offer_reg   <= 1'b0;
    end else begin
      alarm_pend_reg <= (alarm_pend_reg & ~sent_alarm) | pin_rise | inj_i;
      lb_pend_reg    <= (lb_pend_reg & ~sent_lb) | lb_i;
      lb_offer_reg   <= offer_lb & ~out_ack_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Link payload
  // ---------------------------------------------------------------------------
  wire [`KSL_ALM_KIND_W-1:0] kind;

  assign kind      = offer_lb ? `KSL_ALM_KIND_LOOPBACK : `KSL_ALM_KIND_ALARM;
  assign out_pkt_o = {^kind, kind};

endmodule
