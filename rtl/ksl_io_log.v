// =============================================================================
// ksl_io_log.v : I/O log of released device accesses
// =============================================================================

`include "ksl_defs.vh"
`include "ksl_seq.vh"

module ksl_io_log (
    input  wire                      clk,
    input  wire                      rst_n,
    // record, from the gate
    input  wire                      push_i,
    output wire                      ready_o,
    output wire [`KSL_LOG_PTR_W-1:0] push_idx_o,
    input  wire [    `KSL_SEQ_W-1:0] seq_i,
    input  wire [   `KSL_KIND_W-1:0] kind_i,
    input  wire [   `KSL_ADDR_W-1:0] addr_i,
    input  wire [   `KSL_SIZE_W-1:0] size_i,
    input  wire [   `KSL_STRB_W-1:0] strb_i,
    input  wire [   `KSL_DATA_W-1:0] data_i,
    input  wire [     `KSL_ID_W-1:0] id_i,
    input  wire                      resp_valid_i,
    input  wire [`KSL_LOG_PTR_W-1:0] resp_idx_i,
    input  wire [   `KSL_DATA_W-1:0] resp_data_i,
    input  wire [   `KSL_RESP_W-1:0] resp_resp_i,
    // release by commit
    input  wire [    `KSL_SEQ_W-1:0] commit_mem_count_i,
    // replay
    input  wire                      replay_arm_i,
    output wire                      replay_active_o,
    output wire                      irq_mask_o,
    output wire [    `KSL_SEQ_W-1:0] replay_seq_o,
    input  wire                      rq_valid_i,
    input  wire [    `KSL_SEQ_W-1:0] rq_seq_i,
    input  wire [   `KSL_KIND_W-1:0] rq_kind_i,
    input  wire [   `KSL_ADDR_W-1:0] rq_addr_i,
    input  wire [   `KSL_SIZE_W-1:0] rq_size_i,
    input  wire [   `KSL_STRB_W-1:0] rq_strb_i,
    input  wire [   `KSL_DATA_W-1:0] rq_data_i,
    output wire                      rq_hit_o,
    output wire                      rq_match_o,
    output wire                      rq_done_o,
    output wire [   `KSL_DATA_W-1:0] rq_rdata_o,
    output wire [   `KSL_RESP_W-1:0] rq_rresp_o,
    input  wire                      rq_take_i,
    // departure source
    output wire                      departure_o,
    output wire [   `KSL_INFO_W-1:0] departure_info_o,
    // status
    output wire [  `KSL_LOG_IDX_W:0] occupancy_o
);

  localparam integer DEPTH = `KSL_LOG_DEPTH;
  localparam integer IDX_W = `KSL_LOG_PTR_W;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer OCC_W = `KSL_LOG_IDX_W + 1;
  localparam integer SEQ_W = `KSL_SEQ_W;
  localparam integer LAST = DEPTH - 1;

  `KSL_SEQ_FUNCTIONS

  // Departure reasons in departure_info_o[19:16]
  localparam [3:0] REASON_FIELD = 4'd1;
  localparam [3:0] REASON_NEWER = 4'd2;

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------
  // Payloads are written before they are read and carry no reset. A write
  // keeps its write data and a read its response data in the same field.
  wire [SEQ_W-1:0] entry_seq[0:DEPTH-1];
  wire [`KSL_KIND_W-1:0] entry_kind[0:DEPTH-1];
  wire [`KSL_ADDR_W-1:0] entry_addr[0:DEPTH-1];
  wire [`KSL_SIZE_W-1:0] entry_size[0:DEPTH-1];
  wire [`KSL_STRB_W-1:0] entry_strb[0:DEPTH-1];
  wire [`KSL_DATA_W-1:0] entry_data[0:DEPTH-1];
  wire [`KSL_RESP_W-1:0] entry_rresp[0:DEPTH-1];

  reg [DEPTH-1:0] arrived_reg;
  reg [DEPTH-1:0] arrived_next;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  reg [IDX_W-1:0] head_reg;
  reg [IDX_W-1:0] tail_reg;
  reg [CNT_W-1:0] count_reg;

  // Replay position and end, both counted from the head
  reg replay_reg;
  reg [CNT_W-1:0] replay_at_reg;
  reg [CNT_W-1:0] replay_end_reg;
  reg departed_reg;

  reg departure_reg;
  reg [`KSL_INFO_W-1:0] departure_info_reg;

  // A replayed read is answered with the ID of its re-executed request, so
  // the logged ID is not stored.
  wire unused_id = |id_i;

  wire full = (count_reg == DEPTH[CNT_W-1:0]);
  wire empty = (count_reg == {CNT_W{1'b0}});

  // A push waits out a response cycle, so that both share one data input.
  wire ready = rst_n & ~full & ~resp_valid_i;
  wire push = push_i & ready;
  wire [`KSL_DATA_W-1:0] data_in = resp_valid_i ? resp_data_i : data_i;

  // Head is committed when its number is older than the committed count
  wire [SEQ_W-1:0] head_seq = entry_seq[head_reg];
  wire pop = ~empty & ksl_seq_older(head_seq, commit_mem_count_i);

  // ---------------------------------------------------------------------------
  // Replay entry
  // ---------------------------------------------------------------------------
  // The offset is below the depth while replay is active, so its low bits
  // suffice. A depth that is not a power of two wraps explicitly.
  wire [IDX_W:0] replay_sum = {1'b0, head_reg} + {1'b0, replay_at_reg[IDX_W-1:0]};
  wire replay_wraps = (replay_sum >= DEPTH[IDX_W:0]);
  wire [IDX_W-1:0] replay_idx = replay_wraps ? replay_sum[IDX_W-1:0] - DEPTH[IDX_W-1:0] :
                                               replay_sum[IDX_W-1:0];
  wire [SEQ_W-1:0] replay_seq = entry_seq[replay_idx];
  wire replay_kind = entry_kind[replay_idx] == `KSL_KIND_WRITE;

  // Request number compared with the replay entry, modulo the window
  wire rq_same = (rq_seq_i == replay_seq);
  wire rq_newer = ksl_seq_older(replay_seq, rq_seq_i);

  wire [`KSL_DATA_W-1:0] replay_data = entry_data[replay_idx];
  wire field_match = (rq_kind_i == entry_kind[replay_idx]) &
                     (rq_addr_i == entry_addr[replay_idx]) &
                     (rq_size_i == entry_size[replay_idx]) &
                     (rq_strb_i == entry_strb[replay_idx]) &
                     (~replay_kind | (rq_data_i == replay_data));

  assign rq_hit_o   = replay_reg & rq_valid_i & rq_same;
  assign rq_match_o = field_match;
  assign rq_done_o  = replay_kind | arrived_reg[replay_idx];
  assign rq_rdata_o = replay_data;
  assign rq_rresp_o = entry_rresp[replay_idx];

  // ---------------------------------------------------------------------------
  // Departure
  // ---------------------------------------------------------------------------
  wire             rq_field_departs = replay_reg & rq_valid_i & rq_same & ~field_match;
  wire             rq_newer_departs = replay_reg & rq_valid_i & rq_newer;
  wire             departs = ~departed_reg & (rq_field_departs | rq_newer_departs);
  wire [      3:0] depart_reason = rq_same ? REASON_FIELD : REASON_NEWER;

  // ---------------------------------------------------------------------------
  // Replay pointer
  // ---------------------------------------------------------------------------
  wire             take = replay_reg & rq_take_i;

  // Entries left to replay when armed in this cycle
  wire [CNT_W-1:0] arm_end = count_reg - {{(CNT_W - 1) {1'b0}}, pop};
  wire             arm_left = (arm_end != {CNT_W{1'b0}});

  // A core can sample its interrupt lines at the edge that ends its resume
  // cycle, so the mask also covers the arm cycle when entries are left.
  wire             irq_mask = replay_reg | (replay_arm_i & arm_left);

  reg  [CNT_W-1:0] replay_at_next;
  reg  [CNT_W-1:0] replay_end_next;
  reg              replay_next;

  always @(*) begin
    replay_at_next  = replay_at_reg;
    replay_end_next = replay_end_reg;
    replay_next     = replay_reg;

    if (replay_arm_i) begin
      replay_at_next  = {CNT_W{1'b0}};
      replay_end_next = arm_end;
      replay_next     = arm_left;
    end else if (replay_reg) begin
      if (take) begin
        replay_at_next = replay_at_next + 1'b1;
      end

      // A popped entry leaves the window, so both offsets move down with it.
      if (pop) begin
        if (replay_at_next != {CNT_W{1'b0}}) begin
          replay_at_next = replay_at_next - 1'b1;
        end
        if (replay_end_next != {CNT_W{1'b0}}) begin
          replay_end_next = replay_end_next - 1'b1;
        end
      end

      replay_next = (replay_at_next != replay_end_next);
      if (!replay_next) begin
        replay_at_next  = {CNT_W{1'b0}};
        replay_end_next = {CNT_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival flags
  // ---------------------------------------------------------------------------
  always @(*) begin
    arrived_next = arrived_reg;
    if (push) begin
      arrived_next[tail_reg] = 1'b0;
    end
    if (resp_valid_i) begin
      arrived_next[resp_idx_i] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {IDX_W{1'b0}};
      tail_reg       <= {IDX_W{1'b0}};
      count_reg      <= {CNT_W{1'b0}};
      arrived_reg    <= {DEPTH{1'b0}};
      replay_reg     <= 1'b0;
      replay_at_reg  <= {CNT_W{1'b0}};
      replay_end_reg <= {CNT_W{1'b0}};
      departed_reg   <= 1'b0;
      departure_reg  <= 1'b0;
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LAST[IDX_W-1:0]) ? {IDX_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == LAST[IDX_W-1:0]) ? {IDX_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg      <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      arrived_reg    <= arrived_next;

      replay_reg     <= replay_next;
      replay_at_reg  <= replay_at_next;
      replay_end_reg <= replay_end_next;

      if (replay_arm_i) begin
        departed_reg <= 1'b0;
      end else if (departs) begin
        departed_reg <= 1'b1;
      end

      departure_reg <= departs & ~replay_arm_i;
    end
  end

  // Information word, read only with the departure pulse
  wire departure_clk;

  ksl_clock_gate u_departure_gate (
      .clk_i(clk),
      .en_i (departs),
      .clk_o(departure_clk)
  );

  always @(posedge departure_clk) begin
    departure_info_reg <= {12'd0, depart_reason, replay_seq, rq_seq_i};
  end

  // ---------------------------------------------------------------------------
  // Payload registers, clock gates per entry
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire request = push && (tail_reg == g[IDX_W-1:0]);
      wire response = resp_valid_i && (resp_idx_i == g[IDX_W-1:0]);
      wire request_clk;
      wire data_clk;

      ksl_clock_gate u_request_gate (
          .clk_i(clk),
          .en_i (request),
          .clk_o(request_clk)
      );

      ksl_clock_gate u_data_gate (
          .clk_i(clk),
          .en_i (request || response),
          .clk_o(data_clk)
      );

      reg [SEQ_W-1:0] seq_reg;
      reg [`KSL_KIND_W-1:0] kind_reg;
      reg [`KSL_ADDR_W-1:0] addr_reg;
      reg [`KSL_SIZE_W-1:0] size_reg;
      reg [`KSL_STRB_W-1:0] strb_reg;
      reg [`KSL_DATA_W-1:0] data_reg;
      reg [`KSL_RESP_W-1:0] rresp_reg;

      always @(posedge request_clk) begin
        seq_reg  <= seq_i;
        addr_reg <= addr_i;
        size_reg <= size_i;
        strb_reg <= strb_i;
      end

      // The kind qualifies the data field and the done flag, so it is reset.
      always @(posedge clk) begin
        if (!rst_n) begin
          kind_reg <= `KSL_KIND_READ;
        end else if (request) begin
          kind_reg <= kind_i;
        end
      end

      // A push loads an unused response code, which the read's response
      // replaces before rq_done_o rises. A write never reads it.
      always @(posedge data_clk) begin
        data_reg  <= data_in;
        rresp_reg <= resp_resp_i;
      end

      assign entry_seq[g]   = seq_reg;
      assign entry_kind[g]  = kind_reg;
      assign entry_addr[g]  = addr_reg;
      assign entry_size[g]  = size_reg;
      assign entry_strb[g]  = strb_reg;
      assign entry_data[g]  = data_reg;
      assign entry_rresp[g] = rresp_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ready_o          = ready;
  assign push_idx_o       = tail_reg;
  assign replay_active_o  = replay_reg;
  assign irq_mask_o       = irq_mask;
  assign replay_seq_o     = replay_seq;
  assign departure_o      = departure_reg;
  assign departure_info_o = departure_info_reg;

  // The OCC_STATUS field is wider than the count and reads it zero-extended
  generate
    if (OCC_W > CNT_W) begin : g_occupancy_wide
      assign occupancy_o = {{(OCC_W - CNT_W) {1'b0}}, count_reg};
    end else begin : g_occupancy
      assign occupancy_o = count_reg;
    end
  endgenerate

endmodule
