// =============================================================================
// ksl_gate_hold.v : data hold buffer, release and write channels
// =============================================================================
`include "ksl_defs.vh"
`include "ksl_seq.vh"

module ksl_gate_hold #(
    parameter integer VOTED = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          enable_i,
    // allocation at acceptance
    input  wire                          alloc_i,
    input  wire                          alloc_write_i,
    input  wire                          fill_addr_i,
    input  wire                          fill_data_i,
    input  wire                          alloc_device_i,
    input  wire                          alloc_illegal_i,
    input  wire [        `KSL_SEQ_W-1:0] alloc_seq_i,
    input  wire [       `KSL_ADDR_W-1:0] alloc_addr_i,
    input  wire [       `KSL_SIZE_W-1:0] alloc_size_i,
    input  wire [      `KSL_BURST_W-1:0] alloc_burst_i,
    input  wire                          alloc_lock_i,
    input  wire [      `KSL_CACHE_W-1:0] alloc_cache_i,
    input  wire [       `KSL_PROT_W-1:0] alloc_prot_i,
    input  wire [         `KSL_ID_W-1:0] alloc_id_i,
    input  wire [       `KSL_DATA_W-1:0] alloc_data_i,
    input  wire [       `KSL_STRB_W-1:0] alloc_strb_i,
    input  wire [   `KSL_HOLD_IDX_W-1:0] alloc_slot_i,
    output wire                          full_o,
    output wire                          empty_o,
    output wire [                   2:0] occupancy_o,
    output wire                          part_o,
    output wire                          part_aw_o,
    output wire                          held_read_o,
    output wire [        `KSL_SEQ_W-1:0] head_seq_o,
    // compare and commit
    input  wire                          cmp_eq_data_aw_i,
    input  wire                          cmp_eq_data_w_i,
    input  wire                          cmp_eq_data_ar_i,
    input  wire                          store_checked_i,
    input  wire [        `KSL_SEQ_W-1:0] commit_mem_count_i,
    input  wire                          frozen_i,
    input  wire                          discard_i,
    input  wire                          resume_i,
    input  wire                          flush_i,
    output reg  [  `KSL_OUTSTANDING-1:0] drop_slots_o,
    // forwarding lookup
    input  wire [       `KSL_ADDR_W-1:2] fwd_addr_i,
    output reg  [       `KSL_STRB_W-1:0] fwd_mask_o,
    output reg  [       `KSL_DATA_W-1:0] fwd_data_o,
    // pending write blocks for the fetch overlap check
    output wire [`KSL_HOLD_DEPTH*26-1:0] wr_block_o,
    output wire [   `KSL_HOLD_DEPTH-1:0] wr_block_valid_o,
    output wire [   `KSL_HOLD_DEPTH-1:0] wr_block_checked_o,
    // device read release
    output wire                          rel_ar_o,
    input  wire                          rel_ar_space_i,
    output wire [       `KSL_ADDR_W-1:0] rel_ar_addr_o,
    output wire [       `KSL_SIZE_W-1:0] rel_ar_size_o,
    output wire [      `KSL_BURST_W-1:0] rel_ar_burst_o,
    output wire                          rel_ar_lock_o,
    output wire [      `KSL_CACHE_W-1:0] rel_ar_cache_o,
    output wire [       `KSL_PROT_W-1:0] rel_ar_prot_o,
    output wire [         `KSL_ID_W-1:0] rel_ar_id_o,
    output wire [   `KSL_HOLD_IDX_W-1:0] rel_ar_slot_o,
    output wire                          rel_ar_logged_o,
    // local and replay answers to reads
    output wire                          answer_valid_o,
    output wire [   `KSL_HOLD_IDX_W-1:0] answer_slot_o,
    output wire [       `KSL_DATA_W-1:0] answer_data_o,
    output wire [       `KSL_RESP_W-1:0] answer_resp_o,
    // system write channels
    output wire                          m_data_awvalid,
    input  wire                          m_data_awready,
    output wire [         `KSL_ID_W-1:0] m_data_awid,
    output wire [       `KSL_ADDR_W-1:0] m_data_awaddr,
    output wire [        `KSL_LEN_W-1:0] m_data_awlen,
    output wire [       `KSL_SIZE_W-1:0] m_data_awsize,
    output wire [      `KSL_BURST_W-1:0] m_data_awburst,
    output wire                          m_data_awlock,
    output wire [      `KSL_CACHE_W-1:0] m_data_awcache,
    output wire [       `KSL_PROT_W-1:0] m_data_awprot,
    output wire                          m_data_wvalid,
    input  wire                          m_data_wready,
    output wire [       `KSL_DATA_W-1:0] m_data_wdata,
    output wire [       `KSL_STRB_W-1:0] m_data_wstrb,
    output wire                          m_data_wlast,
    input  wire                          m_data_bvalid,
    output wire                          m_data_bready,
    // one AWID outward, so the response ID carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `KSL_ID_W-1:0] m_data_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `KSL_RESP_W-1:0] m_data_bresp,
    // I/O log record
    output wire                          log_push_o,
    input  wire                          log_ready_i,
    output wire [        `KSL_SEQ_W-1:0] log_seq_o,
    output wire [       `KSL_KIND_W-1:0] log_kind_o,
    output wire [       `KSL_ADDR_W-1:0] log_addr_o,
    output wire [       `KSL_SIZE_W-1:0] log_size_o,
    output wire [       `KSL_STRB_W-1:0] log_strb_o,
    output wire [       `KSL_DATA_W-1:0] log_data_o,
    output wire [         `KSL_ID_W-1:0] log_id_o,
    // I/O log replay
    input  wire                          replay_active_i,
    input  wire [        `KSL_SEQ_W-1:0] replay_seq_i,
    output wire                          rq_valid_o,
    output wire [        `KSL_SEQ_W-1:0] rq_seq_o,
    output wire [       `KSL_KIND_W-1:0] rq_kind_o,
    output wire [       `KSL_ADDR_W-1:0] rq_addr_o,
    output wire [       `KSL_SIZE_W-1:0] rq_size_o,
    output wire [       `KSL_STRB_W-1:0] rq_strb_o,
    output wire [       `KSL_DATA_W-1:0] rq_data_o,
    input  wire                          rq_hit_i,
    input  wire                          rq_match_i,
    input  wire                          rq_done_i,
    input  wire [       `KSL_DATA_W-1:0] rq_rdata_i,
    input  wire [       `KSL_RESP_W-1:0] rq_rresp_i,
    output wire                          rq_take_o,
    // collector sources
    output reg                           src_wr_buserr_o,
    output wire [       `KSL_ADDR_W-1:0] src_wr_buserr_info_o,
    output reg                           src_protocol_o,
    output wire [       `KSL_ADDR_W-1:0] src_protocol_info_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam integer DEPTH = `KSL_HOLD_DEPTH;
  localparam integer IDX_W = `KSL_HOLD_IDX_W;
  localparam integer ORD_W = 4;
  localparam integer BLK_W = 26;

  `KSL_SEQ_FUNCTIONS

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  reg  [       DEPTH-1:0] valid_reg;
  reg  [       DEPTH-1:0] released_reg;
  reg  [       DEPTH-1:0] done_reg;
  reg  [       DEPTH-1:0] cmp_ok_reg;
  reg  [       DEPTH-1:0] cmp_half_reg;
  reg  [       DEPTH-1:0] cmp_bad_reg;
  reg  [       DEPTH-1:0] checked_reg;
  reg  [       DEPTH-1:0] committed_reg;
  reg  [       DEPTH-1:0] write_reg;
  reg  [       DEPTH-1:0] device_reg;
  reg  [       DEPTH-1:0] illegal_reg;

  // entry payload, no reset
  wire [  `KSL_SEQ_W-1:0] entry_seq       [0:DEPTH-1];
  wire [       ORD_W-1:0] entry_order     [0:DEPTH-1];
  wire [ `KSL_ADDR_W-1:0] entry_addr      [0:DEPTH-1];
  wire [ `KSL_SIZE_W-1:0] entry_size      [0:DEPTH-1];
  wire [`KSL_BURST_W-1:0] entry_burst     [0:DEPTH-1];
  wire [       DEPTH-1:0] entry_lock;
  wire [`KSL_CACHE_W-1:0] entry_cache     [0:DEPTH-1];
  wire [ `KSL_PROT_W-1:0] entry_prot      [0:DEPTH-1];
  wire [   `KSL_ID_W-1:0] entry_id        [0:DEPTH-1];
  wire [ `KSL_DATA_W-1:0] entry_data      [0:DEPTH-1];
  wire [ `KSL_STRB_W-1:0] entry_strb      [0:DEPTH-1];
  wire [       IDX_W-1:0] entry_slot      [0:DEPTH-1];

  reg  [       IDX_W-1:0] head_reg;
  reg  [       IDX_W-1:0] release_reg;
  reg  [       IDX_W-1:0] tail_reg;
  reg  [         IDX_W:0] count_reg;
  reg  [       ORD_W-1:0] write_count_reg;
  reg  [       ORD_W-1:0] check_count_reg;

  // incomplete store, always the youngest entry
  reg                     part_reg;
  reg                     part_aw_reg;
  wire [       IDX_W-1:0] fill_idx;

  // compare delay line, lead cycle t to t+3
  reg  [             2:0] pipe_valid_reg;
  reg  [             2:0] pipe_write_reg;
  reg  [             2:0] pipe_addr_reg;
  reg  [             2:0] pipe_data_reg;
  reg  [     IDX_W*3-1:0] pipe_idx_reg;

  // ---------------------------------------------------------------------------
  // Age ranks relative to the head
  // ---------------------------------------------------------------------------
  reg  [       IDX_W-1:0] rank            [0:DEPTH-1];
  always @(*) begin : age_rank
    integer k;
    for (k = 0; k < DEPTH; k = k + 1) begin
      rank[k] = k[IDX_W-1:0] - head_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry order against the committed count
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] entry_older;
  always @(*) begin : commit_order
    integer k;
    for (k = 0; k < DEPTH; k = k + 1) begin
      entry_older[k] = ksl_seq_older(entry_seq[k], commit_mem_count_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Release candidate
  // ---------------------------------------------------------------------------
  wire                  cand_valid;
  wire                  cand_write;
  wire                  cand_device;
  wire                  cand_illegal;
  wire                  cand_committed;
  wire                  cand_eligible;
  wire                  cand_commit_next;
  wire                  cand_unlogged;
  wire                  older_write_open;
  wire                  order_ok;
  wire                  freeze_ok;
  wire                  system_space;
  wire                  log_needed;
  wire                  log_ok;
  wire                  replay_check;
  wire                  replay_take;
  wire                  replay_block;
  wire                  release_local;
  wire                  release_ready;
  wire                  release_system;
  wire                  release_any;
  wire                  release_advance;
  wire [     DEPTH-1:0] write_open;
  wire [`KSL_SEQ_W-1:0] cand_seq;

  assign write_open = valid_reg & released_reg & write_reg & ~done_reg;
  assign older_write_open = |write_open;

  assign cand_valid = valid_reg[release_reg] & ~released_reg[release_reg];
  assign cand_write = write_reg[release_reg];
  assign cand_device = device_reg[release_reg];
  assign cand_illegal = illegal_reg[release_reg];
  assign cand_committed = committed_reg[release_reg];
  assign cand_seq = entry_seq[release_reg];
  assign cand_eligible    = cand_valid && !cmp_bad_reg[release_reg] &&
      ((cmp_ok_reg[release_reg] && (!cand_write || checked_reg[release_reg])) || cand_committed);
  assign freeze_ok = !frozen_i || cand_committed;

  // device accesses wait for every older write response
  assign order_ok = !cand_device || !older_write_open;

  // An uncommitted write leaves only as the next memory instruction to
  // commit. Normal loads are not logged, so a write released any earlier
  // could be seen by an older load that runs again after a rollback.
  // The voted build also takes a count that has already passed the write.
  // A voted store can commit in the cycle its check flag is set, and the
  // committed flag would add a cycle behind it.
  assign cand_commit_next = cand_committed || (cand_seq == commit_mem_count_i) ||
      ((VOTED != 0) && entry_older[release_reg]);

  wire aw_space;
  wire w_space;
  assign system_space = cand_write ? (aw_space && w_space) : rel_ar_space_i;

  // The log is kept in sequence order, so the commit test here uses the
  // count itself and not the committed flag, which lags it by a cycle.
  // Normal reads are never logged, also when replay holds them.
  assign log_needed = (cand_write || cand_device) && !entry_older[release_reg];
  assign log_ok = !log_needed || log_ready_i;

  // The log answers the request combinationally, and its answer is
  // registered here to keep the log compare out of the release decision. An
  // answer is used only for the candidate it was given for. During replay
  // only a request older than the log's replay entry was never logged and
  // may be sent. One at the entry waits for the log's answer, and a newer
  // one is a departure and stays.
  reg rq_seen_reg;
  reg rq_hit_reg;
  reg rq_match_reg;
  reg rq_done_reg;

  assign replay_check = replay_active_i && cand_eligible && !cand_illegal && freeze_ok;
  assign replay_take = replay_check && rq_seen_reg && rq_hit_reg && rq_match_reg && rq_done_reg;
  assign cand_unlogged = ksl_seq_older(cand_seq, replay_seq_i);
  assign replay_block = replay_active_i && !cand_unlogged;

  assign release_local = cand_eligible && cand_illegal && freeze_ok;
  assign release_ready = cand_eligible && !cand_illegal && freeze_ok && order_ok &&
      (!cand_write || cand_commit_next) && system_space && !replay_block;
  assign release_system = release_ready && log_ok;
  assign release_any = release_local || replay_take || release_system;

  // ---------------------------------------------------------------------------
  // Replay request
  // ---------------------------------------------------------------------------
  assign rq_valid_o = replay_check;
  assign rq_seq_o = cand_seq;
  assign rq_kind_o = cand_write ? `KSL_KIND_WRITE : `KSL_KIND_READ;
  assign rq_addr_o = entry_addr[release_reg];
  assign rq_size_o = entry_size[release_reg];
  assign rq_strb_o = cand_write ? entry_strb[release_reg] : {`KSL_STRB_W{1'b0}};
  assign rq_data_o = entry_data[release_reg];
  assign rq_take_o = replay_take;

  // ---------------------------------------------------------------------------
  // Answers to reads made here
  // ---------------------------------------------------------------------------
  assign answer_valid_o = (release_local || replay_take) && !cand_write;
  assign answer_slot_o = entry_slot[release_reg];
  // The log's replay entry does not change between its registered answer and
  // the take, so its data is read directly in the take cycle.
  assign answer_data_o = release_local ? {`KSL_DATA_W{1'b0}} : rq_rdata_i;
  assign answer_resp_o = release_local ? `KSL_RESP_SLVERR : rq_rresp_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_seen_reg <= 1'b0;
    end else begin
      rq_seen_reg <= replay_check && !release_advance;
    end
  end

  // These are read only with rq_seen_reg set and carry no reset.
  always @(posedge clk) begin
    rq_hit_reg   <= rq_hit_i;
    rq_match_reg <= rq_match_i;
    rq_done_reg  <= rq_done_i;
  end

  // ---------------------------------------------------------------------------
  // Device read release
  // ---------------------------------------------------------------------------
  assign rel_ar_o = release_system && !cand_write;
  assign rel_ar_addr_o = entry_addr[release_reg];
  assign rel_ar_size_o = entry_size[release_reg];
  assign rel_ar_burst_o = entry_burst[release_reg];
  assign rel_ar_lock_o = entry_lock[release_reg];
  assign rel_ar_cache_o = entry_cache[release_reg];
  assign rel_ar_prot_o = entry_prot[release_reg];
  assign rel_ar_id_o = entry_id[release_reg];
  assign rel_ar_slot_o = entry_slot[release_reg];
  assign rel_ar_logged_o = log_needed;

  // ---------------------------------------------------------------------------
  // System write channels
  // ---------------------------------------------------------------------------
  // The queues hold entry indices only. A released write stays in the buffer
  // until its response, which comes after both of its handshakes, so the
  // entry fields are stable while the system reads them.
  wire             aw_push;
  wire             aw_valid;
  wire [IDX_W-1:0] aw_idx;
  wire [      1:0] aw_count;
  wire             w_valid;
  wire [IDX_W-1:0] w_idx;
  wire [      1:0] w_count;
  wire             aw_handshake;

  assign aw_push  = release_system && cand_write;
  assign aw_space = (aw_count != 2'd2);
  assign w_space  = (w_count != 2'd2);

  ksl_gate_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(2),
      .PTR_W(1),
      .PORTS(1)
  ) u_aw_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (1'b0),
      .push_a_i(aw_push),
      .data_a_i(release_reg),
      .push_b_i(1'b0),
      .data_b_i({IDX_W{1'b0}}),
      .pop_i   (aw_handshake),
      .valid_o (aw_valid),
      .data_o  (aw_idx),
      .count_o (aw_count)
  );

  ksl_gate_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(2),
      .PTR_W(1),
      .PORTS(1)
  ) u_w_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (1'b0),
      .push_a_i(aw_push),
      .data_a_i(release_reg),
      .push_b_i(1'b0),
      .data_b_i({IDX_W{1'b0}}),
      .pop_i   (m_data_wvalid && m_data_wready),
      .valid_o (w_valid),
      .data_o  (w_idx),
      .count_o (w_count)
  );

  assign aw_handshake = m_data_awvalid && m_data_awready;

  assign m_data_awvalid = aw_valid;
  assign m_data_awid = {`KSL_ID_W{1'b0}};
  assign m_data_awlen = {`KSL_LEN_W{1'b0}};
  assign m_data_awaddr = entry_addr[aw_idx];
  assign m_data_awsize = entry_size[aw_idx];
  assign m_data_awburst = entry_burst[aw_idx];
  assign m_data_awlock = entry_lock[aw_idx];
  assign m_data_awcache = entry_cache[aw_idx];
  assign m_data_awprot = entry_prot[aw_idx];
  assign m_data_wvalid = w_valid;
  assign m_data_wdata = entry_data[w_idx];
  assign m_data_wstrb = entry_strb[w_idx];
  assign m_data_wlast = 1'b1;
  assign m_data_bready = enable_i;

  // ---------------------------------------------------------------------------
  // Write response match
  // ---------------------------------------------------------------------------
  // One AWID outward, so the response belongs to the oldest open write.
  reg [DEPTH-1:0] b_match;
  reg             b_found;
  always @(*) begin : write_response_match
    integer k, j;
    for (k = 0; k < DEPTH; k = k + 1) begin
      b_match[k] = write_open[k];
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (write_open[j] && (rank[j] < rank[k])) begin
          b_match[k] = 1'b0;
        end
      end
    end
    b_found = |write_open;
  end

  wire b_handshake;
  assign b_handshake = m_data_bvalid && m_data_bready;

  // ---------------------------------------------------------------------------
  // Log record
  // ---------------------------------------------------------------------------
  // The push is a request, and the log writes the entry only with its ready,
  // so that the log's checker sees a release that waits on a full log.
  assign log_push_o = release_ready && log_needed;
  assign log_seq_o = cand_seq;
  assign log_kind_o = rq_kind_o;
  assign log_addr_o = entry_addr[release_reg];
  assign log_size_o = entry_size[release_reg];
  assign log_strb_o = rq_strb_o;
  assign log_data_o = cand_write ? entry_data[release_reg] : {`KSL_DATA_W{1'b0}};
  assign log_id_o = entry_id[release_reg];

  // ---------------------------------------------------------------------------
  // Forwarding lookup
  // ---------------------------------------------------------------------------
  // The youngest older write wins each byte. Every write still in the buffer
  // without its response is older than the read being accepted.
  reg [DEPTH-1:0] fwd_hit;
  reg [DEPTH-1:0] fwd_cover;
  reg [DEPTH-1:0] fwd_win;
  always @(*) begin : forward_lookup
    integer k, j, b;
    fwd_mask_o = {`KSL_STRB_W{1'b0}};
    fwd_data_o = {`KSL_DATA_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      fwd_hit[k] = valid_reg[k] && write_reg[k] && !done_reg[k] && !illegal_reg[k] &&
          (entry_addr[k][`KSL_ADDR_W-1:2] == fwd_addr_i);
    end
    for (b = 0; b < `KSL_STRB_W; b = b + 1) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        fwd_cover[k] = fwd_hit[k] && entry_strb[k][b];
      end
      for (k = 0; k < DEPTH; k = k + 1) begin
        fwd_win[k] = fwd_cover[k];
        for (j = 0; j < DEPTH; j = j + 1) begin
          if (fwd_cover[j] && (rank[j] > rank[k])) begin
            fwd_win[k] = 1'b0;
          end
        end
      end
      fwd_mask_o[b] = |fwd_cover;
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (fwd_win[k]) begin
          fwd_data_o[b*8+:8] = fwd_data_o[b*8+:8] | entry_data[k][b*8+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status exports
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_block
      assign wr_block_o[g*BLK_W+:BLK_W] = entry_addr[g][`KSL_ADDR_W-1:6];
      assign wr_block_valid_o[g] = valid_reg[g] && write_reg[g] && !done_reg[g] && !illegal_reg[g] &&
          !(part_reg && !part_aw_reg && (fill_idx == g[IDX_W-1:0]));
      assign wr_block_checked_o[g] = checked_reg[g];
    end
  endgenerate

  assign held_read_o = |(valid_reg & ~write_reg & ~released_reg);
  assign part_o = part_reg;
  assign part_aw_o = part_aw_reg;
  assign head_seq_o = entry_seq[head_reg];

  assign full_o = (count_reg == DEPTH[IDX_W:0]);
  assign empty_o = (count_reg == {(IDX_W + 1) {1'b0}});
  assign occupancy_o = count_reg;

  // ---------------------------------------------------------------------------
  // Pointers and counters
  // ---------------------------------------------------------------------------
  wire pop;
  assign pop = valid_reg[head_reg] && released_reg[head_reg] && done_reg[head_reg];
  // In a full buffer whose entries are all released the pointer stays on
  // the tail, where the next entry will be allocated. Walking on over the
  // older entries as they are freed would reach the new one a cycle late.
  assign release_advance = valid_reg[release_reg] &&
      (release_any || (released_reg[release_reg] && (release_reg != tail_reg)));

  // A store's second half fills the entry that its first half allocated.
  // Nothing else is allocated while an entry is incomplete.
  assign fill_idx = part_reg ? tail_reg - 1'b1 : tail_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_i || discard_i) begin
      part_reg    <= 1'b0;
      part_aw_reg <= 1'b0;
    end else if (alloc_i && alloc_write_i) begin
      part_reg    <= fill_addr_i ^ fill_data_i;
      part_aw_reg <= fill_addr_i;
    end else if (fill_addr_i || fill_data_i) begin
      part_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= {IDX_W{1'b0}};
      release_reg     <= {IDX_W{1'b0}};
      tail_reg        <= {IDX_W{1'b0}};
      count_reg       <= {(IDX_W + 1) {1'b0}};
      write_count_reg <= {ORD_W{1'b0}};
      check_count_reg <= {ORD_W{1'b0}};
    end else begin
      if (alloc_i) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (release_advance) begin
        release_reg <= release_reg + 1'b1;
      end
      count_reg <= count_reg + {{IDX_W{1'b0}}, alloc_i} - {{IDX_W{1'b0}}, pop};
      if (alloc_i && alloc_write_i) begin
        write_count_reg <= write_count_reg + 1'b1;
      end
      // Check credits of stores that never reached the buffer die with the
      // rollback, so the count restarts level with the accepted writes.
      if (resume_i) begin
        check_count_reg <= write_count_reg;
      end else if (store_checked_i) begin
        check_count_reg <= check_count_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare delay line
  // ---------------------------------------------------------------------------
  // Each half of a store is compared in its own cycle, and an entry counts
  // as equal once both halves have compared equal.
  wire pipe_push;
  assign pipe_push = alloc_i || (part_reg && (fill_addr_i || fill_data_i));

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      pipe_valid_reg <= 3'b000;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[1:0], pipe_push};
    end
  end

  // The stage fields are read only with their valid bit and carry no reset.
  always @(posedge clk) begin
    pipe_write_reg <= {pipe_write_reg[1:0], alloc_write_i || part_reg};
    pipe_addr_reg  <= {pipe_addr_reg[1:0], fill_addr_i};
    pipe_data_reg  <= {pipe_data_reg[1:0], fill_data_i};
    pipe_idx_reg   <= {pipe_idx_reg[IDX_W*2-1:0], fill_idx};
  end

  // The voted stream has been compared before it arrives, so the voted
  // build takes its result in the acceptance cycle and skips the three
  // stages.
  wire             cmp_valid;
  wire [IDX_W-1:0] cmp_idx;
  wire             cmp_write;
  wire             cmp_addr;
  wire             cmp_data;
  wire             cmp_equal;
  wire             cmp_half;
  wire             cmp_half_seen;

  assign cmp_valid = (VOTED != 0) ? pipe_push : pipe_valid_reg[2];
  assign cmp_idx = (VOTED != 0) ? fill_idx : pipe_idx_reg[IDX_W*3-1:IDX_W*2];
  assign cmp_write = (VOTED != 0) ? (alloc_write_i || part_reg) : pipe_write_reg[2];
  assign cmp_addr = (VOTED != 0) ? fill_addr_i : pipe_addr_reg[2];
  assign cmp_data = (VOTED != 0) ? fill_data_i : pipe_data_reg[2];
  assign cmp_equal = cmp_write ?
      ((cmp_eq_data_aw_i || !cmp_addr) && (cmp_eq_data_w_i || !cmp_data)) : cmp_eq_data_ar_i;
  assign cmp_half = cmp_write && (cmp_addr ^ cmp_data);

  // an entry allocated in this cycle has no half compared yet
  assign cmp_half_seen = cmp_half_reg[cmp_idx] && !((VOTED != 0) && alloc_i);

  // ---------------------------------------------------------------------------
  // Entry control
  // ---------------------------------------------------------------------------
  wire [ORD_W-1:0] check_last;
  reg  [ORD_W-1:0] check_diff [0:DEPTH-1];

  assign check_last = check_count_reg - 1'b1;

  always @(*) begin : check_distance
    integer k;
    for (k = 0; k < DEPTH; k = k + 1) begin
      check_diff[k] = check_last - entry_order[k];
    end
  end

  // Read slots of discarded entries. A committed held read keeps its slot,
  // because it is still released and its system response must be drained.
  always @(*) begin : discarded_reads
    integer k;
    drop_slots_o = {`KSL_OUTSTANDING{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (discard_i && valid_reg[k] && !released_reg[k] && !committed_reg[k] && !write_reg[k]) begin
        drop_slots_o[entry_slot[k]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : entry_control
    integer k;
    if (!rst_n) begin
      valid_reg     <= {DEPTH{1'b0}};
      released_reg  <= {DEPTH{1'b0}};
      done_reg      <= {DEPTH{1'b0}};
      cmp_ok_reg    <= {DEPTH{1'b0}};
      cmp_half_reg  <= {DEPTH{1'b0}};
      cmp_bad_reg   <= {DEPTH{1'b0}};
      checked_reg   <= {DEPTH{1'b0}};
      committed_reg <= {DEPTH{1'b0}};
      write_reg     <= {DEPTH{1'b0}};
      device_reg    <= {DEPTH{1'b0}};
      illegal_reg   <= {DEPTH{1'b0}};
    end else begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        // store check credit counted in write order
        if (valid_reg[k] && write_reg[k] && !check_diff[k][ORD_W-1]) begin
          checked_reg[k] <= 1'b1;
        end

        committed_reg[k] <= valid_reg[k] && entry_older[k];

        // uncommitted entries die once the freeze has settled
        if (discard_i && valid_reg[k] && !released_reg[k] && !committed_reg[k]) begin
          released_reg[k] <= 1'b1;
          done_reg[k]     <= 1'b1;
        end

        if (b_handshake && b_match[k]) begin
          done_reg[k] <= 1'b1;
        end
      end

      // a core reset ends an incomplete store, which never reaches memory
      if (flush_i && part_reg) begin
        released_reg[fill_idx] <= 1'b1;
        done_reg[fill_idx]     <= 1'b1;
      end

      if (release_any) begin
        released_reg[release_reg] <= 1'b1;
        // reads hand their response to the tracker, writes wait for B
        if (!cand_write || !release_system) begin
          done_reg[release_reg] <= 1'b1;
        end
      end

      if (pop) begin
        valid_reg[head_reg] <= 1'b0;
      end

      if (alloc_i) begin
        valid_reg[tail_reg]     <= 1'b1;
        released_reg[tail_reg]  <= 1'b0;
        done_reg[tail_reg]      <= 1'b0;
        cmp_ok_reg[tail_reg]    <= 1'b0;
        cmp_half_reg[tail_reg]  <= 1'b0;
        cmp_bad_reg[tail_reg]   <= 1'b0;
        checked_reg[tail_reg]   <= 1'b0;
        committed_reg[tail_reg] <= 1'b0;
        write_reg[tail_reg]     <= alloc_write_i;
      end

      if (fill_addr_i) begin
        device_reg[fill_idx]  <= alloc_device_i;
        illegal_reg[fill_idx] <= alloc_illegal_i;
      end

      // after the allocation, so that a voted result lands on the new entry
      if (cmp_valid) begin
        if (!cmp_equal) begin
          cmp_bad_reg[cmp_idx] <= 1'b1;
        end else if (cmp_half && !cmp_half_seen) begin
          cmp_half_reg[cmp_idx] <= 1'b1;
        end else begin
          cmp_ok_reg[cmp_idx] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload, clock gates per entry and half
  // ---------------------------------------------------------------------------
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_payload
      wire entry_clk;
      wire addr_clk;
      wire data_clk;

      ksl_clock_gate u_gate (
          .clk_i(clk),
          .en_i (alloc_i && (tail_reg == g[IDX_W-1:0])),
          .clk_o(entry_clk)
      );

      ksl_clock_gate u_addr_gate (
          .clk_i(clk),
          .en_i (fill_addr_i && (fill_idx == g[IDX_W-1:0])),
          .clk_o(addr_clk)
      );

      ksl_clock_gate u_data_gate (
          .clk_i(clk),
          .en_i (fill_data_i && (fill_idx == g[IDX_W-1:0])),
          .clk_o(data_clk)
      );

      reg [  `KSL_SEQ_W-1:0] seq_reg;
      reg [       ORD_W-1:0] order_reg;
      reg [       IDX_W-1:0] slot_reg;
      reg [ `KSL_ADDR_W-1:0] addr_reg;
      reg [ `KSL_SIZE_W-1:0] size_reg;
      reg [`KSL_BURST_W-1:0] burst_reg;
      reg                    lock_reg;
      reg [`KSL_CACHE_W-1:0] cache_reg;
      reg [ `KSL_PROT_W-1:0] prot_reg;
      reg [   `KSL_ID_W-1:0] id_reg;
      reg [ `KSL_DATA_W-1:0] data_reg;
      reg [ `KSL_STRB_W-1:0] strb_reg;

      always @(posedge entry_clk) begin
        seq_reg   <= alloc_seq_i;
        order_reg <= write_count_reg;
        slot_reg  <= alloc_slot_i;
      end

      always @(posedge addr_clk) begin
        addr_reg  <= alloc_addr_i;
        size_reg  <= alloc_size_i;
        burst_reg <= alloc_burst_i;
        lock_reg  <= alloc_lock_i;
        cache_reg <= alloc_cache_i;
        prot_reg  <= alloc_prot_i;
        id_reg    <= alloc_id_i;
      end

      always @(posedge data_clk) begin
        data_reg <= alloc_data_i;
        strb_reg <= alloc_strb_i;
      end

      assign entry_seq[g]   = seq_reg;
      assign entry_order[g] = order_reg;
      assign entry_slot[g]  = slot_reg;
      assign entry_addr[g]  = addr_reg;
      assign entry_size[g]  = size_reg;
      assign entry_burst[g] = burst_reg;
      assign entry_lock[g]  = lock_reg;
      assign entry_cache[g] = cache_reg;
      assign entry_prot[g]  = prot_reg;
      assign entry_id[g]    = id_reg;
      assign entry_data[g]  = data_reg;
      assign entry_strb[g]  = strb_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Collector sources
  // ---------------------------------------------------------------------------
  // b_match is one-hot, so its index selects the address
  reg [IDX_W-1:0] b_idx;
  always @(*) begin : write_response_index
    integer k;
    b_idx = {IDX_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (b_match[k]) begin
        b_idx = b_idx | k[IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      src_wr_buserr_o <= 1'b0;
      src_protocol_o  <= 1'b0;
    end else begin
      src_wr_buserr_o <= b_handshake && b_found && (m_data_bresp != `KSL_RESP_OKAY);
      src_protocol_o  <= release_local;
    end
  end

  // The information words are read from the entry in the pulse cycle. Its
  // done flag was set only at the event, so it cannot have been popped and
  // allocated again yet.
  reg [IDX_W-1:0] buserr_idx_reg;
  reg [IDX_W-1:0] protocol_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buserr_idx_reg   <= {IDX_W{1'b0}};
      protocol_idx_reg <= {IDX_W{1'b0}};
    end else begin
      if (b_handshake) begin
        buserr_idx_reg <= b_idx;
      end
      if (release_local) begin
        protocol_idx_reg <= release_reg;
      end
    end
  end

  assign src_wr_buserr_info_o = entry_addr[buserr_idx_reg];
  assign src_protocol_info_o  = entry_addr[protocol_idx_reg];

endmodule
