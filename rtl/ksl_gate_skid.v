// =============================================================================
// ksl_gate_skid.v : voted request queues in front of the gate
// =============================================================================

`include "ksl_defs.vh"

module ksl_gate_skid (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush_i,
    input  wire                    hold_i,
    // core 0 valids, leading frame
    input  wire                    lead_data_awvalid_i,
    input  wire                    lead_data_wvalid_i,
    input  wire                    lead_data_arvalid_i,
    output wire                    lead_instr_arready_o,
    output wire                    lead_data_awready_o,
    output wire                    lead_data_wready_o,
    output wire                    lead_data_arready_o,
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
    output wire [             2:0] data_count_o,
    output wire                    split_write_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam [PTR_W+1:0] ROOM_LIMIT = {2'b01, {PTR_W{1'b0}}};

  // Address request fields {prot, cache, lock, burst, size, len, addr, id}
  localparam integer REQ_W = `KSL_ID_W + `KSL_ADDR_W + `KSL_LEN_W + `KSL_SIZE_W +
      `KSL_BURST_W + 1 + `KSL_CACHE_W + `KSL_PROT_W;
  localparam integer WDAT_W = `KSL_DATA_W + `KSL_STRB_W + 1;
  localparam integer DATA_ENTRY_W = 1 + REQ_W + WDAT_W;

  // ---------------------------------------------------------------------------
  // Readies given to core 0
  // ---------------------------------------------------------------------------
  // A ready given in cycle t is resolved by the vote in t+2, so the readies of
  // the last two cycles count against the queue together with its entries.
  // The instruction ready does not look at core 0's valid, so a copy-0 fault
  // on ARVALID cannot hold back the other two copies. Readies fall with rst_n
  // before it is sampled, as the gate's do.
  reg  [      1:0] instr_given_reg;
  reg  [      1:0] ar_given_reg;
  reg  [      1:0] wr_given_reg;
  reg              ar_older_reg;
  wire [  PTR_W:0] instr_count;
  wire [  PTR_W:0] data_count;
  wire [PTR_W+1:0] instr_claimed;
  wire [PTR_W+1:0] data_claimed;
  wire             instr_room;
  wire             data_room;
  wire             write_shown;
  wire             ar_ready;
  wire             wr_ready;

  assign instr_claimed = {1'b0, instr_count} + {{PTR_W{1'b0}}, instr_given_reg[0]}
                       + {{PTR_W{1'b0}}, instr_given_reg[1]};
  assign data_claimed  = {1'b0, data_count} + {{PTR_W{1'b0}}, ar_given_reg[0] | wr_given_reg[0]}
                       + {{PTR_W{1'b0}}, ar_given_reg[1] | wr_given_reg[1]};
  assign instr_room = rst_n & ~hold_i & (instr_claimed < ROOM_LIMIT);
  assign data_room = rst_n & ~hold_i & (data_claimed < ROOM_LIMIT);

  // Older request first: a read that was waiting before a write half showed
  // up goes ahead of it, and a write half shown first blocks a younger read.
  assign write_shown = lead_data_awvalid_i | lead_data_wvalid_i;
  assign ar_ready = data_room & lead_data_arvalid_i & (~write_shown | ar_older_reg);
  assign wr_ready      = data_room & lead_data_awvalid_i & lead_data_wvalid_i &
                         ~(lead_data_arvalid_i & ar_older_reg);

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      instr_given_reg <= 2'b00;
      ar_given_reg    <= 2'b00;
      wr_given_reg    <= 2'b00;
      ar_older_reg    <= 1'b0;
    end else begin
      instr_given_reg <= {instr_given_reg[0], instr_room};
      ar_given_reg    <= {ar_given_reg[0], ar_ready};
      wr_given_reg    <= {wr_given_reg[0], wr_ready};
      ar_older_reg    <= lead_data_arvalid_i & ~ar_ready & (ar_older_reg | ~write_shown);
    end
  end

  assign lead_instr_arready_o = instr_room;
  assign lead_data_awready_o  = wr_ready;
  assign lead_data_wready_o   = wr_ready;
  assign lead_data_arready_o  = ar_ready;

  // ---------------------------------------------------------------------------
  // Voted handshakes, frame of copy 2
  // ---------------------------------------------------------------------------
  // Copies 1 and 2 see the ready of t in their own frames, so the voted valid
  // of T meets the ready given in T-2. A write whose voted AW and W do not
  // meet the same ready can only come from a copy-0 fault on a valid. It is
  // dropped and reported, because the order against a younger read is lost.
  wire instr_take;
  wire ar_take;
  wire aw_seen;
  wire w_seen;
  wire wr_take;

  assign instr_take    = vote_i[`KSL_CO_I_ARVALID] & instr_given_reg[1] & ~vote_instr_bad_i;
  assign ar_take       = vote_i[`KSL_CO_D_ARVALID] & ar_given_reg[1] & ~vote_data_ar_bad_i;
  assign aw_seen       = vote_i[`KSL_CO_D_AWVALID] & wr_given_reg[1];
  assign w_seen        = vote_i[`KSL_CO_D_WVALID] & wr_given_reg[1];
  assign wr_take       = aw_seen & w_seen & ~vote_data_wr_bad_i;
  assign split_write_o = aw_seen ^ w_seen;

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
      .PTR_W(PTR_W)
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
  // Data queue, reads and writes in one order
  // ---------------------------------------------------------------------------
  wire [       REQ_W-1:0] aw_req;
  wire [       REQ_W-1:0] ar_req;
  wire [      WDAT_W-1:0] w_beat;
  wire [DATA_ENTRY_W-1:0] data_entry;
  wire [DATA_ENTRY_W-1:0] data_head;
  wire                    data_valid;
  wire                    head_write;
  wire                    data_pop;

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

  // The readies of one cycle are exclusive, so one take at most per frame
  assign data_entry = wr_take ? {1'b1, aw_req, w_beat} : {1'b0, ar_req, {WDAT_W{1'b0}}};

  ksl_gate_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_data_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .push_a_i(wr_take | ar_take),
      .data_a_i(data_entry),
      .push_b_i(1'b0),
      .data_b_i({DATA_ENTRY_W{1'b0}}),
      .pop_i   (data_pop),
      .valid_o (data_valid),
      .data_o  (data_head),
      .count_o (data_count)
  );

  assign head_write = data_head[DATA_ENTRY_W-1];
  assign data_pop = data_valid & (head_write ? (g_data_awready & g_data_wready) : g_data_arready);

  assign g_data_awvalid = data_valid & head_write;
  assign g_data_wvalid = data_valid & head_write;
  assign g_data_arvalid = data_valid & ~head_write;

  assign {g_data_awprot, g_data_awcache, g_data_awlock, g_data_awburst, g_data_awsize,
          g_data_awlen, g_data_awaddr, g_data_awid} = data_head[WDAT_W+:REQ_W];
  assign {g_data_arprot, g_data_arcache, g_data_arlock, g_data_arburst, g_data_arsize,
          g_data_arlen, g_data_araddr, g_data_arid} = data_head[WDAT_W+:REQ_W];
  assign {g_data_wlast, g_data_wstrb, g_data_wdata} = data_head[WDAT_W-1:0];

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign data_empty_o = (data_count == {(PTR_W + 1) {1'b0}}) & ~(|ar_given_reg) & ~(|wr_given_reg);
  assign data_count_o = data_count;

  // Retire, ready and halt fields of the vote are not requests
  wire unused_vote = &{1'b0, vote_i[`KSL_CO_W-1:`KSL_CO_D_RREADY], vote_i[`KSL_CO_D_BREADY],
      vote_i[`KSL_CO_I_RREADY]};

endmodule
