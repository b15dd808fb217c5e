// =============================================================================
// ksl_alarm_router.v : alarm router, round-robin merge of links
// =============================================================================

`include "ksl_defs.vh"

module ksl_alarm_router #(
    parameter integer       INPUTS    = 4,
    parameter integer       IN_W      = 4,
    parameter integer       SRC_IN    = 2,
    parameter integer       LEVEL1    = 0,
    parameter integer       BUFFERED  = 0,
    parameter integer       SEAL      = 0,
    parameter         [6:0] ROUTER_ID = 7'd0,
    parameter integer       PORT_W    = (INPUTS > 2) ? 2 : 1,
    parameter integer       OUT_W     = (LEVEL1 != 0) ? 1 + PORT_W : IN_W + PORT_W + SEAL
) (
    input  wire                      clk,
    input  wire                      clear_i,
    input  wire [        INPUTS-1:0] in_valid_i,
    output wire [        INPUTS-1:0] in_ack_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   INPUTS*IN_W-1:0] in_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      out_valid_o,
    input  wire                      out_ack_i,
    output wire [         OUT_W-1:0] out_pkt_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      hb_slot_i,
    input  wire                      hb_hold_i,
    input  wire                      mark_i,
    input  wire [`KSL_ALM_SRC_W-1:0] mark_leaf_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      leaf_taken_o
);

  localparam integer KIND_W = `KSL_ALM_KIND_W;
  localparam integer SRC_W = `KSL_ALM_SRC_W;
  localparam integer HEAD_W = IN_W - SRC_IN;

  // ---------------------------------------------------------------------------
  // Round-robin arbiter
  // ---------------------------------------------------------------------------
  // Two levels of two-way round robin. Each node remembers the side it
  // served last and turns to the other, so a waiting input sees at most
  // three other transfers before its own.
  wire              any_valid;
  wire [INPUTS-1:0] grant;
  wire [PORT_W-1:0] port;
  wire              take;
  wire              in_transfer;

  assign any_valid   = |in_valid_i;
  assign in_transfer = any_valid & take;

  generate
    if (INPUTS == 4) begin : g_arbiter4
      reg  [2:0] served_reg;
      wire       left_any;
      wire       right_any;
      wire       go_right;
      wire       left_upper;
      wire       right_upper;

      // Side served last: [0] input 1 of 0 and 1, [1] input 3 of 2 and 3,
      // [2] inputs 2 and 3 of the two pairs
      assign left_any    = in_valid_i[0] | in_valid_i[1];
      assign right_any   = in_valid_i[2] | in_valid_i[3];
      assign go_right    = right_any & ~(served_reg[2] & left_any);
      assign left_upper  = in_valid_i[1] & ~(served_reg[0] & in_valid_i[0]);
      assign right_upper = in_valid_i[3] & ~(served_reg[1] & in_valid_i[2]);

      assign grant[0]    = ~go_right & ~left_upper & in_valid_i[0];
      assign grant[1]    = ~go_right & left_upper;
      assign grant[2]    = go_right & ~right_upper & in_valid_i[2];
      assign grant[3]    = go_right & right_upper;
      assign port        = {go_right, go_right ? right_upper : left_upper};

      always @(posedge clk) begin
        if (clear_i) begin
          served_reg <= 3'd0;
        end else if (in_transfer) begin
          served_reg[2] <= go_right;
          if (go_right) begin
            served_reg[1] <= right_upper;
          end else begin
            served_reg[0] <= left_upper;
          end
        end
      end
    end else if (INPUTS == 2) begin : g_arbiter2
      reg  prefer_reg;
      wire go_right;

      assign go_right = in_valid_i[1] & (prefer_reg | ~in_valid_i[0]);
      assign grant    = {go_right, ~go_right & in_valid_i[0]};
      assign port     = go_right;

      always @(posedge clk) begin
        if (clear_i) begin
          prefer_reg <= 1'b0;
        end else if (in_transfer) begin
          prefer_reg <= ~go_right;
        end
      end
    end else begin : g_bad_inputs
      ksl_alarm_router_needs_two_or_four_inputs u_error ();
    end
  endgenerate

  // An input is acknowledged in the cycle of its grant when the register that
  // takes the packet, here or further up, is empty or being emptied.
  assign in_ack_o = grant & {INPUTS{take}};

  // ---------------------------------------------------------------------------
  // Packet of this cycle
  // ---------------------------------------------------------------------------
  wire             offer_valid;
  wire [OUT_W-1:0] offer_pkt;

  generate
    if (LEVEL1 != 0) begin : g_level1
      reg  hb_pend_reg;
      reg  active_reg;
      wire hb_mode;
      wire hb_transfer;

      // Heartbeats go only while no leaf is valid, behind every alarm
      assign hb_mode     = hb_pend_reg & ~any_valid & ~hb_hold_i;
      assign hb_transfer = hb_mode & take;

      always @(posedge clk) begin
        if (clear_i) begin
          hb_pend_reg <= 1'b0;
          active_reg  <= 1'b0;
        end else begin
          hb_pend_reg <= (hb_pend_reg & ~hb_transfer) | (hb_slot_i & ~active_reg & ~in_transfer);
          active_reg  <= ~hb_slot_i & (active_reg | in_transfer);
        end
      end

      // A heartbeat flag over the input number, which is 0 for a heartbeat.
      // The kind and the level report are added further up.
      assign offer_valid = any_valid | hb_mode;
      assign offer_pkt   = {hb_mode, port};

      if (PORT_W != 2) begin : g_bad_width
        ksl_alarm_router_level1_needs_four_inputs u_error ();
      end
    end else begin : g_upper
      reg     [  IN_W-1:0] selected;
      wire    [HEAD_W-1:0] head;
      wire    [SRC_IN-1:0] tail;
      integer              input_index;

      assign offer_valid = any_valid;

      // Shared channel, one AND-OR selection by the grant, or a plain
      // two-way selection at the root
      always @(*) begin
        selected = {IN_W{1'b0}};
        for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin
          if (INPUTS == 2) begin
            if (port == input_index[PORT_W-1:0]) begin
              selected = in_pkt_i[IN_W*input_index+:IN_W];
            end
          end else begin
            selected = selected | ({IN_W{grant[input_index]}} & in_pkt_i[IN_W*input_index+:IN_W]);
          end
        end
      end

      assign head = selected[IN_W-1:SRC_IN];
      assign tail = selected[SRC_IN-1:0];

      if (SEAL != 0) begin : g_seal
        // The first register on the way up labels the loopback packet and
        // adds the parity, which the root checks. It also tells the tree when
        // a packet of the followed leaf goes up.
        wire [ SRC_W-1:0] source;
        wire              hit;
        wire [KIND_W-1:0] kind;

        assign source = {ROUTER_ID[SRC_W-SRC_IN-PORT_W-1:0], port, tail};
        assign hit    = source == mark_leaf_i;
        assign kind   = (mark_i & hit) ? `KSL_ALM_KIND_LOOPBACK : head;
        assign offer_pkt = {^{kind, source}, kind, port, tail};
        assign leaf_taken_o = hit & any_valid & take;

        if (HEAD_W != KIND_W || BUFFERED == 0) begin : g_bad_seal
          ksl_alarm_router_seal_needs_kind_and_register u_error ();
        end
      end else begin : g_pass
        assign offer_pkt    = {head, port, tail};
        assign leaf_taken_o = 1'b0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output, registered or passed through
  // ---------------------------------------------------------------------------
  generate
    if (BUFFERED != 0) begin : g_register
      reg             valid_reg;
      reg [OUT_W-1:0] pkt_reg;

      assign take = ~valid_reg | out_ack_i;

      always @(posedge clk) begin
        if (clear_i) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= offer_valid | (valid_reg & ~out_ack_i);
        end
      end

      // No reset on the payload, which is only read with the valid bit
      always @(posedge clk) begin
        if (take) begin
          pkt_reg <= offer_pkt;
        end
      end

      assign out_valid_o = valid_reg;
      assign out_pkt_o   = pkt_reg;
    end else begin : g_through
      assign take        = out_ack_i;
      assign out_valid_o = offer_valid;
      assign out_pkt_o   = offer_pkt;
    end
  endgenerate

  generate
    if (SEAL == 0 && LEVEL1 != 0) begin : g_no_mark
      assign leaf_taken_o = 1'b0;
    end
  endgenerate

endmodule
