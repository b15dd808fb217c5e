// =============================================================================
// ksl_io_log_sva.sv : bound checker of the I/O log
// =============================================================================

`include "ksl_defs.vh"

module ksl_io_log_sva #(
    parameter int CNT_W = $clog2(`KSL_LOG_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      push_i,
    input logic                      ready_o,
    input logic [    `KSL_SEQ_W-1:0] seq_i,
    input logic                      resp_valid_i,
    input logic [`KSL_LOG_PTR_W-1:0] resp_idx_i,
    input logic [    `KSL_SEQ_W-1:0] commit_mem_count_i,
    input logic                      replay_arm_i,
    input logic                      replay_active_o,
    input logic                      irq_mask_o,
    input logic                      rq_take_i,
    input logic                      rq_valid_i,
    input logic [    `KSL_SEQ_W-1:0] rq_seq_i,
    input logic [    `KSL_SEQ_W-1:0] replay_seq_o,
    input logic                      rq_hit_o,
    input logic                      rq_match_o,
    input logic                      rq_done_o,
    input logic                      departure_o,
    input logic [  `KSL_LOG_IDX_W:0] occupancy_o,
    // internal
    input logic                      pop,
    input logic                      full,
    input logic [    `KSL_SEQ_W-1:0] head_seq,
    input logic [`KSL_LOG_PTR_W-1:0] head_reg,
    input logic [         CNT_W-1:0] count_reg,
    input logic [         CNT_W-1:0] replay_at_reg,
    input logic [         CNT_W-1:0] replay_end_reg,
    // logged accesses replayed once
    input logic [`KSL_LOG_PTR_W-1:0] push_idx_o,
    input logic [   `KSL_KIND_W-1:0] kind_i,
    input logic [   `KSL_DATA_W-1:0] resp_data_i,
    input logic [   `KSL_RESP_W-1:0] resp_resp_i,
    input logic [   `KSL_DATA_W-1:0] rq_rdata_o,
    input logic [   `KSL_RESP_W-1:0] rq_rresp_o
);

  localparam int DEPTH = `KSL_LOG_DEPTH;
  localparam int SEQ_W = `KSL_SEQ_W;
  localparam int OCC_W = `KSL_LOG_IDX_W + 1;

  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] delta;
    delta = b - a;
    return (delta != '0) && !delta[SEQ_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Checker state
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] last_seq;
  logic             departed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seq <= '0;
      departed <= 1'b0;
    end else begin
      if (push_i && ready_o) last_seq <= seq_i;
      if (replay_arm_i) departed <= 1'b0;
      else if (departure_o) departed <= 1'b1;
    end
  end

  // Distance of the response entry from the head, modulo the depth
  wire [`KSL_LOG_PTR_W:0] resp_ahead = {1'b0, resp_idx_i} + DEPTH[`KSL_LOG_PTR_W:0] - {1'b0, head_reg};
  wire [`KSL_LOG_PTR_W:0] resp_offset = (resp_ahead >= DEPTH[`KSL_LOG_PTR_W:0]) ?
      resp_ahead - DEPTH[`KSL_LOG_PTR_W:0] : resp_ahead;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  // The depth covers the bound of the log derivation for cores that keep the
  // core contract and a shadow state whose record queue never overflows. A
  // release that finds the log full is therefore always one whose entry can
  // take the place of an entry leaving in the same cycle.
  a_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n) push_i && full |-> pop);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH[CNT_W-1:0]);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_o == OCC_W'(count_reg));

  a_sequence_order :
  assert property (@(posedge clk) disable iff (!rst_n) push_i && count_reg != 0 |-> older(
      last_seq, seq_i
  ));

  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> older(head_seq, commit_mem_count_i));

  a_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg != 0 && older(
      head_seq, commit_mem_count_i
  ) |-> pop);

  a_response_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid_i |-> int'(resp_offset) < int'(count_reg));

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  a_replay_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_at_reg <= replay_end_reg && replay_end_reg <= count_reg);

  a_replay_active :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o |-> replay_at_reg != replay_end_reg);

  a_take_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rq_take_i |-> replay_active_o && rq_hit_o && rq_match_o && rq_done_o);

  // The shadow state holds a store at or after the replay entry until it is
  // taken, so the replay entry itself never leaves the log.
  a_pop_only_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o && !replay_arm_i && pop |-> replay_at_reg != '0);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_reg != DEPTH[CNT_W-1:0] && !resp_valid_i |-> ready_o);

  a_no_push_with_response :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_i |-> !ready_o);

  a_departure_once :
  assert property (@(posedge clk) disable iff (!rst_n) departure_o |-> !departed);

  // Replay can end only when an entry is taken or leaves the log.
  a_replay_ends_on_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o && !replay_arm_i && !rq_take_i && !pop |=> replay_active_o);

  // The replay entry stays until it is taken or commits, so a logged access
  // is never released a second time.
  a_replay_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o && !replay_arm_i && !rq_take_i && !pop |=>
                   replay_active_o && $stable(replay_seq_o));

  // a re-executed access that differs from the log or passes it departs
  a_field_departure :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o && !replay_arm_i && rq_valid_i && rq_seq_i == replay_seq_o &&
                   !rq_match_o |=> departure_o || departed);

  a_newer_departure :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_active_o && !replay_arm_i && rq_valid_i && older(replay_seq_o, rq_seq_i)
                   |=> departure_o || departed);


  // ===========================================================================
  // Logged accesses replayed once
  // ===========================================================================
  // Every logged access that has not committed at a resume must keep the
  // replay at or before its own number until it is taken, so the gate never
  // sends it again, and a taken read gets the response that was logged. The
  // formal task proves the same rule at reduced size.
  logic [        DEPTH-1:0] once_live;
  logic [        DEPTH-1:0] once_due;
  logic [        DEPTH-1:0] once_write;
  logic [        DEPTH-1:0] once_answered;
  logic [        SEQ_W-1:0] once_seq    [DEPTH];
  logic [  `KSL_DATA_W-1:0] once_rdata  [DEPTH];
  logic [  `KSL_RESP_W-1:0] once_rresp  [DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      once_live <= '0;
      once_due  <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (replay_arm_i) begin
          once_due[k] <= once_live[k] && !older(once_seq[k], commit_mem_count_i);
        end else if ((rq_take_i && replay_seq_o == once_seq[k]) ||
                     older(once_seq[k], commit_mem_count_i)) begin
          once_due[k] <= 1'b0;
        end
        if (pop && head_reg == `KSL_LOG_PTR_W'(k)) begin
          once_live[k] <= 1'b0;
        end
        if (resp_valid_i && resp_idx_i == `KSL_LOG_PTR_W'(k)) begin
          once_answered[k] <= 1'b1;
          once_rdata[k]    <= resp_data_i;
          once_rresp[k]    <= resp_resp_i;
        end
        if (push_i && ready_o && push_idx_o == `KSL_LOG_PTR_W'(k)) begin
          once_live[k]     <= 1'b1;
          once_due[k]      <= 1'b0;
          once_seq[k]      <= seq_i;
          once_write[k]    <= (kind_i == `KSL_KIND_WRITE);
          once_answered[k] <= 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_once
    a_once_replay_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     once_due[k] |-> replay_active_o && !older(once_seq[k], replay_seq_o));

    a_once_logged_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rq_take_i && once_live[k] && replay_seq_o == once_seq[k] && !once_write[k]
                     |-> once_answered[k] && rq_rdata_o == once_rdata[k] &&
                     rq_rresp_o == once_rresp[k]);
  end

  // ===========================================================================
  // Interrupt mask toward the cores
  // ===========================================================================
  // A core may sample its interrupt lines at the edge that ends its resume
  // cycle, so the mask must already hold in the cycle of replay_arm_i while a
  // logged access has not committed, and through the whole replay.
  logic [DEPTH-1:0] once_left;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      once_left[k] = once_live[k] && !older(once_seq[k], commit_mem_count_i);
    end
  end

  a_mask_from_resume :
  assert property (@(posedge clk) disable iff (!rst_n) replay_arm_i && once_left != '0 |-> irq_mask_o);

  a_mask_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active_o |-> irq_mask_o);

  // Outside a replay only the resume cycle that starts one is masked
  a_mask_only_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_mask_o && !replay_active_o |-> replay_arm_i ##1 replay_active_o);

endmodule

bind ksl_io_log ksl_io_log_sva u_ksl_io_log_sva (.*);
