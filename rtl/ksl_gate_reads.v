// =============================================================================
// ksl_gate_reads.v : data read tracker, merge and response order
// =============================================================================
`include "ksl_defs.vh"
`include "ksl_seq.vh"

module ksl_gate_reads (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        enable_i,
    input  wire                        frozen_i,
    input  wire                        flush_i,
    input  wire [`KSL_OUTSTANDING-1:0] drop_slots_i,
    input  wire [      `KSL_SEQ_W-1:0] commit_mem_count_i,
    // allocation at acceptance
    input  wire                        alloc_i,
    input  wire                        alloc_issue_i,
    input  wire                        alloc_local_i,
    input  wire [       `KSL_ID_W-1:0] alloc_id_i,
    input  wire [      `KSL_SEQ_W-1:0] alloc_seq_i,
    input  wire [      `KSL_LEN_W-1:0] alloc_len_i,
    input  wire [     `KSL_ADDR_W-1:0] alloc_addr_i,
    input  wire [     `KSL_SIZE_W-1:0] alloc_size_i,
    input  wire [    `KSL_BURST_W-1:0] alloc_burst_i,
    input  wire                        alloc_lock_i,
    input  wire [    `KSL_CACHE_W-1:0] alloc_cache_i,
    input  wire [     `KSL_PROT_W-1:0] alloc_prot_i,
    input  wire [     `KSL_STRB_W-1:0] alloc_mask_i,
    input  wire [     `KSL_DATA_W-1:0] alloc_data_i,
    output wire [ `KSL_HOLD_IDX_W-1:0] alloc_slot_o,
    output wire                        full_o,
    output wire                        empty_o,
    output wire                        issue_space_o,
    // device read release from the hold buffer
    input  wire                        rel_ar_i,
    input  wire [     `KSL_ADDR_W-1:0] rel_ar_addr_i,
    input  wire [     `KSL_SIZE_W-1:0] rel_ar_size_i,
    input  wire [    `KSL_BURST_W-1:0] rel_ar_burst_i,
    input  wire                        rel_ar_lock_i,
    input  wire [    `KSL_CACHE_W-1:0] rel_ar_cache_i,
    input  wire [     `KSL_PROT_W-1:0] rel_ar_prot_i,
    input  wire [       `KSL_ID_W-1:0] rel_ar_id_i,
    input  wire [ `KSL_HOLD_IDX_W-1:0] rel_ar_slot_i,
    input  wire                        rel_ar_logged_i,
    output wire                        rel_ar_space_o,
    input  wire [  `KSL_LOG_PTR_W-1:0] log_push_idx_i,
    // answers made inside the gate
    input  wire                        answer_valid_i,
    input  wire [ `KSL_HOLD_IDX_W-1:0] answer_slot_i,
    input  wire [     `KSL_DATA_W-1:0] answer_data_i,
    input  wire [     `KSL_RESP_W-1:0] answer_resp_i,
    // system read channels
    output wire                        m_data_arvalid,
    input  wire                        m_data_arready,
    output wire [       `KSL_ID_W-1:0] m_data_arid,
    output wire [     `KSL_ADDR_W-1:0] m_data_araddr,
    output wire [      `KSL_LEN_W-1:0] m_data_arlen,
    output wire [     `KSL_SIZE_W-1:0] m_data_arsize,
    output wire [    `KSL_BURST_W-1:0] m_data_arburst,
    output wire                        m_data_arlock,
    output wire [    `KSL_CACHE_W-1:0] m_data_arcache,
    output wire [     `KSL_PROT_W-1:0] m_data_arprot,
    input  wire                        m_data_rvalid,
    output wire                        m_data_rready,
    input  wire [       `KSL_ID_W-1:0] m_data_rid,
    input  wire [     `KSL_DATA_W-1:0] m_data_rdata,
    input  wire [     `KSL_RESP_W-1:0] m_data_rresp,
    // every system read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        m_data_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    // core read response
    output wire                        s_data_rvalid,
    input  wire                        s_data_rready,
    output wire [       `KSL_ID_W-1:0] s_data_rid,
    output wire [     `KSL_DATA_W-1:0] s_data_rdata,
    output wire [     `KSL_RESP_W-1:0] s_data_rresp,
    output wire                        s_data_rlast,
    // log response
    output reg                         log_resp_valid_o,
    output reg  [  `KSL_LOG_PTR_W-1:0] log_resp_idx_o,
    output reg  [     `KSL_DATA_W-1:0] log_resp_data_o,
    output reg  [     `KSL_RESP_W-1:0] log_resp_resp_o,
    // load error vector update
    output wire                        err_set_o,
    output wire [                 3:0] err_idx_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam integer SLOTS = `KSL_OUTSTANDING;
  localparam integer IDX_W = `KSL_HOLD_IDX_W;
  localparam integer AR_W = `KSL_ADDR_W + `KSL_SIZE_W + `KSL_BURST_W + 1 + `KSL_CACHE_W +
      `KSL_PROT_W + `KSL_ID_W;

  `KSL_SEQ_FUNCTIONS

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  reg  [         SLOTS-1:0] valid_reg;
  reg  [         SLOTS-1:0] issued_reg;
  reg  [         SLOTS-1:0] arrived_reg;
  reg  [         SLOTS-1:0] logged_reg;
  reg  [         SLOTS-1:0] committed_reg;

  // slot payload, no reset
  wire [     `KSL_ID_W-1:0] slot_id       [0:SLOTS-1];
  wire [    `KSL_SEQ_W-1:0] slot_seq      [0:SLOTS-1];
  wire [    `KSL_LEN_W-1:0] slot_len      [0:SLOTS-1];
  wire [   `KSL_STRB_W-1:0] slot_mask     [0:SLOTS-1];
  wire [   `KSL_DATA_W-1:0] data_reg      [0:SLOTS-1];
  wire [   `KSL_RESP_W-1:0] resp_reg      [0:SLOTS-1];
  reg  [`KSL_LOG_PTR_W-1:0] log_idx_reg   [0:SLOTS-1];

  reg  [         IDX_W-1:0] head_reg;
  reg  [         IDX_W-1:0] tail_reg;
  reg  [           IDX_W:0] count_reg;
  reg  [    `KSL_LEN_W-1:0] beat_reg;


  assign alloc_slot_o = tail_reg;
  assign full_o       = (count_reg == SLOTS[IDX_W:0]);
  assign empty_o      = (count_reg == {(IDX_W + 1) {1'b0}});

  // ---------------------------------------------------------------------------
  // Request queue toward the system
  // ---------------------------------------------------------------------------
  wire            ar_valid;
  wire [AR_W-1:0] ar_head;
  wire [     1:0] ar_count;
  wire            ar_handshake;

  // A held read is not released in a cycle that accepts a direct read, so
  // both share one push port.
  wire            issue_direct;
  assign issue_direct = alloc_i && alloc_issue_i;

  ksl_gate_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2),
      .PTR_W(1),
      .PORTS(1)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush_i(1'b0),
      .push_a_i(rel_ar_i || issue_direct),
      .data_a_i(rel_ar_i ? {
        rel_ar_id_i,
        rel_ar_prot_i,
        rel_ar_cache_i,
        rel_ar_lock_i,
        rel_ar_burst_i,
        rel_ar_size_i,
        rel_ar_addr_i
      } : {
        alloc_id_i,
        alloc_prot_i,
        alloc_cache_i,
        alloc_lock_i,
        alloc_burst_i,
        alloc_size_i,
        alloc_addr_i
      }),
      .push_b_i(1'b0),
      .data_b_i({AR_W{1'b0}}),
      .pop_i(ar_handshake),
      .valid_o(ar_valid),
      .data_o(ar_head),
      .count_o(ar_count)
  );

  // A held read needs the queue empty and no direct read in the same cycle.
  assign issue_space_o  = (ar_count != 2'd2);
  assign rel_ar_space_o = (ar_count == 2'd0) && !issue_direct;

  assign ar_handshake   = m_data_arvalid && m_data_arready;

  // A logged read takes its log index at release, when the log records it.
  wire ar_log_take;
  assign ar_log_take = rel_ar_i && rel_ar_logged_i;
  assign {m_data_arid, m_data_arprot, m_data_arcache, m_data_arlock, m_data_arburst,
          m_data_arsize, m_data_araddr} = ar_head;
  assign m_data_arvalid = ar_valid;
  assign m_data_arlen = {`KSL_LEN_W{1'b0}};

  // ---------------------------------------------------------------------------
  // System read data match
  // ---------------------------------------------------------------------------
  // The system keeps same-ID order, so the beat belongs to the oldest issued
  // slot with that ID.
  reg [IDX_W-1:0] rank        [0:SLOTS-1];
  reg [SLOTS-1:0] r_candidate;
  reg [SLOTS-1:0] r_match;
  reg             r_found;
  always @(*) begin : response_match
    integer k, j;
    for (k = 0; k < SLOTS; k = k + 1) begin
      rank[k] = k[IDX_W-1:0] - head_reg;
      r_candidate[k] = valid_reg[k] && issued_reg[k] && !arrived_reg[k] &&
          (slot_id[k] == m_data_rid);
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      r_match[k] = r_candidate[k];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (r_candidate[j] && (rank[j] < rank[k])) begin
          r_match[k] = 1'b0;
        end
      end
    end
    r_found = |r_candidate;
  end

  wire r_handshake;
  // No system beat is taken in the cycle of an answer made here, so both
  // reach the slots over one data bus.
  assign m_data_rready = enable_i && !answer_valid_i;
  assign r_handshake   = m_data_rvalid && m_data_rready;

  // A slot counts as committed from the cycle in which the count passes its
  // sequence number. The flag keeps it committed after the count has moved
  // half the sequence range past it, as under a long system read latency.
  reg [SLOTS-1:0] slot_committed;
  always @(*) begin : slot_commit
    integer k;
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_committed[k] = committed_reg[k] || ksl_seq_older(slot_seq[k], commit_mem_count_i);
    end
  end

  reg [`KSL_LOG_PTR_W-1:0] r_log_idx;
  reg                      r_logged;
  reg                      r_committed;
  always @(*) begin : response_log_index
    integer k;
    r_log_idx   = {`KSL_LOG_PTR_W{1'b0}};
    r_logged    = 1'b0;
    r_committed = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (r_match[k]) begin
        r_log_idx   = r_log_idx | log_idx_reg[k];
        r_logged    = r_logged | logged_reg[k];
        r_committed = r_committed | slot_committed[k];
      end
    end
  end

  // Device read data goes to the log even while frozen. The response of a
  // read that has committed is dropped, because the log has freed its entry
  // and a newer access may hold the index. The log write lands one cycle
  // later, and the entry cannot leave before that edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      log_resp_valid_o <= 1'b0;
    end else begin
      log_resp_valid_o <= r_handshake && r_found && r_logged && !r_committed;
    end
  end

  wire log_resp_clk;

  ksl_clock_gate u_log_resp_gate (
      .clk_i(clk),
      .en_i (r_handshake && r_logged),
      .clk_o(log_resp_clk)
  );

  always @(posedge log_resp_clk) begin
    log_resp_idx_o  <= r_log_idx;
    log_resp_data_o <= m_data_rdata;
    log_resp_resp_o <= m_data_rresp;
  end

  // ---------------------------------------------------------------------------
  // Response toward the core
  // ---------------------------------------------------------------------------
  // The head slot drives the core port directly. Its fields are registers that
  // do not change while it waits, so no response queue is needed.
  wire head_ready;
  wire head_last;
  wire resp_handshake;
  wire resp_keep;
  wire resp_drop;
  wire head_pop;
  reg  shown_reg;

  assign head_ready = valid_reg[head_reg] && arrived_reg[head_reg];
  assign head_last = (beat_reg == slot_len[head_reg]);
  assign resp_handshake = s_data_rvalid && s_data_rready;
  assign head_pop = resp_drop || (resp_handshake && head_last);

  // A freeze shows no new beat and drops each answered head as it comes up.
  // A beat already shown stays until the core takes it or its reset starts,
  // as the AXI handshake requires.
  assign resp_keep = shown_reg && !flush_i;
  assign resp_drop = head_ready && frozen_i && !resp_keep;

  always @(posedge clk) begin
    if (!rst_n) begin
      shown_reg <= 1'b0;
    end else begin
      shown_reg <= s_data_rvalid && !s_data_rready;
    end
  end

  assign s_data_rvalid = head_ready && (!frozen_i || resp_keep);
  assign s_data_rid = slot_id[head_reg];
  assign s_data_rdata = data_reg[head_reg];
  assign s_data_rresp = resp_reg[head_reg];
  assign s_data_rlast = head_last;

  // A committed read answered late with an error sets no flag.
  assign err_set_o = resp_handshake && (resp_reg[head_reg] != `KSL_RESP_OKAY) &&
      !slot_committed[head_reg];
  assign err_idx_o = slot_seq[head_reg][3:0];

  // ---------------------------------------------------------------------------
  // Slot control
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : slot_control
    integer k;
    if (!rst_n) begin
      valid_reg     <= {SLOTS{1'b0}};
      issued_reg    <= {SLOTS{1'b0}};
      arrived_reg   <= {SLOTS{1'b0}};
      logged_reg    <= {SLOTS{1'b0}};
      committed_reg <= {SLOTS{1'b0}};
      head_reg      <= {IDX_W{1'b0}};
      tail_reg      <= {IDX_W{1'b0}};
      count_reg     <= {(IDX_W + 1) {1'b0}};
      beat_reg      <= {`KSL_LEN_W{1'b0}};
    end else begin
      // slots of discarded reads will never see a response
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (drop_slots_i[k]) begin
          arrived_reg[k] <= 1'b1;
        end
      end

      if (rel_ar_i) begin
        issued_reg[rel_ar_slot_i] <= 1'b1;
      end

      if (ar_log_take) begin
        logged_reg[rel_ar_slot_i] <= 1'b1;
      end

      for (k = 0; k < SLOTS; k = k + 1) begin
        if (valid_reg[k] && slot_committed[k]) begin
          committed_reg[k] <= 1'b1;
        end
      end

      for (k = 0; k < SLOTS; k = k + 1) begin
        if (r_handshake && r_match[k]) begin
          arrived_reg[k] <= 1'b1;
        end
      end

      if (answer_valid_i) begin
        arrived_reg[answer_slot_i] <= 1'b1;
      end

      if (resp_handshake) begin
        beat_reg <= head_last ? {`KSL_LEN_W{1'b0}} : beat_reg + 1'b1;
      end else if (resp_drop) begin
        beat_reg <= {`KSL_LEN_W{1'b0}};
      end

      if (head_pop) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg            <= head_reg + 1'b1;
      end

      if (alloc_i) begin
        valid_reg[tail_reg]     <= 1'b1;
        issued_reg[tail_reg]    <= alloc_issue_i;
        arrived_reg[tail_reg]   <= alloc_local_i;
        logged_reg[tail_reg]    <= 1'b0;
        committed_reg[tail_reg] <= 1'b0;
        tail_reg                <= tail_reg + 1'b1;
      end

      count_reg <= count_reg + {{IDX_W{1'b0}}, alloc_i} - {{IDX_W{1'b0}}, head_pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Slot payload and byte merge
  // ---------------------------------------------------------------------------
  // Each byte of a slot's data loads through its own clock gate. Forwarded
  // bytes are kept, because a system beat does not open their gates.
  wire [`KSL_DATA_W-1:0] resp_data;
  wire [`KSL_RESP_W-1:0] resp_code;

  assign resp_data = answer_valid_i ? answer_data_i : m_data_rdata;
  assign resp_code = answer_valid_i ? answer_resp_i : m_data_rresp;

  always @(posedge clk) begin
    if (ar_log_take) begin
      log_idx_reg[rel_ar_slot_i] <= log_push_idx_i;
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_data
      wire                   take_alloc;
      wire                   take_answer;
      wire                   take_system;
      wire [`KSL_DATA_W-1:0] data_next;
      wire                   resp_clk;
      reg  [`KSL_RESP_W-1:0] resp_value_reg;

      assign take_alloc  = alloc_i && (tail_reg == g[IDX_W-1:0]);
      assign take_answer = answer_valid_i && (answer_slot_i == g[IDX_W-1:0]);
      assign take_system = r_handshake && r_match[g];
      assign data_next   = take_alloc ? alloc_data_i : resp_data;

      genvar b;
      for (b = 0; b < `KSL_STRB_W; b = b + 1) begin : g_byte
        wire       byte_clk;
        reg  [7:0] byte_reg;

        ksl_clock_gate u_gate (
            .clk_i(clk),
            .en_i (take_alloc || take_answer || (take_system && !slot_mask[g][b])),
            .clk_o(byte_clk)
        );

        always @(posedge byte_clk) begin
          byte_reg <= data_next[b*8+:8];
        end

        assign data_reg[g][b*8+:8] = byte_reg;
      end

      // a read answered at its acceptance gets SLVERR
      ksl_clock_gate u_resp_gate (
          .clk_i(clk),
          .en_i (take_answer || take_system || (take_alloc && alloc_local_i)),
          .clk_o(resp_clk)
      );

      always @(posedge resp_clk) begin
        resp_value_reg <= take_alloc ? `KSL_RESP_SLVERR : resp_code;
      end

      assign resp_reg[g] = resp_value_reg;
    end
  endgenerate

  // request fields, one clock gate per slot
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      wire slot_clk;

      ksl_clock_gate u_gate (
          .clk_i(clk),
          .en_i (alloc_i && (tail_reg == g[IDX_W-1:0])),
          .clk_o(slot_clk)
      );

      reg [  `KSL_ID_W-1:0] id_reg;
      reg [ `KSL_SEQ_W-1:0] seq_reg;
      reg [ `KSL_LEN_W-1:0] len_reg;
      reg [`KSL_STRB_W-1:0] mask_reg;

      always @(posedge slot_clk) begin
        id_reg   <= alloc_id_i;
        seq_reg  <= alloc_seq_i;
        len_reg  <= alloc_len_i;
        mask_reg <= alloc_mask_i;
      end

      assign slot_id[g]   = id_reg;
      assign slot_seq[g]  = seq_reg;
      assign slot_len[g]  = len_reg;
      assign slot_mask[g] = mask_reg;
    end
  endgenerate

endmodule
