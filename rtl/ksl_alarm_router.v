// =============================================================================
// ksl_alarm_router.v : four-input alarm router with shared output stage
// =============================================================================

`include "ksl_defs.vh"

module ksl_alarm_router #(
    parameter integer       LEVEL1    = 0,
    parameter         [4:0] ROUTER_ID = 5'd0,
    parameter integer       IN_W      = `KSL_ALM_PKT_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               3:0] in_valid_i,
    output wire [               3:0] in_ack_o,
    input  wire [        4*IN_W-1:0] in_pkt_i,
    output wire                      out_valid_o,
    input  wire                      out_ack_i,
    output wire [`KSL_ALM_PKT_W-1:0] out_pkt_o,
    input  wire                      hb_slot_i
);

  // ---------------------------------------------------------------------------
  // Entry layout
  // ---------------------------------------------------------------------------
  // A level-1 entry holds {input, parity, kind}; the source is rebuilt at the
  // output from ROUTER_ID and the input number.
  localparam integer PORT_W = 2;
  localparam integer ENTRY_W = (LEVEL1 != 0) ? PORT_W + `KSL_ALM_LEAF_PKT_W : `KSL_ALM_PKT_W;
  localparam [`KSL_ALM_LEAF_PKT_W-1:0] HB_LEAF_PKT = {
    ^`KSL_ALM_KIND_HEARTBEAT, `KSL_ALM_KIND_HEARTBEAT
  };

  // ---------------------------------------------------------------------------
  // Input transfer and shared channel
  // ---------------------------------------------------------------------------
  reg  [        3:0] ack_reg;
  wire [        3:0] transfer;
  wire               push_in;
  wire [ PORT_W-1:0] sel_port;
  wire [   IN_W-1:0] sel_pkt;
  wire               hb_push;
  wire               push;
  wire [ENTRY_W-1:0] push_data;

  assign transfer = in_valid_i & ack_reg;
  assign push_in  = |transfer;
  assign sel_port = {ack_reg[3] | ack_reg[2], ack_reg[3] | ack_reg[1]};
  assign sel_pkt  = in_pkt_i[IN_W*sel_port+:IN_W];
  assign push     = push_in | hb_push;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] entry0_reg;
  reg  [ENTRY_W-1:0] entry1_reg;
  reg                wr_ptr_reg;
  reg                rd_ptr_reg;
  reg  [        1:0] count_reg;
  wire               pop;
  wire [        1:0] count_next;
  wire [ENTRY_W-1:0] head;

  assign pop        = (count_reg != 2'd0) & out_ack_i;
  assign count_next = count_reg + {1'b0, push} - {1'b0, pop};
  assign head       = rd_ptr_reg ? entry1_reg : entry0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= 1'b0;
      rd_ptr_reg <= 1'b0;
      count_reg  <= 2'd0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg ^ push;
      rd_ptr_reg <= rd_ptr_reg ^ pop;
      count_reg  <= count_next;
    end
  end

  // Entries carry no reset because each is written before it is read.
  always @(posedge clk) begin
    if (push & ~wr_ptr_reg) begin
      entry0_reg <= push_data;
    end
    if (push & wr_ptr_reg) begin
      entry1_reg <= push_data;
    end
  end

  assign out_valid_o = count_reg != 2'd0;

  // ---------------------------------------------------------------------------
  // Round-robin arbiter
  // ---------------------------------------------------------------------------
  // Candidates are inputs that held valid this cycle without a transfer, so
  // they still hold it in the next cycle when the acknowledge appears.
  reg  [3:0] grant;
  reg  [1:0] last_reg;
  wire [3:0] candidates;
  wire       room;
  wire [3:0] ack_next;

  assign candidates = in_valid_i & ~ack_reg;
  assign room       = count_next != 2'd2;
  assign ack_next   = room ? grant : 4'd0;

  always @(*) begin : arbiter
    integer step;
    reg [1:0] index;
    grant = 4'd0;
    for (step = 1; step <= 4; step = step + 1) begin
      index = last_reg + step[1:0];
      if (candidates[index] && grant == 4'd0) begin
        grant[index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg  <= 4'd0;
      last_reg <= 2'd3;
    end else begin
      ack_reg <= ack_next;
      if (ack_next != 4'd0) begin
        last_reg <= {ack_next[3] | ack_next[2], ack_next[3] | ack_next[1]};
      end
    end
  end

  assign in_ack_o = ack_reg;

  // ---------------------------------------------------------------------------
  // Level-specific payload and heartbeat
  // ---------------------------------------------------------------------------
  generate
    if (LEVEL1 != 0) begin : g_level1
      reg                       hb_pend_reg;
      reg                       active_reg;
      wire [        PORT_W-1:0] head_port;
      wire [`KSL_ALM_SRC_W-1:0] head_src;

      // Heartbeat goes only while no input holds valid, so it can delay an
      // input packet by one transfer at most.
      assign hb_push = hb_pend_reg & ~(|in_valid_i) & (count_reg != 2'd2);

      always @(posedge clk) begin
        if (!rst_n) begin
          hb_pend_reg <= 1'b0;
          active_reg  <= 1'b0;
        end else begin
          hb_pend_reg <= (hb_pend_reg & ~hb_push) | (hb_slot_i & ~active_reg & ~push_in);
          active_reg  <= ~hb_slot_i & (active_reg | push_in);
        end
      end

      assign push_data = hb_push ? {{PORT_W{1'b0}}, HB_LEAF_PKT} : {sel_port, sel_pkt};

      // Parity of the leaf link is carried, not recomputed, so a flipped bit
      // on the leaf link still shows at the root.
      assign head_port = head[ENTRY_W-1-:PORT_W];
      assign head_src = {ROUTER_ID, head_port};
      assign out_pkt_o = {head[`KSL_ALM_KIND_W] ^ (^head_src), head[`KSL_ALM_KIND_W-1:0], head_src};

      if (IN_W != `KSL_ALM_LEAF_PKT_W) begin : g_bad_width
        ksl_alarm_router_level1_needs_leaf_width u_error ();
      end
    end else begin : g_upper
      assign hb_push   = 1'b0;
      assign push_data = sel_pkt;
      assign out_pkt_o = head;

      if (IN_W != `KSL_ALM_PKT_W) begin : g_bad_width
        ksl_alarm_router_needs_packet_width u_error ();
      end
    end
  endgenerate

endmodule
