// =============================================================================
// ksl_commit_gate.v : commit gate between the leading core and the system
// =============================================================================
`include "ksl_defs.vh"

module ksl_commit_gate #(
    parameter integer VOTED = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // core 0 instruction port
    input  wire                      s_instr_arvalid,
    output wire                      s_instr_arready,
    input  wire [     `KSL_ID_W-1:0] s_instr_arid,
    input  wire [   `KSL_ADDR_W-1:0] s_instr_araddr,
    input  wire [    `KSL_LEN_W-1:0] s_instr_arlen,
    input  wire [   `KSL_SIZE_W-1:0] s_instr_arsize,
    input  wire [  `KSL_BURST_W-1:0] s_instr_arburst,
    input  wire                      s_instr_arlock,
    input  wire [  `KSL_CACHE_W-1:0] s_instr_arcache,
    input  wire [   `KSL_PROT_W-1:0] s_instr_arprot,
    output wire                      s_instr_rvalid,
    input  wire                      s_instr_rready,
    output wire [     `KSL_ID_W-1:0] s_instr_rid,
    output wire [   `KSL_DATA_W-1:0] s_instr_rdata,
    output wire [   `KSL_RESP_W-1:0] s_instr_rresp,
    output wire                      s_instr_rlast,
    // core 0 data port
    input  wire                      s_data_awvalid,
    output wire                      s_data_awready,
    input  wire [     `KSL_ID_W-1:0] s_data_awid,
    input  wire [   `KSL_ADDR_W-1:0] s_data_awaddr,
    input  wire [    `KSL_LEN_W-1:0] s_data_awlen,
    input  wire [   `KSL_SIZE_W-1:0] s_data_awsize,
    input  wire [  `KSL_BURST_W-1:0] s_data_awburst,
    input  wire                      s_data_awlock,
    input  wire [  `KSL_CACHE_W-1:0] s_data_awcache,
    input  wire [   `KSL_PROT_W-1:0] s_data_awprot,
    input  wire                      s_data_wvalid,
    output wire                      s_data_wready,
    input  wire [   `KSL_DATA_W-1:0] s_data_wdata,
    input  wire [   `KSL_STRB_W-1:0] s_data_wstrb,
    input  wire                      s_data_wlast,
    output wire                      s_data_bvalid,
    input  wire                      s_data_bready,
    output wire [     `KSL_ID_W-1:0] s_data_bid,
    output wire [   `KSL_RESP_W-1:0] s_data_bresp,
    input  wire                      s_data_arvalid,
    output wire                      s_data_arready,
    input  wire [     `KSL_ID_W-1:0] s_data_arid,
    input  wire [   `KSL_ADDR_W-1:0] s_data_araddr,
    input  wire [    `KSL_LEN_W-1:0] s_data_arlen,
    input  wire [   `KSL_SIZE_W-1:0] s_data_arsize,
    input  wire [  `KSL_BURST_W-1:0] s_data_arburst,
    input  wire                      s_data_arlock,
    input  wire [  `KSL_CACHE_W-1:0] s_data_arcache,
    input  wire [   `KSL_PROT_W-1:0] s_data_arprot,
    output wire                      s_data_rvalid,
    input  wire                      s_data_rready,
    output wire [     `KSL_ID_W-1:0] s_data_rid,
    output wire [   `KSL_DATA_W-1:0] s_data_rdata,
    output wire [   `KSL_RESP_W-1:0] s_data_rresp,
    output wire                      s_data_rlast,
    // system instruction port
    output wire                      m_instr_arvalid,
    input  wire                      m_instr_arready,
    output wire [     `KSL_ID_W-1:0] m_instr_arid,
    output wire [   `KSL_ADDR_W-1:0] m_instr_araddr,
    output wire [    `KSL_LEN_W-1:0] m_instr_arlen,
    output wire [   `KSL_SIZE_W-1:0] m_instr_arsize,
    output wire [  `KSL_BURST_W-1:0] m_instr_arburst,
    output wire                      m_instr_arlock,
    output wire [  `KSL_CACHE_W-1:0] m_instr_arcache,
    output wire [   `KSL_PROT_W-1:0] m_instr_arprot,
    input  wire                      m_instr_rvalid,
    output wire                      m_instr_rready,
    input  wire [     `KSL_ID_W-1:0] m_instr_rid,
    input  wire [   `KSL_DATA_W-1:0] m_instr_rdata,
    input  wire [   `KSL_RESP_W-1:0] m_instr_rresp,
    input  wire                      m_instr_rlast,
    // system data port
    output wire                      m_data_awvalid,
    input  wire                      m_data_awready,
    output wire [     `KSL_ID_W-1:0] m_data_awid,
    output wire [   `KSL_ADDR_W-1:0] m_data_awaddr,
    output wire [    `KSL_LEN_W-1:0] m_data_awlen,
    output wire [   `KSL_SIZE_W-1:0] m_data_awsize,
    output wire [  `KSL_BURST_W-1:0] m_data_awburst,
    output wire                      m_data_awlock,
    output wire [  `KSL_CACHE_W-1:0] m_data_awcache,
    output wire [   `KSL_PROT_W-1:0] m_data_awprot,
    output wire                      m_data_wvalid,
    input  wire                      m_data_wready,
    output wire [   `KSL_DATA_W-1:0] m_data_wdata,
    output wire [   `KSL_STRB_W-1:0] m_data_wstrb,
    output wire                      m_data_wlast,
    input  wire                      m_data_bvalid,
    output wire                      m_data_bready,
    input  wire [     `KSL_ID_W-1:0] m_data_bid,
    input  wire [   `KSL_RESP_W-1:0] m_data_bresp,
    output wire                      m_data_arvalid,
    input  wire                      m_data_arready,
    output wire [     `KSL_ID_W-1:0] m_data_arid,
    output wire [   `KSL_ADDR_W-1:0] m_data_araddr,
    output wire [    `KSL_LEN_W-1:0] m_data_arlen,
    output wire [   `KSL_SIZE_W-1:0] m_data_arsize,
    output wire [  `KSL_BURST_W-1:0] m_data_arburst,
    output wire                      m_data_arlock,
    output wire [  `KSL_CACHE_W-1:0] m_data_arcache,
    output wire [   `KSL_PROT_W-1:0] m_data_arprot,
    input  wire                      m_data_rvalid,
    output wire                      m_data_rready,
    input  wire [     `KSL_ID_W-1:0] m_data_rid,
    input  wire [   `KSL_DATA_W-1:0] m_data_rdata,
    input  wire [   `KSL_RESP_W-1:0] m_data_rresp,
    input  wire                      m_data_rlast,
    // normal-memory windows: base[31:12] with enable in bit 0, mask[31:12]
    input  wire [ `KSL_WIN_N*32-1:0] win_base_i,
    input  wire [ `KSL_WIN_N*32-1:0] win_mask_i,
    // compare status, lead cycle t seen in t+3
    input  wire                      cmp_eq_instr_ar_i,
    input  wire                      cmp_eq_data_aw_i,
    input  wire                      cmp_eq_data_w_i,
    input  wire                      cmp_eq_data_ar_i,
    input  wire                      store_checked_i,
    input  wire                      mm_valid_i,
    // sequencer
    input  wire                      freeze_i,
    input  wire                      core_flush_i,
    input  wire                      resume_i,
    output wire                      drain_done_o,
    // shadow state
    input  wire [    `KSL_SEQ_W-1:0] commit_mem_count_i,
    output wire [    `KSL_SEQ_W-1:0] next_seq_o,
    output wire [`KSL_ERR_VEC_W-1:0] load_err_vec_o,
    input  wire                      wq_high_i,
    // I/O log record
    output wire                      log_push_o,
    input  wire                      log_ready_i,
    input  wire [`KSL_LOG_PTR_W-1:0] log_push_idx_i,
    output wire [    `KSL_SEQ_W-1:0] log_seq_o,
    output wire [   `KSL_KIND_W-1:0] log_kind_o,
    output wire [   `KSL_ADDR_W-1:0] log_addr_o,
    output wire [   `KSL_SIZE_W-1:0] log_size_o,
    output wire [   `KSL_STRB_W-1:0] log_strb_o,
    output wire [   `KSL_DATA_W-1:0] log_data_o,
    output wire [     `KSL_ID_W-1:0] log_id_o,
    output wire                      log_resp_valid_o,
    output wire [`KSL_LOG_PTR_W-1:0] log_resp_idx_o,
    output wire [   `KSL_DATA_W-1:0] log_resp_data_o,
    output wire [   `KSL_RESP_W-1:0] log_resp_resp_o,
    // I/O log replay
    input  wire                      replay_active_i,
    input  wire [    `KSL_SEQ_W-1:0] replay_seq_i,
    output wire                      rq_valid_o,
    output wire [    `KSL_SEQ_W-1:0] rq_seq_o,
    output wire [   `KSL_KIND_W-1:0] rq_kind_o,
    output wire [   `KSL_ADDR_W-1:0] rq_addr_o,
    output wire [   `KSL_SIZE_W-1:0] rq_size_o,
    output wire [   `KSL_STRB_W-1:0] rq_strb_o,
    output wire [   `KSL_DATA_W-1:0] rq_data_o,
    input  wire                      rq_hit_i,
    input  wire                      rq_match_i,
    input  wire                      rq_done_i,
    input  wire [   `KSL_DATA_W-1:0] rq_rdata_i,
    input  wire [   `KSL_RESP_W-1:0] rq_rresp_i,
    output wire                      rq_take_o,
    // collector sources
    output wire                      src_wr_buserr_o,
    output wire [   `KSL_ADDR_W-1:0] src_wr_buserr_info_o,
    output wire                      src_protocol_o,
    output wire [   `KSL_ADDR_W-1:0] src_protocol_info_o,
    // status
    output wire [               2:0] hold_occ_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam integer IDX_W = `KSL_HOLD_IDX_W;
  localparam integer BQ_W = `KSL_ID_W;
  localparam [`KSL_SEQ_W-1:0] SEQ_WINDOW = (1 << (`KSL_SEQ_W - 1)) - 1;

  function automatic in_window;
    input [`KSL_ADDR_W-1:12] addr;
    input [`KSL_WIN_N*32-1:0] base;
    input [`KSL_WIN_N*32-1:0] mask;
    integer w;
    begin
      in_window = 1'b0;
      for (w = 0; w < `KSL_WIN_N; w = w + 1) begin
        if (base[w*32] && (((addr[31:12] ^ base[w*32+12+:20]) & mask[w*32+12+:20]) == 20'd0)) begin
          in_window = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Enable, freeze and resume
  // ---------------------------------------------------------------------------
  reg  enable_reg;
  reg  frozen_reg;
  reg  settled_reg;
  wire frozen;
  wire freeze_start;

  // The resume pulse ends a freeze whatever freeze_i shows in its cycle.
  assign freeze_start = mm_valid_i || (freeze_i && !resume_i);

  // Readies come from the registered out-of-reset state, never from rst_n
  // itself. A handshake on the first edge of a reset is discarded by it.
  wire enable;
  assign enable = enable_reg;
  assign frozen = frozen_reg || freeze_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg  <= 1'b0;
      frozen_reg  <= 1'b0;
      settled_reg <= 1'b0;
    end else begin
      enable_reg <= 1'b1;
      // a mismatch in the resume cycle keeps the gate frozen
      if (freeze_start) begin
        frozen_reg  <= 1'b1;
        settled_reg <= frozen_reg;
      end else if (resume_i) begin
        frozen_reg  <= 1'b0;
        settled_reg <= 1'b0;
      end else begin
        settled_reg <= frozen_reg;
      end
    end
  end

  // commit_mem_count_i lags a freeze by a cycle, so entries are judged
  // uncommitted only from the second frozen cycle on
  wire discard;
  assign discard = frozen_reg && settled_reg;

  // ---------------------------------------------------------------------------
  // Acceptance order
  // ---------------------------------------------------------------------------
  reg                       ar_wait_reg;
  reg                       write_wait_reg;
  reg                       write_older_reg;
  wire                      write_first;
  wire                      load_first;
  reg                       sink_reg;
  reg  [    `KSL_LEN_W-1:0] sink_count_reg;
  reg  [     `KSL_ID_W-1:0] store_id_reg;
  reg                       store_wlast_reg;
  reg  [    `KSL_SEQ_W-1:0] next_seq_reg;
  reg  [`KSL_ERR_VEC_W-1:0] load_err_reg;

  wire                      accept_open;
  wire                      port_open;
  wire                      hold_full;
  wire                      hold_empty;
  wire                      hold_part;
  wire                      hold_part_aw;
  wire                      held_read;
  wire                      reads_full;
  wire                      reads_empty;
  wire                      issue_space;
  wire                      read_ok;
  wire                      store_ok;
  wire                      aw_ok;
  wire                      w_ok;
  wire                      ar_take;
  wire                      aw_take;
  wire                      w_take;
  wire                      store_start;
  wire                      store_end;
  wire                      clash;
  wire                      sink_handshake;
  wire                      sink_last;
  wire [               2:0] bq_count_full;
  wire                      bq_space;
  wire [         IDX_W-1:0] read_slot;
  wire [    `KSL_SEQ_W-1:0] hold_head_seq;
  wire [    `KSL_SEQ_W-1:0] seq_distance;
  wire                      seq_window_open;

  // Program order comes from the cycle in which each valid first rose, kept
  // in registers, so no ready depends on a valid or a field of its own
  // cycle. The core contract never presents a load and a store first in the
  // same cycle.
  assign write_first = write_wait_reg && (!ar_wait_reg || write_older_reg);
  assign load_first = ar_wait_reg && !write_first;

  // Sequence numbers are ordered modulo 256, so no request is taken while the
  // oldest hold entry lies 127 or more numbers behind the next one. A
  // committed write that the system neither takes nor answers would
  // otherwise count as uncommitted again and could be discarded. Entries
  // behind the head are younger.
  assign seq_distance = next_seq_reg - hold_head_seq;
  assign seq_window_open = hold_empty || (seq_distance < SEQ_WINDOW);

  assign port_open = enable && !frozen && !core_flush_i;
  assign accept_open = port_open && !sink_reg && seq_window_open;

  // A load is refused while an older store half waits or an entry is
  // incomplete, and while any read is held, because its ID is not known
  // before the handshake. Its class is not known either, so it needs room
  // both in the hold buffer and in the system read queue.
  assign read_ok = accept_open && !write_first && !hold_part && !held_read && !hold_full &&
      !reads_full && issue_space;

  // A store's first half allocates its entry. The second half is always
  // taken, and no other store starts while an entry is incomplete.
  assign store_ok = accept_open && !load_first && !hold_part && !hold_full && bq_space;
  assign aw_ok = store_ok || (port_open && hold_part && !hold_part_aw);
  assign w_ok = store_ok || (port_open && hold_part && hold_part_aw) || (port_open && sink_reg);

  assign s_data_arready = read_ok;
  assign s_data_awready = aw_ok;
  assign s_data_wready = w_ok;

  assign ar_take = s_data_arvalid && read_ok;
  assign aw_take = s_data_awvalid && aw_ok;
  assign w_take = s_data_wvalid && w_ok && !sink_reg;
  assign store_start = (aw_take || w_take) && !hold_part;
  assign store_end = hold_part ? (hold_part_aw ? w_take : aw_take) : (aw_take && w_take);

  // A load taken in the cycle in which a store starts breaks the contract.
  // It is ordered first, answered locally with SLVERR so that the hold
  // buffer takes one entry per cycle, and reported as a protocol violation.
  assign clash = ar_take && store_start;

  assign sink_handshake = sink_reg && s_data_wvalid && s_data_wready;
  assign sink_last = sink_handshake && (s_data_wlast || (sink_count_reg == 8'd1));

  // A request that waits across a freeze is still older than anything the
  // core presents afterwards, so the order is kept through it.
  always @(posedge clk) begin
    if (!rst_n || core_flush_i) begin
      ar_wait_reg     <= 1'b0;
      write_wait_reg  <= 1'b0;
      write_older_reg <= 1'b0;
    end else begin
      ar_wait_reg     <= s_data_arvalid && !ar_take;
      write_wait_reg  <= (s_data_awvalid && !aw_take) || (s_data_wvalid && !w_ok && !sink_reg);
      write_older_reg <= write_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Data port classification
  // ---------------------------------------------------------------------------
  // At most one address is classified per cycle. A store's AW takes the
  // window check, and a load that clashes with it is answered locally.
  wire [`KSL_ADDR_W-1:12] class_addr;
  wire                    normal_region;
  wire                    ar_legal;
  wire                    ar_normal;
  wire                    ar_direct;
  wire                    ar_held;
  wire                    aw_legal;

  assign class_addr = aw_take ? s_data_awaddr[`KSL_ADDR_W-1:12] : s_data_araddr[`KSL_ADDR_W-1:12];
  assign normal_region = in_window(class_addr, win_base_i, win_mask_i);

  assign ar_legal = (s_data_arlen == {`KSL_LEN_W{1'b0}}) && (s_data_arsize <= 3'd2);
  assign ar_normal = normal_region && ar_legal;
  assign aw_legal = (s_data_awlen == {`KSL_LEN_W{1'b0}}) && (s_data_awsize <= 3'd2);

  // During replay every read waits for the compare and the log's answer,
  // so that only an access both copies agree on can be a departure.
  assign ar_direct = ar_normal && !replay_active_i && !clash;
  assign ar_held = ar_take && !ar_direct && !clash;

  // ---------------------------------------------------------------------------
  // Write beats past the first of an illegal burst
  // ---------------------------------------------------------------------------
  // The AW's length and ID and the first W's WLAST are kept until the store
  // is complete. Beats after the first of an illegal burst are taken and
  // dropped until WLAST or the burst length, whichever comes first, so the
  // core never stalls.
  wire burst_done;
  assign burst_done = (aw_take ? (s_data_awlen == {`KSL_LEN_W{1'b0}}) :
      (sink_count_reg == {`KSL_LEN_W{1'b0}})) || (w_take ? s_data_wlast : store_wlast_reg);

  always @(posedge clk) begin
    if (!rst_n || core_flush_i) begin
      sink_reg <= 1'b0;
    end else if (store_end && !burst_done) begin
      sink_reg <= 1'b1;
    end else if (sink_last) begin
      sink_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_count_reg  <= {`KSL_LEN_W{1'b0}};
      store_wlast_reg <= 1'b0;
    end else begin
      if (aw_take) begin
        sink_count_reg <= s_data_awlen;
      end else if (sink_handshake) begin
        sink_count_reg <= sink_count_reg - 1'b1;
      end
      if (w_take) begin
        store_wlast_reg <= s_data_wlast;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      store_id_reg <= s_data_awid;
    end
  end

  // ---------------------------------------------------------------------------
  // Posted write responses
  // ---------------------------------------------------------------------------
  wire            bq_push;
  wire [BQ_W-1:0] bq_data;
  wire            bq_valid;
  wire [BQ_W-1:0] bq_head;
  wire            bq_keep;
  reg             bq_shown_reg;

  assign bq_push = (store_end && burst_done) || sink_last;
  assign bq_data = aw_take ? s_data_awid : store_id_reg;

  // The freeze empties the queue, except for a response already shown,
  // which stays until the core takes it or its reset starts.
  assign bq_keep = bq_shown_reg && !core_flush_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      bq_shown_reg <= 1'b0;
    end else begin
      bq_shown_reg <= s_data_bvalid && !s_data_bready;
    end
  end

  ksl_gate_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(4),
      .PTR_W(2),
      .PORTS(1)
  ) u_b_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (core_flush_i || (frozen && !bq_keep)),
      .push_a_i(bq_push),
      .data_a_i(bq_data),
      .push_b_i(1'b0),
      .data_b_i({BQ_W{1'b0}}),
      .pop_i   (s_data_bvalid && s_data_bready),
      .valid_o (bq_valid),
      .data_o  (bq_head),
      .count_o (bq_count_full)
  );

  assign bq_space = (bq_count_full != 3'd4);
  assign s_data_bvalid = bq_valid && (!frozen || bq_keep);
  assign s_data_bid = bq_head;
  assign s_data_bresp = `KSL_RESP_OKAY;

  // ---------------------------------------------------------------------------
  // Sequence numbers and load errors
  // ---------------------------------------------------------------------------
  wire                  err_set;
  wire [           3:0] err_idx;
  wire [`KSL_SEQ_W-1:0] alloc_seq;
  wire [           1:0] seq_step;

  // a clashing load takes the number before the store's
  assign alloc_seq = next_seq_reg + {{(`KSL_SEQ_W - 1) {1'b0}}, ar_take && store_start};
  assign seq_step  = {ar_take && store_start, ar_take ^ store_start};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_seq_reg <= {`KSL_SEQ_W{1'b0}};
    end else if (resume_i) begin
      next_seq_reg <= commit_mem_count_i;
    end else if (ar_take || store_start) begin
      next_seq_reg <= next_seq_reg + {{(`KSL_SEQ_W - 2) {1'b0}}, seq_step};
    end
  end

  // A flag is cleared when its number is given and one cycle after the
  // number commits, so a load that faults without a request never reads the
  // flag of an older number. The committed count moves by at most one per
  // cycle.
  reg  [3:0] commit_idx_reg;
  wire       commit_step;

  assign commit_step = (commit_mem_count_i[3:0] != commit_idx_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_idx_reg <= 4'd0;
    end else begin
      commit_idx_reg <= commit_mem_count_i[3:0];
    end
  end

  // A clash gives out two numbers at once. The flag of the second is the
  // flag of the first rotated up by one place.
  wire [`KSL_ERR_VEC_W-1:0] seq_flag;
  wire [`KSL_ERR_VEC_W-1:0] given_flags;

  assign seq_flag = {{(`KSL_ERR_VEC_W - 1) {1'b0}}, 1'b1} << next_seq_reg[3:0];
  assign given_flags = ({`KSL_ERR_VEC_W{ar_take || store_start}} & seq_flag) |
      ({`KSL_ERR_VEC_W{ar_take && store_start}} &
       {seq_flag[`KSL_ERR_VEC_W-2:0], seq_flag[`KSL_ERR_VEC_W-1]});

  // every uncommitted request is gone at resume
  always @(posedge clk) begin
    if (!rst_n || resume_i) begin
      load_err_reg <= {`KSL_ERR_VEC_W{1'b0}};
    end else begin
      load_err_reg <= load_err_reg & ~given_flags;
      if (commit_step) begin
        load_err_reg[commit_idx_reg] <= 1'b0;
      end
      if (err_set) begin
        load_err_reg[err_idx] <= 1'b1;
      end
    end
  end

  assign next_seq_o = next_seq_reg;
  assign load_err_vec_o = load_err_reg;

  // ---------------------------------------------------------------------------
  // Hold buffer
  // ---------------------------------------------------------------------------
  wire                          hold_alloc;
  wire [       `KSL_STRB_W-1:0] fwd_mask;
  wire [       `KSL_DATA_W-1:0] fwd_data;
  wire [`KSL_HOLD_DEPTH*26-1:0] wr_block;
  wire [   `KSL_HOLD_DEPTH-1:0] wr_block_valid;
  wire [   `KSL_HOLD_DEPTH-1:0] wr_block_checked;
  wire                          rel_ar;
  wire                          rel_ar_space;
  wire [       `KSL_ADDR_W-1:0] rel_ar_addr;
  wire [       `KSL_SIZE_W-1:0] rel_ar_size;
  wire [      `KSL_BURST_W-1:0] rel_ar_burst;
  wire                          rel_ar_lock;
  wire [      `KSL_CACHE_W-1:0] rel_ar_cache;
  wire [       `KSL_PROT_W-1:0] rel_ar_prot;
  wire [         `KSL_ID_W-1:0] rel_ar_id;
  wire [             IDX_W-1:0] rel_ar_slot;
  wire                          rel_ar_logged;
  wire                          answer_valid;
  wire [             IDX_W-1:0] answer_slot;
  wire [       `KSL_DATA_W-1:0] answer_data;
  wire [       `KSL_RESP_W-1:0] answer_resp;
  wire                          data_protocol;
  wire [       `KSL_ADDR_W-1:0] data_protocol_info;
  wire                          fetch_protocol;
  wire [       `KSL_ADDR_W-1:0] fetch_protocol_info;
  wire                          fetch_idle;
  wire [  `KSL_OUTSTANDING-1:0] drop_slots;

  assign hold_alloc = ar_held || store_start;

  ksl_gate_hold #(
      .VOTED(VOTED)
  ) u_hold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable_i            (enable),
      .alloc_i             (hold_alloc),
      .alloc_write_i       (store_start),
      .fill_addr_i         (ar_held || aw_take),
      .fill_data_i         (w_take),
      .alloc_device_i      (!normal_region),
      .alloc_illegal_i     (aw_take ? !aw_legal : !ar_legal),
      .alloc_seq_i         (alloc_seq),
      .alloc_addr_i        (aw_take ? s_data_awaddr : s_data_araddr),
      .alloc_size_i        (aw_take ? s_data_awsize : s_data_arsize),
      .alloc_burst_i       (aw_take ? s_data_awburst : s_data_arburst),
      .alloc_lock_i        (aw_take ? s_data_awlock : s_data_arlock),
      .alloc_cache_i       (aw_take ? s_data_awcache : s_data_arcache),
      .alloc_prot_i        (aw_take ? s_data_awprot : s_data_arprot),
      .alloc_id_i          (aw_take ? s_data_awid : s_data_arid),
      .alloc_data_i        (s_data_wdata),
      .alloc_strb_i        (s_data_wstrb),
      .alloc_slot_i        (read_slot),
      .full_o              (hold_full),
      .empty_o             (hold_empty),
      .occupancy_o         (hold_occ_o),
      .part_o              (hold_part),
      .part_aw_o           (hold_part_aw),
      .held_read_o         (held_read),
      .head_seq_o          (hold_head_seq),
      .cmp_eq_data_aw_i    (cmp_eq_data_aw_i),
      .cmp_eq_data_w_i     (cmp_eq_data_w_i),
      .cmp_eq_data_ar_i    (cmp_eq_data_ar_i),
      .store_checked_i     (store_checked_i),
      .commit_mem_count_i  (commit_mem_count_i),
      .frozen_i            (frozen),
      .discard_i           (discard),
      .resume_i            (resume_i),
      .flush_i             (core_flush_i),
      .drop_slots_o        (drop_slots),
      .fwd_addr_i          (s_data_araddr[`KSL_ADDR_W-1:2]),
      .fwd_mask_o          (fwd_mask),
      .fwd_data_o          (fwd_data),
      .wr_block_o          (wr_block),
      .wr_block_valid_o    (wr_block_valid),
      .wr_block_checked_o  (wr_block_checked),
      .rel_ar_o            (rel_ar),
      .rel_ar_space_i      (rel_ar_space),
      .rel_ar_addr_o       (rel_ar_addr),
      .rel_ar_size_o       (rel_ar_size),
      .rel_ar_burst_o      (rel_ar_burst),
      .rel_ar_lock_o       (rel_ar_lock),
      .rel_ar_cache_o      (rel_ar_cache),
      .rel_ar_prot_o       (rel_ar_prot),
      .rel_ar_id_o         (rel_ar_id),
      .rel_ar_slot_o       (rel_ar_slot),
      .rel_ar_logged_o     (rel_ar_logged),
      .answer_valid_o      (answer_valid),
      .answer_slot_o       (answer_slot),
      .answer_data_o       (answer_data),
      .answer_resp_o       (answer_resp),
      .m_data_awvalid      (m_data_awvalid),
      .m_data_awready      (m_data_awready),
      .m_data_awid         (m_data_awid),
      .m_data_awaddr       (m_data_awaddr),
      .m_data_awlen        (m_data_awlen),
      .m_data_awsize       (m_data_awsize),
      .m_data_awburst      (m_data_awburst),
      .m_data_awlock       (m_data_awlock),
      .m_data_awcache      (m_data_awcache),
      .m_data_awprot       (m_data_awprot),
      .m_data_wvalid       (m_data_wvalid),
      .m_data_wready       (m_data_wready),
      .m_data_wdata        (m_data_wdata),
      .m_data_wstrb        (m_data_wstrb),
      .m_data_wlast        (m_data_wlast),
      .m_data_bvalid       (m_data_bvalid),
      .m_data_bready       (m_data_bready),
      .m_data_bid          (m_data_bid),
      .m_data_bresp        (m_data_bresp),
      .log_push_o          (log_push_o),
      .log_ready_i         (log_ready_i),
      .log_seq_o           (log_seq_o),
      .log_kind_o          (log_kind_o),
      .log_addr_o          (log_addr_o),
      .log_size_o          (log_size_o),
      .log_strb_o          (log_strb_o),
      .log_data_o          (log_data_o),
      .log_id_o            (log_id_o),
      .replay_active_i     (replay_active_i),
      .replay_seq_i        (replay_seq_i),
      .rq_valid_o          (rq_valid_o),
      .rq_seq_o            (rq_seq_o),
      .rq_kind_o           (rq_kind_o),
      .rq_addr_o           (rq_addr_o),
      .rq_size_o           (rq_size_o),
      .rq_strb_o           (rq_strb_o),
      .rq_data_o           (rq_data_o),
      .rq_hit_i            (rq_hit_i),
      .rq_match_i          (rq_match_i),
      .rq_done_i           (rq_done_i),
      .rq_rdata_i          (rq_rdata_i),
      .rq_rresp_i          (rq_rresp_i),
      .rq_take_o           (rq_take_o),
      .src_wr_buserr_o     (src_wr_buserr_o),
      .src_wr_buserr_info_o(src_wr_buserr_info_o),
      .src_protocol_o      (data_protocol),
      .src_protocol_info_o (data_protocol_info)
  );

  // ---------------------------------------------------------------------------
  // Read tracker
  // ---------------------------------------------------------------------------
  ksl_gate_reads u_reads (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable_i          (enable),
      .frozen_i          (frozen),
      .flush_i           (core_flush_i),
      .drop_slots_i      (drop_slots),
      .commit_mem_count_i(commit_mem_count_i),
      .alloc_i           (ar_take),
      .alloc_issue_i     (ar_direct),
      .alloc_local_i     (clash),
      .alloc_id_i        (s_data_arid),
      .alloc_seq_i       (next_seq_reg),
      .alloc_len_i       (s_data_arlen),
      .alloc_addr_i      (s_data_araddr),
      .alloc_size_i      (s_data_arsize),
      .alloc_burst_i     (s_data_arburst),
      .alloc_lock_i      (s_data_arlock),
      .alloc_cache_i     (s_data_arcache),
      .alloc_prot_i      (s_data_arprot),
      .alloc_mask_i      (ar_normal ? fwd_mask : {`KSL_STRB_W{1'b0}}),
      .alloc_data_i      (fwd_data),
      .alloc_slot_o      (read_slot),
      .full_o            (reads_full),
      .empty_o           (reads_empty),
      .issue_space_o     (issue_space),
      .rel_ar_i          (rel_ar),
      .rel_ar_addr_i     (rel_ar_addr),
      .rel_ar_size_i     (rel_ar_size),
      .rel_ar_burst_i    (rel_ar_burst),
      .rel_ar_lock_i     (rel_ar_lock),
      .rel_ar_cache_i    (rel_ar_cache),
      .rel_ar_prot_i     (rel_ar_prot),
      .rel_ar_id_i       (rel_ar_id),
      .rel_ar_slot_i     (rel_ar_slot),
      .rel_ar_logged_i   (rel_ar_logged),
      .rel_ar_space_o    (rel_ar_space),
      .log_push_idx_i    (log_push_idx_i),
      .answer_valid_i    (answer_valid),
      .answer_slot_i     (answer_slot),
      .answer_data_i     (answer_data),
      .answer_resp_i     (answer_resp),
      .m_data_arvalid    (m_data_arvalid),
      .m_data_arready    (m_data_arready),
      .m_data_arid       (m_data_arid),
      .m_data_araddr     (m_data_araddr),
      .m_data_arlen      (m_data_arlen),
      .m_data_arsize     (m_data_arsize),
      .m_data_arburst    (m_data_arburst),
      .m_data_arlock     (m_data_arlock),
      .m_data_arcache    (m_data_arcache),
      .m_data_arprot     (m_data_arprot),
      .m_data_rvalid     (m_data_rvalid),
      .m_data_rready     (m_data_rready),
      .m_data_rid        (m_data_rid),
      .m_data_rdata      (m_data_rdata),
      .m_data_rresp      (m_data_rresp),
      .m_data_rlast      (m_data_rlast),
      .s_data_rvalid     (s_data_rvalid),
      .s_data_rready     (s_data_rready),
      .s_data_rid        (s_data_rid),
      .s_data_rdata      (s_data_rdata),
      .s_data_rresp      (s_data_rresp),
      .s_data_rlast      (s_data_rlast),
      .log_resp_valid_o  (log_resp_valid_o),
      .log_resp_idx_o    (log_resp_idx_o),
      .log_resp_data_o   (log_resp_data_o),
      .log_resp_resp_o   (log_resp_resp_o),
      .err_set_o         (err_set),
      .err_idx_o         (err_idx)
  );

  // ---------------------------------------------------------------------------
  // Instruction port
  // ---------------------------------------------------------------------------
  ksl_gate_fetch #(
      .VOTED(VOTED)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable_i           (enable),
      .frozen_i           (frozen),
      .frozen_reg_i       (frozen_reg),
      .flush_i            (core_flush_i),
      .wq_high_i          (wq_high_i),
      .win_base_i         (win_base_i),
      .win_mask_i         (win_mask_i),
      .cmp_eq_instr_ar_i  (cmp_eq_instr_ar_i),
      .wr_block_i         (wr_block),
      .wr_block_valid_i   (wr_block_valid),
      .wr_block_checked_i (wr_block_checked),
      .s_instr_arvalid    (s_instr_arvalid),
      .s_instr_arready    (s_instr_arready),
      .s_instr_arid       (s_instr_arid),
      .s_instr_araddr     (s_instr_araddr),
      .s_instr_arlen      (s_instr_arlen),
      .s_instr_arsize     (s_instr_arsize),
      .s_instr_arburst    (s_instr_arburst),
      .s_instr_arlock     (s_instr_arlock),
      .s_instr_arcache    (s_instr_arcache),
      .s_instr_arprot     (s_instr_arprot),
      .s_instr_rvalid     (s_instr_rvalid),
      .s_instr_rready     (s_instr_rready),
      .s_instr_rid        (s_instr_rid),
      .s_instr_rdata      (s_instr_rdata),
      .s_instr_rresp      (s_instr_rresp),
      .s_instr_rlast      (s_instr_rlast),
      .m_instr_arvalid    (m_instr_arvalid),
      .m_instr_arready    (m_instr_arready),
      .m_instr_arid       (m_instr_arid),
      .m_instr_araddr     (m_instr_araddr),
      .m_instr_arlen      (m_instr_arlen),
      .m_instr_arsize     (m_instr_arsize),
      .m_instr_arburst    (m_instr_arburst),
      .m_instr_arlock     (m_instr_arlock),
      .m_instr_arcache    (m_instr_arcache),
      .m_instr_arprot     (m_instr_arprot),
      .m_instr_rvalid     (m_instr_rvalid),
      .m_instr_rready     (m_instr_rready),
      .m_instr_rid        (m_instr_rid),
      .m_instr_rdata      (m_instr_rdata),
      .m_instr_rresp      (m_instr_rresp),
      .m_instr_rlast      (m_instr_rlast),
      .idle_o             (fetch_idle),
      .src_protocol_o     (fetch_protocol),
      .src_protocol_info_o(fetch_protocol_info)
  );

  // ---------------------------------------------------------------------------
  // Protocol source
  // ---------------------------------------------------------------------------
  // Reports that meet are made one per cycle: a local answer of the hold
  // buffer first, because its word is read from the entry in the pulse
  // cycle, then a clash, then the fetch. The fetch keeps its word until its
  // next local answer starts, and the clash keeps the load's address until
  // the next clash.
  reg                    clash_report_reg;
  reg                    clash_wait_reg;
  reg                    fetch_wait_reg;
  wire [`KSL_ADDR_W-1:0] clash_addr;
  wire                   clash_pending;
  wire                   fetch_pending;

  assign clash_pending = clash_report_reg || clash_wait_reg;
  assign fetch_pending = fetch_protocol || fetch_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clash_report_reg <= 1'b0;
      clash_wait_reg   <= 1'b0;
      fetch_wait_reg   <= 1'b0;
    end else begin
      clash_report_reg <= clash;
      clash_wait_reg   <= clash_pending && data_protocol;
      fetch_wait_reg   <= fetch_pending && (data_protocol || clash_pending);
    end
  end

  // The voted build's input queues show a load or a store, never both, so no
  // load clashes there and no address is kept.
  generate
    if (VOTED == 0) begin : g_clash_addr
      wire                   clash_clk;
      reg  [`KSL_ADDR_W-1:0] clash_addr_reg;

      ksl_clock_gate u_clash_gate (
          .clk_i(clk),
          .en_i (clash),
          .clk_o(clash_clk)
      );

      always @(posedge clash_clk) begin
        clash_addr_reg <= s_data_araddr;
      end

      assign clash_addr = clash_addr_reg;
    end else begin : g_voted
      assign clash_addr = {`KSL_ADDR_W{1'b0}};
    end
  endgenerate

  assign src_protocol_o = data_protocol || clash_pending || fetch_pending;
  assign src_protocol_info_o = data_protocol ? data_protocol_info :
      clash_pending ? clash_addr : fetch_protocol_info;

  // ---------------------------------------------------------------------------
  // Drain status
  // ---------------------------------------------------------------------------
  reg drain_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_done_reg <= 1'b0;
    end else begin
      drain_done_reg <= hold_empty && reads_empty && fetch_idle;
    end
  end

  assign drain_done_o = drain_done_reg;

endmodule
