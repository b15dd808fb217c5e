// =============================================================================
// ksl_alarm_tree.v : alarm leaves, routers, loopback, heartbeat and dead link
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
  localparam integer PKT_W = `KSL_ALM_PKT_W;
  localparam integer SUB_W = `KSL_ALM_SUBTREE_W;
  localparam integer SLOT_SHIFT = 3;
  localparam integer LEAF_SRC = `KSL_ALM_SRC_W;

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
  localparam integer ROW_N = 16;
  localparam integer COL_N = LEAF_N / ROW_N;

  wire [LEAF_N-1:0] leaf_valid;
  wire [LEAF_N-1:0] leaf_ack;
  wire [LEAF_N-1:0] leaf_level;
  wire [LEAF_N-1:0] leaf_test;
  wire [ ROW_N-1:0] test_row;
  wire [ COL_N-1:0] test_col;
  wire              test_value;
  wire              leaf_clear;

  // Reset is inverted once for every leaf and router
  assign leaf_clear = ~rst_n;

  genvar k;
  generate
    for (k = 0; k < LEAF_N; k = k + 1) begin : g_leaf
      assign leaf_test[k] = test_row[k/COL_N] & test_col[k%COL_N];

      ksl_alarm_leaf u_leaf (
          .clk         (clk),
          .clear_i     (leaf_clear),
          .pin_i       (alarm_i[k]),
          .test_i      (leaf_test[k]),
          .test_value_i(test_value),
          .level_o     (leaf_level[k]),
          .out_valid_o (leaf_valid[k]),
          .out_ack_i   (leaf_ack[k])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Routers
  // ---------------------------------------------------------------------------
  // Levels 1 and 2 pass the packet through, level 3 and the root register it.
  // Each level appends its input number below the kind, so the source is
  // complete at the root.
  localparam integer L1_W = 3;
  localparam integer L2_W = 5;
  localparam integer L2_REPORT_W = 6;
  localparam integer L3_W = 9;
  localparam [1:0] POINTER_0 = 2'b00;
  localparam [1:0] POINTER_1 = 2'b01;
  localparam [1:0] POINTER_2 = 2'b11;

  wire [            L1_N-1:0] l1_valid;
  wire [            L1_N-1:0] l1_ack;
  wire [       L1_N*L1_W-1:0] l1_pkt;
  wire [            L2_N-1:0] l2_valid;
  wire [            L2_N-1:0] l2_ack;
  wire [       L2_N*L2_W-1:0] l2_pkt;
  wire [L2_N*L2_REPORT_W-1:0] l2_report_pkt;
  wire [            L3_N-1:0] l3_valid;
  wire [            L3_N-1:0] l3_ack;
  wire [       L3_N*L3_W-1:0] l3_pkt;
  wire [            L3_N-1:0] l3_leaf_taken;
  wire                        root_valid;
  wire                        root_ack;
  wire [           PKT_W-1:0] root_pkt;
  wire                        hb_hold;
  wire                        mark;
  wire [        LEAF_SRC-1:0] mark_leaf;

  genvar r;
  generate
    for (r = 0; r < L1_N; r = r + 1) begin : g_level1
      /* verilator lint_off UNUSEDSIGNAL */
      wire leaf_taken;
      /* verilator lint_on UNUSEDSIGNAL */

      ksl_alarm_router #(
          .INPUTS  (4),
          .IN_W    (1),
          .SRC_IN  (0),
          .LEVEL1  (1),
          .BUFFERED(0)
      ) u_router (
          .clk         (clk),
          .clear_i     (leaf_clear),
          .in_valid_i  (leaf_valid[4*r+:4]),
          .in_ack_o    (leaf_ack[4*r+:4]),
          .in_pkt_i    (4'd0),
          .out_valid_o (l1_valid[r]),
          .out_ack_i   (l1_ack[r]),
          .out_pkt_o   (l1_pkt[L1_W*r+:L1_W]),
          .hb_slot_i   (slot[r]),
          .hb_hold_i   (hb_hold),
          .mark_i      (1'b0),
          .mark_leaf_i ({LEAF_SRC{1'b0}}),
          .leaf_taken_o(leaf_taken)
      );
    end

    for (r = 0; r < L2_N; r = r + 1) begin : g_level2
      /* verilator lint_off UNUSEDSIGNAL */
      wire leaf_taken;
      /* verilator lint_on UNUSEDSIGNAL */

      ksl_alarm_router #(
          .INPUTS  (4),
          .IN_W    (L1_W),
          .SRC_IN  (2),
          .BUFFERED(0)
      ) u_router (
          .clk         (clk),
          .clear_i     (leaf_clear),
          .in_valid_i  (l1_valid[4*r+:4]),
          .in_ack_o    (l1_ack[4*r+:4]),
          .in_pkt_i    (l1_pkt[4*L1_W*r+:4*L1_W]),
          .out_valid_o (l2_valid[r]),
          .out_ack_i   (l2_ack[r]),
          .out_pkt_o   (l2_pkt[L2_W*r+:L2_W]),
          .hb_slot_i   (1'b0),
          .hb_hold_i   (1'b0),
          .mark_i      (1'b0),
          .mark_leaf_i ({LEAF_SRC{1'b0}}),
          .leaf_taken_o(leaf_taken)
      );
    end

    // Kind and level report. A level-1 router flags its heartbeat and sends
    // it with input 0. The kind is set and the leaf named here on the level-2
    // output, where one selection serves four subtrees. Each subtree keeps
    // its own pointer, which steps when its heartbeat goes up.
    for (r = 0; r < L2_N; r = r + 1) begin : g_report
      reg  [     1:0] pointer_reg[0:3];
      wire [     1:0] sub;
      wire [    15:0] levels;
      wire [     3:0] group;
      wire [     1:0] pointer;
      reg  [     1:0] named;
      wire            heartbeat;
      wire            any_high;
      wire [L2_W-1:0] packet;

      assign packet    = l2_pkt[L2_W*r+:L2_W];
      assign heartbeat = packet[L2_W-1];
      assign sub       = packet[3:2];
      assign levels    = leaf_level[16*r+:16];
      assign group     = levels[4*sub+:4];
      assign pointer   = pointer_reg[sub];
      assign any_high  = |group;

      // The pointer counts in Gray order (00, 01, 11, 10), so a step only
      // shifts its bits. The named leaf is 0 when no level is high.
      always @(*) begin
        case (pointer)
          POINTER_0: begin
            named = group[0] ? 2'd0 : group[1] ? 2'd1 : group[2] ? 2'd2 : group[3] ? 2'd3 : 2'd0;
          end
          POINTER_1: begin
            named = group[1] ? 2'd1 : group[2] ? 2'd2 : group[3] ? 2'd3 : 2'd0;
          end
          POINTER_2: begin
            named = group[2] ? 2'd2 : group[3] ? 2'd3 : group[0] ? 2'd0 : group[1] ? 2'd1 : 2'd0;
          end
          default: begin
            named = group[3] ? 2'd3 : group[0] ? 2'd0 : group[1] ? 2'd1 : group[2] ? 2'd2 : 2'd0;
          end
        endcase
      end

      // A heartbeat comes up with input 0, so the named leaf is ORed in
      assign l2_report_pkt[L2_REPORT_W*r+:L2_REPORT_W] = {
        heartbeat, heartbeat & any_high, packet[3:2], packet[1:0] | ({2{heartbeat}} & named)
      };

      genvar e;
      for (e = 0; e < 4; e = e + 1) begin : g_pointer
        always @(posedge clk) begin
          if (!rst_n) begin
            pointer_reg[e] <= POINTER_0;
          end else if (l2_ack[r] && heartbeat && sub == e) begin
            pointer_reg[e] <= {pointer_reg[e][0], ~pointer_reg[e][1]};
          end
        end
      end
    end

    for (r = 0; r < L3_N; r = r + 1) begin : g_level3
      ksl_alarm_router #(
          .INPUTS   (4),
          .IN_W     (L2_REPORT_W),
          .SRC_IN   (4),
          .BUFFERED (1),
          .SEAL     (1),
          .ROUTER_ID(r)
      ) u_router (
          .clk         (clk),
          .clear_i     (leaf_clear),
          .in_valid_i  (l2_valid[4*r+:4]),
          .in_ack_o    (l2_ack[4*r+:4]),
          .in_pkt_i    (l2_report_pkt[4*L2_REPORT_W*r+:4*L2_REPORT_W]),
          .out_valid_o (l3_valid[r]),
          .out_ack_i   (l3_ack[r]),
          .out_pkt_o   (l3_pkt[L3_W*r+:L3_W]),
          .hb_slot_i   (1'b0),
          .hb_hold_i   (1'b0),
          .mark_i      (mark),
          .mark_leaf_i (mark_leaf),
          .leaf_taken_o(l3_leaf_taken[r])
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire root_leaf_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  ksl_alarm_router #(
      .INPUTS  (2),
      .IN_W    (L3_W),
      .SRC_IN  (6),
      .BUFFERED(1)
  ) u_root (
      .clk         (clk),
      .clear_i     (leaf_clear),
      .in_valid_i  (l3_valid),
      .in_ack_o    (l3_ack),
      .in_pkt_i    (l3_pkt),
      .out_valid_o (root_valid),
      .out_ack_i   (root_ack),
      .out_pkt_o   (root_pkt),
      .hb_slot_i   (1'b0),
      .hb_hold_i   (1'b0),
      .mark_i      (1'b0),
      .mark_leaf_i ({LEAF_SRC{1'b0}}),
      .leaf_taken_o(root_leaf_taken)
  );

  // ---------------------------------------------------------------------------
  // Loopback sequencer
  // ---------------------------------------------------------------------------
  // One leaf at a time. In its force cycle the synchronizer input takes the
  // inverse of the synchronized level, so the leaf's own edge register and
  // pending bit see a rise two or three cycles later whatever the pin does.
  // The sequencer follows the leaf's level through a 128-way selection,
  // starts only while the leaf's subtree is idle, labels the leaf's next
  // packet as the loopback at level 3, and owes the leaf an alarm for any pin
  // edge that the test packet absorbed.
  localparam [2:0] LB_IDLE = 3'd0;
  localparam [2:0] LB_WAIT = 3'd1;
  localparam [2:0] LB_FORCE = 3'd2;
  localparam [2:0] LB_SAMPLE = 3'd3;
  localparam [2:0] LB_EDGE = 3'd4;
  localparam [2:0] LB_AFTER = 3'd5;
  localparam [2:0] LB_PEND = 3'd6;

  reg  [         2:0] lb_state_reg;
  reg  [LEAF_SRC-1:0] lb_leaf_reg;
  reg                 lb_value_reg;
  reg                 lb_before_reg;
  reg                 lb_seen_reg;
  reg                 lb_waiting_reg;
  reg                 lb_new_reg;
  reg                 sel_last_reg;
  wire [    L1_N-1:0] sub_level;
  wire                sel_level;
  wire                sel_busy;
  wire                sel_rise;
  wire                tracking;
  wire                test_edge;
  wire                test_done;
  wire                leaf_taken;
  wire                taken;
  wire                owe_set;
  wire                inj_defer;
  wire                win_busy;
  wire                force_start;

  genvar q;
  generate
    for (q = 0; q < L1_N; q = q + 1) begin : g_sub_level
      wire [3:0] group;

      assign group        = leaf_level[4*q+:4];
      assign sub_level[q] = group[lb_leaf_reg[1:0]];
    end
  endgenerate

  assign sel_level  = sub_level[lb_leaf_reg[LEAF_SRC-1:2]];
  assign sel_busy   = l1_valid[lb_leaf_reg[LEAF_SRC-1:2]];
  assign sel_rise   = sel_level & ~sel_last_reg;
  assign tracking   = (lb_state_reg != LB_IDLE) && (lb_state_reg != LB_WAIT);

  // The start waits for an idle subtree and a quiet leaf, so the pending bit
  // is free in the force cycle. A pin edge after that holds the bit until its
  // packet goes up, and the test edge counts only if the bit takes it alone.
  assign test_edge  = sel_rise & (~lb_waiting_reg | leaf_taken);
  assign test_done  = lb_seen_reg | (~lb_value_reg & test_edge);
  assign mark       = (lb_state_reg == LB_PEND) || ((lb_state_reg == LB_AFTER) && lb_seen_reg);
  assign mark_leaf  = lb_leaf_reg;
  assign leaf_taken = |l3_leaf_taken;
  assign taken      = mark & leaf_taken;
  assign hb_hold    = (lb_state_reg == LB_EDGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_last_reg <= 1'b0;
    end else begin
      sel_last_reg <= sel_level;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lb_state_reg <= LB_IDLE;
    end else if (lb_valid_i) begin
      lb_state_reg <= LB_WAIT;
    end else begin
      case (lb_state_reg)
        LB_WAIT: begin
          if (force_start) begin
            lb_state_reg <= LB_FORCE;
          end
        end
        LB_FORCE:  lb_state_reg <= LB_SAMPLE;
        LB_SAMPLE: lb_state_reg <= LB_EDGE;
        LB_EDGE:   lb_state_reg <= LB_AFTER;
        LB_AFTER: begin
          if (!test_done) begin
            lb_state_reg <= LB_WAIT;
          end else if (taken) begin
            lb_state_reg <= LB_IDLE;
          end else begin
            lb_state_reg <= LB_PEND;
          end
        end
        LB_PEND:   lb_state_reg <= taken ? LB_IDLE : LB_PEND;
        default:   lb_state_reg <= LB_IDLE;
      endcase
    end
  end

  // Sample registers
  always @(posedge clk) begin
    if (!rst_n) begin
      lb_leaf_reg    <= {LEAF_SRC{1'b0}};
      lb_value_reg   <= 1'b0;
      lb_before_reg  <= 1'b0;
      lb_waiting_reg <= 1'b0;
      lb_seen_reg    <= 1'b0;
    end else begin
      if (lb_valid_i) begin
        lb_leaf_reg <= lb_leaf_i;
      end
      if (lb_state_reg == LB_FORCE) begin
        lb_value_reg <= ~sel_level;
      end
      if (lb_state_reg == LB_SAMPLE) begin
        lb_before_reg <= sel_level;
      end
      if (lb_state_reg == LB_FORCE) begin
        lb_waiting_reg <= sel_rise;
      end else begin
        lb_waiting_reg <= (lb_waiting_reg & ~leaf_taken) | ((lb_state_reg == LB_SAMPLE) & sel_rise);
      end
      if (lb_state_reg == LB_EDGE) begin
        lb_seen_reg <= lb_value_reg & test_edge;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lb_new_reg <= 1'b0;
    end else begin
      lb_new_reg <= lb_valid_i;
    end
  end

  // A pin that rose in the force cycle and is still high after it, or an
  // edge or injection that merged into the waiting test packet, is owed.
  reg                 owe_reg;
  reg  [LEAF_SRC-1:0] owe_leaf_reg;
  wire                owe_start;

  assign owe_set = inj_defer ||
                   ((lb_state_reg == LB_AFTER) && test_done && !lb_before_reg && sel_level) ||
                   ((lb_state_reg == LB_PEND) && sel_rise && !taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      owe_reg <= 1'b0;
    end else begin
      owe_reg <= (owe_reg & ~owe_start) | owe_set;
    end
  end

  always @(posedge clk) begin
    if (owe_set) begin
      owe_leaf_reg <= lb_leaf_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Injection windows
  // ---------------------------------------------------------------------------
  // An injection drives the leaf's test line for two cycles, with 0 and then
  // 1, so the leaf sees a rising edge whatever its pin does, and a pin edge
  // in those cycles merges with it. A software injection goes first, then an
  // owed alarm, then a loopback force cycle, so a software injection waits at
  // most one cycle and the next APB write finds the holding register free.
  localparam [1:0] WIN_IDLE = 2'd0;
  localparam [1:0] WIN_LOW = 2'd1;
  localparam [1:0] WIN_HIGH = 2'd2;

  reg  [         1:0] win_state_reg;
  reg  [LEAF_SRC-1:0] win_leaf_reg;
  reg                 inj_pend_reg;
  reg  [LEAF_SRC-1:0] inj_leaf_reg;
  wire                inj_start;
  wire                line_force;
  wire                line_on;
  wire [LEAF_SRC-1:0] line_leaf;

  assign win_busy = (win_state_reg == WIN_LOW);
  assign inj_defer = inj_pend_reg && tracking && (inj_leaf_reg == lb_leaf_reg);
  assign inj_start = inj_pend_reg & ~win_busy & ~inj_defer;
  assign owe_start = owe_reg & ~win_busy & ~inj_pend_reg & ~tracking;
  assign force_start = !lb_new_reg && !sel_busy && !sel_rise && !win_busy && !inj_pend_reg && !owe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_state_reg <= WIN_IDLE;
      inj_pend_reg  <= 1'b0;
    end else begin
      if (win_busy) begin
        win_state_reg <= WIN_HIGH;
      end else if (inj_start || owe_start) begin
        win_state_reg <= WIN_LOW;
      end else begin
        win_state_reg <= WIN_IDLE;
      end
      inj_pend_reg <= inj_valid_i | (inj_pend_reg & win_busy);
    end
  end

  always @(posedge clk) begin
    if (inj_valid_i) begin
      inj_leaf_reg <= inj_leaf_i;
    end
    if (inj_start) begin
      win_leaf_reg <= inj_leaf_reg;
    end else if (owe_start) begin
      win_leaf_reg <= owe_leaf_reg;
    end
  end

  assign line_force = (lb_state_reg == LB_FORCE);
  assign line_on    = line_force || (win_state_reg != WIN_IDLE);
  assign line_leaf  = line_force ? lb_leaf_reg : win_leaf_reg;
  assign test_value = rst_n && (line_force ? !sel_level : (win_state_reg == WIN_HIGH));

  // ---------------------------------------------------------------------------
  // Leaf select decode
  // ---------------------------------------------------------------------------
  // Reset drives every synchronizer input to 0 through the test lines.
  genvar d;
  generate
    for (d = 0; d < ROW_N; d = d + 1) begin : g_row
      assign test_row[d] = !rst_n || (line_on && (line_leaf[LEAF_SRC-1:3] == d));
    end
    for (d = 0; d < COL_N; d = d + 1) begin : g_col
      assign test_col[d] = !rst_n || (line_leaf[2:0] == d);
    end
  endgenerate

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

  // Information words carry no reset and take a new value in every cycle.
  // The collector reads them only with their source pulse, one cycle after
  // the cycle that they record.
  always @(posedge clk) begin
    parity_pkt_reg <= root_pkt;
  end

  assign src_parity_o      = parity_err_reg;
  assign src_parity_info_o = {{(`KSL_INFO_W - PKT_W) {1'b0}}, parity_pkt_reg};

  // ---------------------------------------------------------------------------
  // Dead-link monitor
  // ---------------------------------------------------------------------------
  // Subtree state in Gray order: heard (00), one silent check (01), two
  // silent checks (11), reported (10).
  localparam integer HEARD_ROW_N = 4;
  localparam integer HEARD_COL_N = L1_N / HEARD_ROW_N;

  reg                    heard_reg;
  reg  [      SUB_W-1:0] heard_sub_reg;
  wire [       L1_N-1:0] fire;
  reg                    dead_reg;
  reg  [      SUB_W-1:0] dead_sub_reg;
  wire [HEARD_ROW_N-1:0] clear_row;
  wire [HEARD_COL_N-1:0] clear_col;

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

  // Reset and a sign of life clear a subtree through one decode
  generate
    for (s = 0; s < HEARD_ROW_N; s = s + 1) begin : g_clear_row
      assign clear_row[s] = !rst_n || (heard_reg && (heard_sub_reg[SUB_W-1:SUB_W-2] == s));
    end
    for (s = 0; s < HEARD_COL_N; s = s + 1) begin : g_clear_col
      assign clear_col[s] = !rst_n || (heard_sub_reg[SUB_W-3:0] == s);
    end
  endgenerate

  // A sign of life in the cycle of a check wins over the check
  generate
    for (s = 0; s < L1_N; s = s + 1) begin : g_link
      reg  [1:0] state_reg;
      wire       clear;

      assign clear   = clear_row[s/HEARD_COL_N] & clear_col[s%HEARD_COL_N];
      assign fire[s] = slot[s] & ~clear & state_reg[1] & state_reg[0];

      always @(posedge clk) begin
        if (clear) begin
          state_reg <= 2'b00;
        end else if (slot[s]) begin
          state_reg <= {state_reg[1] | state_reg[0], ~state_reg[1]};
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
    dead_sub_reg <= slot_sub;
  end

  assign src_dead_o      = dead_reg;
  assign src_dead_info_o = {{(`KSL_INFO_W - SUB_W) {1'b0}}, dead_sub_reg};

endmodule
