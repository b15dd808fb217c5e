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
  wire [   IN_W-1:0] sel_pkt;
  wire               hb_push;
  wire               push;
  wire [ENTRY_W-1:0] push_data;

  assign transfer = in_valid_i & ack_reg;
  assign push_in = |transfer;
  assign sel_pkt  = ({IN_W{ack_reg[0]}} & in_pkt_i[0+:IN_W]) |
                    ({IN_W{ack_reg[1]}} & in_pkt_i[IN_W+:IN_W]) |
                    ({IN_W{ack_reg[2]}} & in_pkt_i[2*IN_W+:IN_W]) |
                    ({IN_W{ack_reg[3]}} & in_pkt_i[3*IN_W+:IN_W]);
  assign push = push_in | hb_push;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  // The head entry drives the link. The tail entry is written on every push
  // and only becomes the head when the head was already full, so it needs no
  // write enable of its own beyond the push.
  reg                head_valid_reg;
  reg                tail_valid_reg;
  reg  [ENTRY_W-1:0] head_reg;
  reg  [ENTRY_W-1:0] tail_reg;
  wire               pop;
  wire               head_load;
  wire               head_valid_next;
  wire               tail_valid_next;

  assign pop             = head_valid_reg & out_ack_i;
  assign head_load       = ~head_valid_reg | pop;
  assign head_valid_next = tail_valid_reg | (head_valid_reg & ~pop) | push;
  assign tail_valid_next = ~pop & (tail_valid_reg | (head_valid_reg & push));

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      tail_valid_reg <= tail_valid_next;
    end
  end

  // Entries carry no reset because each is written before it is read.
  always @(posedge clk) begin
    if (head_load) begin
      head_reg <= tail_valid_reg ? tail_reg : push_data;
    end
    if (push) begin
      tail_reg <= push_data;
    end
  end

  assign out_valid_o = head_valid_reg;

  // ---------------------------------------------------------------------------
  // Round-robin arbiter
  // ---------------------------------------------------------------------------
  // Candidates are inputs that held valid this cycle without a transfer, so
  // they still hold it in the next cycle when the acknowledge appears. The
  // stage has room in the next cycle unless it will hold two packets.
  reg  [3:0] grant;
  reg  [1:0] last_reg;
  wire [3:0] candidates;
  wire [3:0] ack_next;

  assign candidates = in_valid_i & ~ack_reg;
  assign ack_next   = tail_valid_next ? 4'd0 : grant;

  always @(*) begin
    case (last_reg)
      2'd0: begin
        grant[1] = candidates[1];
        grant[2] = candidates[2] & ~candidates[1];
        grant[3] = candidates[3] & ~candidates[2] & ~candidates[1];
        grant[0] = candidates[0] & ~candidates[3] & ~candidates[2] & ~candidates[1];
      end
      2'd1: begin
        grant[2] = candidates[2];
        grant[3] = candidates[3] & ~candidates[2];
        grant[0] = candidates[0] & ~candidates[3] & ~candidates[2];
        grant[1] = candidates[1] & ~candidates[0] & ~candidates[3] & ~candidates[2];
      end
      2'd2: begin
        grant[3] = candidates[3];
        grant[0] = candidates[0] & ~candidates[3];
        grant[1] = candidates[1] & ~candidates[0] & ~candidates[3];
        grant[2] = candidates[2] & ~candidates[1] & ~candidates[0] & ~candidates[3];
      end
      default: begin
        grant[0] = candidates[0];
        grant[1] = candidates[1] & ~candidates[0];
        grant[2] = candidates[2] & ~candidates[1] & ~candidates[0];
        grant[3] = candidates[3] & ~candidates[2] & ~candidates[1] & ~candidates[0];
      end
    endcase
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
      wire [        PORT_W-1:0] sel_port;
      wire [        PORT_W-1:0] head_port;
      wire [`KSL_ALM_SRC_W-1:0] head_src;

      // Heartbeat goes only while no input holds valid, so it can delay an
      // input packet by one transfer at most.
      assign hb_push = hb_pend_reg & ~(|in_valid_i) & ~tail_valid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          hb_pend_reg <= 1'b0;
          active_reg  <= 1'b0;
        end else begin
          hb_pend_reg <= (hb_pend_reg & ~hb_push) | (hb_slot_i & ~active_reg & ~push_in);
          active_reg  <= ~hb_slot_i & (active_reg | push_in);
        end
      end

      assign sel_port = {ack_reg[3] | ack_reg[2], ack_reg[3] | ack_reg[1]};
      assign push_data = hb_push ? {{PORT_W{1'b0}}, HB_LEAF_PKT} : {sel_port, sel_pkt};

      // Parity of the leaf link is carried, not recomputed, so a flipped bit
      // on the leaf link still shows at the root.
      assign head_port = head_reg[ENTRY_W-1-:PORT_W];
      assign head_src = {ROUTER_ID, head_port};
      assign out_pkt_o = {
        head_reg[`KSL_ALM_KIND_W] ^ (^head_src), head_reg[`KSL_ALM_KIND_W-1:0], head_src
      };

      if (IN_W != `KSL_ALM_LEAF_PKT_W) begin : g_bad_width
        ksl_alarm_router_level1_needs_leaf_width u_error ();
      end
    end else begin : g_upper
      assign hb_push   = 1'b0;
      assign push_data = sel_pkt;
      assign out_pkt_o = head_reg;

      if (IN_W != `KSL_ALM_PKT_W) begin : g_bad_width
        ksl_alarm_router_needs_packet_width u_error ();
      end
    end
  endgenerate

endmodule
