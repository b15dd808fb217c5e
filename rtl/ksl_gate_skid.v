// =============================================================================
// ksl_gate_skid.v : voted request queues in front of the gate
// =============================================================================

`include "ksl_defs.vh"

module ksl_gate_skid (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush_i,
    input  wire                    hold_i,
    // readies and write response toward core 0
    output wire                    lead_instr_arready_o,
    output wire                    lead_data_awready_o,
    output wire                    lead_data_wready_o,
    output wire                    lead_data_arready_o,
    output wire                    lead_data_bvalid_o,
    output wire [   `KSL_ID_W-1:0] lead_data_bid_o,
    output wire [ `KSL_RESP_W-1:0] lead_data_bresp_o,
    // voted requests, frame of copy 2
    input  wire [   `KSL_CO_W-1:0] vote_i,
    input  wire                    vote_instr_bad_i,
    input  wire                    vote_data_ar_bad_i,
    input  wire                    vote_data_wr_bad_i,
    // commit gate
    output wire                    g_instr_arvalid,
    input  wire                    g_instr_arready,
    output wire [   `KSL_ID_W-1:0] g_instr_arid,
    output wire [ `KSL_ADDR_W-1:0] g_instr_araddr,
    output wire [  `KSL_LEN_W-1:0] g_instr_arlen,
    output wire [ `KSL_SIZE_W-1:0] g_instr_arsize,
    output wire [`KSL_BURST_W-1:0] g_instr_arburst,
    output wire                    g_instr_arlock,
    output wire [`KSL_CACHE_W-1:0] g_instr_arcache,
    output wire [ `KSL_PROT_W-1:0] g_instr_arprot,
    output wire                    g_data_awvalid,
    input  wire                    g_data_awready,
    output wire [   `KSL_ID_W-1:0] g_data_awid,
    output wire [ `KSL_ADDR_W-1:0] g_data_awaddr,
    output wire [  `KSL_LEN_W-1:0] g_data_awlen,
    output wire [ `KSL_SIZE_W-1:0] g_data_awsize,
    output wire [`KSL_BURST_W-1:0] g_data_awburst,
    output wire                    g_data_awlock,
    output wire [`KSL_CACHE_W-1:0] g_data_awcache,
    output wire [ `KSL_PROT_W-1:0] g_data_awprot,
    output wire                    g_data_wvalid,
    input  wire                    g_data_wready,
    output wire [ `KSL_DATA_W-1:0] g_data_wdata,
    output wire [ `KSL_STRB_W-1:0] g_data_wstrb,
    output wire                    g_data_wlast,
    output wire                    g_data_arvalid,
    input  wire                    g_data_arready,
    output wire [   `KSL_ID_W-1:0] g_data_arid,
    output wire [ `KSL_ADDR_W-1:0] g_data_araddr,
    output wire [  `KSL_LEN_W-1:0] g_data_arlen,
    output wire [ `KSL_SIZE_W-1:0] g_data_arsize,
    output wire [`KSL_BURST_W-1:0] g_data_arburst,
    output wire                    g_data_arlock,
    output wire [`KSL_CACHE_W-1:0] g_data_arcache,
    output wire [ `KSL_PROT_W-1:0] g_data_arprot,
    // status
    output wire                    data_empty_o,
    output wire [             3:0] data_count_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer ORDER_DEPTH = 8;
  localparam integer ORDER_PTR_W = 3;
  localparam integer BAL_W = PTR_W + 2;
  localparam [PTR_W+1:0] ROOM_LIMIT = {2'b01, {PTR_W{1'b0}}};

  // Address request fields {prot, cache, lock, burst, size, len, addr, id}
  localparam integer REQ_W = `KSL_ID_W + `KSL_ADDR_W + `KSL_LEN_W + `KSL_SIZE_W +
      `KSL_BURST_W + 1 + `KSL_CACHE_W + `KSL_PROT_W;
  localparam integer WDAT_W = `KSL_DATA_W + `KSL_STRB_W + 1;

  localparam ORDER_READ = 1'b0;
  localparam ORDER_WRITE = 1'b1;

  // ---------------------------------------------------------------------------
  // Voted request state, frame of copy 2
  // ---------------------------------------------------------------------------
  // The write balance is the number of AW requests taken minus the number of
  // W beats taken. It is positive while AWs wait for their W and negative
  // while W beats wait for their AW, and one W beat pairs with the next AW.
  reg  [          1:0] instr_given_reg;
  reg  [          1:0] ar_given_reg;
  reg  [          1:0] aw_given_reg;
  reg  [          1:0] w_given_reg;
  reg  [    BAL_W-1:0] balance_reg;
  reg                  ar_older_reg;
  wire [      PTR_W:0] instr_count;
  wire [      PTR_W:0] ar_count;
  wire [      PTR_W:0] aw_count;
  wire [      PTR_W:0] w_count;
  wire [ORDER_PTR_W:0] order_count;
  wire                 balance_pos;
  wire                 balance_neg;

  assign balance_pos = ~balance_reg[BAL_W-1] & (|balance_reg);
  assign balance_neg = balance_reg[BAL_W-1];

  // ---------------------------------------------------------------------------
  // Readies given to core 0
  // ---------------------------------------------------------------------------
  // Readies look only at the queue state, never at core 0's valids, so a
  // copy-0 fault cannot change what the other two copies are handed. A ready
  // given in t is resolved by the vote in t+2, so the readies of the last two
  // cycles are counted as taken, each against its own channel's queue. With
  // four entries per queue a ready can be given in every cycle while the gate
  // takes one request per cycle.
  // A new request is offered on all three data channels together, so a store
  // half is never taken while an older load waits, nor a load while an older
  // store waits. The second half of a write that has started is always
  // taken, because the write may be at the head of the queue. Its queue has
  // room, since it holds fewer entries than the partner queue.
  wire [PTR_W+1:0] instr_claimed;
  wire [PTR_W+1:0] ar_claimed;
  wire [PTR_W+1:0] aw_claimed;
  wire [PTR_W+1:0] w_claimed;
  wire [BAL_W-1:0] aw_waiting;
  wire [BAL_W-1:0] w_waiting;
  wire [BAL_W-1:0] aw_given_count;
  wire [BAL_W-1:0] w_given_count;
  wire             open;
  wire             instr_room;
  wire             new_room;
  wire             aw_owed;
  wire             w_owed;
  wire             ar_ready;
  wire             aw_ready;
  wire             w_ready;

  // Out of reset, registered so that no ready follows rst_n in the same cycle
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign open = run_reg & ~hold_i;

  function [PTR_W+1:0] claimed;
    input [PTR_W:0] count;
    input [1:0] given;
    begin
      claimed = {1'b0, count} + {{PTR_W{1'b0}}, given[0]} + {{PTR_W{1'b0}}, given[1]};
    end
  endfunction

  assign instr_claimed = claimed(instr_count, instr_given_reg);
  assign ar_claimed = claimed(ar_count, ar_given_reg);
  assign aw_claimed = claimed(aw_count, aw_given_reg);
  assign w_claimed = claimed(w_count, w_given_reg);

  assign instr_room = open & (instr_claimed < ROOM_LIMIT);
  assign new_room = open & (ar_claimed < ROOM_LIMIT) & (aw_claimed < ROOM_LIMIT) &
                    (w_claimed < ROOM_LIMIT);

  assign aw_waiting = balance_pos ? balance_reg : {BAL_W{1'b0}};
  assign w_waiting = balance_neg ? (~balance_reg + 1'b1) : {BAL_W{1'b0}};
  assign aw_given_count = {{(BAL_W - 1) {1'b0}}, aw_given_reg[0]} +
                          {{(BAL_W - 1) {1'b0}}, aw_given_reg[1]};
  assign w_given_count = {{(BAL_W - 1) {1'b0}}, w_given_reg[0]} +
                         {{(BAL_W - 1) {1'b0}}, w_given_reg[1]};
  assign aw_owed = open & (w_waiting > aw_given_count);
  assign w_owed = open & (aw_waiting > w_given_count);

  assign ar_ready = new_room;
  assign aw_ready = new_room | aw_owed;
  assign w_ready = new_room | w_owed;

  assign lead_instr_arready_o = instr_room;
  assign lead_data_awready_o = aw_ready;
  assign lead_data_wready_o = w_ready;
  assign lead_data_arready_o = ar_ready;

  // ---------------------------------------------------------------------------
  // Voted handshakes
  // ---------------------------------------------------------------------------
  // Copies 1 and 2 see the ready of t in their own frames, so the voted valid
  // of T meets the ready given in T-2.
  wire instr_take;
  wire ar_take;
  wire aw_take;
  wire w_take;
  wire aw_starts;
  wire w_starts;
  wire write_start;
  wire aw_ends;
  wire w_ends;
  wire write_end;
  wire write_shown;

  assign instr_take = vote_i[`KSL_CO_I_ARVALID] & instr_given_reg[1] & ~vote_instr_bad_i;
  assign ar_take = vote_i[`KSL_CO_D_ARVALID] & ar_given_reg[1] & ~vote_data_ar_bad_i;
  assign aw_take = vote_i[`KSL_CO_D_AWVALID] & aw_given_reg[1] & ~vote_data_wr_bad_i;
  assign w_take = vote_i[`KSL_CO_D_WVALID] & w_given_reg[1] & ~vote_data_wr_bad_i;

  // A half starts a write unless the other half is already waiting
  assign aw_starts = aw_take & ~balance_neg;
  assign w_starts = w_take & ~balance_pos;
  assign write_start = aw_starts | w_starts;

  assign aw_ends = aw_take & (balance_neg | w_take & ~balance_pos);
  assign w_ends = w_take & balance_pos;
  assign write_end = aw_ends | w_ends;

  // Order of a read and a write that wait together: first presented first
  assign write_shown = vote_i[`KSL_CO_D_AWVALID] & ~balance_neg |
                       vote_i[`KSL_CO_D_WVALID] & ~balance_pos;

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      instr_given_reg <= 2'b00;
      ar_given_reg    <= 2'b00;
      aw_given_reg    <= 2'b00;
      w_given_reg     <= 2'b00;
      balance_reg     <= {BAL_W{1'b0}};
      ar_older_reg    <= 1'b0;
    end else begin
      instr_given_reg <= {instr_given_reg[0], instr_room};
      ar_given_reg <= {ar_given_reg[0], ar_ready};
      aw_given_reg <= {aw_given_reg[0], aw_ready};
      w_given_reg <= {w_given_reg[0], w_ready};
      balance_reg <= balance_reg + {{(BAL_W - 1) {1'b0}}, aw_take} - {{(BAL_W - 1) {1'b0}}, w_take};
      ar_older_reg <= vote_i[`KSL_CO_D_ARVALID] & ~ar_take & (ar_older_reg | ~write_shown);
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction queue
  // ---------------------------------------------------------------------------
  wire [REQ_W-1:0] instr_req;
  wire [REQ_W-1:0] instr_head;
  wire             instr_valid;

  assign instr_req = {
    vote_i[`KSL_CO_I_ARPROT+:`KSL_PROT_W],
    vote_i[`KSL_CO_I_ARCACHE+:`KSL_CACHE_W],
    vote_i[`KSL_CO_I_ARLOCK],
    vote_i[`KSL_CO_I_ARBURST+:`KSL_BURST_W],
    vote_i[`KSL_CO_I_ARSIZE+:`KSL_SIZE_W],
    vote_i[`KSL_CO_I_ARLEN+:`KSL_LEN_W],
    vote_i[`KSL_CO_I_ARADDR+:`KSL_ADDR_W],
    vote_i[`KSL_CO_I_ARID+:`KSL_ID_W]
  };

  ksl_gate_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W),
      .PORTS(1)
  ) u_instr_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(instr_take),
      .data_a_i(instr_req),
      .push_b_i(1'b0),
      .data_b_i({REQ_W{1'b0}}),
      .pop_i   (instr_valid & g_instr_arready),
      .valid_o (instr_valid),
      .data_o  (instr_head),
      .count_o (instr_count)
  );

  assign g_instr_arvalid = instr_valid;
  assign {g_instr_arprot, g_instr_arcache, g_instr_arlock, g_instr_arburst, g_instr_arsize,
          g_instr_arlen, g_instr_araddr, g_instr_arid} = instr_head;

  // ---------------------------------------------------------------------------
  // Data order queue
  // ---------------------------------------------------------------------------
  // One entry per data request, pushed when its first half is taken. Reads,
  // AW requests and W beats wait in queues of their own, each in its own
  // order, and the order queue says which channel the gate sees next. It has
  // room for a full read queue and a full write queue, so it needs no ready
  // of its own.
  wire order_push_a;
  wire order_kind_a;
  wire order_push_b;
  wire order_kind_b;
  wire order_valid;
  wire order_head;
  wire order_pop;
  wire write_pop;
  wire read_pop;

  assign order_push_a = write_start | ar_take;
  assign order_kind_a = write_start & ~(ar_take & ar_older_reg) ? ORDER_WRITE : ORDER_READ;
  assign order_push_b = write_start & ar_take;
  assign order_kind_b = ~order_kind_a;

  ksl_gate_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH),
      .PTR_W(ORDER_PTR_W),
      .PORTS(2)
  ) u_order_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(order_push_a),
      .data_a_i(order_kind_a),
      .push_b_i(order_push_b),
      .data_b_i(order_kind_b),
      .pop_i   (order_pop),
      .valid_o (order_valid),
      .data_o  (order_head),
      .count_o (order_count)
  );

  // ---------------------------------------------------------------------------
  // Request queues
  // ---------------------------------------------------------------------------
  wire [ REQ_W-1:0] aw_req;
  wire [ REQ_W-1:0] ar_req;
  wire [WDAT_W-1:0] w_beat;
  wire [ REQ_W-1:0] aw_head;
  wire [ REQ_W-1:0] ar_head;
  wire [WDAT_W-1:0] w_head;
  wire              aw_valid;
  wire              ar_valid;
  wire              w_valid;

  assign aw_req = {
    vote_i[`KSL_CO_D_AWPROT+:`KSL_PROT_W],
    vote_i[`KSL_CO_D_AWCACHE+:`KSL_CACHE_W],
    vote_i[`KSL_CO_D_AWLOCK],
    vote_i[`KSL_CO_D_AWBURST+:`KSL_BURST_W],
    vote_i[`KSL_CO_D_AWSIZE+:`KSL_SIZE_W],
    vote_i[`KSL_CO_D_AWLEN+:`KSL_LEN_W],
    vote_i[`KSL_CO_D_AWADDR+:`KSL_ADDR_W],
    vote_i[`KSL_CO_D_AWID+:`KSL_ID_W]
  };

  assign ar_req = {
    vote_i[`KSL_CO_D_ARPROT+:`KSL_PROT_W],
    vote_i[`KSL_CO_D_ARCACHE+:`KSL_CACHE_W],
    vote_i[`KSL_CO_D_ARLOCK],
    vote_i[`KSL_CO_D_ARBURST+:`KSL_BURST_W],
    vote_i[`KSL_CO_D_ARSIZE+:`KSL_SIZE_W],
    vote_i[`KSL_CO_D_ARLEN+:`KSL_LEN_W],
    vote_i[`KSL_CO_D_ARADDR+:`KSL_ADDR_W],
    vote_i[`KSL_CO_D_ARID+:`KSL_ID_W]
  };

  assign w_beat = {
    vote_i[`KSL_CO_D_WLAST],
    vote_i[`KSL_CO_D_WSTRB+:`KSL_STRB_W],
    vote_i[`KSL_CO_D_WDATA+:`KSL_DATA_W]
  };

  ksl_gate_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W),
      .PORTS(1)
  ) u_aw_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(aw_take),
      .data_a_i(aw_req),
      .push_b_i(1'b0),
      .data_b_i({REQ_W{1'b0}}),
      .pop_i   (write_pop),
      .valid_o (aw_valid),
      .data_o  (aw_head),
      .count_o (aw_count)
  );

  ksl_gate_fifo #(
      .WIDTH(WDAT_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W),
      .PORTS(1)
  ) u_w_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(w_take),
      .data_a_i(w_beat),
      .push_b_i(1'b0),
      .data_b_i({WDAT_W{1'b0}}),
      .pop_i   (write_pop),
      .valid_o (w_valid),
      .data_o  (w_head),
      .count_o (w_count)
  );

  ksl_gate_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W),
      .PORTS(1)
  ) u_ar_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(ar_take),
      .data_a_i(ar_req),
      .push_b_i(1'b0),
      .data_b_i({REQ_W{1'b0}}),
      .pop_i   (read_pop),
      .valid_o (ar_valid),
      .data_o  (ar_head),
      .count_o (ar_count)
  );

  // ---------------------------------------------------------------------------
  // Gate side
  // ---------------------------------------------------------------------------
  // A write is shown once both halves are queued, AW and W together.
  assign g_data_awvalid = order_valid & (order_head == ORDER_WRITE) & aw_valid & w_valid;
  assign g_data_wvalid = g_data_awvalid;
  assign g_data_arvalid = order_valid & (order_head == ORDER_READ) & ar_valid;

  assign write_pop = g_data_awvalid & g_data_awready & g_data_wready;
  assign read_pop = g_data_arvalid & g_data_arready;
  assign order_pop = write_pop | read_pop;

  assign {g_data_awprot, g_data_awcache, g_data_awlock, g_data_awburst, g_data_awsize,
          g_data_awlen, g_data_awaddr, g_data_awid} = aw_head;
  assign {g_data_arprot, g_data_arcache, g_data_arlock, g_data_arburst, g_data_arsize,
          g_data_arlen, g_data_araddr, g_data_arid} = ar_head;
  assign {g_data_wlast, g_data_wstrb, g_data_wdata} = w_head;

  // ---------------------------------------------------------------------------
  // Posted write response
  // ---------------------------------------------------------------------------
  // The response is posted when both halves of a write are queued, because
  // a queued write always reaches the gate before the quiesce point. Posting
  // it at the gate instead deadlocks a core that retires a store only after
  // every accepted write is answered: a younger write in the queue can wait
  // behind a read that waits for that store to commit. The AW IDs of writes
  // that still wait for their W are kept in order.
  wire [`KSL_ID_W-1:0] aw_id_head;
  wire                 aw_id_valid;
  wire [      PTR_W:0] aw_id_count;
  reg                  bvalid_reg;
  reg  [`KSL_ID_W-1:0] bid_reg;

  ksl_gate_fifo #(
      .WIDTH(`KSL_ID_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W),
      .PORTS(1)
  ) u_aw_id_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(aw_take & ~aw_ends),
      .data_a_i(vote_i[`KSL_CO_D_AWID+:`KSL_ID_W]),
      .push_b_i(1'b0),
      .data_b_i({`KSL_ID_W{1'b0}}),
      .pop_i   (w_ends),
      .valid_o (aw_id_valid),
      .data_o  (aw_id_head),
      .count_o (aw_id_count)
  );

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      bvalid_reg <= 1'b0;
    end else begin
      bvalid_reg <= write_end;
    end
    bid_reg <= w_ends ? aw_id_head : vote_i[`KSL_CO_D_AWID+:`KSL_ID_W];
  end

  assign lead_data_bvalid_o = bvalid_reg;
  assign lead_data_bid_o = bid_reg;
  assign lead_data_bresp_o = `KSL_RESP_OKAY;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign data_empty_o = (order_count == {(ORDER_PTR_W + 1) {1'b0}}) & ~(|ar_given_reg) &
                        ~(|aw_given_reg) & ~(|w_given_reg);
  assign data_count_o = order_count;

  // Retire, ready and halt fields of the vote are not requests. The ID queue
  // valid and count are read by the checker only.
  wire unused_skid = &{1'b0, vote_i[`KSL_CO_W-1:`KSL_CO_D_RREADY], vote_i[`KSL_CO_D_BREADY],
      vote_i[`KSL_CO_I_RREADY], aw_id_valid, aw_id_count};

endmodule
