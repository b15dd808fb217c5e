// =============================================================================
// ksl_gate_fetch.v : instruction port of the commit gate
// =============================================================================
`include "ksl_defs.vh"

module ksl_gate_fetch #(
    parameter integer VOTED = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          enable_i,
    input  wire                          frozen_i,
    input  wire                          frozen_reg_i,
    input  wire                          flush_i,
    input  wire                          wq_high_i,
    input  wire [     `KSL_WIN_N*32-1:0] win_base_i,
    input  wire [     `KSL_WIN_N*32-1:0] win_mask_i,
    input  wire                          cmp_eq_instr_ar_i,
    input  wire [`KSL_HOLD_DEPTH*26-1:0] wr_block_i,
    input  wire [   `KSL_HOLD_DEPTH-1:0] wr_block_valid_i,
    input  wire [   `KSL_HOLD_DEPTH-1:0] wr_block_checked_i,
    // core 0 instruction port
    input  wire                          s_instr_arvalid,
    output wire                          s_instr_arready,
    input  wire [         `KSL_ID_W-1:0] s_instr_arid,
    input  wire [       `KSL_ADDR_W-1:0] s_instr_araddr,
    input  wire [        `KSL_LEN_W-1:0] s_instr_arlen,
    input  wire [       `KSL_SIZE_W-1:0] s_instr_arsize,
    input  wire [      `KSL_BURST_W-1:0] s_instr_arburst,
    input  wire                          s_instr_arlock,
    input  wire [      `KSL_CACHE_W-1:0] s_instr_arcache,
    input  wire [       `KSL_PROT_W-1:0] s_instr_arprot,
    output wire                          s_instr_rvalid,
    input  wire                          s_instr_rready,
    output wire [         `KSL_ID_W-1:0] s_instr_rid,
    output wire [       `KSL_DATA_W-1:0] s_instr_rdata,
    output wire [       `KSL_RESP_W-1:0] s_instr_rresp,
    output wire                          s_instr_rlast,
    // system instruction port
    output wire                          m_instr_arvalid,
    input  wire                          m_instr_arready,
    output wire [         `KSL_ID_W-1:0] m_instr_arid,
    output wire [       `KSL_ADDR_W-1:0] m_instr_araddr,
    output wire [        `KSL_LEN_W-1:0] m_instr_arlen,
    output wire [       `KSL_SIZE_W-1:0] m_instr_arsize,
    output wire [      `KSL_BURST_W-1:0] m_instr_arburst,
    output wire                          m_instr_arlock,
    output wire [      `KSL_CACHE_W-1:0] m_instr_arcache,
    output wire [       `KSL_PROT_W-1:0] m_instr_arprot,
    input  wire                          m_instr_rvalid,
    output wire                          m_instr_rready,
    input  wire [         `KSL_ID_W-1:0] m_instr_rid,
    input  wire [       `KSL_DATA_W-1:0] m_instr_rdata,
    input  wire [       `KSL_RESP_W-1:0] m_instr_rresp,
    input  wire                          m_instr_rlast,
    // status
    output wire                          idle_o,
    output reg                           src_protocol_o,
    output reg  [       `KSL_ADDR_W-1:0] src_protocol_info_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam integer DEPTH = `KSL_HOLD_DEPTH;
  localparam integer BLK_W = 26;
  localparam integer AR_W = `KSL_ADDR_W + `KSL_LEN_W + `KSL_SIZE_W + `KSL_BURST_W + 1 +
      `KSL_CACHE_W + `KSL_PROT_W + `KSL_ID_W;
  localparam integer R_W = `KSL_ID_W + `KSL_DATA_W + `KSL_RESP_W + 1;
  // Queued fetches are legal, so the size is implied, the length fits four
  // bits and the burst is INCR or WRAP.
  localparam integer Q_W = `KSL_ADDR_W + 4 + 1 + 1 + `KSL_CACHE_W + `KSL_PROT_W + `KSL_ID_W;

  // ---------------------------------------------------------------------------
  // Request classification
  // ---------------------------------------------------------------------------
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

  // 4-byte beats, INCR up to 16 beats inside 4 KB, or aligned WRAP of 2 to 16
  function automatic fetch_legal;
    input [11:0] addr;
    input [`KSL_LEN_W-1:0] len;
    input [`KSL_SIZE_W-1:0] size;
    input [`KSL_BURST_W-1:0] burst;
    reg [10:0] last_word;
    begin
      last_word = {1'b0, addr[11:2]} + {7'd0, len[3:0]};
      if (size != `KSL_FETCH_SIZE || len > `KSL_FETCH_MAX_LEN) begin
        fetch_legal = 1'b0;
      end else if (burst == `KSL_BURST_INCR) begin
        fetch_legal = (last_word < 11'd1024);
      end else if (burst == `KSL_BURST_WRAP) begin
        fetch_legal = (addr[1:0] == 2'b00) &&
            (len[3:0] == 4'd1 || len[3:0] == 4'd3 || len[3:0] == 4'd7 || len[3:0] == 4'd15);
      end else begin
        fetch_legal = 1'b0;
      end
    end
  endfunction

  // A burst covers at most 64 bytes, so it lies in its start block or the
  // next one of the same page. The check is coarse by up to one block on
  // each side.
  function automatic [DEPTH-1:0] overlaps;
    input [`KSL_ADDR_W-1:6] addr;
    input [DEPTH*BLK_W-1:0] blocks;
    reg     [5:0] next_block;
    reg           same_page;
    integer       e;
    begin
      next_block = addr[11:6] + 6'd1;
      for (e = 0; e < DEPTH; e = e + 1) begin
        same_page = (blocks[e*BLK_W+6+:BLK_W-6] == addr[`KSL_ADDR_W-1:12]);
        overlaps[e] = same_page && (blocks[e*BLK_W+:6] == addr[11:6] ||
                                    blocks[e*BLK_W+:6] == next_block);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg                    held_reg;
  reg                    held_compare_reg;
  reg                    held_illegal_reg;
  reg                    held_ok_reg;
  reg                    held_bad_reg;
  reg  [       AR_W-1:0] held_request_reg;
  reg  [            3:0] pipe_reg;
  reg                    held_settled_reg;
  reg  [            2:0] out_count_reg;
  reg                    local_reg;
  reg  [ `KSL_LEN_W-1:0] local_beat_reg;
  reg                    shown_reg;

  wire [       AR_W-1:0] request;
  wire                   accept;
  wire                   legal;
  wire                   direct;
  wire [      DEPTH-1:0] overlap_hits;
  wire                   overlap;
  wire                   overlap_checked;
  wire                   held_overlap;
  wire [`KSL_ADDR_W-1:6] overlap_addr;
  wire                   held_release;
  wire                   held_local_start;
  wire                   held_clear;
  wire                   ar_valid;
  wire [        Q_W-1:0] ar_head;
  wire [       AR_W-1:0] queue_source;
  wire [        Q_W-1:0] queue_entry;
  wire                   ar_wrap;
  wire [            1:0] ar_count;
  wire                   r_handshake;
  wire                   r_last;
  wire                   held_done;
  wire                   local_push;
  wire                   local_last;
  wire                   resp_keep;
  wire                   resp_valid;
  wire [        R_W-1:0] resp_head;
  wire [            1:0] resp_count;
  wire [  `KSL_ID_W-1:0] held_id;
  wire [`KSL_ADDR_W-1:0] held_addr;
  wire [ `KSL_LEN_W-1:0] held_len;

  assign request = {
    s_instr_arid,
    s_instr_arprot,
    s_instr_arcache,
    s_instr_arlock,
    s_instr_arburst,
    s_instr_arsize,
    s_instr_arlen,
    s_instr_araddr
  };

  assign held_id = held_request_reg[AR_W-1-:`KSL_ID_W];
  assign held_addr = held_request_reg[`KSL_ADDR_W-1:0];
  assign held_len = held_request_reg[`KSL_ADDR_W+:`KSL_LEN_W];

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  assign s_instr_arready = enable_i && !frozen_i && !flush_i && !held_reg &&
      (ar_count != 2'd2) && (out_count_reg != 3'd4);
  assign accept = s_instr_arvalid && s_instr_arready;
  assign legal = fetch_legal(s_instr_araddr[11:0], s_instr_arlen, s_instr_arsize, s_instr_arburst);
  assign direct = legal && in_window(
      s_instr_araddr[`KSL_ADDR_W-1:12], win_base_i, win_mask_i
  ) && !overlap;

  // No fetch is accepted while one is held, so the held fetch and the
  // incoming one share the overlap check.
  assign overlap_addr = held_reg ? held_addr[`KSL_ADDR_W-1:6] : s_instr_araddr[`KSL_ADDR_W-1:6];
  assign overlap_hits = overlaps(overlap_addr, wr_block_i);
  assign overlap = |(overlap_hits & wr_block_valid_i);
  assign overlap_checked = |(overlap_hits & wr_block_valid_i & wr_block_checked_i);

  // A held fetch stops waiting for writes whose store records are not
  // checked once every store retired up to its handshake has been checked.
  // Such a store may lie past the core's fetch-ahead bound and could then
  // never retire while the fetch is held.
  assign held_overlap = held_settled_reg ? overlap_checked : overlap;

  // ---------------------------------------------------------------------------
  // Held fetch
  // ---------------------------------------------------------------------------
  assign held_release = held_reg && !local_reg && !frozen_i && !flush_i && !held_bad_reg &&
      (!held_compare_reg || held_ok_reg) && !held_illegal_reg && !held_overlap &&
      (ar_count != 2'd2);
  // a local answer waits until every older fetch has been answered
  assign held_local_start = held_reg && !local_reg && !frozen_i && !flush_i && held_illegal_reg &&
      held_ok_reg && (out_count_reg == 3'd1);
  assign held_clear = held_reg && (frozen_i || flush_i);

  // The voted stream has been compared before it arrives, so the voted
  // build takes the result in the acceptance cycle. The stages still time
  // the store checks.
  wire cmp_ready;
  assign cmp_ready = (VOTED != 0) ? (accept && !direct) : pipe_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg     <= 1'b0;
      held_ok_reg  <= 1'b0;
      held_bad_reg <= 1'b0;
      pipe_reg     <= 4'b0000;
      local_reg    <= 1'b0;
    end else begin
      pipe_reg <= {pipe_reg[2:0], accept && !direct};
      if (held_clear) begin
        held_reg  <= 1'b0;
        local_reg <= 1'b0;
        pipe_reg  <= 4'b0000;
      end else begin
        if (accept && !direct) begin
          held_reg <= 1'b1;
          held_ok_reg <= 1'b0;
          held_bad_reg <= 1'b0;
        end
        if (cmp_ready) begin
          held_ok_reg  <= cmp_eq_instr_ar_i;
          held_bad_reg <= !cmp_eq_instr_ar_i;
        end
        // A fetch released early leaves its compare stages behind, which
        // must not set the flags of the next held fetch.
        if (held_release) begin
          held_reg <= 1'b0;
          pipe_reg <= 4'b0000;
        end
        if (held_local_start) begin
          local_reg <= 1'b1;
        end
        if (local_push) begin
          if (local_last) begin
            local_reg <= 1'b0;
            held_reg  <= 1'b0;
          end
        end
      end
    end
  end

  // store checks up to the handshake are in
  always @(posedge clk) begin
    if (!rst_n || held_clear || (accept && !direct)) begin
      held_settled_reg <= 1'b0;
    end else if (pipe_reg[3]) begin
      held_settled_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || held_local_start) begin
      local_beat_reg <= {`KSL_LEN_W{1'b0}};
    end else if (local_push) begin
      local_beat_reg <= local_beat_reg + 1'b1;
    end
  end

  // class flags of the held fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      held_compare_reg <= 1'b0;
      held_illegal_reg <= 1'b0;
    end else if (accept && !direct) begin
      held_compare_reg <= !legal || !in_window(
          s_instr_araddr[`KSL_ADDR_W-1:12], win_base_i, win_mask_i
      );
      held_illegal_reg <= !legal;
    end
  end

  wire held_clk;

  ksl_clock_gate u_held_gate (
      .clk_i(clk),
      .en_i (accept && !direct),
      .clk_o(held_clk)
  );

  always @(posedge held_clk) begin
    held_request_reg <= request;
  end

  // ---------------------------------------------------------------------------
  // Request queue toward the system
  // ---------------------------------------------------------------------------
  // A fetch is never accepted while one is held, so the held and the direct
  // fetch share one push port, selected by the held flag.
  assign queue_source = held_reg ? held_request_reg : request;
  assign queue_entry = {
    queue_source[AR_W-1-:`KSL_ID_W+`KSL_PROT_W+`KSL_CACHE_W+1],
    queue_source[`KSL_ADDR_W+`KSL_LEN_W+`KSL_SIZE_W+1],
    queue_source[`KSL_ADDR_W+:4],
    queue_source[`KSL_ADDR_W-1:0]
  };

  // size, INCR bit and upper length bits are implied
  wire unused_queue_fields = |queue_source[`KSL_ADDR_W+`KSL_LEN_W+`KSL_SIZE_W:`KSL_ADDR_W+4];

  ksl_gate_fifo #(
      .WIDTH(Q_W),
      .DEPTH(2),
      .PTR_W(1),
      .PORTS(1)
  ) u_ar_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (1'b0),
      .push_a_i(held_release || (accept && direct)),
      .data_a_i(queue_entry),
      .push_b_i(1'b0),
      .data_b_i({Q_W{1'b0}}),
      .pop_i   (m_instr_arvalid && m_instr_arready),
      .valid_o (ar_valid),
      .data_o  (ar_head),
      .count_o (ar_count)
  );

  assign m_instr_arvalid = ar_valid;
  assign {m_instr_arid, m_instr_arprot, m_instr_arcache, m_instr_arlock, ar_wrap,
          m_instr_arlen[3:0], m_instr_araddr} = ar_head;
  assign m_instr_arlen[`KSL_LEN_W-1:4] = {(`KSL_LEN_W - 4) {1'b0}};
  assign m_instr_arsize = `KSL_FETCH_SIZE;
  assign m_instr_arburst = ar_wrap ? `KSL_BURST_WRAP : `KSL_BURST_INCR;

  // ---------------------------------------------------------------------------
  // Outstanding fetches
  // ---------------------------------------------------------------------------
  // Counts accepted fetches until their last beat is queued or dropped.
  assign r_handshake = m_instr_rvalid && m_instr_rready;
  assign r_last = r_handshake && m_instr_rlast;
  assign held_done = (local_push && local_last) || held_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg <= 3'd0;
    end else begin
      out_count_reg <= out_count_reg + {2'd0, accept} - {2'd0, r_last} - {2'd0, held_done};
    end
  end

  assign idle_o = (out_count_reg == 3'd0);

  // ---------------------------------------------------------------------------
  // Response toward the core
  // ---------------------------------------------------------------------------
  assign m_instr_rready = enable_i && (frozen_reg_i || ((resp_count != 2'd2) && !local_reg));
  assign local_push = local_reg && !frozen_i && !flush_i && (resp_count != 2'd2);
  assign local_last = (local_beat_reg == held_len);

  // System beats are not taken during a local answer, so both share one
  // push port, selected by the local flag.
  ksl_gate_fifo #(
      .WIDTH(R_W),
      .DEPTH(2),
      .PTR_W(1),
      .PORTS(1)
  ) u_r_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush_i(flush_i || (frozen_i && !resp_keep)),
      .push_a_i((r_handshake && !frozen_i) || local_push),
      .data_a_i(local_reg ? {held_id, {`KSL_DATA_W{1'b0}}, `KSL_RESP_SLVERR, local_last} :
                            {m_instr_rid, m_instr_rdata, m_instr_rresp, m_instr_rlast}),
      .push_b_i(1'b0),
      .data_b_i({R_W{1'b0}}),
      .pop_i(s_instr_rvalid && s_instr_rready),
      .valid_o(resp_valid),
      .data_o(resp_head),
      .count_o(resp_count)
  );

  // A beat already shown stays up while the shadow write queue is high, and
  // through a freeze until the core takes it or its reset starts. The queue
  // behind it is emptied once it has gone.
  assign resp_keep = shown_reg && !flush_i;
  assign s_instr_rvalid = resp_valid && (resp_keep || (!frozen_i && (shown_reg || !wq_high_i)));
  assign {s_instr_rid, s_instr_rdata, s_instr_rresp, s_instr_rlast} = resp_head;

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      shown_reg <= 1'b0;
    end else begin
      shown_reg <= s_instr_rvalid && !s_instr_rready;
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol source
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      src_protocol_o <= 1'b0;
    end else begin
      src_protocol_o <= held_local_start;
    end
  end

  wire info_clk;

  ksl_clock_gate u_info_gate (
      .clk_i(clk),
      .en_i (held_local_start),
      .clk_o(info_clk)
  );

  always @(posedge info_clk) begin
    src_protocol_info_o <= held_addr;
  end

endmodule
