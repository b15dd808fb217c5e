// =============================================================================
// ksl_alarm_tree.v : alarm leaves, router tree, heartbeat and dead link
// =============================================================================

`include "ksl_defs.vh"

module ksl_alarm_tree (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [   `KSL_ALARM_N-1:0] alarm_i,
    input  wire                       inj_valid_i,
    input  wire [ `KSL_ALM_SRC_W-1:0] inj_leaf_i,
    input  wire                       lb_valid_i,
    input  wire [ `KSL_ALM_SRC_W-1:0] lb_leaf_i,
    input  wire [               15:0] hb_period_i,
    output wire                       alarm_valid_o,
    input  wire                       alarm_ack_i,
    output wire [ `KSL_ALM_SRC_W-1:0] alarm_src_o,
    output wire [`KSL_ALM_KIND_W-1:0] alarm_kind_o,
    output wire                       src_dead_o,
    output wire [    `KSL_INFO_W-1:0] src_dead_info_o,
    output wire                       src_parity_o,
    output wire [    `KSL_INFO_W-1:0] src_parity_info_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer LEAF_N = `KSL_ALARM_N;
  localparam integer L1_N = LEAF_N / 4;
  localparam integer L2_N = L1_N / 4;
  localparam integer L3_N = L2_N / 4;
  localparam integer LEAF_W = `KSL_ALM_LEAF_PKT_W;
  localparam integer PKT_W = `KSL_ALM_PKT_W;
  localparam integer SUB_W = `KSL_ALM_SUBTREE_W;
  localparam integer SLOT_SHIFT = 3;

  // ---------------------------------------------------------------------------
  // Heartbeat counter and slots
  // ---------------------------------------------------------------------------
  reg  [     15:0] hb_count_reg;
  wire [     16:0] count_inc;
  wire             period_end;
  wire             slot_any;
  wire [SUB_W-1:0] slot_sub;
  wire [ L1_N-1:0] slot;

  // The count is at or above P-1 when its increment reaches both HB_PERIOD
  // and the 256-cycle floor, which spares a decrement and a clamp.
  assign count_inc = {1'b0, hb_count_reg} + 17'd1;
  assign period_end = (count_inc >= {1'b0, hb_period_i}) &&
                      (count_inc >= {1'b0, `KSL_HB_PERIOD_MIN});

  always @(posedge clk) begin
    if (!rst_n || period_end) begin
      hb_count_reg <= 16'd0;
    end else begin
      hb_count_reg <= count_inc[15:0];
    end
  end

  // Slot s is count 8s, so the 32 slots fit in the shortest period.
  assign slot_any = (hb_count_reg[15:SLOT_SHIFT+SUB_W] == 0) && (hb_count_reg[SLOT_SHIFT-1:0] == 0);
  assign slot_sub = hb_count_reg[SLOT_SHIFT+SUB_W-1:SLOT_SHIFT];

  genvar s;
  generate
    for (s = 0; s < L1_N; s = s + 1) begin : g_slot
      assign slot[s] = slot_any && (slot_sub == s);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  wire [       LEAF_N-1:0] leaf_valid;
  wire [       LEAF_N-1:0] leaf_ack;
  wire [LEAF_N*LEAF_W-1:0] leaf_pkt;

  genvar k;
  generate
    for (k = 0; k < LEAF_N; k = k + 1) begin : g_leaf
      ksl_alarm_leaf u_leaf (
          .clk        (clk),
          .rst_n      (rst_n),
          .pin_i      (alarm_i[k]),
          .inj_i      (inj_valid_i && (inj_leaf_i == k)),
          .lb_i       (lb_valid_i && (lb_leaf_i == k)),
          .out_valid_o(leaf_valid[k]),
          .out_ack_i  (leaf_ack[k]),
          .out_pkt_o  (leaf_pkt[LEAF_W*k+:LEAF_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Routers
  // ---------------------------------------------------------------------------
  wire [      L1_N-1:0] l1_valid;
  wire [      L1_N-1:0] l1_ack;
  wire [L1_N*PKT_W-1:0] l1_pkt;
  wire [      L2_N-1:0] l2_valid;
  wire [      L2_N-1:0] l2_ack;
  wire [L2_N*PKT_W-1:0] l2_pkt;
  wire [      L3_N-1:0] l3_valid;
  wire [      L3_N-1:0] l3_ack;
  wire [L3_N*PKT_W-1:0] l3_pkt;
  wire [           3:0] root_in_ack;
  wire                  root_valid;
  wire                  root_ack;
  wire [     PKT_W-1:0] root_pkt;

  genvar r;
  generate
    for (r = 0; r < L1_N; r = r + 1) begin : g_level1
      ksl_alarm_router #(
          .LEVEL1   (1),
          .ROUTER_ID(r),
          .IN_W     (LEAF_W)
      ) u_router (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid_i (leaf_valid[4*r+:4]),
          .in_ack_o   (leaf_ack[4*r+:4]),
          .in_pkt_i   (leaf_pkt[4*LEAF_W*r+:4*LEAF_W]),
          .out_valid_o(l1_valid[r]),
          .out_ack_i  (l1_ack[r]),
          .out_pkt_o  (l1_pkt[PKT_W*r+:PKT_W]),
          .hb_slot_i  (slot[r])
      );
    end

    for (r = 0; r < L2_N; r = r + 1) begin : g_level2
      ksl_alarm_router u_router (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid_i (l1_valid[4*r+:4]),
          .in_ack_o   (l1_ack[4*r+:4]),
          .in_pkt_i   (l1_pkt[4*PKT_W*r+:4*PKT_W]),
          .out_valid_o(l2_valid[r]),
          .out_ack_i  (l2_ack[r]),
          .out_pkt_o  (l2_pkt[PKT_W*r+:PKT_W]),
          .hb_slot_i  (1'b0)
      );
    end

    for (r = 0; r < L3_N; r = r + 1) begin : g_level3
      ksl_alarm_router u_router (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid_i (l2_valid[4*r+:4]),
          .in_ack_o   (l2_ack[4*r+:4]),
          .in_pkt_i   (l2_pkt[4*PKT_W*r+:4*PKT_W]),
          .out_valid_o(l3_valid[r]),
          .out_ack_i  (l3_ack[r]),
          .out_pkt_o  (l3_pkt[PKT_W*r+:PKT_W]),
          .hb_slot_i  (1'b0)
      );
    end
  endgenerate

  // Root inputs 2 and 3 are unused
  ksl_alarm_router u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i ({2'b00, l3_valid}),
      .in_ack_o   (root_in_ack),
      .in_pkt_i   ({{2 * PKT_W{1'b0}}, l3_pkt}),
      .out_valid_o(root_valid),
      .out_ack_i  (root_ack),
      .out_pkt_o  (root_pkt),
      .hb_slot_i  (1'b0)
  );

  assign l3_ack = root_in_ack[L3_N-1:0];

  // ---------------------------------------------------------------------------
  // Parity check at the root
  // ---------------------------------------------------------------------------
  // A packet with bad parity is consumed here and never offered to the
  // collector, whose reaction lookup would trust its source bits.
  wire             root_good;
  reg              parity_err_reg;
  reg  [PKT_W-1:0] parity_pkt_reg;

  assign root_good     = ~(^root_pkt);
  assign alarm_valid_o = root_valid & root_good;
  assign alarm_src_o   = root_pkt[`KSL_ALM_SRC_W-1:0];
  assign alarm_kind_o  = root_pkt[`KSL_ALM_SRC_W+:`KSL_ALM_KIND_W];
  assign root_ack      = alarm_ack_i | ~root_good;

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_err_reg <= 1'b0;
    end else begin
      parity_err_reg <= root_valid & ~root_good;
    end
  end

  // Information words carry no reset. The collector reads them only with
  // their source pulse, which always follows a write.
  always @(posedge clk) begin
    if (root_valid & ~root_good) begin
      parity_pkt_reg <= root_pkt;
    end
  end

  assign src_parity_o      = parity_err_reg;
  assign src_parity_info_o = {{(`KSL_INFO_W - PKT_W) {1'b0}}, parity_pkt_reg};

  // ---------------------------------------------------------------------------
  // Dead-link monitor
  // ---------------------------------------------------------------------------
  localparam [1:0] LINK_HEARD = 2'd0;
  localparam [1:0] LINK_SILENT = 2'd2;
  localparam [1:0] LINK_REPORTED = 2'd3;

  reg              heard_reg;
  reg  [SUB_W-1:0] heard_sub_reg;
  wire [ L1_N-1:0] fire;
  reg              dead_reg;
  reg  [SUB_W-1:0] dead_sub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heard_reg <= 1'b0;
    end else begin
      heard_reg <= alarm_valid_o & alarm_ack_i;
    end
  end

  always @(posedge clk) begin
    heard_sub_reg <= alarm_src_o[`KSL_ALM_SRC_W-1-:SUB_W];
  end

  // A sign of life in the cycle of a check wins over the check
  generate
    for (s = 0; s < L1_N; s = s + 1) begin : g_link
      reg  [1:0] state_reg;
      wire       heard;

      assign heard   = heard_reg && (heard_sub_reg == s);
      assign fire[s] = slot[s] && !heard && (state_reg == LINK_SILENT);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= LINK_HEARD;
        end else if (heard) begin
          state_reg <= LINK_HEARD;
        end else if (slot[s] && state_reg != LINK_REPORTED) begin
          state_reg <= state_reg + 2'd1;
        end
      end
    end
  endgenerate

  // Slots of different subtrees never coincide, so the slot number of the
  // cycle names the one subtree that can fire.
  always @(posedge clk) begin
    if (!rst_n) begin
      dead_reg <= 1'b0;
    end else begin
      dead_reg <= |fire;
    end
  end

  always @(posedge clk) begin
    if (|fire) begin
      dead_sub_reg <= slot_sub;
    end
  end

  assign src_dead_o      = dead_reg;
  assign src_dead_info_o = {{(`KSL_INFO_W - SUB_W) {1'b0}}, dead_sub_reg};

endmodule
