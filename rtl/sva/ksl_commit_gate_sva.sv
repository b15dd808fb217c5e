// =============================================================================
// ksl_commit_gate_sva.sv : bound checker of the commit gate
// =============================================================================
`include "ksl_defs.vh"
`include "ksl_seq.vh"

module ksl_commit_gate_sva #(
    parameter integer VOTED = 0
) (
    input wire                          clk,
    input wire                          rst_n,
    // core 0 ports
    input wire                          s_instr_arready,
    input wire                          s_instr_rvalid,
    input wire                          s_instr_rready,
    input wire [         `KSL_ID_W-1:0] s_instr_rid,
    input wire [       `KSL_DATA_W-1:0] s_instr_rdata,
    input wire [       `KSL_RESP_W-1:0] s_instr_rresp,
    input wire                          s_instr_rlast,
    input wire                          s_data_awvalid,
    input wire                          s_data_awready,
    input wire                          s_data_wvalid,
    input wire                          s_data_wready,
    input wire                          s_data_bvalid,
    input wire                          s_data_bready,
    input wire [         `KSL_ID_W-1:0] s_data_bid,
    input wire [       `KSL_RESP_W-1:0] s_data_bresp,
    input wire                          s_data_arvalid,
    input wire                          s_data_arready,
    input wire [         `KSL_ID_W-1:0] s_data_arid,
    input wire [       `KSL_ADDR_W-1:0] s_data_araddr,
    input wire                          s_data_rvalid,
    input wire                          s_data_rready,
    input wire [         `KSL_ID_W-1:0] s_data_rid,
    input wire [       `KSL_DATA_W-1:0] s_data_rdata,
    input wire [       `KSL_RESP_W-1:0] s_data_rresp,
    input wire                          s_data_rlast,
    // system ports
    input wire                          m_instr_arvalid,
    input wire                          m_instr_arready,
    input wire [         `KSL_ID_W-1:0] m_instr_arid,
    input wire [       `KSL_ADDR_W-1:0] m_instr_araddr,
    input wire [        `KSL_LEN_W-1:0] m_instr_arlen,
    input wire [       `KSL_SIZE_W-1:0] m_instr_arsize,
    input wire [      `KSL_BURST_W-1:0] m_instr_arburst,
    input wire                          m_instr_rvalid,
    input wire                          m_instr_rready,
    input wire                          m_instr_rlast,
    input wire                          m_data_awvalid,
    input wire                          m_data_awready,
    input wire [         `KSL_ID_W-1:0] m_data_awid,
    input wire [       `KSL_ADDR_W-1:0] m_data_awaddr,
    input wire [        `KSL_LEN_W-1:0] m_data_awlen,
    input wire [       `KSL_SIZE_W-1:0] m_data_awsize,
    input wire                          m_data_wvalid,
    input wire                          m_data_wready,
    input wire [       `KSL_DATA_W-1:0] m_data_wdata,
    input wire [       `KSL_STRB_W-1:0] m_data_wstrb,
    input wire                          m_data_wlast,
    input wire                          m_data_bvalid,
    input wire                          m_data_bready,
    input wire                          m_data_arvalid,
    input wire                          m_data_arready,
    input wire [         `KSL_ID_W-1:0] m_data_arid,
    input wire [       `KSL_ADDR_W-1:0] m_data_araddr,
    input wire [        `KSL_LEN_W-1:0] m_data_arlen,
    input wire [       `KSL_SIZE_W-1:0] m_data_arsize,
    input wire                          m_data_rvalid,
    input wire                          m_data_rready,
    input wire [         `KSL_ID_W-1:0] m_data_rid,
    input wire                          m_data_rlast,
    input wire                          core_flush_i,
    input wire                          src_protocol_o,
    input wire [       `KSL_ADDR_W-1:0] src_protocol_info_o,
    input wire                          log_push_o,
    input wire                          log_ready_i,
    input wire [    `KSL_LOG_PTR_W-1:0] log_push_idx_i,
    input wire [       `KSL_KIND_W-1:0] log_kind_o,
    input wire [        `KSL_SEQ_W-1:0] log_seq_o,
    input wire                          log_resp_valid_o,
    input wire [    `KSL_LOG_PTR_W-1:0] log_resp_idx_o,
    input wire                          replay_active_i,
    input wire [        `KSL_SEQ_W-1:0] replay_seq_i,
    input wire [        `KSL_SEQ_W-1:0] commit_mem_count_i,
    input wire [        `KSL_SEQ_W-1:0] next_seq_o,
    input wire [    `KSL_ERR_VEC_W-1:0] load_err_vec_o,
    input wire                          drain_done_o,
    input wire                          rq_valid_o,
    input wire [       `KSL_KIND_W-1:0] rq_kind_o,
    input wire [       `KSL_STRB_W-1:0] rq_strb_o,
    // gate internals
    input wire                          frozen,
    input wire [   `KSL_HOLD_DEPTH-1:0] hold_valid,
    input wire [   `KSL_HOLD_DEPTH-1:0] hold_released,
    input wire [   `KSL_HOLD_DEPTH-1:0] hold_done,
    input wire [     `KSL_HOLD_IDX_W:0] hold_count,
    input wire [   `KSL_HOLD_IDX_W-1:0] hold_head,
    input wire [   `KSL_HOLD_IDX_W-1:0] hold_tail,
    input wire [        `KSL_SEQ_W-1:0] hold_head_seq,
    input wire                          hold_alloc,
    input wire                          hold_pop,
    input wire                          cand_valid,
    input wire                          cand_cmp_ok,
    input wire                          cand_cmp_bad,
    input wire                          cand_checked,
    input wire                          cand_write,
    input wire                          cand_device,
    input wire                          cand_illegal,
    input wire                          cand_committed,
    input wire [        `KSL_SEQ_W-1:0] cand_seq,
    input wire                          older_write_open,
    input wire                          release_system,
    input wire                          release_local,
    input wire                          replay_take,
    input wire [  `KSL_OUTSTANDING-1:0] reads_valid,
    input wire [     `KSL_HOLD_IDX_W:0] reads_count,
    input wire [   `KSL_HOLD_DEPTH-1:0] hold_write,
    input wire                          aw_queue_valid,
    input wire [   `KSL_HOLD_IDX_W-1:0] aw_queue_idx,
    input wire                          w_queue_valid,
    input wire [   `KSL_HOLD_IDX_W-1:0] w_queue_idx,
    input wire                          log_needed,
    input wire                          answer_valid,
    input wire                          cmp_eq_data_aw_i,
    input wire                          cmp_eq_data_w_i,
    input wire                          cmp_eq_data_ar_i,
    input wire                          hold_alloc_write,
    input wire                          sink,
    input wire                          read_local,
    input wire                          hold_protocol,
    input wire [   `KSL_HOLD_DEPTH-1:0] hold_cmp_ok,
    // release after agreement, end to end
    input wire                          store_checked_i,
    input wire                          freeze_i,
    input wire                          resume_i,
    input wire                          rel_ar,
    input wire [   `KSL_HOLD_IDX_W-1:0] release_idx,
    input wire                          direct_issue,
    // held fetch
    input wire                          fetch_accept,
    input wire                          fetch_direct,
    input wire                          fetch_held,
    input wire                          fetch_local,
    input wire                          fetch_ok,
    input wire                          fetch_bad,
    input wire                          fetch_compare,
    input wire                          fetch_illegal,
    input wire [                   1:0] fetch_ar_count,
    input wire                          fetch_release,
    input wire [       `KSL_ADDR_W-1:0] fetch_held_addr,
    input wire [`KSL_HOLD_DEPTH*26-1:0] wr_block,
    input wire [   `KSL_HOLD_DEPTH-1:0] wr_block_valid,
    input wire [   `KSL_HOLD_DEPTH-1:0] wr_block_checked
);

  `KSL_SEQ_FUNCTIONS

  // a is older than b within the sequence window
  function automatic seq_older(input logic [`KSL_SEQ_W-1:0] a, input logic [`KSL_SEQ_W-1:0] b);
    reg [`KSL_SEQ_W-1:0] diff;
    begin
      diff      = b - a - 1'b1;
      seq_older = (diff < 8'd128);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Local state
  // ---------------------------------------------------------------------------
  // Ports must be idle from the first edge that samples rst_n low. The flag
  // starts clear so that nothing is checked before that edge.
  reg reset_seen_reg;
  initial reset_seen_reg = 1'b0;
  always @(posedge clk) reset_seen_reg <= !rst_n;

  reg  [          3:0] data_reads_open_reg;
  reg  [          3:0] data_writes_open_reg;
  reg  [          3:0] instr_reads_open_reg;
  reg                  ar_older_reg;
  reg                  write_older_reg;
  reg                  half_aw_reg;
  reg                  half_w_reg;
  reg  [`KSL_ID_W-1:0] order_id_reg         [0:7];
  reg  [          2:0] order_head_reg;
  reg  [          2:0] order_tail_reg;
  reg  [          3:0] order_count_reg;

  wire                 s_ar_hs;
  wire                 s_aw_hs;
  wire                 s_w_hs;
  wire                 s_r_last_hs;
  wire                 store_w_hs;
  wire                 store_half;
  wire                 store_start;
  wire                 store_end;
  wire                 store_busy;

  assign s_ar_hs     = s_data_arvalid && s_data_arready;
  assign s_aw_hs     = s_data_awvalid && s_data_awready;
  assign s_w_hs      = s_data_wvalid && s_data_wready;
  assign s_r_last_hs = s_data_rvalid && s_data_rready && s_data_rlast;

  // store halves, burst beats after the first excluded
  assign store_w_hs  = s_w_hs && !sink;
  assign store_half  = half_aw_reg || half_w_reg;
  assign store_start = (s_aw_hs || store_w_hs) && !store_half;
  assign store_end   = half_aw_reg ? store_w_hs : half_w_reg ? s_aw_hs : (s_aw_hs && store_w_hs);
  assign store_busy  = store_half || s_data_awvalid || (s_data_wvalid && !sink);

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reads_open_reg  <= 4'd0;
      data_writes_open_reg <= 4'd0;
      instr_reads_open_reg <= 4'd0;
    end else begin
      data_reads_open_reg <= data_reads_open_reg + {3'd0, m_data_arvalid && m_data_arready} -
          {3'd0, m_data_rvalid && m_data_rready && m_data_rlast};
      data_writes_open_reg <= data_writes_open_reg + {3'd0, m_data_awvalid && m_data_awready} -
          {3'd0, m_data_bvalid && m_data_bready};
      instr_reads_open_reg <= instr_reads_open_reg + {3'd0, m_instr_arvalid && m_instr_arready} -
          {3'd0, m_instr_rvalid && m_instr_rready && m_instr_rlast};
    end
  end

  // A store is busy from its first presentation until both halves are
  // taken. The older of a waiting load and a busy store is the one seen
  // first.
  always @(posedge clk) begin
    if (!rst_n || core_flush_i) begin
      half_aw_reg <= 1'b0;
      half_w_reg  <= 1'b0;
    end else begin
      half_aw_reg <= half_aw_reg ? !store_w_hs : (s_aw_hs && !store_w_hs && !half_w_reg);
      half_w_reg  <= half_w_reg ? !s_aw_hs : (store_w_hs && !s_aw_hs && !half_aw_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || frozen || core_flush_i) begin
      ar_older_reg    <= 1'b0;
      write_older_reg <= 1'b0;
    end else begin
      if (s_ar_hs || !s_data_arvalid) begin
        ar_older_reg <= 1'b0;
      end else if (!store_busy && !write_older_reg) begin
        ar_older_reg <= 1'b1;
      end
      if (store_end || !store_busy) begin
        write_older_reg <= 1'b0;
      end else if (!s_data_arvalid && !ar_older_reg) begin
        write_older_reg <= 1'b1;
      end
    end
  end

  // accepted read IDs in order, for the response order check
  always @(posedge clk) begin
    if (!rst_n || frozen || core_flush_i) begin
      order_head_reg  <= 3'd0;
      order_tail_reg  <= 3'd0;
      order_count_reg <= 4'd0;
    end else begin
      if (s_ar_hs) begin
        order_id_reg[order_tail_reg] <= s_data_arid;
        order_tail_reg               <= order_tail_reg + 1'b1;
      end
      if (s_r_last_hs) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
      order_count_reg <= order_count_reg + {3'd0, s_ar_hs} - {3'd0, s_r_last_hs};
    end
  end

  // ---------------------------------------------------------------------------
  // Core side handshakes
  // ---------------------------------------------------------------------------
  // A response stays shown until its handshake, also through a freeze. Only
  // the core reset ends it.
  a_s_instr_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_instr_rvalid && !s_instr_rready |=> s_instr_rvalid || core_flush_i);
  a_s_instr_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_instr_rvalid && !s_instr_rready |=> !s_instr_rvalid ||
      $stable(
      {s_instr_rid, s_instr_rdata, s_instr_rresp, s_instr_rlast}
  ));
  a_s_data_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_rvalid && !s_data_rready |=> s_data_rvalid || core_flush_i);
  a_s_data_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_rvalid && !s_data_rready |=> !s_data_rvalid ||
      $stable(
      {s_data_rid, s_data_rdata, s_data_rresp, s_data_rlast}
  ));
  a_s_data_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_bvalid && !s_data_bready |=> s_data_bvalid || core_flush_i);
  a_s_data_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_bvalid && !s_data_bready |=> !s_data_bvalid || $stable(
      {s_data_bid, s_data_bresp}
  ));
  a_s_data_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_bvalid |-> s_data_bresp == `KSL_RESP_OKAY);

  // a freeze shows no new response
  a_s_instr_r_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen && s_instr_rvalid |-> !core_flush_i && $past(s_instr_rvalid && !s_instr_rready));
  a_s_data_r_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen && s_data_rvalid |-> !core_flush_i && $past(s_data_rvalid && !s_data_rready));
  a_s_data_b_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen && s_data_bvalid |-> !core_flush_i && $past(s_data_bvalid && !s_data_bready));

  // no acceptance or response in reset, and no acceptance while frozen
  a_s_ready_reset :
  assert property (@(posedge clk)
      reset_seen_reg |-> !s_instr_arready && !s_data_arready && !s_data_awready && !s_data_wready);
  a_s_valid_reset :
  assert property (@(posedge clk)
      reset_seen_reg |-> !s_instr_rvalid && !s_data_rvalid && !s_data_bvalid);
  a_s_ready_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen |-> !s_instr_arready && !s_data_arready && !s_data_awready && !s_data_wready);

`ifdef KSL_SVA_TOP
  // In both builds the sequencer is idle again in its resume cycle, so freeze
  // never comes with resume and the gate's resume term is not reached. The
  // unit bench drives the two freely, so the check is left to the builds.
  a_freeze_resume_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(freeze_i && resume_i));
`endif

  // Program order: no store half while an older load waits, no load while
  // an older store half waits or a store is incomplete
  a_s_ar_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_older_reg |-> !s_aw_hs && !store_w_hs);
  a_s_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_older_reg |-> !s_ar_hs);
  a_s_ar_incomplete :
  assert property (@(posedge clk) disable iff (!rst_n) store_half |-> !s_ar_hs);

  // the second half of a taken store is always taken
  a_s_second_aw :
  assert property (@(posedge clk) disable iff (!rst_n || frozen || core_flush_i)
      half_w_reg && s_data_awvalid |-> s_data_awready);
  a_s_second_w :
  assert property (@(posedge clk) disable iff (!rst_n || frozen || core_flush_i)
      half_aw_reg && s_data_wvalid |-> s_data_wready);

  // a load taken with a starting store is answered here, not sent
  a_s_clash_local :
  assert property (@(posedge clk) disable iff (!rst_n) s_ar_hs && store_start |-> read_local);

  // and reported in the next cycle with its address, unless a local answer
  // of the hold buffer takes that cycle
  a_s_clash_protocol :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ar_hs && store_start |=> src_protocol_o &&
      (hold_protocol || src_protocol_info_o == $past(s_data_araddr)));

  // responses in acceptance order, which keeps same-ID order
  a_s_r_order :
  assert property (@(posedge clk) disable iff (!rst_n || frozen || core_flush_i)
      s_r_last_hs |-> (order_count_reg != 4'd0) && (s_data_rid == order_id_reg[order_head_reg]));
  a_s_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_reg <= 4'd4);

  // ---------------------------------------------------------------------------
  // System side handshakes
  // ---------------------------------------------------------------------------
  a_m_instr_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_instr_arvalid && !m_instr_arready |=> m_instr_arvalid &&
      $stable(
      {m_instr_arid, m_instr_araddr, m_instr_arlen, m_instr_arsize, m_instr_arburst}
  ));
  a_m_data_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_arvalid && !m_data_arready |=> m_data_arvalid &&
      $stable(
      {m_data_arid, m_data_araddr, m_data_arlen, m_data_arsize}
  ));
  a_m_data_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_awvalid && !m_data_awready |=> m_data_awvalid &&
      $stable(
      {m_data_awid, m_data_awaddr, m_data_awlen, m_data_awsize}
  ));
  a_m_data_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_wvalid && !m_data_wready |=> m_data_wvalid &&
      $stable(
      {m_data_wdata, m_data_wstrb, m_data_wlast}
  ));
  a_m_data_one_awid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_awvalid |-> m_data_awid == {`KSL_ID_W{1'b0}} && m_data_awlen == 8'd0 &&
      m_data_awsize <= 3'd2);
  a_m_data_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_data_wvalid |-> m_data_wlast) and (m_data_arvalid |-> m_data_arlen == 8'd0 &&
      m_data_arsize <= 3'd2));
  a_m_instr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_instr_arvalid |-> m_instr_arsize == 3'd2 && m_instr_arlen <= 8'd15 &&
      m_instr_arburst != `KSL_BURST_FIXED);
  a_m_ready_reset :
  assert property (@(posedge clk)
      reset_seen_reg |-> !m_data_rready && !m_data_bready && !m_instr_rready);
  a_m_valid_reset :
  assert property (@(posedge clk)
      reset_seen_reg |-> !m_instr_arvalid && !m_data_arvalid && !m_data_awvalid && !m_data_wvalid);
  a_m_data_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) data_reads_open_reg <= 4'd4);
  a_m_data_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) data_writes_open_reg <= 4'd4);
  a_m_instr_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) instr_reads_open_reg <= 4'd4);

  // ---------------------------------------------------------------------------
  // Hold buffer
  // ---------------------------------------------------------------------------
  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count == $countones(
      hold_valid
  ) && hold_count <= 3'd4);
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_alloc |-> hold_count != 3'd4 || hold_pop);
  a_hold_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) hold_alloc |-> !hold_valid[hold_tail]);
  a_hold_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_count != 3'd0 |-> hold_valid[hold_head]);
  a_hold_done_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hold_valid & hold_done & ~hold_released) == {`KSL_HOLD_DEPTH{1'b0}});

  // The oldest entry stays less than half the sequence range behind the next
  // number, so every modular compare of held numbers keeps program order.
  wire [`KSL_SEQ_W-1:0] seq_gap;
  assign seq_gap = next_seq_o - hold_head_seq;

  a_seq_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_count != 3'd0 |-> seq_gap != {`KSL_SEQ_W{1'b0}} && !seq_gap[`KSL_SEQ_W-1]);

  // nothing leaves before both copies agree on it
  a_release_compared :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_system || release_local || replay_take |-> cand_valid && !cand_cmp_bad &&
      (cand_committed || (cand_cmp_ok && (!cand_write || cand_checked))));
  a_release_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release_system || release_local || replay_take) && frozen |-> cand_committed);
  a_release_device_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_system && cand_device |-> !older_write_open);
  a_release_system_legal :
  assert property (@(posedge clk) disable iff (!rst_n) release_system |-> !cand_illegal);
  a_log_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_push_o |-> release_system == log_ready_i);

  // an uncommitted write leaves only as the next one to commit, and the
  // voted build may also see the count already past it
  a_release_write_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_system && cand_write |-> cand_committed || cand_seq == commit_mem_count_i ||
      (VOTED != 0) && seq_older(
      cand_seq, commit_mem_count_i
  ));

  // during replay only a request older than the replay entry is sent
  a_release_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_system && replay_active_i |-> seq_older(
      cand_seq, replay_seq_i
  ));
  a_replay_take_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> replay_active_i && cand_seq == replay_seq_i);

  // every read is held during replay
  a_replay_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_arvalid && s_data_arready && replay_active_i |-> hold_alloc);

  // a read carries no strobes into the log compare
  a_rq_read_strb :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid_o && rq_kind_o == `KSL_KIND_READ |-> rq_strb_o == {`KSL_STRB_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Read tracker
  // ---------------------------------------------------------------------------
  a_reads_count :
  assert property (@(posedge clk) disable iff (!rst_n) reads_count == $countones(
      reads_valid
  ) && reads_count <= 3'd4);

  // ---------------------------------------------------------------------------
  // Load error flags
  // ---------------------------------------------------------------------------
  // The checker keeps the number of every accepted read in response order,
  // and for each flag the uncommitted number last answered with an error.
  // Such a number can still trap, so its flag must stay set until it
  // commits, whatever number is given meanwhile.
  reg  [    `KSL_SEQ_W-1:0] err_read_seq_reg [0:7];
  reg  [               7:0] err_read_done_reg;
  reg  [               2:0] err_read_head_reg;
  reg  [               2:0] err_read_tail_reg;
  reg  [`KSL_ERR_VEC_W-1:0] err_owed_reg;
  reg  [    `KSL_SEQ_W-1:0] err_owed_seq_reg [0:`KSL_ERR_VEC_W-1];
  reg  [`KSL_ERR_VEC_W-1:0] err_open;

  wire [    `KSL_SEQ_W-1:0] err_head_seq;
  wire [    `KSL_SEQ_W-1:0] store_take_seq;
  wire                      err_answer;

  assign err_head_seq   = err_read_seq_reg[err_read_head_reg];
  assign store_take_seq = next_seq_o + {{(`KSL_SEQ_W - 1) {1'b0}}, s_ar_hs};
  assign err_answer     = s_data_rvalid && s_data_rready && s_data_rresp != `KSL_RESP_OKAY &&
      !err_read_done_reg[err_read_head_reg] && !ksl_seq_older(err_head_seq, commit_mem_count_i);

  // A beat shown before a freeze can still be taken while frozen, so the
  // reads are followed until it has gone.
  always @(posedge clk) begin
    if (!rst_n || (frozen && !s_data_rvalid) || core_flush_i) begin
      err_read_head_reg <= 3'd0;
      err_read_tail_reg <= 3'd0;
    end else begin
      if (s_ar_hs) begin
        err_read_seq_reg[err_read_tail_reg] <= next_seq_o;
        err_read_tail_reg                   <= err_read_tail_reg + 1'b1;
      end
      if (s_r_last_hs) begin
        err_read_head_reg <= err_read_head_reg + 1'b1;
      end
    end
  end

  // A read whose answer comes after the count has moved half the sequence
  // range past it looks uncommitted to the modular order, so each tracked
  // read keeps a sticky committed bit, like the read tracker's own flag.
  always @(posedge clk) begin : err_read_done
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      if (ksl_seq_older(err_read_seq_reg[k], commit_mem_count_i)) begin
        err_read_done_reg[k] <= 1'b1;
      end
    end
    if (s_ar_hs) begin
      err_read_done_reg[err_read_tail_reg] <= 1'b0;
    end
  end

  always @(*) begin : err_open_flags
    integer k;
    for (k = 0; k < `KSL_ERR_VEC_W; k = k + 1) begin
      err_open[k] = err_owed_reg[k] && !ksl_seq_older(err_owed_seq_reg[k], commit_mem_count_i);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || resume_i) begin
      err_owed_reg <= {`KSL_ERR_VEC_W{1'b0}};
    end else begin
      err_owed_reg <= err_owed_reg & err_open;
      if (err_answer) begin
        err_owed_reg[err_head_seq[3:0]]     <= 1'b1;
        err_owed_seq_reg[err_head_seq[3:0]] <= err_head_seq;
      end
    end
  end

  // The flag of a number answered with an error is kept until the number
  // commits, and no number is given on it meanwhile. The count of numbers
  // given past the committed count is not bounded here, because the triple
  // build's shadow state counts a request in the data input queue as taken,
  // so its committed count can run ahead of next_seq_o by the queue fill.
  a_load_err_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(err_open & ~load_err_vec_o)));

  a_load_err_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_ar_hs || !err_open[next_seq_o[3:0]]) && (!store_start || !err_open[store_take_seq[3:0]]));

  // With no number given past the committed count, a load that faults
  // without a request reads the flag bit of a number that no request holds.
  a_load_err_none_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_seq_o == commit_mem_count_i |-> !load_err_vec_o[commit_mem_count_i[3:0]]);

  // a drained gate has no system read left to answer
  a_drain_reads_closed :
  assert property (@(posedge clk) disable iff (!rst_n) frozen && $past(
      frozen
  ) && drain_done_o |-> data_reads_open_reg == 4'd0 && !m_data_arvalid);

  // ---------------------------------------------------------------------------
  // Log responses
  // ---------------------------------------------------------------------------
  // Every system data read is followed from the request queue to its
  // response, with the sequence number and log index of a logged one, and
  // the access last pushed at each log index is kept. A read counts as
  // committed from the cycle in which the committed count passes it.
  localparam integer LOG_N = `KSL_LOG_DEPTH;
  localparam integer QUEUE_N = 4;
  localparam integer OPEN_N = 8;

  reg  [    `KSL_SEQ_W-1:0] log_entry_seq_reg   [  0:LOG_N-1];
  reg  [         LOG_N-1:0] log_entry_read_reg;

  reg  [               2:0] queue_count_reg;
  reg  [       QUEUE_N-1:0] queue_logged_reg;
  reg  [       QUEUE_N-1:0] queue_committed_reg;
  reg  [    `KSL_SEQ_W-1:0] queue_seq_reg       [0:QUEUE_N-1];
  reg  [`KSL_LOG_PTR_W-1:0] queue_idx_reg       [0:QUEUE_N-1];

  reg  [               3:0] open_count_reg;
  reg  [        OPEN_N-1:0] open_logged_reg;
  reg  [        OPEN_N-1:0] open_committed_reg;
  reg  [     `KSL_ID_W-1:0] open_id_reg         [ 0:OPEN_N-1];
  reg  [    `KSL_SEQ_W-1:0] open_seq_reg        [ 0:OPEN_N-1];
  reg  [`KSL_LOG_PTR_W-1:0] open_idx_reg        [ 0:OPEN_N-1];

  reg                       resp_logged_reg;
  reg                       resp_committed_reg;
  reg  [    `KSL_SEQ_W-1:0] resp_seq_reg;
  reg  [`KSL_LOG_PTR_W-1:0] resp_idx_reg;

  wire                      log_push_hs;
  wire                      queue_push;
  wire                      queue_pop;
  wire                      m_r_hs;

  assign log_push_hs = log_push_o && log_ready_i;
  assign queue_push  = rel_ar || direct_issue;
  assign queue_pop   = m_data_arvalid && m_data_arready;
  assign m_r_hs      = m_data_rvalid && m_data_rready;

  always @(posedge clk) begin
    if (log_push_hs) begin
      log_entry_seq_reg[log_push_idx_i] <= log_seq_o;
    end
  end

  always @(posedge clk) begin : read_follow
    integer                      k;
    integer                      found;
    reg     [               2:0] queue_count;
    reg     [       QUEUE_N-1:0] queue_logged;
    reg     [       QUEUE_N-1:0] queue_committed;
    reg     [    `KSL_SEQ_W-1:0] queue_seq       [0:QUEUE_N-1];
    reg     [`KSL_LOG_PTR_W-1:0] queue_idx       [0:QUEUE_N-1];
    reg     [               3:0] open_count;
    reg     [        OPEN_N-1:0] open_logged;
    reg     [        OPEN_N-1:0] open_committed;
    reg     [     `KSL_ID_W-1:0] open_id         [ 0:OPEN_N-1];
    reg     [    `KSL_SEQ_W-1:0] open_seq        [ 0:OPEN_N-1];
    reg     [`KSL_LOG_PTR_W-1:0] open_idx        [ 0:OPEN_N-1];
    if (!rst_n) begin
      log_entry_read_reg <= {LOG_N{1'b0}};
      queue_count_reg    <= 3'd0;
      open_count_reg     <= 4'd0;
      resp_logged_reg    <= 1'b0;
      resp_committed_reg <= 1'b0;
    end else begin
      if (log_push_hs) begin
        log_entry_read_reg[log_push_idx_i] <= (log_kind_o == `KSL_KIND_READ);
      end

      queue_count     = queue_count_reg;
      queue_logged    = queue_logged_reg;
      queue_committed = queue_committed_reg;
      open_count      = open_count_reg;
      open_logged     = open_logged_reg;
      open_committed  = open_committed_reg;
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        queue_seq[k] = queue_seq_reg[k];
        queue_idx[k] = queue_idx_reg[k];
        if (ksl_seq_older(queue_seq[k], commit_mem_count_i)) begin
          queue_committed[k] = 1'b1;
        end
      end
      for (k = 0; k < OPEN_N; k = k + 1) begin
        open_id[k]  = open_id_reg[k];
        open_seq[k] = open_seq_reg[k];
        open_idx[k] = open_idx_reg[k];
        if (ksl_seq_older(open_seq[k], commit_mem_count_i)) begin
          open_committed[k] = 1'b1;
        end
      end

      // response: the oldest open read with its ID
      found = -1;
      for (k = OPEN_N - 1; k >= 0; k = k - 1) begin
        if (k < open_count && open_id[k] == m_data_rid) begin
          found = k;
        end
      end
      resp_logged_reg <= 1'b0;
      if (m_r_hs && found >= 0) begin
        resp_logged_reg    <= open_logged[found];
        resp_committed_reg <= open_committed[found];
        resp_seq_reg       <= open_seq[found];
        resp_idx_reg       <= open_idx[found];
        for (k = 0; k < OPEN_N - 1; k = k + 1) begin
          if (k >= found) begin
            open_logged[k]    = open_logged[k+1];
            open_committed[k] = open_committed[k+1];
            open_id[k]        = open_id[k+1];
            open_seq[k]       = open_seq[k+1];
            open_idx[k]       = open_idx[k+1];
          end
        end
        open_count = open_count - 4'd1;
      end

      // request issued: queue head to the open reads
      if (queue_pop && queue_count != 3'd0) begin
        open_logged[open_count[2:0]]    = queue_logged[0];
        open_committed[open_count[2:0]] = queue_committed[0];
        open_id[open_count[2:0]]        = m_data_arid;
        open_seq[open_count[2:0]]       = queue_seq[0];
        open_idx[open_count[2:0]]       = queue_idx[0];
        open_count                      = open_count + 4'd1;
        for (k = 0; k < QUEUE_N - 1; k = k + 1) begin
          queue_logged[k]    = queue_logged[k+1];
          queue_committed[k] = queue_committed[k+1];
          queue_seq[k]       = queue_seq[k+1];
          queue_idx[k]       = queue_idx[k+1];
        end
        queue_count = queue_count - 3'd1;
      end

      // a logged read is pushed in the cycle of its log record
      if (queue_push) begin
        queue_logged[queue_count[1:0]]    = rel_ar && log_push_hs;
        queue_committed[queue_count[1:0]] = 1'b0;
        queue_seq[queue_count[1:0]]       = log_seq_o;
        queue_idx[queue_count[1:0]]       = log_push_idx_i;
        queue_count                       = queue_count + 3'd1;
      end

      queue_count_reg     <= queue_count;
      queue_logged_reg    <= queue_logged;
      queue_committed_reg <= queue_committed;
      open_count_reg      <= open_count;
      open_logged_reg     <= open_logged;
      open_committed_reg  <= open_committed;
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        queue_seq_reg[k] <= queue_seq[k];
        queue_idx_reg[k] <= queue_idx[k];
      end
      for (k = 0; k < OPEN_N; k = k + 1) begin
        open_id_reg[k]  <= open_id[k];
        open_seq_reg[k] <= open_seq[k];
        open_idx_reg[k] <= open_idx[k];
      end
    end
  end

  a_read_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> !(rel_ar && direct_issue) && queue_count_reg < 3'(QUEUE_N));
  a_read_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_reg != 3'd0);
  a_read_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_count_reg <= 4'(OPEN_N));

  // A log write belongs to a logged read that had not committed when its
  // system response was taken, and names the entry that still holds it. The
  // triple build has no I/O log and ties every push index to 0, so these hold
  // for the dual build.
`ifndef KSL_SVA_TRIPLE
  a_log_resp_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_resp_valid_o |-> resp_logged_reg && !resp_committed_reg);
  a_log_resp_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_resp_valid_o |-> log_resp_idx_o == resp_idx_reg && log_entry_read_reg[log_resp_idx_o] &&
      log_entry_seq_reg[log_resp_idx_o] == resp_seq_reg);
  a_log_resp_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_logged_reg && !resp_committed_reg |-> log_resp_valid_o);
  c_log_resp_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) resp_logged_reg && resp_committed_reg);
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) hold_count == 3'd4);
  c_device_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_valid && cand_device && cand_cmp_ok && older_write_open);
  // ---------------------------------------------------------------------------
  // Write queues by index, log record and shared slot data
  // ---------------------------------------------------------------------------
  // The system write channels read the entry named by the queue head, so that
  // entry must stay a released write without its response.
  a_aw_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n) aw_queue_valid |->
      hold_valid[aw_queue_idx] && hold_released[aw_queue_idx] && hold_write[aw_queue_idx] &&
      !hold_done[aw_queue_idx]);

  a_w_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n) w_queue_valid |->
      hold_valid[w_queue_idx] && hold_released[w_queue_idx] && hold_write[w_queue_idx] &&
      !hold_done[w_queue_idx]);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_data_awvalid && !m_data_awready |=>
      $stable(
      m_data_awaddr
  ) && $stable(
      m_data_awsize
  ));

  a_log_push_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (log_push_o && log_ready_i) == (release_system && log_needed));

  a_answer_holds_system_beat :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> !m_data_rready);

  c_local_answer :
  cover property (@(posedge clk) disable iff (!rst_n) release_local);
  c_replay_take :
  cover property (@(posedge clk) disable iff (!rst_n) replay_take);


  // ===========================================================================
  // Release after agreement, end to end
  // ===========================================================================
  // The checker derives its own compare result and store check for every
  // hold entry from the ports, and checks each write and device read that
  // leaves on the system side against them. The formal task proves the same
  // rule at reduced size. The n-th store check since a resume belongs to the
  // n-th write accepted since then. In the triple build a check can come
  // before its write is accepted, so both are counted modulo 16.
  reg  [`KSL_HOLD_DEPTH-1:0] agree_bad_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_addr_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_data_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_write_reg;
  wire [`KSL_HOLD_DEPTH-1:0] agree_equal;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_checked_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_aw_sent_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_w_sent_reg;
  reg  [                3:0] agree_order_reg      [0:`KSL_HOLD_DEPTH-1];
  reg  [                3:0] agree_writes_reg;
  reg  [                3:0] agree_checks_reg;
  reg  [                2:0] agree_pipe_valid_reg;
  reg  [                2:0] agree_pipe_write_reg;
  reg  [                2:0] agree_pipe_addr_reg;
  reg  [                2:0] agree_pipe_data_reg;
  reg  [`KSL_HOLD_IDX_W-1:0] agree_pipe_idx_reg   [                0:2];
  reg  [                1:0] agree_ar_count_reg;
  reg  [                1:0] agree_ar_device_reg;
  reg  [                1:0] agree_ar_equal_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] agree_checked;

  wire                       agree_ar_push;
  wire                       agree_ar_pop;
  wire                       agree_ar_device;
  wire [                1:0] agree_ar_slot;

  wire                       agree_event;
  wire [`KSL_HOLD_IDX_W-1:0] agree_idx;
  wire                       agree_pipe_equal;

  // Each half of a store is compared in its own cycle, and the second half
  // belongs to the entry that the first half allocated.
  assign agree_event = hold_alloc || (store_half && (s_aw_hs || store_w_hs));
  assign agree_idx = store_half ? hold_tail - 1'b1 : hold_tail;
  // The voted build takes the result in the cycle of the event.
  wire                       agree_result;
  wire [`KSL_HOLD_IDX_W-1:0] agree_result_idx;
  wire                       agree_result_write;
  wire                       agree_result_addr;
  wire                       agree_result_data;

  assign agree_result = (VOTED != 0) ? agree_event : agree_pipe_valid_reg[2];
  assign agree_result_idx = (VOTED != 0) ? agree_idx : agree_pipe_idx_reg[2];
  assign agree_result_write = (VOTED != 0) ? (hold_alloc_write || store_half) :
      agree_pipe_write_reg[2];
  assign agree_result_addr = (VOTED != 0) ? (s_aw_hs || (hold_alloc && !hold_alloc_write)) :
      agree_pipe_addr_reg[2];
  assign agree_result_data = (VOTED != 0) ? store_w_hs : agree_pipe_data_reg[2];
  assign agree_pipe_equal = agree_result_write ?
      ((cmp_eq_data_aw_i || !agree_result_addr) && (cmp_eq_data_w_i || !agree_result_data)) :
      cmp_eq_data_ar_i;
  assign agree_equal = ~agree_bad_reg & agree_addr_reg & (agree_data_reg | ~agree_write_reg);

  assign agree_ar_push = rel_ar || direct_issue;
  assign agree_ar_pop = m_data_arvalid && m_data_arready;
  assign agree_ar_device = rel_ar && cand_device;
  assign agree_ar_slot = agree_ar_count_reg - {1'b0, agree_ar_pop};

  always @(*) begin : agree_check_credit
    integer k;
    reg [3:0] distance;
    for (k = 0; k < `KSL_HOLD_DEPTH; k = k + 1) begin
      distance         = agree_checks_reg - agree_order_reg[k] - 1'b1;
      agree_checked[k] = !distance[3];
    end
  end

  // compare result three cycles after acceptance in the dual build
  always @(posedge clk) begin
    if (!rst_n || core_flush_i) begin
      agree_pipe_valid_reg <= 3'd0;
    end else begin
      agree_pipe_valid_reg <= {agree_pipe_valid_reg[1:0], agree_event};
    end
    agree_pipe_write_reg <= {agree_pipe_write_reg[1:0], hold_alloc_write || store_half};
    agree_pipe_addr_reg <= {agree_pipe_addr_reg[1:0], s_aw_hs || (hold_alloc && !hold_alloc_write)};
    agree_pipe_data_reg <= {agree_pipe_data_reg[1:0], store_w_hs};
    agree_pipe_idx_reg[0] <= agree_idx;
    agree_pipe_idx_reg[1] <= agree_pipe_idx_reg[0];
    agree_pipe_idx_reg[2] <= agree_pipe_idx_reg[1];
  end

  // entry flags and write order
  always @(posedge clk) begin
    if (!rst_n) begin
      agree_writes_reg  <= 4'd0;
      agree_checks_reg  <= 4'd0;
      agree_bad_reg     <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_addr_reg    <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_data_reg    <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_write_reg   <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_checked_reg <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_aw_sent_reg <= {`KSL_HOLD_DEPTH{1'b0}};
      agree_w_sent_reg  <= {`KSL_HOLD_DEPTH{1'b0}};
    end else begin
      agree_writes_reg <= agree_writes_reg + {3'd0, store_start};
      if (resume_i) begin
        agree_checks_reg <= agree_writes_reg;
      end else begin
        agree_checks_reg <= agree_checks_reg + {3'd0, store_checked_i};
      end

      // a check stays once counted, also when the count wraps later
      agree_checked_reg <= agree_checked_reg | agree_checked;

      if (m_data_awvalid && m_data_awready) begin
        agree_aw_sent_reg[aw_queue_idx] <= 1'b1;
      end
      if (m_data_wvalid && m_data_wready) begin
        agree_w_sent_reg[w_queue_idx] <= 1'b1;
      end

      if (hold_alloc) begin
        agree_bad_reg[hold_tail]     <= 1'b0;
        agree_addr_reg[hold_tail]    <= 1'b0;
        agree_data_reg[hold_tail]    <= 1'b0;
        agree_write_reg[hold_tail]   <= hold_alloc_write;
        agree_checked_reg[hold_tail] <= 1'b0;
        agree_aw_sent_reg[hold_tail] <= 1'b0;
        agree_w_sent_reg[hold_tail]  <= 1'b0;
        agree_order_reg[hold_tail]   <= agree_writes_reg;
      end

      // after the allocation, so that a voted result lands on the new entry
      if (agree_result) begin
        if (!agree_pipe_equal) begin
          agree_bad_reg[agree_result_idx] <= 1'b1;
        end
        if (agree_result_addr) begin
          agree_addr_reg[agree_result_idx] <= 1'b1;
        end
        if (agree_result_data) begin
          agree_data_reg[agree_result_idx] <= 1'b1;
        end
      end
    end
  end

  // an entry counts as equal only if the ports showed every half equal
  reg                       unequal_reg;
  reg [`KSL_HOLD_IDX_W-1:0] unequal_idx_reg;

  always @(posedge clk) begin
    unequal_reg     <= rst_n && agree_result && !agree_pipe_equal;
    unequal_idx_reg <= agree_result_idx;
  end

  a_cmp_from_port :
  assert property (@(posedge clk) disable iff (!rst_n) unequal_reg |-> !hold_cmp_ok[unequal_idx_reg]);

  // device flag and compare result of each read in the system read queue
  always @(posedge clk) begin
    if (!rst_n) begin
      agree_ar_count_reg <= 2'd0;
    end else begin
      if (agree_ar_pop) begin
        agree_ar_device_reg[0] <= agree_ar_device_reg[1];
        agree_ar_equal_reg[0]  <= agree_ar_equal_reg[1];
      end
      if (agree_ar_push) begin
        agree_ar_device_reg[agree_ar_slot[0]] <= agree_ar_device;
        agree_ar_equal_reg[agree_ar_slot[0]]  <= agree_equal[release_idx];
      end
      agree_ar_count_reg <= agree_ar_count_reg + {1'b0, agree_ar_push} - {1'b0, agree_ar_pop};
    end
  end

  // a write leaves once, after AW and W compared equal and its record was checked
  a_agree_write_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_awvalid && m_data_awready |-> agree_equal[aw_queue_idx] &&
      (agree_checked_reg[aw_queue_idx] || agree_checked[aw_queue_idx]) &&
      !agree_aw_sent_reg[aw_queue_idx]);
  a_agree_write_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_wvalid && m_data_wready |-> agree_equal[w_queue_idx] &&
      (agree_checked_reg[w_queue_idx] || agree_checked[w_queue_idx]) &&
      !agree_w_sent_reg[w_queue_idx]);

  // ---------------------------------------------------------------------------
  // Held fetch against pending writes
  // ---------------------------------------------------------------------------
  // The store record of a write that a fetch must see is presented no later
  // than the fetch's handshake and is checked in the gate five cycles after
  // it. From then on only checked writes may hold the fetch.
  localparam [2:0] FETCH_SETTLE = 3'd5;

  reg  [                2:0] fetch_age_reg;
  reg  [`KSL_HOLD_DEPTH-1:0] fetch_hits;
  wire [    `KSL_ADDR_W-1:6] fetch_block;

  assign fetch_block = fetch_held_addr[`KSL_ADDR_W-1:6];

  always @(posedge clk) begin
    if (!rst_n || (fetch_accept && !fetch_direct)) begin
      fetch_age_reg <= 3'd1;
    end else if (fetch_age_reg != 3'd7) begin
      fetch_age_reg <= fetch_age_reg + 1'b1;
    end
  end

  // same page, and the start block or the one after it
  always @(*) begin : fetch_overlap
    integer e;
    for (e = 0; e < `KSL_HOLD_DEPTH; e = e + 1) begin
      fetch_hits[e] = wr_block_valid[e] && wr_block[e*26+6+:20] == fetch_block[`KSL_ADDR_W-1:12] &&
          (wr_block[e*26+:6] == fetch_block[11:6] || wr_block[e*26+:6] == fetch_block[11:6] + 6'd1);
    end
  end

  a_fetch_waits_for_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_release |-> (fetch_age_reg >= FETCH_SETTLE) ? !(|(fetch_hits & wr_block_checked)) :
      !(|fetch_hits));
  a_fetch_not_held_by_unchecked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_held && fetch_age_reg >= FETCH_SETTLE && !fetch_local && !frozen && !core_flush_i &&
      !fetch_bad && (!fetch_compare || fetch_ok) && !fetch_illegal && fetch_ar_count != 2'd2 &&
      !(|(fetch_hits & wr_block_checked)) |-> fetch_release);

  // a device read leaves once, after its AR compared equal
  a_agree_read_queued :
  assert property (@(posedge clk) disable iff (!rst_n) agree_ar_pop |-> agree_ar_count_reg != 2'd0);
  a_agree_device_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      agree_ar_pop && agree_ar_device_reg[0] |-> agree_ar_equal_reg[0]);

endmodule

bind ksl_commit_gate ksl_commit_gate_sva #(
    .VOTED(VOTED)
) u_sva (
    .*,
    .frozen          (frozen),
    .hold_valid      (u_hold.valid_reg),
    .hold_released   (u_hold.released_reg),
    .hold_done       (u_hold.done_reg),
    .hold_count      (u_hold.count_reg),
    .hold_head       (u_hold.head_reg),
    .hold_tail       (u_hold.tail_reg),
    .hold_head_seq   (hold_head_seq),
    .hold_alloc      (u_hold.alloc_i),
    .hold_pop        (u_hold.pop),
    .cand_valid      (u_hold.cand_valid),
    .cand_cmp_ok     (u_hold.cmp_ok_reg[u_hold.release_reg]),
    .cand_cmp_bad    (u_hold.cmp_bad_reg[u_hold.release_reg]),
    .cand_checked    (u_hold.checked_reg[u_hold.release_reg]),
    .cand_write      (u_hold.cand_write),
    .cand_device     (u_hold.cand_device),
    .cand_illegal    (u_hold.cand_illegal),
    .cand_committed  (u_hold.cand_committed),
    .cand_seq        (u_hold.cand_seq),
    .older_write_open(u_hold.older_write_open),
    .release_system  (u_hold.release_system),
    .release_local   (u_hold.release_local),
    .replay_take     (u_hold.replay_take),
    .reads_valid     (u_reads.valid_reg),
    .reads_count     (u_reads.count_reg),
    .hold_write      (u_hold.write_reg),
    .aw_queue_valid  (u_hold.aw_valid),
    .aw_queue_idx    (u_hold.aw_idx),
    .w_queue_valid   (u_hold.w_valid),
    .w_queue_idx     (u_hold.w_idx),
    .log_needed      (u_hold.log_needed),
    .answer_valid    (u_hold.answer_valid_o),
    .hold_alloc_write(u_hold.alloc_write_i),
    .sink            (sink_reg),
    .read_local      (u_reads.alloc_local_i),
    .hold_protocol   (u_hold.src_protocol_o),
    .hold_cmp_ok     (u_hold.cmp_ok_reg),
    .rel_ar          (u_hold.rel_ar_o),
    .release_idx     (u_hold.release_reg),
    .direct_issue    (u_reads.issue_direct),
    .fetch_accept    (u_fetch.accept),
    .fetch_direct    (u_fetch.direct),
    .fetch_held      (u_fetch.held_reg),
    .fetch_local     (u_fetch.local_reg),
    .fetch_ok        (u_fetch.held_ok_reg),
    .fetch_bad       (u_fetch.held_bad_reg),
    .fetch_compare   (u_fetch.held_compare_reg),
    .fetch_illegal   (u_fetch.held_illegal_reg),
    .fetch_ar_count  (u_fetch.ar_count),
    .fetch_release   (u_fetch.held_release),
    .fetch_held_addr (u_fetch.held_addr),
    .wr_block        (wr_block),
    .wr_block_valid  (wr_block_valid),
    .wr_block_checked(wr_block_checked)
);
