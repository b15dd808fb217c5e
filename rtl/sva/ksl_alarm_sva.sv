// =============================================================================
// ksl_alarm_sva.sv : alarm link, router and leaf checkers
// =============================================================================

`include "ksl_defs.vh"

// =============================================================================
// Router
// =============================================================================
module ksl_alarm_router_sva #(
    parameter integer       LEVEL1    = 0,
    parameter         [4:0] ROUTER_ID = 5'd0,
    parameter integer       IN_W      = `KSL_ALM_PKT_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [               3:0] in_valid_i,
    input wire [               3:0] in_ack_o,
    input wire [        4*IN_W-1:0] in_pkt_i,
    input wire                      out_valid_o,
    input wire                      out_ack_i,
    input wire [`KSL_ALM_PKT_W-1:0] out_pkt_o,
    input wire                      hb_push,
    input wire                      head_valid_reg,
    input wire                      tail_valid_reg
);

  localparam integer PKT_W = `KSL_ALM_PKT_W;

  // ---------------------------------------------------------------------------
  // Expected packet of each input
  // ---------------------------------------------------------------------------
  function automatic [PKT_W-1:0] expected(input [1:0] port, input [IN_W-1:0] payload);
    reg [`KSL_ALM_SRC_W-1:0] source;
    reg [PKT_W+IN_W-1:0] wide;
    begin
      source = {ROUTER_ID, port};
      wide   = {{PKT_W{1'b0}}, payload};
      if (LEVEL1 != 0) begin
        expected = {wide[`KSL_ALM_KIND_W] ^ (^source), wide[`KSL_ALM_KIND_W-1:0], source};
      end else begin
        expected = wide[PKT_W-1:0];
      end
    end
  endfunction

  localparam [PKT_W-1:0] HEARTBEAT = {
    ^{`KSL_ALM_KIND_HEARTBEAT, ROUTER_ID, 2'b00}, `KSL_ALM_KIND_HEARTBEAT, ROUTER_ID, 2'b00
  };

  // ---------------------------------------------------------------------------
  // Reference output stage
  // ---------------------------------------------------------------------------
  reg [PKT_W-1:0] model_q     [0:2];
  reg [      1:0] model_count;

  always @(posedge clk) begin : model
    reg     [PKT_W-1:0] pushed;
    reg                 pushing;
    reg                 popping;
    integer             port;
    if (!rst_n) begin
      model_count <= 2'd0;
    end else begin
      pushing = 1'b0;
      pushed  = {PKT_W{1'b0}};
      for (port = 0; port < 4; port = port + 1) begin
        if (in_valid_i[port] && in_ack_o[port]) begin
          pushing = 1'b1;
          pushed  = expected(port[1:0], in_pkt_i[IN_W*port+:IN_W]);
        end
      end
      if (hb_push) begin
        pushing = 1'b1;
        pushed  = HEARTBEAT;
      end
      popping = out_valid_o && out_ack_i;

      if (popping) begin
        assert (model_count != 2'd0 && out_pkt_o == model_q[0])
        else $error("alarm router %0d: packet left out of order or changed", ROUTER_ID);
      end

      if (popping) begin
        model_q[0] <= (pushing && model_count == 2'd1) ? pushed : model_q[1];
        model_q[1] <= (pushing && model_count == 2'd2) ? pushed : model_q[2];
      end else if (pushing) begin
        model_q[model_count] <= pushed;
      end
      model_count <= model_count + {1'b0, pushing} - {1'b0, popping};
    end
  end

  // ---------------------------------------------------------------------------
  // Input links
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_input
      a_ack_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) in_ack_o[g] |-> in_valid_i[g]);

      a_ack_after_held_valid :
      assert property (@(posedge clk) disable iff (!rst_n) in_ack_o[g] |-> $past(
          in_valid_i[g] && !in_ack_o[g]
      ));

      a_sender_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_i[g] && !in_ack_o[g] |=> in_valid_i[g] && $stable(
          in_pkt_i[IN_W*g+:IN_W]
      ));
    end
  endgenerate

  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ack_o));

  // ---------------------------------------------------------------------------
  // Output link and stage
  // ---------------------------------------------------------------------------
  a_out_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o && !out_ack_i |=> out_valid_o && $stable(
      out_pkt_o
  ));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_count <= 2'd2 && out_valid_o == (model_count != 2'd0));

  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid_reg |-> head_valid_reg);

  a_occupancy_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_count == {1'b0, head_valid_reg} + {1'b0, tail_valid_reg});

  a_heartbeat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hb_push |-> LEVEL1 != 0 && in_valid_i == 4'd0);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> in_ack_o == 4'd0 && !out_valid_o);

endmodule

// =============================================================================
// Leaf
// =============================================================================
module ksl_alarm_leaf_sva (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           out_valid_o,
    input wire                           out_ack_i,
    input wire [`KSL_ALM_LEAF_PKT_W-1:0] out_pkt_o
);

  a_leaf_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o && !out_ack_i |=> out_valid_o && $stable(
      out_pkt_o
  ));

  a_leaf_parity :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> (^out_pkt_o) == 1'b0);

  a_leaf_kind :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |->
    out_pkt_o[`KSL_ALM_KIND_W-1:0] == `KSL_ALM_KIND_ALARM ||
    out_pkt_o[`KSL_ALM_KIND_W-1:0] == `KSL_ALM_KIND_LOOPBACK);

  a_leaf_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid_o);

endmodule

// =============================================================================
// Tree root and sources
// =============================================================================
module ksl_alarm_tree_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       alarm_valid_o,
    input wire                       alarm_ack_i,
    input wire [ `KSL_ALM_SRC_W-1:0] alarm_src_o,
    input wire [`KSL_ALM_KIND_W-1:0] alarm_kind_o,
    input wire                       src_dead_o,
    input wire                       src_parity_o
);

  a_root_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    alarm_valid_o && !alarm_ack_i |=> alarm_valid_o && $stable(
      {alarm_kind_o, alarm_src_o}
  ));

  a_root_kind :
  assert property (@(posedge clk) disable iff (!rst_n) alarm_valid_o |-> alarm_kind_o != 2'd3);

  a_dead_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) src_dead_o |=> !src_dead_o);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !alarm_valid_o && !src_dead_o && !src_parity_o);

endmodule

bind ksl_alarm_router ksl_alarm_router_sva #(
    .LEVEL1   (LEVEL1),
    .ROUTER_ID(ROUTER_ID),
    .IN_W     (IN_W)
) u_ksl_alarm_router_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid_i    (in_valid_i),
    .in_ack_o      (in_ack_o),
    .in_pkt_i      (in_pkt_i),
    .out_valid_o   (out_valid_o),
    .out_ack_i     (out_ack_i),
    .out_pkt_o     (out_pkt_o),
    .hb_push       (hb_push),
    .head_valid_reg(head_valid_reg),
    .tail_valid_reg(tail_valid_reg)
);

bind ksl_alarm_leaf ksl_alarm_leaf_sva u_ksl_alarm_leaf_sva (.*);

bind ksl_alarm_tree ksl_alarm_tree_sva u_ksl_alarm_tree_sva (.*);
