// =============================================================================
// ksl_gate_release.sv : formal harness, release only after agreement
// =============================================================================
`include "ksl_defs.vh"

module ksl_gate_release (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_instr_arvalid,
    input logic      [`KSL_ID_W-1:0] s_instr_arid,
    input logic    [`KSL_ADDR_W-1:0] s_instr_araddr,
    input logic     [`KSL_LEN_W-1:0] s_instr_arlen,
    input logic    [`KSL_SIZE_W-1:0] s_instr_arsize,
    input logic   [`KSL_BURST_W-1:0] s_instr_arburst,
    input logic                      s_instr_arlock,
    input logic   [`KSL_CACHE_W-1:0] s_instr_arcache,
    input logic    [`KSL_PROT_W-1:0] s_instr_arprot,
    input logic                      s_instr_rready,
    input logic                      s_data_awvalid,
    input logic      [`KSL_ID_W-1:0] s_data_awid,
    input logic    [`KSL_ADDR_W-1:0] s_data_awaddr,
    input logic     [`KSL_LEN_W-1:0] s_data_awlen,
    input logic    [`KSL_SIZE_W-1:0] s_data_awsize,
    input logic   [`KSL_BURST_W-1:0] s_data_awburst,
    input logic                      s_data_awlock,
    input logic   [`KSL_CACHE_W-1:0] s_data_awcache,
    input logic    [`KSL_PROT_W-1:0] s_data_awprot,
    input logic                      s_data_wvalid,
    input logic    [`KSL_DATA_W-1:0] s_data_wdata,
    input logic    [`KSL_STRB_W-1:0] s_data_wstrb,
    input logic                      s_data_wlast,
    input logic                      s_data_bready,
    input logic                      s_data_arvalid,
    input logic      [`KSL_ID_W-1:0] s_data_arid,
    input logic    [`KSL_ADDR_W-1:0] s_data_araddr,
    input logic     [`KSL_LEN_W-1:0] s_data_arlen,
    input logic    [`KSL_SIZE_W-1:0] s_data_arsize,
    input logic   [`KSL_BURST_W-1:0] s_data_arburst,
    input logic                      s_data_arlock,
    input logic   [`KSL_CACHE_W-1:0] s_data_arcache,
    input logic    [`KSL_PROT_W-1:0] s_data_arprot,
    input logic                      s_data_rready,
    input logic                      m_instr_arready,
    input logic                      m_instr_rvalid,
    input logic      [`KSL_ID_W-1:0] m_instr_rid,
    input logic    [`KSL_DATA_W-1:0] m_instr_rdata,
    input logic    [`KSL_RESP_W-1:0] m_instr_rresp,
    input logic                      m_instr_rlast,
    input logic                      m_data_awready,
    input logic                      m_data_wready,
    input logic                      m_data_bvalid,
    input logic      [`KSL_ID_W-1:0] m_data_bid,
    input logic    [`KSL_RESP_W-1:0] m_data_bresp,
    input logic                      m_data_arready,
    input logic                      m_data_rvalid,
    input logic      [`KSL_ID_W-1:0] m_data_rid,
    input logic    [`KSL_DATA_W-1:0] m_data_rdata,
    input logic    [`KSL_RESP_W-1:0] m_data_rresp,
    input logic                      m_data_rlast,
    input logic                      cmp_eq_instr_ar_i,
    input logic                      cmp_eq_data_aw_i,
    input logic                      cmp_eq_data_w_i,
    input logic                      cmp_eq_data_ar_i,
    input logic                      store_checked_i,
    input logic                      mm_valid_i,
    input logic                      freeze_i,
    input logic                      core_flush_i,
    input logic                      resume_i,
    input logic     [`KSL_SEQ_W-1:0] commit_mem_count_i,
    input logic                      wq_high_i,
    input logic                      log_ready_i,
    input logic [`KSL_LOG_PTR_W-1:0] log_push_idx_i,
    input logic                      replay_active_i,
    input logic     [`KSL_SEQ_W-1:0] replay_seq_i,
    input logic                      rq_hit_i,
    input logic                      rq_match_i,
    input logic                      rq_done_i,
    input logic    [`KSL_DATA_W-1:0] rq_rdata_i,
    input logic    [`KSL_RESP_W-1:0] rq_rresp_i,
    input logic                      write_pick_i,
    input logic                      error_pick_i
);

  localparam int SEQ_W = `KSL_SEQ_W;
  localparam int DEPTH = `KSL_HOLD_DEPTH;
  localparam int IDX_W = `KSL_HOLD_IDX_W;

  // requests in flight lie within this distance of the committed count
  localparam logic [SEQ_W-1:0] SPAN = SEQ_W'(1 << (SEQ_W - 2));

  // writes accepted and not yet checked
  localparam logic [2:0] UNCHECKED_MAX = 3'd6;

  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] delta;
    delta = b - a;
    return (delta != '0) && !delta[SEQ_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // The task turns every clock gate into an enable on clk, so one solver step
  // is one clock cycle. The enable is the gate latch's input while clk is
  // low, which is the value it holds at the rising edge, so clk is kept low
  // between the steps.
  always_comb assume (!clk);

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  // Registers without reset that only hold their value start free and stay
  // constant, which stands in for anyconst.
  logic [`KSL_WIN_N*32-1:0] win_base_i;
  logic [`KSL_WIN_N*32-1:0] win_mask_i;
  logic [   `KSL_ADDR_W-1:0] marker_addr;
  logic [   `KSL_DATA_W-1:0] marker_data;

  always_ff @(posedge clk) begin
    win_base_i  <= win_base_i;
    win_mask_i  <= win_mask_i;
    marker_addr <= marker_addr;
    marker_data <= marker_data;
  end

  logic marker_device;

  always_comb begin
    marker_device = 1'b1;
    for (int w = 0; w < `KSL_WIN_N; w++) begin
      if (win_base_i[w*32] &&
          (((marker_addr[31:12] ^ win_base_i[w*32+12+:20]) & win_mask_i[w*32+12+:20]) == 20'd0)) begin
        marker_device = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                      s_instr_arready;
  logic                      s_instr_rvalid;
  logic      [`KSL_ID_W-1:0] s_instr_rid;
  logic    [`KSL_DATA_W-1:0] s_instr_rdata;
  logic    [`KSL_RESP_W-1:0] s_instr_rresp;
  logic                      s_instr_rlast;
  logic                      s_data_awready;
  logic                      s_data_wready;
  logic                      s_data_bvalid;
  logic      [`KSL_ID_W-1:0] s_data_bid;
  logic    [`KSL_RESP_W-1:0] s_data_bresp;
  logic                      s_data_arready;
  logic                      s_data_rvalid;
  logic      [`KSL_ID_W-1:0] s_data_rid;
  logic    [`KSL_DATA_W-1:0] s_data_rdata;
  logic    [`KSL_RESP_W-1:0] s_data_rresp;
  logic                      s_data_rlast;
  logic                      m_instr_arvalid;
  logic      [`KSL_ID_W-1:0] m_instr_arid;
  logic    [`KSL_ADDR_W-1:0] m_instr_araddr;
  logic     [`KSL_LEN_W-1:0] m_instr_arlen;
  logic    [`KSL_SIZE_W-1:0] m_instr_arsize;
  logic   [`KSL_BURST_W-1:0] m_instr_arburst;
  logic                      m_instr_arlock;
  logic   [`KSL_CACHE_W-1:0] m_instr_arcache;
  logic    [`KSL_PROT_W-1:0] m_instr_arprot;
  logic                      m_instr_rready;
  logic                      m_data_awvalid;
  logic      [`KSL_ID_W-1:0] m_data_awid;
  logic    [`KSL_ADDR_W-1:0] m_data_awaddr;
  logic     [`KSL_LEN_W-1:0] m_data_awlen;
  logic    [`KSL_SIZE_W-1:0] m_data_awsize;
  logic   [`KSL_BURST_W-1:0] m_data_awburst;
  logic                      m_data_awlock;
  logic   [`KSL_CACHE_W-1:0] m_data_awcache;
  logic    [`KSL_PROT_W-1:0] m_data_awprot;
  logic                      m_data_wvalid;
  logic    [`KSL_DATA_W-1:0] m_data_wdata;
  logic    [`KSL_STRB_W-1:0] m_data_wstrb;
  logic                      m_data_wlast;
  logic                      m_data_bready;
  logic                      m_data_arvalid;
  logic      [`KSL_ID_W-1:0] m_data_arid;
  logic    [`KSL_ADDR_W-1:0] m_data_araddr;
  logic     [`KSL_LEN_W-1:0] m_data_arlen;
  logic    [`KSL_SIZE_W-1:0] m_data_arsize;
  logic   [`KSL_BURST_W-1:0] m_data_arburst;
  logic                      m_data_arlock;
  logic   [`KSL_CACHE_W-1:0] m_data_arcache;
  logic    [`KSL_PROT_W-1:0] m_data_arprot;
  logic                      m_data_rready;
  logic                      drain_done_o;
  logic     [`KSL_SEQ_W-1:0] next_seq_o;
  logic [`KSL_ERR_VEC_W-1:0] load_err_vec_o;
  logic                      log_push_o;
  logic     [`KSL_SEQ_W-1:0] log_seq_o;
  logic    [`KSL_KIND_W-1:0] log_kind_o;
  logic    [`KSL_ADDR_W-1:0] log_addr_o;
  logic    [`KSL_SIZE_W-1:0] log_size_o;
  logic    [`KSL_STRB_W-1:0] log_strb_o;
  logic    [`KSL_DATA_W-1:0] log_data_o;
  logic      [`KSL_ID_W-1:0] log_id_o;
  logic                      log_resp_valid_o;
  logic [`KSL_LOG_PTR_W-1:0] log_resp_idx_o;
  logic    [`KSL_DATA_W-1:0] log_resp_data_o;
  logic    [`KSL_RESP_W-1:0] log_resp_resp_o;
  logic                      rq_valid_o;
  logic     [`KSL_SEQ_W-1:0] rq_seq_o;
  logic    [`KSL_KIND_W-1:0] rq_kind_o;
  logic    [`KSL_ADDR_W-1:0] rq_addr_o;
  logic    [`KSL_SIZE_W-1:0] rq_size_o;
  logic    [`KSL_STRB_W-1:0] rq_strb_o;
  logic    [`KSL_DATA_W-1:0] rq_data_o;
  logic                      rq_take_o;
  logic                      src_wr_buserr_o;
  logic    [`KSL_ADDR_W-1:0] src_wr_buserr_info_o;
  logic                      src_protocol_o;
  logic    [`KSL_ADDR_W-1:0] src_protocol_info_o;
  logic                [2:0] hold_occ_o;

  ksl_commit_gate u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_instr_arvalid     (s_instr_arvalid),
      .s_instr_arready     (s_instr_arready),
      .s_instr_arid        (s_instr_arid),
      .s_instr_araddr      (s_instr_araddr),
      .s_instr_arlen       (s_instr_arlen),
      .s_instr_arsize      (s_instr_arsize),
      .s_instr_arburst     (s_instr_arburst),
      .s_instr_arlock      (s_instr_arlock),
      .s_instr_arcache     (s_instr_arcache),
      .s_instr_arprot      (s_instr_arprot),
      .s_instr_rvalid      (s_instr_rvalid),
      .s_instr_rready      (s_instr_rready),
      .s_instr_rid         (s_instr_rid),
      .s_instr_rdata       (s_instr_rdata),
      .s_instr_rresp       (s_instr_rresp),
      .s_instr_rlast       (s_instr_rlast),
      .s_data_awvalid      (s_data_awvalid),
      .s_data_awready      (s_data_awready),
      .s_data_awid         (s_data_awid),
      .s_data_awaddr       (s_data_awaddr),
      .s_data_awlen        (s_data_awlen),
      .s_data_awsize       (s_data_awsize),
      .s_data_awburst      (s_data_awburst),
      .s_data_awlock       (s_data_awlock),
      .s_data_awcache      (s_data_awcache),
      .s_data_awprot       (s_data_awprot),
      .s_data_wvalid       (s_data_wvalid),
      .s_data_wready       (s_data_wready),
      .s_data_wdata        (s_data_wdata),
      .s_data_wstrb        (s_data_wstrb),
      .s_data_wlast        (s_data_wlast),
      .s_data_bvalid       (s_data_bvalid),
      .s_data_bready       (s_data_bready),
      .s_data_bid          (s_data_bid),
      .s_data_bresp        (s_data_bresp),
      .s_data_arvalid      (s_data_arvalid),
      .s_data_arready      (s_data_arready),
      .s_data_arid         (s_data_arid),
      .s_data_araddr       (s_data_araddr),
      .s_data_arlen        (s_data_arlen),
      .s_data_arsize       (s_data_arsize),
      .s_data_arburst      (s_data_arburst),
      .s_data_arlock       (s_data_arlock),
      .s_data_arcache      (s_data_arcache),
      .s_data_arprot       (s_data_arprot),
      .s_data_rvalid       (s_data_rvalid),
      .s_data_rready       (s_data_rready),
      .s_data_rid          (s_data_rid),
      .s_data_rdata        (s_data_rdata),
      .s_data_rresp        (s_data_rresp),
      .s_data_rlast        (s_data_rlast),
      .m_instr_arvalid     (m_instr_arvalid),
      .m_instr_arready     (m_instr_arready),
      .m_instr_arid        (m_instr_arid),
      .m_instr_araddr      (m_instr_araddr),
      .m_instr_arlen       (m_instr_arlen),
      .m_instr_arsize      (m_instr_arsize),
      .m_instr_arburst     (m_instr_arburst),
      .m_instr_arlock      (m_instr_arlock),
      .m_instr_arcache     (m_instr_arcache),
      .m_instr_arprot      (m_instr_arprot),
      .m_instr_rvalid      (m_instr_rvalid),
      .m_instr_rready      (m_instr_rready),
      .m_instr_rid         (m_instr_rid),
      .m_instr_rdata       (m_instr_rdata),
      .m_instr_rresp       (m_instr_rresp),
      .m_instr_rlast       (m_instr_rlast),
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
      .m_data_arvalid      (m_data_arvalid),
      .m_data_arready      (m_data_arready),
      .m_data_arid         (m_data_arid),
      .m_data_araddr       (m_data_araddr),
      .m_data_arlen        (m_data_arlen),
      .m_data_arsize       (m_data_arsize),
      .m_data_arburst      (m_data_arburst),
      .m_data_arlock       (m_data_arlock),
      .m_data_arcache      (m_data_arcache),
      .m_data_arprot       (m_data_arprot),
      .m_data_rvalid       (m_data_rvalid),
      .m_data_rready       (m_data_rready),
      .m_data_rid          (m_data_rid),
      .m_data_rdata        (m_data_rdata),
      .m_data_rresp        (m_data_rresp),
      .m_data_rlast        (m_data_rlast),
      .win_base_i          (win_base_i),
      .win_mask_i          (win_mask_i),
      .cmp_eq_instr_ar_i   (cmp_eq_instr_ar_i),
      .cmp_eq_data_aw_i    (cmp_eq_data_aw_i),
      .cmp_eq_data_w_i     (cmp_eq_data_w_i),
      .cmp_eq_data_ar_i    (cmp_eq_data_ar_i),
      .store_checked_i     (store_checked_i),
      .mm_valid_i          (mm_valid_i),
      .freeze_i            (freeze_i),
      .core_flush_i        (core_flush_i),
      .resume_i            (resume_i),
      .drain_done_o        (drain_done_o),
      .commit_mem_count_i  (commit_mem_count_i),
      .next_seq_o          (next_seq_o),
      .load_err_vec_o      (load_err_vec_o),
      .wq_high_i           (wq_high_i),
      .log_push_o          (log_push_o),
      .log_ready_i         (log_ready_i),
      .log_push_idx_i      (log_push_idx_i),
      .log_seq_o           (log_seq_o),
      .log_kind_o          (log_kind_o),
      .log_addr_o          (log_addr_o),
      .log_size_o          (log_size_o),
      .log_strb_o          (log_strb_o),
      .log_data_o          (log_data_o),
      .log_id_o            (log_id_o),
      .log_resp_valid_o    (log_resp_valid_o),
      .log_resp_idx_o      (log_resp_idx_o),
      .log_resp_data_o     (log_resp_data_o),
      .log_resp_resp_o     (log_resp_resp_o),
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
      .src_protocol_o      (src_protocol_o),
      .src_protocol_info_o (src_protocol_info_o),
      .hold_occ_o          (hold_occ_o)
  );

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  logic s_ar_hs;
  logic s_aw_hs;
  logic s_w_hs;
  logic m_ar_hs;
  logic m_aw_hs;
  logic m_w_hs;
  logic m_b_hs;
  logic m_r_hs;

  assign s_ar_hs = s_data_arvalid && s_data_arready;
  assign s_aw_hs = s_data_awvalid && s_data_awready;
  assign s_w_hs  = s_data_wvalid && s_data_wready;

  // Store halves. A W beat after the first of an illegal burst belongs to no
  // new store. A store with one half taken stays incomplete until the other
  // half, or until the core flush or the discard of a rollback.
  logic store_w_hs;
  logic half_aw_reg;
  logic half_w_reg;
  logic store_half;
  logic store_start;
  logic [IDX_W-1:0] part_idx;

  assign store_w_hs  = s_w_hs && !u_gate.sink_reg;
  assign part_idx    = u_gate.u_hold.tail_reg - 1'b1;
  assign store_half  = half_aw_reg || half_w_reg;
  assign store_start = (s_aw_hs || store_w_hs) && !store_half;

  always_ff @(posedge clk) begin
    if (!rst_n || core_flush_i || u_gate.discard) begin
      half_aw_reg <= 1'b0;
      half_w_reg  <= 1'b0;
    end else begin
      half_aw_reg <= half_aw_reg ? !store_w_hs : (s_aw_hs && !store_w_hs && !half_w_reg);
      half_w_reg  <= half_w_reg ? !s_aw_hs : (store_w_hs && !s_aw_hs && !half_aw_reg);
    end
  end
  assign m_ar_hs = m_data_arvalid && m_data_arready;
  assign m_aw_hs = m_data_awvalid && m_data_awready;
  assign m_w_hs  = m_data_wvalid && m_data_wready;
  assign m_b_hs  = m_data_bvalid && m_data_bready;
  assign m_r_hs  = m_data_rvalid && m_data_rready;

  // ---------------------------------------------------------------------------
  // Sequence numbers, store checks and freeze
  // ---------------------------------------------------------------------------
  logic             first_reg = 1'b1;
  logic [SEQ_W-1:0] accept_seq_reg;
  logic [SEQ_W-1:0] accept_history_reg[3];
  logic [SEQ_W-1:0] commit_prev_reg;
  logic [      2:0] unchecked_reg;
  logic [      2:0] freeze_history_reg;
  logic             resume_prev_reg;
  logic             replay_prev_reg;
  logic [SEQ_W-1:0] replay_seq_prev_reg;
  logic             take_prev_reg;
  logic             frozen_reg;
  logic             freeze_start;
  logic             frozen;

  assign freeze_start = mm_valid_i || (freeze_i && !resume_i);
  assign frozen       = frozen_reg || freeze_start;

  always_ff @(posedge clk) begin
    first_reg       <= 1'b0;
    commit_prev_reg <= commit_mem_count_i;
    replay_seq_prev_reg <= replay_seq_i;
    take_prev_reg   <= rq_take_o;
    if (!rst_n) begin
      accept_seq_reg     <= '0;
      accept_history_reg <= '{default: '0};
      unchecked_reg      <= '0;
      freeze_history_reg <= '0;
      resume_prev_reg    <= 1'b0;
      replay_prev_reg    <= 1'b0;
      frozen_reg         <= 1'b0;
    end else begin
      replay_prev_reg       <= replay_active_i;
      freeze_history_reg    <= {freeze_history_reg[1:0], frozen};
      resume_prev_reg       <= resume_i;
      accept_history_reg[0] <= accept_seq_reg;
      accept_history_reg[1] <= accept_history_reg[0];
      accept_history_reg[2] <= accept_history_reg[1];

      if (freeze_start) begin
        frozen_reg <= 1'b1;
      end else if (resume_i) begin
        frozen_reg <= 1'b0;
      end

      if (resume_i) begin
        accept_seq_reg <= commit_mem_count_i;
        unchecked_reg  <= '0;
      end else begin
        if (s_ar_hs || store_start) begin
          accept_seq_reg <= accept_seq_reg + 1'b1;
        end
        unchecked_reg <= unchecked_reg + 3'(store_start) - 3'(store_checked_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked write and tracked read
  // ---------------------------------------------------------------------------
  // The tracked write is the store that write_pick_i names at its first
  // half. Its AW alone carries marker_addr and its W alone marker_data. The
  // tracked read is the first read accepted at marker_addr.
  logic             write_taken_reg;
  logic             write_live_reg;
  logic [SEQ_W-1:0] write_seq_reg;
  logic [      2:0] write_ahead_reg;
  logic [      2:0] write_pipe_aw_reg;
  logic [      2:0] write_pipe_w_reg;
  logic             write_aw_equal_reg;
  logic             write_w_equal_reg;
  logic             write_equal;
  logic             write_owes_aw_reg;
  logic             write_owes_w_reg;
  logic             write_split_reg;
  logic             write_aw_in_reg;
  logic             write_w_in_reg;
  logic             tracked_aw;
  logic             tracked_w;
  logic             write_checked_reg;
  logic             write_committed_reg;
  logic             write_aw_sent_reg;
  logic             write_w_sent_reg;

  logic             read_taken_reg;
  logic             read_live_reg;
  logic [SEQ_W-1:0] read_seq_reg;
  logic [      2:0] read_pipe_reg;
  logic             read_equal_reg;
  logic             read_committed_reg;
  logic             read_sent_reg;

  logic             write_track;
  logic             read_track;
  logic             write_check_now;
  logic             write_agreed;
  logic             read_agreed;

  assign write_track     = store_start && write_pick_i && !write_taken_reg;
  assign tracked_aw      = s_aw_hs && (write_track || write_owes_aw_reg);
  assign tracked_w       = store_w_hs && (write_track || write_owes_w_reg);
  assign write_equal     = write_aw_equal_reg && write_w_equal_reg;
  assign read_track      = s_ar_hs && (s_data_araddr == marker_addr) && !read_taken_reg;
  assign write_check_now = write_live_reg && store_checked_i && write_ahead_reg == '0 &&
      !resume_i;
  assign write_agreed    = write_taken_reg && write_equal && write_checked_reg;
  assign read_agreed     = read_taken_reg && read_equal_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_taken_reg     <= 1'b0;
      write_live_reg      <= 1'b0;
      write_ahead_reg     <= '0;
      write_pipe_aw_reg   <= '0;
      write_pipe_w_reg    <= '0;
      write_aw_equal_reg  <= 1'b0;
      write_w_equal_reg   <= 1'b0;
      write_owes_aw_reg   <= 1'b0;
      write_owes_w_reg    <= 1'b0;
      write_split_reg     <= 1'b0;
      write_aw_in_reg     <= 1'b0;
      write_w_in_reg      <= 1'b0;
      write_checked_reg   <= 1'b0;
      write_committed_reg <= 1'b0;
      write_aw_sent_reg   <= 1'b0;
      write_w_sent_reg    <= 1'b0;
      read_taken_reg      <= 1'b0;
      read_live_reg       <= 1'b0;
      read_pipe_reg       <= '0;
      read_equal_reg      <= 1'b0;
      read_committed_reg  <= 1'b0;
      read_sent_reg       <= 1'b0;
    end else begin
      // the compare result of acceptance cycle t is seen in t+3
      // each half is compared in its own cycle, and a core flush empties
      // the gate's compare delay line
      if (core_flush_i) begin
        write_pipe_aw_reg <= '0;
        write_pipe_w_reg  <= '0;
      end else begin
        write_pipe_aw_reg <= {write_pipe_aw_reg[1:0], tracked_aw};
        write_pipe_w_reg  <= {write_pipe_w_reg[1:0], tracked_w};
      end
      if (write_pipe_aw_reg[2] && cmp_eq_data_aw_i) begin
        write_aw_equal_reg <= 1'b1;
      end
      if (write_pipe_w_reg[2] && cmp_eq_data_w_i) begin
        write_w_equal_reg <= 1'b1;
      end
      if (core_flush_i || u_gate.discard) begin
        write_owes_aw_reg <= 1'b0;
        write_owes_w_reg  <= 1'b0;
      end else begin
        write_owes_aw_reg <= (write_track && !s_aw_hs) || (write_owes_aw_reg && !s_aw_hs);
        write_owes_w_reg  <= (write_track && !store_w_hs) || (write_owes_w_reg && !store_w_hs);
      end
      if (write_track && !(s_aw_hs && store_w_hs)) begin
        write_split_reg <= 1'b1;
      end
      if (tracked_aw) begin
        write_aw_in_reg <= 1'b1;
      end
      if (tracked_w) begin
        write_w_in_reg <= 1'b1;
      end
      read_pipe_reg <= {read_pipe_reg[1:0], read_track};
      if (read_pipe_reg[2]) begin
        read_equal_reg <= cmp_eq_data_ar_i;
      end

      // store checks come in write order, older writes first
      if (write_track) begin
        write_taken_reg <= 1'b1;
        write_live_reg  <= 1'b1;
        write_seq_reg   <= accept_seq_reg;
        write_ahead_reg <= unchecked_reg - 3'(store_checked_i);
      end else if (resume_i) begin
        write_live_reg <= 1'b0;
      end else if (write_live_reg && store_checked_i && write_ahead_reg != '0) begin
        write_ahead_reg <= write_ahead_reg - 1'b1;
      end
      if (write_check_now) begin
        write_checked_reg <= 1'b1;
      end
      if (write_live_reg && older(write_seq_reg, commit_mem_count_i)) begin
        write_committed_reg <= 1'b1;
      end
      if (m_aw_hs && m_data_awaddr == marker_addr) begin
        write_aw_sent_reg <= 1'b1;
      end
      if (m_w_hs && m_data_wdata == marker_data) begin
        write_w_sent_reg <= 1'b1;
      end

      if (read_track) begin
        read_taken_reg <= 1'b1;
        read_live_reg  <= 1'b1;
        read_seq_reg   <= accept_seq_reg;
      end else if (resume_i) begin
        read_live_reg <= 1'b0;
      end
      if (read_live_reg && older(read_seq_reg, commit_mem_count_i)) begin
        read_committed_reg <= 1'b1;
      end
      if (m_ar_hs && m_data_araddr == marker_addr && marker_device) begin
        read_sent_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // System-side bookkeeping
  // ---------------------------------------------------------------------------
  logic [2:0] aw_open_reg;
  logic [2:0] w_open_reg;
  logic [2:0] ar_open_reg[0:(1<<`KSL_ID_W)-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_reg <= '0;
      w_open_reg  <= '0;
      for (int i = 0; i < (1 << `KSL_ID_W); i++) begin
        ar_open_reg[i] <= '0;
      end
    end else begin
      aw_open_reg <= aw_open_reg + 3'(m_aw_hs) - 3'(m_b_hs);
      w_open_reg  <= w_open_reg + 3'(m_w_hs) - 3'(m_b_hs);
      for (int i = 0; i < (1 << `KSL_ID_W); i++) begin
        ar_open_reg[i] <= ar_open_reg[i] + 3'(m_ar_hs && m_data_arid == i) -
            3'(m_r_hs && m_data_rid == i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Waiting requests
  // ---------------------------------------------------------------------------
  // The gate decides its readies from the valids of earlier cycles and
  // classifies a read before it takes it, so the harness keeps a waiting
  // valid high and a waiting read's fields stable, as AXI does. A core flush
  // may withdraw a request.
  localparam int AR_FIELDS_W = `KSL_ID_W + `KSL_ADDR_W + `KSL_LEN_W + `KSL_SIZE_W;

  logic                   ar_wait_reg = 1'b0;
  logic                   aw_wait_reg = 1'b0;
  logic                   w_wait_reg = 1'b0;
  logic [AR_FIELDS_W-1:0] ar_fields_reg;
  logic [AR_FIELDS_W-1:0] ar_fields;

  assign ar_fields = {s_data_arid, s_data_araddr, s_data_arlen, s_data_arsize};

  always_ff @(posedge clk) begin
    ar_wait_reg   <= rst_n && s_data_arvalid && !s_data_arready && !core_flush_i;
    ar_fields_reg <= ar_fields;
    aw_wait_reg   <= rst_n && s_data_awvalid && !s_data_awready && !core_flush_i;
    w_wait_reg    <= rst_n && s_data_wvalid && !s_data_wready && !core_flush_i;
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    // a waiting read stays presented and unchanged
    assume (!ar_wait_reg || core_flush_i || (s_data_arvalid && ar_fields == ar_fields_reg));
    assume (!aw_wait_reg || core_flush_i || s_data_awvalid);
    assume (!w_wait_reg || core_flush_i || s_data_wvalid);

    // reset in the first cycle only
    assume (rst_n == !first_reg);

    // The gate uses addresses only for equality, forwarding and the window
    // test, so bit 12 (two pages) and bits 3 to 0 (four words) stay free.
    assume (s_data_awaddr[`KSL_ADDR_W-1:13] == marker_addr[`KSL_ADDR_W-1:13] &&
            s_data_awaddr[11:4] == marker_addr[11:4]);
    assume (s_data_araddr[`KSL_ADDR_W-1:13] == marker_addr[`KSL_ADDR_W-1:13] &&
            s_data_araddr[11:4] == marker_addr[11:4]);

    // one tracked write and one tracked read
    assume (!s_aw_hs || ((s_data_awaddr == marker_addr) == tracked_aw));
    assume (!s_w_hs || ((s_data_wdata == marker_data) == tracked_w));

    // A load and a store are never presented for the first time in the same
    // cycle (core contract).
    assume (!(s_data_arvalid && !ar_wait_reg &&
              (s_data_awvalid || (s_data_wvalid && !u_gate.sink_reg)) &&
              !aw_wait_reg && !w_wait_reg && !store_half));
    assume (!(s_ar_hs && read_taken_reg) || s_data_araddr != marker_addr);

    // no fetches, the instruction port is outside this proof
    assume (!s_instr_arvalid && !m_instr_rvalid);

    // Fields that are only carried, never decided on, are held at zero to
    // keep the model small. Lengths of 0 and 1 give legal and illegal shapes.
    assume (m_data_rdata == '0 && rq_rdata_i == '0 && m_instr_rdata == '0);
    assume (s_data_arlen <= 8'd1 && s_data_awlen <= 8'd1);
    assume (s_data_arburst == '0 && s_data_arlock == 1'b0 && s_data_arcache == '0 &&
            s_data_arprot == '0);
    assume (s_data_awburst == '0 && s_data_awlock == 1'b0 && s_data_awcache == '0 &&
            s_data_awprot == '0);

    // the core keeps few requests in flight
    assume (!(s_ar_hs || store_start) || (accept_seq_reg - commit_mem_count_i) < SPAN);
    assume (!store_start || unchecked_reg < UNCHECKED_MAX);

    // The system takes and answers a held access before SPAN younger requests
    // are accepted, so that sequence numbers in the hold buffer keep their order.
    assume (!(s_ar_hs || store_start) || u_gate.u_hold.count_reg == '0 ||
            (accept_seq_reg - u_gate.u_hold.entry_seq[u_gate.u_hold.head_reg]) < SPAN);

    // store records are checked in program order after their acceptance
    assume (!store_checked_i || unchecked_reg != '0);

    // The shadow state commits at most one memory instruction per cycle, only
    // an accepted one, none accepted in the last three cycles (its record is
    // checked after its compare), and only one that both copies agreed on.
    assume (first_reg ? commit_mem_count_i == '0 :
            (commit_mem_count_i == commit_prev_reg ||
             commit_mem_count_i == commit_prev_reg + 1'b1));
    assume (!older(accept_seq_reg, commit_mem_count_i));
    assume (!older(accept_history_reg[2], commit_mem_count_i));
    assume (!(write_live_reg && !write_agreed) || !older(write_seq_reg, commit_mem_count_i));

    // a load retires only with its data, so a read still held is not committed
    for (int k = 0; k < DEPTH; k++) begin
      assume (!(u_gate.u_hold.valid_reg[k] && !u_gate.u_hold.write_reg[k] &&
                !u_gate.u_hold.released_reg[k]) ||
              !older(u_gate.u_hold.entry_seq[k], commit_mem_count_i));
    end
    assume (!(read_live_reg && !read_agreed) || !older(read_seq_reg, commit_mem_count_i));

    // a store commits only after its write is released, so never incomplete
    assume (!store_half || !older(u_gate.u_hold.entry_seq[part_idx], commit_mem_count_i));

    // The log answers only for its replay entry, which stays until it is
    // taken, and moves only after a take or a resume.
    assume (!rq_hit_i || (replay_active_i && rq_valid_o && rq_seq_o == replay_seq_i));
    assume (!(replay_prev_reg && !take_prev_reg && !resume_prev_reg) ||
            (replay_active_i && replay_seq_i == replay_seq_prev_reg));

    // the sequencer resumes a drained gate once, after a freeze of some cycles
    assume (!resume_i || (drain_done_o && frozen_reg && freeze_history_reg == 3'b111));

    // the system answers only what it was sent, with single beats
    assume (!m_data_bvalid || (aw_open_reg != '0 && w_open_reg != '0));
    assume (!m_data_rvalid || (ar_open_reg[m_data_rid] != '0 && m_data_rlast));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n && !first_reg) begin
      // a write leaves once, after its AW and W compared equal and its store
      // record was checked, and never after the rollback that discarded it
      a_write_aw :
      assert (!(m_aw_hs && m_data_awaddr == marker_addr) ||
              (write_live_reg && write_agreed && !write_aw_sent_reg));
      a_write_w :
      assert (!(m_w_hs && m_data_wdata == marker_data) ||
              (write_live_reg && write_agreed && !write_w_sent_reg));

      // a device read leaves once, after its AR compared equal
      a_device_read :
      assert (!(m_ar_hs && m_data_araddr == marker_addr && marker_device) ||
              (read_live_reg && read_agreed && !read_sent_reg));

      // while frozen only committed entries are released
      a_frozen_write :
      assert (!(u_gate.u_hold.aw_push && frozen && write_live_reg &&
                u_gate.u_hold.cand_seq == write_seq_reg) || write_committed_reg);
      a_frozen_read :
      assert (!(u_gate.u_hold.rel_ar_o && frozen && read_live_reg &&
                u_gate.u_hold.cand_seq == read_seq_reg && marker_device) ||
              read_committed_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Load error flag
  // ---------------------------------------------------------------------------
  // The tracked error is the first error answer that error_pick_i names
  // while its read has not committed. The shadow state reads the flag when
  // it seals the load's trap record, so the flag must stay set while the
  // count has not passed the number. A resume ends the tracking, because the
  // rollback drops the record. The small task's span of 8 keeps the number
  // 16 after it from being given meanwhile. The full task allows 63 numbers
  // in flight, where that number may be given legally, so the flag is
  // checked in the small task only. A set bit must also belong to a number
  // in flight, so a load that faults without a request finds its bit clear.
  logic             error_live_reg;
  logic [SEQ_W-1:0] error_seq_reg;
  logic [SEQ_W-1:0] error_head_seq;
  logic             error_track;

  assign error_head_seq = u_gate.u_reads.slot_seq[u_gate.u_reads.head_reg];

  // bits of the numbers from the count of the previous cycle to the next one
  logic [15:0] error_in_flight;
  always_comb begin
    logic [3:0] distance;
    for (int i = 0; i < 16; i++) begin
      distance = 4'(i) - commit_prev_reg[3:0];
      error_in_flight[i] = SEQ_W'(distance) < SEQ_W'(accept_seq_reg - commit_prev_reg);
    end
  end
  assign error_track = u_gate.err_set && error_pick_i && !error_live_reg &&
      !u_gate.u_reads.slot_committed[u_gate.u_reads.head_reg];

  always_ff @(posedge clk) begin
    if (!rst_n || resume_i) begin
      error_live_reg <= 1'b0;
    end else if (error_track) begin
      error_live_reg <= 1'b1;
      error_seq_reg  <= error_head_seq;
    end else if (error_live_reg && older(error_seq_reg, commit_mem_count_i)) begin
      error_live_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_reg) begin
      // an uncommitted read lies between the count and the next number
      for (int k = 0; k < `KSL_OUTSTANDING; k++) begin
        if (u_gate.u_reads.valid_reg[k] && !u_gate.u_reads.committed_reg[k]) begin
          assert (!older(u_gate.u_reads.slot_seq[k], commit_prev_reg));
          assert (older(u_gate.u_reads.slot_seq[k], accept_seq_reg));
        end
      end
      assert (!(u_gate.drain_done_reg && freeze_history_reg[0]) || u_gate.u_reads.count_reg == '0);
      if (error_live_reg) begin
        assert (!older(error_seq_reg, commit_prev_reg) && older(error_seq_reg, accept_seq_reg));
        if (SPAN < SEQ_W'(16)) begin
          a_load_error_kept : assert (load_err_vec_o[error_seq_reg[3:0]]);
        end
      end
      // A set bit names a number between the count of the previous cycle,
      // whose bit is cleared one cycle late, and the next number.
      assert (u_gate.commit_idx_reg == commit_prev_reg[3:0]);
      if (SPAN < SEQ_W'(16)) begin
        a_load_error_only : assert ((load_err_vec_o & ~error_in_flight) == '0);
      end
      c_load_error_kept : cover (error_live_reg && older(error_seq_reg, commit_mem_count_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // The cover task shows that the tracked write and read do leave, also a
  // write taken in halves, and that a committed write leaves while the gate
  // is frozen.
  always_ff @(posedge clk) begin
    if (rst_n && !first_reg) begin
      c_write_sent : cover (m_w_hs && m_data_wdata == marker_data);
      c_device_read_sent : cover (m_ar_hs && m_data_araddr == marker_addr && marker_device);
      c_split_write_sent : cover (m_w_hs && m_data_wdata == marker_data && write_split_reg);
      c_frozen_write :
      cover (u_gate.u_hold.aw_push && frozen && write_live_reg &&
             u_gate.u_hold.cand_seq == write_seq_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked entries inside the gate
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] write_slot_reg;
  logic             write_held_reg;
  logic [IDX_W-1:0] read_slot_reg;
  logic             read_held_reg;
  logic             read_queued_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_held_reg  <= 1'b0;
      read_held_reg   <= 1'b0;
      read_queued_reg <= 1'b0;
    end else begin
      if (write_track) begin
        write_slot_reg <= u_gate.u_hold.tail_reg;
        write_held_reg <= 1'b1;
      end else if (u_gate.u_hold.pop && u_gate.u_hold.head_reg == write_slot_reg) begin
        write_held_reg <= 1'b0;
      end

      if (read_track) begin
        read_slot_reg <= u_gate.u_hold.tail_reg;
        read_held_reg <= u_gate.hold_alloc;
      end else if (u_gate.u_hold.pop && u_gate.u_hold.head_reg == read_slot_reg) begin
        read_held_reg <= 1'b0;
      end

      if (u_gate.u_hold.rel_ar_o && read_held_reg && marker_device &&
          u_gate.u_hold.release_reg == read_slot_reg) begin
        read_queued_reg <= 1'b1;
      end else if (m_ar_hs && m_data_araddr == marker_addr) begin
        read_queued_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // These tie the harness to the hold buffer, its write queues and the read
  // queue, so that a state that no reset reaches fails here first.
  logic [IDX_W-1:0] hold_offset[DEPTH];
  logic [IDX_W-1:0] release_offset;
  logic [IDX_W-1:0] aw_queue_idx[2];
  logic [IDX_W-1:0] w_queue_idx[2];
  logic [      2:0] open_writes;
  logic [      3:0] younger_writes[DEPTH];
  logic [      2:0] open_rank[DEPTH];
  logic [IDX_W-1:0] pipe_idx[3];
  logic [`KSL_ADDR_W-1:0] ar_queue_addr[2];
  logic [1:0] ar_queue_marker;
  logic [`KSL_ID_W-1:0] ar_queue_id[2];
  logic [2:0] reads_waiting[1<<`KSL_ID_W];
  logic [2:0] reads_expected[1<<`KSL_ID_W];
  logic [`KSL_HOLD_IDX_W-1:0] reads_offset[`KSL_OUTSTANDING];

  always_comb begin
    open_writes = '0;
    for (int k = 0; k < DEPTH; k++) begin
      hold_offset[k] = IDX_W'(k) - u_gate.u_hold.head_reg;
      open_writes = open_writes + 3'(u_gate.u_hold.write_open[k]);
    end
    release_offset = u_gate.u_hold.release_reg - u_gate.u_hold.head_reg;
    for (int k = 0; k < DEPTH; k++) begin
      open_rank[k] = '0;
      for (int j = 0; j < DEPTH; j++) begin
        if (u_gate.u_hold.write_open[j] && hold_offset[j] < hold_offset[k]) begin
          open_rank[k] = open_rank[k] + 1'b1;
        end
      end
    end
    for (int k = 0; k < DEPTH; k++) begin
      younger_writes[k] = '0;
      for (int j = 0; j < DEPTH; j++) begin
        if (u_gate.u_hold.valid_reg[j] && u_gate.u_hold.write_reg[j] &&
            hold_offset[j] >= hold_offset[k]) begin
          younger_writes[k] = younger_writes[k] + 1'b1;
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      aw_queue_idx[p] = u_gate.u_hold.u_aw_fifo.entry[u_gate.u_hold.u_aw_fifo.read_ptr_reg + 1'(p)];
      w_queue_idx[p]  = u_gate.u_hold.u_w_fifo.entry[u_gate.u_hold.u_w_fifo.read_ptr_reg + 1'(p)];
      ar_queue_addr[p] =
          u_gate.u_reads.u_ar_fifo.entry[u_gate.u_reads.u_ar_fifo.read_ptr_reg + 1'(p)][`KSL_ADDR_W-1:0];
      ar_queue_marker[p] = (2'(p) < u_gate.u_reads.u_ar_fifo.count_reg) &&
          ar_queue_addr[p] == marker_addr;
    end
    for (int j = 0; j < 3; j++) begin
      pipe_idx[j] = u_gate.u_hold.pipe_idx_reg[IDX_W*j+:IDX_W];
    end

    // reads issued to the system and not answered, by ID
    for (int p = 0; p < 2; p++) begin
      ar_queue_id[p] = u_gate.u_reads.u_ar_fifo.entry[u_gate.u_reads.u_ar_fifo.read_ptr_reg +
          1'(p)][u_gate.u_reads.AR_W-1-:`KSL_ID_W];
    end
    for (int i = 0; i < (1 << `KSL_ID_W); i++) begin
      reads_waiting[i]  = '0;
      reads_expected[i] = ar_open_reg[i];
      for (int k = 0; k < `KSL_OUTSTANDING; k++) begin
        if (u_gate.u_reads.valid_reg[k] && u_gate.u_reads.issued_reg[k] &&
            !u_gate.u_reads.arrived_reg[k] && u_gate.u_reads.slot_id[k] == i) begin
          reads_waiting[i] = reads_waiting[i] + 1'b1;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (2'(p) < u_gate.u_reads.u_ar_fifo.count_reg && ar_queue_id[p] == i) begin
          reads_expected[i] = reads_expected[i] + 1'b1;
        end
      end
    end
    for (int k = 0; k < `KSL_OUTSTANDING; k++) begin
      reads_offset[k] = `KSL_HOLD_IDX_W'(k) - u_gate.u_reads.head_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Incomplete store and compare history
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] part_entry;
  logic             part_has_aw;
  logic [      2:0] alloc_history_reg;
  logic             sink_prev_reg;

  assign part_has_aw = half_aw_reg;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      part_entry[k] = store_half && part_idx == IDX_W'(k);
    end
  end

  always_ff @(posedge clk) begin
    sink_prev_reg <= u_gate.sink_reg;
    if (!rst_n || core_flush_i) begin
      alloc_history_reg <= '0;
    end else begin
      alloc_history_reg <= {alloc_history_reg[1:0], u_gate.hold_alloc};
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_reg) begin
      // gate state mirrored here
      assert (u_gate.frozen_reg == frozen_reg);
      assert (!u_gate.settled_reg || u_gate.frozen_reg);

      assert (u_gate.next_seq_reg == accept_seq_reg);
      assert (!older(accept_seq_reg, commit_prev_reg));
      assert ((accept_seq_reg - commit_prev_reg) <= SPAN);

      // hold buffer pointers and entry flags
      assert (u_gate.u_hold.count_reg <= (IDX_W + 1)'(DEPTH));
      assert (u_gate.u_hold.tail_reg == u_gate.u_hold.head_reg + u_gate.u_hold.count_reg[IDX_W-1:0]);
      assert (3'(u_gate.u_hold.write_count_reg - u_gate.u_hold.check_count_reg) == unchecked_reg);
      assert (u_gate.u_hold.write_count_reg - u_gate.u_hold.check_count_reg <= 4'(UNCHECKED_MAX));
      if (u_gate.u_hold.count_reg < (IDX_W + 1)'(DEPTH)) begin
        assert ({1'b0, release_offset} <= u_gate.u_hold.count_reg);
      end
      // a full buffer whose pointer is back on a released head is all released
      if (u_gate.u_hold.count_reg == (IDX_W + 1)'(DEPTH) && release_offset == '0 &&
          u_gate.u_hold.released_reg[u_gate.u_hold.release_reg]) begin
        assert ((u_gate.u_hold.valid_reg & ~u_gate.u_hold.released_reg) == '0);
      end
      for (int k = 0; k < DEPTH; k++) begin
        assert (u_gate.u_hold.valid_reg[k] == ({1'b0, hold_offset[k]} < u_gate.u_hold.count_reg));
        if (u_gate.u_hold.valid_reg[k] && !u_gate.u_hold.released_reg[k]) begin
          assert (hold_offset[k] >= release_offset);
        end
        if (u_gate.u_hold.valid_reg[k]) begin
          assert (older(u_gate.u_hold.entry_seq[k], accept_seq_reg));
          assert ((accept_seq_reg - u_gate.u_hold.entry_seq[k]) <= SPAN);
          assert (u_gate.u_hold.committed_reg[k] ==
                  older(u_gate.u_hold.entry_seq[k], commit_prev_reg));
          for (int j = 0; j < DEPTH; j++) begin
            if (u_gate.u_hold.valid_reg[j] && hold_offset[k] < hold_offset[j]) begin
              assert (older(u_gate.u_hold.entry_seq[k], u_gate.u_hold.entry_seq[j]));
            end
          end
        end
        // a held read owns a read slot that waits for its answer
        if (u_gate.u_hold.valid_reg[k] && !u_gate.u_hold.write_reg[k] &&
            !u_gate.u_hold.released_reg[k]) begin
          assert (u_gate.u_reads.valid_reg[u_gate.u_hold.entry_slot[k]]);
          assert (!u_gate.u_reads.issued_reg[u_gate.u_hold.entry_slot[k]]);
          assert (!u_gate.u_reads.arrived_reg[u_gate.u_hold.entry_slot[k]]);
          assert (u_gate.u_reads.slot_id[u_gate.u_hold.entry_slot[k]] == u_gate.u_hold.entry_id[k]);
          for (int j = 0; j < DEPTH; j++) begin
            if (j != k && u_gate.u_hold.valid_reg[j] && !u_gate.u_hold.write_reg[j] &&
                !u_gate.u_hold.released_reg[j]) begin
              assert (u_gate.u_hold.entry_slot[j] != u_gate.u_hold.entry_slot[k]);
            end
          end
        end
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.done_reg[k]) begin
          assert (u_gate.u_hold.released_reg[k]);
        end
        // entries leave in order, so an open entry is older than every held one
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.released_reg[k] &&
            !u_gate.u_hold.done_reg[k]) begin
          for (int j = 0; j < DEPTH; j++) begin
            if (u_gate.u_hold.valid_reg[j] && !u_gate.u_hold.released_reg[j]) begin
              assert (hold_offset[k] < hold_offset[j]);
            end
          end
        end
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.write_reg[k]) begin
          assert (u_gate.u_hold.write_count_reg - u_gate.u_hold.entry_order[k] == younger_writes[k]);
        end
        if (u_gate.u_hold.write_open[k]) begin
          assert (!u_gate.u_hold.illegal_reg[k]);
        end
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.released_reg[k] &&
            !u_gate.u_hold.write_reg[k]) begin
          assert (u_gate.u_hold.done_reg[k]);
        end
        // Only the tracked write carries the marker address or data. The half
        // that an incomplete entry still waits for holds no value yet.
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.write_reg[k] &&
            !(write_held_reg && write_slot_reg == IDX_W'(k)) && !(part_entry[k] && !part_has_aw) &&
            !(u_gate.u_hold.released_reg[k] && u_gate.u_hold.done_reg[k])) begin
          assert (u_gate.u_hold.entry_addr[k] != marker_addr);
        end
        if (u_gate.u_hold.valid_reg[k] && u_gate.u_hold.write_reg[k] &&
            !(write_held_reg && write_slot_reg == IDX_W'(k)) && !(part_entry[k] && part_has_aw) &&
            !(u_gate.u_hold.released_reg[k] && u_gate.u_hold.done_reg[k])) begin
          assert (u_gate.u_hold.entry_data[k] != marker_data);
        end
        if (u_gate.u_hold.valid_reg[k] && !u_gate.u_hold.write_reg[k] &&
            !(read_held_reg && read_slot_reg == IDX_W'(k))) begin
          assert (u_gate.u_hold.entry_addr[k] != marker_addr);
        end
      end

      // acceptance order state, so that no load and store start together
      assert (u_gate.ar_wait_reg == ar_wait_reg);
      assert (u_gate.write_wait_reg == (aw_wait_reg || (w_wait_reg && !sink_prev_reg)));
      assert (!u_gate.clash);

      // incomplete store, the youngest entry
      assert (!(half_aw_reg && half_w_reg) && !(store_half && u_gate.sink_reg));
      assert (u_gate.u_hold.part_reg == store_half);
      if (store_half) begin
        assert (u_gate.u_hold.part_aw_reg == half_aw_reg);
        assert (u_gate.u_hold.count_reg != '0);
        assert (u_gate.u_hold.valid_reg[part_idx] && u_gate.u_hold.write_reg[part_idx]);
        assert (!u_gate.u_hold.released_reg[part_idx] && !u_gate.u_hold.cmp_ok_reg[part_idx]);
        assert (u_gate.u_hold.entry_seq[part_idx] == accept_seq_reg - 1'b1);
        assert (!write_held_reg || write_slot_reg == part_idx || !(write_owes_aw_reg || write_owes_w_reg));
      end
      assert (!write_owes_aw_reg || !write_aw_in_reg);
      assert (!write_owes_w_reg || !write_w_in_reg);
      assert (write_taken_reg || (!write_aw_in_reg && !write_w_in_reg));
      if (write_held_reg && store_half && part_idx == write_slot_reg) begin
        assert (write_owes_aw_reg == half_w_reg && write_owes_w_reg == half_aw_reg);
      end
      if (write_held_reg && !u_gate.u_hold.done_reg[write_slot_reg]) begin
        assert (write_aw_in_reg || write_owes_aw_reg);
        assert (write_w_in_reg || write_owes_w_reg);
      end
      for (int j = 0; j < 3; j++) begin
        if (write_pipe_aw_reg[j] || write_pipe_w_reg[j]) begin
          assert (u_gate.u_hold.pipe_valid_reg[j] && pipe_idx[j] == write_slot_reg);
          assert (u_gate.u_hold.pipe_addr_reg[j] == write_pipe_aw_reg[j]);
          assert (u_gate.u_hold.pipe_data_reg[j] == write_pipe_w_reg[j]);
        end
      end
      assert (!(write_owes_aw_reg || write_owes_w_reg) ||
              (write_held_reg && store_half && write_slot_reg == part_idx &&
               write_owes_aw_reg == half_w_reg && write_owes_w_reg == half_aw_reg));

      // compare delay line
      for (int j = 0; j < 3; j++) begin
        if (u_gate.u_hold.pipe_valid_reg[j]) begin
          assert (u_gate.u_hold.valid_reg[pipe_idx[j]]);
          if (alloc_history_reg[j]) begin
            assert (u_gate.u_hold.entry_seq[pipe_idx[j]] == accept_history_reg[j]);
          end else begin
            assert (u_gate.u_hold.pipe_write_reg[j]);
            assert (u_gate.u_hold.pipe_addr_reg[j] != u_gate.u_hold.pipe_data_reg[j]);
          end
          assert (u_gate.u_hold.pipe_write_reg[j] == u_gate.u_hold.write_reg[pipe_idx[j]]);
          if (u_gate.u_hold.pipe_write_reg[j]) begin
            assert (u_gate.u_hold.pipe_addr_reg[j] || u_gate.u_hold.pipe_data_reg[j]);
          end else begin
            assert (u_gate.u_hold.pipe_addr_reg[j] && !u_gate.u_hold.pipe_data_reg[j]);
          end
          if (write_held_reg && pipe_idx[j] == write_slot_reg) begin
            assert (write_pipe_aw_reg[j] == u_gate.u_hold.pipe_addr_reg[j]);
            assert (write_pipe_w_reg[j] == u_gate.u_hold.pipe_data_reg[j]);
          end
          if (read_held_reg && pipe_idx[j] == read_slot_reg) begin
            assert (read_pipe_reg[j]);
          end
        end
      end

      // write queues name open writes
      assert (u_gate.u_hold.u_aw_fifo.count_reg <= 2'd2);
      assert (u_gate.u_hold.u_w_fifo.count_reg <= 2'd2);
      assert (u_gate.u_hold.u_aw_fifo.write_ptr_reg ==
              u_gate.u_hold.u_aw_fifo.read_ptr_reg + u_gate.u_hold.u_aw_fifo.count_reg[0]);
      assert (u_gate.u_hold.u_w_fifo.write_ptr_reg ==
              u_gate.u_hold.u_w_fifo.read_ptr_reg + u_gate.u_hold.u_w_fifo.count_reg[0]);
      assert (open_writes == aw_open_reg + 3'(u_gate.u_hold.u_aw_fifo.count_reg));
      assert (open_writes == w_open_reg + 3'(u_gate.u_hold.u_w_fifo.count_reg));
      for (int p = 0; p < 2; p++) begin
        if (2'(p) < u_gate.u_hold.u_aw_fifo.count_reg) begin
          assert (u_gate.u_hold.write_open[aw_queue_idx[p]]);
          assert (open_rank[aw_queue_idx[p]] == aw_open_reg + 3'(p));
        end
        if (2'(p) < u_gate.u_hold.u_w_fifo.count_reg) begin
          assert (u_gate.u_hold.write_open[w_queue_idx[p]]);
          assert (open_rank[w_queue_idx[p]] == w_open_reg + 3'(p));
        end
      end
      if (u_gate.u_hold.u_aw_fifo.count_reg == 2'd2) begin
        assert (aw_queue_idx[0] != aw_queue_idx[1]);
      end
      if (u_gate.u_hold.u_w_fifo.count_reg == 2'd2) begin
        assert (w_queue_idx[0] != w_queue_idx[1]);
      end

      // nothing tracked before the first tracked request
      assert (write_taken_reg || (!write_live_reg && !write_held_reg && !write_checked_reg &&
              !write_aw_equal_reg && !write_w_equal_reg && write_pipe_aw_reg == '0 &&
              write_pipe_w_reg == '0 && !write_owes_aw_reg && !write_owes_w_reg &&
              !write_aw_sent_reg &&
              !write_w_sent_reg && !write_committed_reg));
      assert (read_taken_reg || (!read_live_reg && !read_held_reg && !read_queued_reg &&
              !read_equal_reg && read_pipe_reg == '0 && !read_sent_reg && !read_committed_reg));
      assert (unchecked_reg <= UNCHECKED_MAX);
      assert (!(write_live_reg && !write_checked_reg) || write_ahead_reg < unchecked_reg);
      // each half of the tracked write is compared once
      for (int j = 0; j < 3; j++) begin
        assert (!(write_pipe_aw_reg[j] || write_pipe_w_reg[j]) || write_held_reg);
        assert (!write_pipe_aw_reg[j] || (write_aw_in_reg && !write_aw_equal_reg));
        assert (!write_pipe_w_reg[j] || (write_w_in_reg && !write_w_equal_reg));
      end
      assert ($countones(write_pipe_aw_reg) <= 1 && $countones(write_pipe_w_reg) <= 1);
      assert (!write_aw_equal_reg || write_aw_in_reg);
      assert (!write_w_equal_reg || write_w_in_reg);

      // the tracked write in the hold buffer
      assert (!write_held_reg || write_live_reg);
      if (write_held_reg) begin
        assert (u_gate.u_hold.valid_reg[write_slot_reg] && u_gate.u_hold.write_reg[write_slot_reg]);
        assert (!write_aw_in_reg || u_gate.u_hold.entry_addr[write_slot_reg] == marker_addr);
        assert (!write_w_in_reg || u_gate.u_hold.entry_data[write_slot_reg] == marker_data);
        assert (write_aw_in_reg || !u_gate.u_hold.cmp_ok_reg[write_slot_reg]);
        assert (write_w_in_reg || !u_gate.u_hold.cmp_ok_reg[write_slot_reg]);
        if (!u_gate.u_hold.cmp_bad_reg[write_slot_reg]) begin
          assert ((u_gate.u_hold.cmp_half_reg[write_slot_reg] || u_gate.u_hold.cmp_ok_reg[write_slot_reg]) ==
                  (write_aw_equal_reg || write_w_equal_reg));
          assert (!u_gate.u_hold.cmp_half_reg[write_slot_reg] || u_gate.u_hold.cmp_ok_reg[write_slot_reg] ||
                  (write_aw_equal_reg != write_w_equal_reg));
        end
        assert (u_gate.u_hold.entry_seq[write_slot_reg] == write_seq_reg);
        assert (!u_gate.u_hold.cmp_ok_reg[write_slot_reg] || write_equal);
        assert (!u_gate.u_hold.cmp_half_reg[write_slot_reg] || write_aw_equal_reg || write_w_equal_reg);
        assert (!u_gate.u_hold.checked_reg[write_slot_reg] || write_checked_reg);
        assert (!u_gate.u_hold.committed_reg[write_slot_reg] || write_agreed);
        assert (!write_checked_reg ||
                !(u_gate.u_hold.check_count_reg - u_gate.u_hold.entry_order[write_slot_reg] -
                  1'b1 >= 4'd8));
        if (!write_checked_reg) begin
          assert (!u_gate.u_hold.checked_reg[write_slot_reg]);
          assert (3'(u_gate.u_hold.entry_order[write_slot_reg] - u_gate.u_hold.check_count_reg) ==
                  write_ahead_reg);
          assert (u_gate.u_hold.entry_order[write_slot_reg] - u_gate.u_hold.check_count_reg <
                  4'(UNCHECKED_MAX));
        end
        if (u_gate.u_hold.write_open[write_slot_reg]) begin
          assert (write_agreed);
        end
      end
      assert (!write_aw_sent_reg || !write_held_reg || u_gate.u_hold.released_reg[write_slot_reg]);
      assert (!write_w_sent_reg || !write_held_reg || u_gate.u_hold.released_reg[write_slot_reg]);
      for (int p = 0; p < 2; p++) begin
        if (2'(p) < u_gate.u_hold.u_aw_fifo.count_reg && write_held_reg &&
            aw_queue_idx[p] == write_slot_reg) begin
          assert (!write_aw_sent_reg);
        end
        if (2'(p) < u_gate.u_hold.u_w_fifo.count_reg && write_held_reg &&
            w_queue_idx[p] == write_slot_reg) begin
          assert (!write_w_sent_reg);
        end
      end

      // the tracked device read in the hold buffer and the read queue
      assert (!read_held_reg || read_live_reg);
      assert (!read_queued_reg || (read_live_reg && read_agreed && !read_sent_reg && marker_device));
      if (read_held_reg && !u_gate.u_hold.released_reg[read_slot_reg]) begin
        assert (!read_sent_reg && !read_queued_reg);
      end
      if (read_held_reg) begin
        assert (u_gate.u_hold.valid_reg[read_slot_reg] && !u_gate.u_hold.write_reg[read_slot_reg]);
        assert (u_gate.u_hold.entry_addr[read_slot_reg] == marker_addr);
        assert (u_gate.u_hold.entry_seq[read_slot_reg] == read_seq_reg);
        assert (u_gate.u_hold.device_reg[read_slot_reg] == marker_device);
        assert (!u_gate.u_hold.cmp_ok_reg[read_slot_reg] || read_equal_reg);
        assert (!u_gate.u_hold.committed_reg[read_slot_reg] || read_agreed);
        assert (!u_gate.u_hold.released_reg[read_slot_reg] || read_queued_reg || read_sent_reg ||
                !marker_device || u_gate.u_hold.illegal_reg[read_slot_reg] ||
                u_gate.u_hold.done_reg[read_slot_reg]);
      end
      assert (u_gate.u_reads.u_ar_fifo.count_reg <= 2'd2);
      assert (u_gate.u_reads.count_reg <= (`KSL_HOLD_IDX_W + 1)'(`KSL_OUTSTANDING));
      assert (u_gate.u_reads.tail_reg ==
              u_gate.u_reads.head_reg + u_gate.u_reads.count_reg[`KSL_HOLD_IDX_W-1:0]);
      for (int k = 0; k < `KSL_OUTSTANDING; k++) begin
        assert (u_gate.u_reads.valid_reg[k] == ({1'b0, reads_offset[k]} < u_gate.u_reads.count_reg));
      end
      for (int i = 0; i < (1 << `KSL_ID_W); i++) begin
        assert (ar_open_reg[i] <= 3'(`KSL_OUTSTANDING));
        assert (reads_waiting[i] == reads_expected[i]);
      end
      assert (aw_open_reg <= 3'(DEPTH));
      assert (w_open_reg <= 3'(DEPTH));
      assert (!(ar_queue_marker[0] || ar_queue_marker[1]) || read_taken_reg);
      assert (u_gate.u_reads.u_ar_fifo.write_ptr_reg ==
              u_gate.u_reads.u_ar_fifo.read_ptr_reg + u_gate.u_reads.u_ar_fifo.count_reg[0]);
      if (marker_device) begin
        assert (!(ar_queue_marker[0] && ar_queue_marker[1]));
        assert (!(ar_queue_marker[0] || ar_queue_marker[1]) || read_queued_reg);
        assert (!read_queued_reg || ar_queue_marker[0] || ar_queue_marker[1]);
      end
    end
  end

endmodule
