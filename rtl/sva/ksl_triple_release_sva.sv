// =============================================================================
// ksl_triple_release_sva.sv : triple gate path, releases and core readies
// =============================================================================

`include "ksl_defs.vh"

module ksl_triple_release_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire [   `KSL_CO_W-1:0] vote,
    input wire                    vote_data_wr_bad,
    input wire                    skid_data_awready,
    input wire                    skid_data_wready,
    input wire                    rst_core_flush,
    input wire                    gate_drain_done,
    input wire                    m_data_awvalid,
    input wire                    m_data_awready,
    input wire [ `KSL_ADDR_W-1:0] m_data_awaddr,
    input wire [  `KSL_LEN_W-1:0] m_data_awlen,
    input wire [ `KSL_SIZE_W-1:0] m_data_awsize,
    input wire [`KSL_BURST_W-1:0] m_data_awburst,
    input wire                    m_data_awlock,
    input wire [`KSL_CACHE_W-1:0] m_data_awcache,
    input wire [ `KSL_PROT_W-1:0] m_data_awprot,
    input wire                    m_data_wvalid,
    input wire                    m_data_wready,
    input wire [ `KSL_DATA_W-1:0] m_data_wdata,
    input wire [ `KSL_STRB_W-1:0] m_data_wstrb,
    input wire                    rst_resume,
    input wire                    restore_busy,
    input wire                    c0_rst_n_o,
    input wire                    s_c0_instr_arready,
    input wire                    s_c0_data_arready,
    input wire                    s_c0_data_awready,
    input wire                    s_c0_data_wready
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer AW_W = `KSL_ADDR_W + `KSL_LEN_W + `KSL_SIZE_W + `KSL_BURST_W + 1 +
      `KSL_CACHE_W + `KSL_PROT_W;
  localparam integer W_W = `KSL_DATA_W + `KSL_STRB_W;
  localparam integer HALF_DEPTH = 8;
  localparam integer WRITE_DEPTH = 16;
  localparam [4:0] HALF_LIMIT = 5'd8;
  localparam [4:0] WRITE_LIMIT = 5'd16;

  // ---------------------------------------------------------------------------
  // Voted write halves
  // ---------------------------------------------------------------------------
  // A voted half is taken in the frame that meets the ready given to core 0
  // two cycles before, unless the vote found no majority on the write.
  reg  [     1:0] aw_given;
  reg  [     1:0] w_given;
  wire            voted_aw;
  wire            voted_w;
  wire [AW_W-1:0] voted_aw_fields;
  wire [ W_W-1:0] voted_w_fields;

  always @(posedge clk) begin
    if (!rst_n || rst_core_flush) begin
      aw_given <= 2'b00;
      w_given  <= 2'b00;
    end else begin
      aw_given <= {aw_given[0], skid_data_awready};
      w_given  <= {w_given[0], skid_data_wready};
    end
  end

  assign voted_aw = vote[`KSL_CO_D_AWVALID] && aw_given[1] && !vote_data_wr_bad && !rst_core_flush;
  assign voted_w = vote[`KSL_CO_D_WVALID] && w_given[1] && !vote_data_wr_bad && !rst_core_flush;

  assign voted_aw_fields = {
    vote[`KSL_CO_D_AWADDR+:`KSL_ADDR_W],
    vote[`KSL_CO_D_AWLEN+:`KSL_LEN_W],
    vote[`KSL_CO_D_AWSIZE+:`KSL_SIZE_W],
    vote[`KSL_CO_D_AWBURST+:`KSL_BURST_W],
    vote[`KSL_CO_D_AWLOCK],
    vote[`KSL_CO_D_AWCACHE+:`KSL_CACHE_W],
    vote[`KSL_CO_D_AWPROT+:`KSL_PROT_W]
  };

  assign voted_w_fields = {vote[`KSL_CO_D_WDATA+:`KSL_DATA_W], vote[`KSL_CO_D_WSTRB+:`KSL_STRB_W]};

  // ---------------------------------------------------------------------------
  // Model of the voted writes not yet released
  // ---------------------------------------------------------------------------
  // Halves pair in order into writes. A write of an illegal shape is answered
  // inside the gate and never released, so it is not expected. AW and W leave
  // the system port on their own handshakes, each from its own queue.
  // Entries that the gate discards at a freeze are the youngest and are never
  // followed by a release before the cores' reset, so the model is emptied
  // when the cores are reset with the gate drained.
  reg  [AW_W-1:0] aw_half_reg          [ 0:HALF_DEPTH-1];
  reg  [ W_W-1:0] w_half_reg           [ 0:HALF_DEPTH-1];
  reg  [AW_W-1:0] aw_expect_reg        [0:WRITE_DEPTH-1];
  reg  [ W_W-1:0] w_expect_reg         [0:WRITE_DEPTH-1];
  reg  [     4:0] aw_half_count_reg;
  reg  [     4:0] w_half_count_reg;
  reg  [     4:0] aw_expect_count_reg;
  reg  [     4:0] w_expect_count_reg;
  reg             overflow_reg;

  reg  [AW_W-1:0] aw_half_next         [ 0:HALF_DEPTH-1];
  reg  [ W_W-1:0] w_half_next          [ 0:HALF_DEPTH-1];
  reg  [AW_W-1:0] aw_expect_next       [0:WRITE_DEPTH-1];
  reg  [ W_W-1:0] w_expect_next        [0:WRITE_DEPTH-1];
  reg  [     4:0] aw_half_count_next;
  reg  [     4:0] w_half_count_next;
  reg  [     4:0] aw_expect_count_next;
  reg  [     4:0] w_expect_count_next;
  reg             overflow_next;

  wire            aw_release;
  wire            w_release;
  wire [AW_W-1:0] released_aw_fields;
  wire [ W_W-1:0] released_w_fields;
  wire            model_clear;

  assign aw_release = m_data_awvalid && m_data_awready;
  assign w_release = m_data_wvalid && m_data_wready;
  assign model_clear = rst_core_flush && gate_drain_done;

  assign released_aw_fields = {
    m_data_awaddr,
    m_data_awlen,
    m_data_awsize,
    m_data_awburst,
    m_data_awlock,
    m_data_awcache,
    m_data_awprot
  };

  assign released_w_fields = {m_data_wdata, m_data_wstrb};

  function automatic legal_shape(input [AW_W-1:0] fields);
    reg [ `KSL_LEN_W-1:0] len;
    reg [`KSL_SIZE_W-1:0] size;
    begin
      {len, size} = fields[AW_W-`KSL_ADDR_W-1-:`KSL_LEN_W+`KSL_SIZE_W];
      legal_shape = (len == {`KSL_LEN_W{1'b0}}) && (size <= 3'd2);
    end
  endfunction

  always @(*) begin : model_next
    integer k;
    for (k = 0; k < HALF_DEPTH; k = k + 1) begin
      aw_half_next[k] = aw_half_reg[k];
      w_half_next[k]  = w_half_reg[k];
    end
    for (k = 0; k < WRITE_DEPTH; k = k + 1) begin
      aw_expect_next[k] = aw_expect_reg[k];
      w_expect_next[k]  = w_expect_reg[k];
    end
    aw_half_count_next   = aw_half_count_reg;
    w_half_count_next    = w_half_count_reg;
    aw_expect_count_next = aw_expect_count_reg;
    w_expect_count_next  = w_expect_count_reg;
    overflow_next        = overflow_reg;

    // releases leave the head
    if (aw_release && aw_expect_count_next != 5'd0) begin
      for (k = 0; k < WRITE_DEPTH - 1; k = k + 1) aw_expect_next[k] = aw_expect_next[k+1];
      aw_expect_count_next = aw_expect_count_next - 5'd1;
    end
    if (w_release && w_expect_count_next != 5'd0) begin
      for (k = 0; k < WRITE_DEPTH - 1; k = k + 1) w_expect_next[k] = w_expect_next[k+1];
      w_expect_count_next = w_expect_count_next - 5'd1;
    end

    // voted halves
    if (voted_aw) begin
      if (aw_half_count_next < HALF_LIMIT) begin
        aw_half_next[aw_half_count_next[2:0]] = voted_aw_fields;
        aw_half_count_next = aw_half_count_next + 5'd1;
      end else begin
        overflow_next = 1'b1;
      end
    end
    if (voted_w) begin
      if (w_half_count_next < HALF_LIMIT) begin
        w_half_next[w_half_count_next[2:0]] = voted_w_fields;
        w_half_count_next = w_half_count_next + 5'd1;
      end else begin
        overflow_next = 1'b1;
      end
    end

    // One AW and one W are taken per frame at most, so two pairings clear
    // whatever can pair.
    for (k = 0; k < 2; k = k + 1) begin
      if (aw_half_count_next != 5'd0 && w_half_count_next != 5'd0) begin
        if (legal_shape(aw_half_next[0])) begin
          if (aw_expect_count_next < WRITE_LIMIT && w_expect_count_next < WRITE_LIMIT) begin
            aw_expect_next[aw_expect_count_next[3:0]] = aw_half_next[0];
            w_expect_next[w_expect_count_next[3:0]] = w_half_next[0];
            aw_expect_count_next = aw_expect_count_next + 5'd1;
            w_expect_count_next = w_expect_count_next + 5'd1;
          end else begin
            overflow_next = 1'b1;
          end
        end
        for (integer m = 0; m < HALF_DEPTH - 1; m = m + 1) begin
          aw_half_next[m] = aw_half_next[m+1];
          w_half_next[m]  = w_half_next[m+1];
        end
        aw_half_count_next = aw_half_count_next - 5'd1;
        w_half_count_next  = w_half_count_next - 5'd1;
      end
    end
  end

  always @(posedge clk) begin : model_update
    integer k;
    if (!rst_n || model_clear) begin
      aw_half_count_reg   <= 5'd0;
      w_half_count_reg    <= 5'd0;
      aw_expect_count_reg <= 5'd0;
      w_expect_count_reg  <= 5'd0;
      overflow_reg        <= 1'b0;
    end else begin
      aw_half_count_reg   <= aw_half_count_next;
      w_half_count_reg    <= w_half_count_next;
      aw_expect_count_reg <= aw_expect_count_next;
      w_expect_count_reg  <= w_expect_count_next;
      overflow_reg        <= overflow_next;
    end
    for (k = 0; k < HALF_DEPTH; k = k + 1) begin
      aw_half_reg[k] <= aw_half_next[k];
      w_half_reg[k]  <= w_half_next[k];
    end
    for (k = 0; k < WRITE_DEPTH; k = k + 1) begin
      aw_expect_reg[k] <= aw_expect_next[k];
      w_expect_reg[k]  <= w_expect_next[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Release properties
  // ---------------------------------------------------------------------------
  a_aw_release_voted :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_release |-> (aw_expect_count_reg != 5'd0) && (released_aw_fields == aw_expect_reg[0]))
  else $error("released AW differs from the oldest voted write");

  a_w_release_voted :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_release |-> (w_expect_count_reg != 5'd0) && (released_w_fields == w_expect_reg[0]))
  else $error("released W differs from the oldest voted write");

  a_model_room :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow_reg)
  else $error("more voted writes waiting than the checker holds");

  // ---------------------------------------------------------------------------
  // Readies toward core 0 around a restore
  // ---------------------------------------------------------------------------
  wire c0_readies_any = s_c0_instr_arready || s_c0_data_arready || s_c0_data_awready ||
      s_c0_data_wready;
  wire c0_readies_all = s_c0_instr_arready && s_c0_data_arready && s_c0_data_awready &&
      s_c0_data_wready;

  a_reset_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !c0_rst_n_o |-> !c0_readies_any)
  else $error("ready toward core 0 while it is held in reset");

  a_resume_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_resume |-> c0_readies_all ##1 (restore_busy || c0_readies_all))
  else $error("ready toward core 0 low in its resume cycle or the one after");

endmodule

bind ksl_triple_top ksl_triple_release_sva u_ksl_triple_release_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .vote              (vote),
    .vote_data_wr_bad  (vote_data_wr_bad),
    .skid_data_awready (skid_data_awready),
    .skid_data_wready  (skid_data_wready),
    .rst_core_flush    (rst_core_flush),
    .gate_drain_done   (gate_drain_done),
    .m_data_awvalid    (m_data_awvalid),
    .m_data_awready    (m_data_awready),
    .m_data_awaddr     (m_data_awaddr),
    .m_data_awlen      (m_data_awlen),
    .m_data_awsize     (m_data_awsize),
    .m_data_awburst    (m_data_awburst),
    .m_data_awlock     (m_data_awlock),
    .m_data_awcache    (m_data_awcache),
    .m_data_awprot     (m_data_awprot),
    .m_data_wvalid     (m_data_wvalid),
    .m_data_wready     (m_data_wready),
    .m_data_wdata      (m_data_wdata),
    .m_data_wstrb      (m_data_wstrb),
    .rst_resume        (rst_resume),
    .restore_busy      (restore_busy),
    .c0_rst_n_o        (c0_rst_n_o),
    .s_c0_instr_arready(s_c0_instr_arready),
    .s_c0_data_arready (s_c0_data_arready),
    .s_c0_data_awready (s_c0_data_awready),
    .s_c0_data_wready  (s_c0_data_wready)
);
