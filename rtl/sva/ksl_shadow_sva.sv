// =============================================================================
// ksl_shadow_sva.sv : bound checkers of the shadow state
// =============================================================================

`include "ksl_defs.vh"

module ksl_shadow_sva (
    input logic                        clk,
    input logic                        rst_n,
    // commit
    input logic                        rec_valid_i,
    input logic                        rec_checked_i,
    input logic                        diff_any_i,
    input logic                        mm_valid_i,
    input logic                        freeze_i,
    input logic                        commit_enable_i,
    input logic [      `KSL_SEQ_W-1:0] next_seq_i,
    input logic                        replay_active_i,
    input logic [      `KSL_SEQ_W-1:0] replay_seq_i,
    input logic [      `KSL_SEQ_W-1:0] commit_mem_count_o,
    input logic                        hw_valid,
    input logic                        hw_ready,
    input logic [`KSL_SRAM_ADDR_W-1:0] hw_word,
    input logic [     `KSL_DATA_W-1:0] hw_data,
    input logic [                 1:0] head_step,
    input logic                        stop,
    input logic                        seal,
    input logic                        seal_valid,
    input logic                        seal_store,
    input logic                        seal_trap,
    input logic                        head_trap,
    input logic                        drain_valid,
    input logic                        vector_valid,
    input logic [                 3:0] rq_count,
    input logic [                 3:0] rq_open,
    input logic [                 3:0] rq_sealed,
    input logic                        drain,
    input logic                        rq_high,
    input logic                        overflow,
    // store
    input logic                        wq_high_o,
    input logic                        rs_valid_o,
    input logic                        rs_last_o,
    input logic [                 1:0] rs_kind_o,
    input logic                        init,
    input logic                        use_init,
    input logic                        use_inj_wr,
    input logic                        use_check,
    input logic                        use_rs,
    input logic                        use_head,
    input logic                        use_scrub_wb,
    input logic                        use_inj_rd,
    input logic                        use_scrub_rd,
    input logic                        ram_write,
    input logic [`KSL_SRAM_ADDR_W-1:0] ram_addr,
    input logic [ `KSL_ECC_CODE_W-1:0] ram_wcode,
    input logic [                 2:0] scrub_state,
    input logic [`KSL_SRAM_ADDR_W-1:0] scrub_ptr,
    input logic                        dec_valid,
    input logic [                 2:0] dec_src,
    input logic                        dec_ce,
    input logic                        dec_ue,
    input logic [ `KSL_ECC_CODE_W-1:0] dec_code,
    input logic                        dec_event,
    // self-test ECC check
    input logic                        st_ecc_valid_i,
    input logic                        st_ecc_ready_o,
    input logic [ `KSL_ECC_CODE_W-1:0] st_ecc_flip_i,
    input logic                        st_ecc_done_o,
    input logic                        use_st_wr,
    input logic                        use_st_rd,
    input logic                        rs_read,
    // shared flop decoder
    input logic                        check_mtvec,
    input logic                        flop_phase
);

  localparam int SEQ_W = `KSL_SEQ_W;
  localparam logic [2:0] RD_SCRUB = 3'd1;
  localparam logic [2:0] SC_EVAL = 3'd3;
  localparam logic [2:0] RD_SELFTEST = 3'd6;
  localparam int DATA_W = `KSL_ECC_DATA_W;

  // Record queue: the watermark, three records retired by core 0 before the
  // throttle reaches it, and the contract's records after the last fetch beat
  localparam int RQ_MARK = 2;
  localparam int RQ_AFTER_MARK = 3 + `KSL_RETIRE_AHEAD;
  localparam int RQ_DEPTH = RQ_MARK + RQ_AFTER_MARK;

  // Rows of the check matrix, as the specification lists them
  localparam logic [DATA_W-1:0] ROWS[7] = '{
      32'h0000_1FFF,
      32'h007F_E00F,
      32'h1F81_E0F0,
      32'h638E_2311,
      32'hACB2_4D22,
      32'hD554_9644,
      32'hFA69_1888
  };

  function automatic logic [`KSL_ECC_CODE_W-1:0] encode(input logic [DATA_W-1:0] data);
    logic [`KSL_ECC_CODE_W-1:0] code;
    code[DATA_W-1:0] = data;
    for (int row = 0; row < 7; row++) code[DATA_W+row] = ^(data & ROWS[row]);
    return code;
  endfunction

  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] delta;
    delta = b - a;
    return (delta != '0) && !delta[SEQ_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Commit order
  // ---------------------------------------------------------------------------
  a_no_seal_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   diff_any_i || mm_valid_i || freeze_i || !commit_enable_i || stop |-> !seal);

  a_count_stable_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_i && $past(
      freeze_i
  ) |-> $stable(
      commit_mem_count_o
  ));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit_mem_count_o == $past(
      commit_mem_count_o
  ) || commit_mem_count_o == $past(
      commit_mem_count_o
  ) + 8'd1);

  a_store_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) seal && seal_store |-> older(
      commit_mem_count_o, next_seq_i
  ));

  // A trap entry waits for nothing at the seal pointer, so it keeps no
  // younger record waiting.
  a_trap_seals_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_valid && seal_trap &&
                   !(diff_any_i || mm_valid_i || freeze_i || !commit_enable_i || stop) |-> seal);

  a_trap_vector_ready :
  assert property (@(posedge clk) disable iff (!rst_n) drain && head_trap |-> vector_valid);

  a_store_after_replay_take :
  assert property (@(posedge clk) disable iff (!rst_n) seal && seal_store && replay_active_i |-> older(
      commit_mem_count_o, replay_seq_i
  ));

  a_seal_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seal |-> seal_valid);

  a_drain_sealed_only :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> rq_sealed != '0);

  // A sealed record is never dropped: only a head write lowers the count.
  a_sealed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rq_sealed < $past(rq_sealed) |-> $past(drain) && rq_sealed == $past(rq_sealed) - 4'd1);

  a_readout_after_sealed :
  assert property (@(posedge clk) disable iff (!rst_n) rs_read |-> rq_sealed == '0);

  a_unchecked_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_enable_i && rec_valid_i && !rec_checked_i |=> stop || !commit_enable_i);

  a_record_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {28'd0, rq_count} <= RQ_DEPTH);

  // ---------------------------------------------------------------------------
  // Conforming core
  // ---------------------------------------------------------------------------
  // A core that keeps the retire-after-fetch rule stops retiring at most
  // RETIRE_AHEAD records after the last instruction beat it took, and it
  // takes no new beat from the cycle in which wq_high_o is high. The records
  // it retired in the three cycles before are still on their way, so at most
  // RQ_AFTER_MARK records reach the unit in cycles in which wq_high_o stays
  // high. The contract keeps the instruction RREADY high, so a beat shown
  // before the throttle was taken in the cycle it was shown. A run that
  // breaks the bound counts as outside the contract until the queue is next
  // emptied, and only the overflow source applies to it.
  logic [4:0] after_mark;
  logic       outside;

  wire        arrival = rec_valid_i && commit_enable_i;
  wire        outside_now = outside || (arrival && wq_high_o && {27'd0, after_mark} >= RQ_AFTER_MARK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_mark <= '0;
      outside    <= 1'b0;
    end else begin
      if (!wq_high_o) after_mark <= '0;
      else if (arrival && after_mark != '1) after_mark <= after_mark + 5'd1;
      outside <= commit_enable_i && outside_now;
    end
  end

  a_no_overflow_conforming :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> outside_now);

  // ---------------------------------------------------------------------------
  // Head write
  // ---------------------------------------------------------------------------
  a_head_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hw_valid && !hw_ready |=> hw_valid && $stable(hw_word) && $stable(hw_data));

  a_head_write_sealed :
  assert property (@(posedge clk) disable iff (!rst_n) hw_valid |-> rq_sealed != '0);

  a_head_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_step <= 2'd2);

  a_head_leaves_after_words :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain && hw_valid |-> hw_ready);

  // ---------------------------------------------------------------------------
  // Scrub reference
  // ---------------------------------------------------------------------------
  // Tracks, from the port alone, the word under scrub, whether its read found
  // a correctable error, what the corrected word was and whether anything
  // else wrote the word since the read.
  logic [`KSL_SRAM_ADDR_W-1:0] scrub_word;
  logic                        scrub_corrected;
  logic                        scrub_overwritten;
  logic [ `KSL_ECC_CODE_W-1:0] scrub_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_word        <= '0;
      scrub_corrected   <= 1'b0;
      scrub_overwritten <= 1'b0;
      scrub_code        <= '0;
    end else begin
      if (use_scrub_rd) begin
        scrub_word        <= scrub_ptr;
        scrub_corrected   <= 1'b0;
        scrub_overwritten <= 1'b0;
      end else begin
        if (ram_write && !use_scrub_wb && ram_addr == scrub_word) scrub_overwritten <= 1'b1;
        if (scrub_state == SC_EVAL && dec_valid && dec_src == RD_SCRUB) begin
          scrub_corrected <= dec_ce && !dec_ue;
          scrub_code      <= dec_code;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port and queue
  // ---------------------------------------------------------------------------
  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        use_init,
        use_inj_wr,
        use_check,
        use_st_rd,
        use_rs,
        use_head,
        use_scrub_wb,
        use_inj_rd,
        use_scrub_rd,
        use_st_wr
      }
  ));

  a_head_write_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) use_head == (hw_valid && hw_ready));

  a_head_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) use_head |-> ram_write && ram_addr == hw_word &&
                   ram_wcode == encode(hw_data));

  a_watermark :
  assert property (@(posedge clk) disable iff (!rst_n) wq_high_o == $past(rq_high || init));

  a_fill_first :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> !use_head && !use_rs);

  a_injection_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) use_inj_rd |=> use_inj_wr ##1 use_check);

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  a_scrub_skips_test_words :
  assert property (@(posedge clk) disable iff (!rst_n)
                   use_scrub_rd |-> scrub_ptr < `KSL_SRAM_TEST_WORD0);

  a_scrub_writes_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) use_scrub_wb |-> scrub_corrected);

  a_scrub_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) use_scrub_wb |-> !scrub_overwritten);

  a_scrub_word_and_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   use_scrub_wb |-> ram_addr == scrub_word && ram_wcode == scrub_code);

  // ---------------------------------------------------------------------------
  // Self-test ECC check
  // ---------------------------------------------------------------------------
  // The self-test may withdraw a request at its wait bound, never change it
  a_selftest_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_ecc_valid_i && !st_ecc_ready_o |=> !st_ecc_valid_i || $stable(
      st_ecc_flip_i
  ));

  a_selftest_write_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) use_st_wr == (st_ecc_valid_i && st_ecc_ready_o));

  a_selftest_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) use_st_wr |-> ram_write &&
                   ram_addr == `KSL_SRAM_TEST_WORD0 &&
                   ram_wcode == (encode(`KSL_ST_ECC_PATTERN) ^ st_ecc_flip_i));

  a_selftest_read_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   use_st_wr |=> use_st_rd && !ram_write && ram_addr == `KSL_SRAM_TEST_WORD0);

  a_selftest_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) use_st_wr |-> ##3 st_ecc_done_o);

  a_selftest_done_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) st_ecc_done_o |-> $past(use_st_wr, 3));

  a_selftest_never_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid && dec_src == RD_SELFTEST |-> !dec_event);

  a_selftest_restore_delay :
  assert property (@(posedge clk) disable iff (!rst_n) use_st_rd && rs_read |=> use_rs);

  // ---------------------------------------------------------------------------
  // Shared flop decoder
  // ---------------------------------------------------------------------------
  a_flop_select_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_mtvec == ((drain_valid && head_trap && !vector_valid) ||
                                   (!drain_valid && flop_phase)));

  a_no_drain_while_mtvec_checked :
  assert property (@(posedge clk) disable iff (!rst_n) check_mtvec |-> !drain);

  // ---------------------------------------------------------------------------
  // Restore stream
  // ---------------------------------------------------------------------------
  a_restore_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid_o && !rs_last_o |=> rs_valid_o);

  a_restore_ends_with_pc :
  assert property (@(posedge clk) disable iff (!rst_n) rs_last_o |-> rs_kind_o == `KSL_RS_PC);

endmodule

bind ksl_shadow ksl_shadow_sva u_ksl_shadow_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .rec_valid_i       (rec_valid_i),
    .rec_checked_i     (rec_checked_i),
    .diff_any_i        (diff_any_i),
    .mm_valid_i        (mm_valid_i),
    .freeze_i          (freeze_i),
    .commit_enable_i   (commit_enable_i),
    .next_seq_i        (next_seq_i),
    .replay_active_i   (replay_active_i),
    .replay_seq_i      (replay_seq_i),
    .commit_mem_count_o(commit_mem_count_o),
    .hw_valid          (hw_valid),
    .hw_ready          (hw_ready),
    .hw_word           (hw_word),
    .hw_data           (hw_data),
    .head_step         (u_commit.head_step_reg),
    .stop              (u_commit.stop_reg),
    .seal              (u_commit.seal),
    .seal_valid        (u_commit.seal_valid),
    .seal_store        (u_commit.seal_store),
    .seal_trap         (u_commit.seal_trap),
    .head_trap         (u_commit.head_trap),
    .drain_valid       (u_commit.drain_valid),
    .vector_valid      (u_commit.vector_valid_reg),
    .rq_count          (u_commit.rq_count),
    .rq_open           (u_commit.rq_open_reg),
    .rq_sealed         (u_commit.rq_sealed_reg),
    .drain             (u_commit.drain),
    .rq_high           (rq_high),
    .overflow          (u_commit.overflow),
    .wq_high_o         (wq_high_o),
    .rs_valid_o        (rs_valid_o),
    .rs_last_o         (rs_last_o),
    .rs_kind_o         (rs_kind_o),
    .init              (u_store.init_reg),
    .use_init          (u_store.use_init),
    .use_inj_wr        (u_store.use_inj_wr),
    .use_check         (u_store.use_check),
    .use_rs            (u_store.use_rs),
    .use_head          (u_store.use_head),
    .use_scrub_wb      (u_store.use_scrub_wb),
    .use_inj_rd        (u_store.use_inj_rd),
    .use_scrub_rd      (u_store.use_scrub_rd),
    .ram_write         (u_store.ram_write),
    .ram_addr          (u_store.ram_addr),
    .ram_wcode         (u_store.ram_wdata[`KSL_ECC_CODE_W-1:0]),
    .scrub_state       (u_store.scrub_state_reg),
    .scrub_ptr         (u_store.scrub_ptr_reg),
    .dec_valid         (u_store.dec_valid_reg),
    .dec_src           (u_store.dec_src_reg),
    .dec_ce            (u_store.dec_ce),
    .dec_ue            (u_store.dec_ue),
    .dec_code          (u_store.dec_code),
    .dec_event         (u_store.dec_event),
    .st_ecc_valid_i    (st_ecc_valid_i),
    .st_ecc_ready_o    (st_ecc_ready_o),
    .st_ecc_flip_i     (st_ecc_flip_i),
    .st_ecc_done_o     (st_ecc_done_o),
    .use_st_wr         (u_store.use_st_wr),
    .use_st_rd         (u_store.use_st_rd),
    .rs_read           (u_store.rs_state_reg == 2'd2),
    .check_mtvec       (u_commit.check_mtvec_reg),
    .flop_phase        (u_commit.flop_phase_reg)
);
