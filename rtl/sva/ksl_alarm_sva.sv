// =============================================================================
// ksl_alarm_sva.sv : alarm link, router, leaf and sequencer checkers
// =============================================================================

`include "ksl_defs.vh"

// =============================================================================
// Router
// =============================================================================
module ksl_alarm_router_sva #(
    parameter integer       INPUTS    = 4,
    parameter integer       IN_W      = 4,
    parameter integer       SRC_IN    = 2,
    parameter integer       LEVEL1    = 0,
    parameter integer       BUFFERED  = 0,
    parameter integer       SEAL      = 0,
    parameter         [6:0] ROUTER_ID = 7'd0,
    parameter integer       PORT_W    = 2,
    parameter integer       OUT_W     = 4
) (
    input wire                      clk,
    input wire                      clear_i,
    input wire [        INPUTS-1:0] in_valid_i,
    input wire [        INPUTS-1:0] in_ack_o,
    input wire [   INPUTS*IN_W-1:0] in_pkt_i,
    input wire                      out_valid_o,
    input wire                      out_ack_i,
    input wire [         OUT_W-1:0] out_pkt_o,
    input wire                      mark_i,
    input wire [`KSL_ALM_SRC_W-1:0] mark_leaf_i,
    input wire                      leaf_taken_o
);

  localparam integer KIND_W = `KSL_ALM_KIND_W;
  localparam integer SRC_W = `KSL_ALM_SRC_W;

  // ---------------------------------------------------------------------------
  // Input transfer of this cycle and the packet it must become
  // ---------------------------------------------------------------------------
  reg                  in_transfer;
  reg     [  IN_W-1:0] in_payload;
  reg     [PORT_W-1:0] in_port;
  wire    [ OUT_W-1:0] in_packet;
  wire    [ SRC_W-1:0] in_source;
  integer              index;

  always @(*) begin
    in_transfer = 1'b0;
    in_payload  = {IN_W{1'b0}};
    in_port     = {PORT_W{1'b0}};
    for (index = 0; index < INPUTS; index = index + 1) begin
      if (in_valid_i[index] && in_ack_o[index]) begin
        in_transfer = 1'b1;
        in_payload  = in_pkt_i[IN_W*index+:IN_W];
        in_port     = index[PORT_W-1:0];
      end
    end
  end

  generate
    if (LEVEL1 != 0) begin : g_expect_level1
      assign in_packet = {1'b0, in_port};
      assign in_source = {SRC_W{1'b0}};
    end else if (SEAL != 0) begin : g_expect_seal
      wire [ SRC_W-1:0] source;
      wire [KIND_W-1:0] kind;

      assign source = {ROUTER_ID[SRC_W-SRC_IN-PORT_W-1:0], in_port, in_payload[SRC_IN-1:0]};
      assign kind = (mark_i && source == mark_leaf_i) ? `KSL_ALM_KIND_LOOPBACK : in_payload[IN_W-1:SRC_IN];
      assign in_packet = {^{kind, source}, kind, in_port, in_payload[SRC_IN-1:0]};
      assign in_source = source;
    end else begin : g_expect_pass
      assign in_packet = {in_payload[IN_W-1:SRC_IN], in_port, in_payload[SRC_IN-1:0]};
      assign in_source = {SRC_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Input links
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < INPUTS; g = g + 1) begin : g_input
      reg [2:0] others_reg;

      a_ack_needs_valid :
      assert property (@(posedge clk) disable iff (clear_i) in_ack_o[g] |-> in_valid_i[g]);

      // Leaves and the level-3 registers hold valid. A passing router can
      // withdraw a heartbeat for the cycle in which it is held.
      if (LEVEL1 != 0 || INPUTS == 2) begin : g_holds
        a_sender_holds_valid :
        assert property (@(posedge clk) disable iff (clear_i)
          in_valid_i[g] && !in_ack_o[g] |=> in_valid_i[g]);
      end

      // Transfers of other inputs while this one waits
      always @(posedge clk) begin
        if (clear_i || !in_valid_i[g] || in_ack_o[g]) begin
          others_reg <= 3'd0;
        end else if (in_transfer && others_reg != 3'd7) begin
          others_reg <= others_reg + 3'd1;
        end
      end

      a_served_within_three :
      assert property (@(posedge clk) disable iff (clear_i) others_reg <= 3'd3);
    end
  endgenerate

  a_one_ack :
  assert property (@(posedge clk) disable iff (clear_i) $onehot0(in_ack_o));

  a_grant_when_valid :
  assert property (@(posedge clk) disable iff (clear_i)
    (|in_valid_i) && (BUFFERED != 0 ? (!out_valid_o || out_ack_i) : out_ack_i) |-> in_transfer);

  // ---------------------------------------------------------------------------
  // Packets through the router
  // ---------------------------------------------------------------------------
  generate
    if (BUFFERED != 0) begin : g_buffered
      reg             model_valid_reg;
      reg [OUT_W-1:0] model_pkt_reg;

      always @(posedge clk) begin
        if (clear_i) begin
          model_valid_reg <= 1'b0;
        end else begin
          if (in_transfer) begin
            model_pkt_reg <= in_packet;
          end
          model_valid_reg <= in_transfer | (model_valid_reg & ~out_ack_i);
        end
      end

      a_no_push_when_full :
      assert property (@(posedge clk) disable iff (clear_i)
        in_transfer |-> !model_valid_reg || out_ack_i);

      a_valid_matches :
      assert property (@(posedge clk) disable iff (clear_i) out_valid_o == model_valid_reg);

      a_packet_matches :
      assert property (@(posedge clk) disable iff (clear_i) out_valid_o |-> out_pkt_o == model_pkt_reg);

      a_out_holds :
      assert property (@(posedge clk) disable iff (clear_i)
        out_valid_o && !out_ack_i |=> out_valid_o && $stable(
          out_pkt_o
      ));
    end else begin : g_through
      // Every output transfer is one input transfer, or a heartbeat at level 1
      a_out_is_in :
      assert property (@(posedge clk) disable iff (clear_i)
        out_valid_o && out_ack_i && in_transfer |-> out_pkt_o == in_packet);

      a_in_is_out :
      assert property (@(posedge clk) disable iff (clear_i) in_transfer |-> out_valid_o && out_ack_i);

      a_heartbeat_alone :
      assert property (@(posedge clk) disable iff (clear_i)
        out_valid_o && !in_transfer && (|in_valid_i) |-> !out_ack_i);

      if (LEVEL1 != 0) begin : g_heartbeat
        // A heartbeat is flagged and carries input 0
        a_heartbeat_packet :
        assert property (@(posedge clk) disable iff (clear_i)
          out_valid_o && !(|in_valid_i) |-> out_pkt_o == {1'b1, {PORT_W{1'b0}}});
      end else begin : g_no_heartbeat
        a_no_heartbeat :
        assert property (@(posedge clk) disable iff (clear_i) out_valid_o |-> |in_valid_i);
      end
    end
  endgenerate

  generate
    if (SEAL != 0) begin : g_mark
      a_leaf_taken :
      assert property (@(posedge clk) disable iff (clear_i)
        leaf_taken_o |-> in_transfer && in_source == mark_leaf_i);
    end else begin : g_no_mark
      a_no_leaf_taken :
      assert property (@(posedge clk) disable iff (clear_i) !leaf_taken_o);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) clear_i && BUFFERED != 0 |=> !out_valid_o);

endmodule

// =============================================================================
// Leaf
// =============================================================================
module ksl_alarm_leaf_sva (
    input wire clk,
    input wire clear_i,
    input wire out_valid_o,
    input wire out_ack_i
);

  a_leaf_holds :
  assert property (@(posedge clk) disable iff (clear_i) out_valid_o && !out_ack_i |=> out_valid_o);

  a_leaf_ack_needs_valid :
  assert property (@(posedge clk) disable iff (clear_i) out_ack_i |-> out_valid_o);

  a_leaf_reset :
  assert property (@(posedge clk) clear_i |=> !out_valid_o);

endmodule

// =============================================================================
// Tree root, sequencer and sources
// =============================================================================
module ksl_alarm_tree_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       alarm_valid_o,
    input wire                       alarm_ack_i,
    input wire [ `KSL_ALM_SRC_W-1:0] alarm_src_o,
    input wire [`KSL_ALM_KIND_W-1:0] alarm_kind_o,
    input wire                       src_dead_o,
    input wire                       src_parity_o,
    input wire [                2:0] lb_state_reg,
    input wire                       mark,
    input wire                       taken,
    input wire [ `KSL_ALM_SRC_W-1:0] lb_leaf_reg,
    input wire                       owe_reg,
    input wire                       tracking,
    input wire                       inj_valid_i,
    input wire                       inj_pend_reg,
    input wire                       inj_start,
    input wire                       inj_defer,
    input wire [                1:0] win_state_reg,
    input wire                       lb_valid_i,
    input wire [                7:0] l2_valid,
    input wire [                7:0] l2_ack,
    input wire [               47:0] l2_report_pkt,
    input wire [   `KSL_ALARM_N-1:0] leaf_level
);

  a_root_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    alarm_valid_o && !alarm_ack_i |=> alarm_valid_o && $stable(
      {alarm_kind_o, alarm_src_o}
  ));

  a_dead_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) src_dead_o |=> !src_dead_o);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !alarm_valid_o && !src_dead_o && !src_parity_o);

  // One packet is labelled per test, and it is the tested leaf's
  a_one_label :
  assert property (@(posedge clk) disable iff (!rst_n) taken |=> !mark);

  a_label_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
    alarm_valid_o && alarm_kind_o == `KSL_ALM_KIND_LOOPBACK |-> alarm_src_o == $past(
      lb_leaf_reg, 2
  ) || alarm_src_o == $past(
      lb_leaf_reg, 1
  ) || alarm_src_o == lb_leaf_reg);

  // An owed alarm waits only while its leaf is followed or the test lines
  // are taken
  a_owe_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    owe_reg && !tracking && !inj_pend_reg && win_state_reg != 2'd1 |=> !owe_reg);

  // The test lines serve one leaf at a time, and a software injection is
  // taken before the next APB write can replace it
  a_lines_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) lb_state_reg == 3'd2 |-> win_state_reg == 2'd0);

  // A level report names a high leaf of its subtree, a plain heartbeat
  // comes only from a subtree with no level high
  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : g_report
      wire [5:0] packet;
      wire [3:0] group;

      assign packet = l2_report_pkt[6*r+:6];
      assign group  = leaf_level[16*r+4*packet[3:2]+:4];

      a_report_names_high :
      assert property (@(posedge clk) disable iff (!rst_n)
        l2_valid[r] && l2_ack[r] && packet[5:4] == 2'd3 |-> group[packet[1:0]]);

      a_heartbeat_none_high :
      assert property (@(posedge clk) disable iff (!rst_n)
        l2_valid[r] && l2_ack[r] && packet[5:4] == 2'd2 |-> group == 4'd0 && packet[1:0] == 2'd0);
    end
  endgenerate

  a_injection_kept :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid_i && inj_pend_reg |-> inj_start || inj_defer);

endmodule

bind ksl_alarm_router ksl_alarm_router_sva #(
    .INPUTS   (INPUTS),
    .IN_W     (IN_W),
    .SRC_IN   (SRC_IN),
    .LEVEL1   (LEVEL1),
    .BUFFERED (BUFFERED),
    .SEAL     (SEAL),
    .ROUTER_ID(ROUTER_ID),
    .PORT_W   (PORT_W),
    .OUT_W    (OUT_W)
) u_ksl_alarm_router_sva (
    .clk         (clk),
    .clear_i     (clear_i),
    .in_valid_i  (in_valid_i),
    .in_ack_o    (in_ack_o),
    .in_pkt_i    (in_pkt_i),
    .out_valid_o (out_valid_o),
    .out_ack_i   (out_ack_i),
    .out_pkt_o   (out_pkt_o),
    .mark_i      (mark_i),
    .mark_leaf_i (mark_leaf_i),
    .leaf_taken_o(leaf_taken_o)
);

bind ksl_alarm_leaf ksl_alarm_leaf_sva u_ksl_alarm_leaf_sva (.*);

bind ksl_alarm_tree ksl_alarm_tree_sva u_ksl_alarm_tree_sva (.*);
