// =============================================================================
// ksl_rollback_sva.sv : rollback sequencer protocol checker
// =============================================================================

`include "ksl_defs.vh"

module ksl_rollback_sva (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   split_i,
    input wire                   mm_valid_i,
    input wire                   react_rollback_i,
    input wire                   sw_rollback_i,
    input wire                   rb_enable_i,
    input wire [           31:0] rb_window_i,
    input wire [           15:0] drain_tmo_i,
    input wire [           15:0] restore_tmo_i,
    input wire                   halt_ack0_i,
    input wire                   halt_ack1_i,
    input wire                   drain_done_i,
    input wire                   departure_i,
    input wire                   rs_ue_i,
    input wire                   rs_start_o,
    input wire                   freeze_o,
    input wire                   core_flush_o,
    input wire                   cmp_flush_o,
    input wire                   commit_enable_o,
    input wire                   resume_o,
    input wire                   busy_o,
    input wire                   core_rst_o,
    input wire                   halt_req_o,
    input wire                   reg_we_o,
    input wire                   csr_we_o,
    input wire                   pc_we_o,
    input wire                   src_escalate_o,
    input wire [`KSL_INFO_W-1:0] src_escalate_info_o,
    input wire                   src_drain_tmo_o,
    input wire                   src_halt_tmo_o,
    input wire                   src_restore_tmo_o,
    input wire [           15:0] rb_count_o,
    input wire [           15:0] rb_last_dur_o,
    input wire [            2:0] state_reg,
    input wire                   begin_rollback
);

  // ---------------------------------------------------------------------------
  // States, as encoded in the sequencer
  // ---------------------------------------------------------------------------
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_HALT = 3'd2;
  localparam [2:0] STATE_FAIL = 3'd5;

  // ---------------------------------------------------------------------------
  // Checker bookkeeping
  // ---------------------------------------------------------------------------
  reg [63:0] cycle_reg;
  reg [15:0] trigger_cycle_reg;
  reg [63:0] recent_start_reg;
  reg [31:0] recent_window_reg;
  reg [63:0] older_start_reg;
  reg [31:0] older_window_reg;
  reg [1:0] starts_reg;
  reg pc_written_reg;
  reg [15:0] count_prev_reg;
  reg [31:0] window_prev_reg;
  reg [15:0] elapsed_reg;
  reg restore_open_reg;
  reg [16:0] restore_age_reg;
  wire trigger = mm_valid_i || react_rollback_i || sw_rollback_i;
  wire counted = (rb_count_o != count_prev_reg);
  wire [63:0] begin_cycle = cycle_reg - 64'd1;
  wire        window_expected = (starts_reg == 2'd2)
                             && ((begin_cycle - older_start_reg) < {32'd0, older_window_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg         <= 64'd0;
      trigger_cycle_reg <= 16'd0;
      recent_start_reg  <= 64'd0;
      recent_window_reg <= 32'd0;
      older_start_reg   <= 64'd0;
      older_window_reg  <= 32'd0;
      starts_reg        <= 2'd0;
      pc_written_reg    <= 1'b0;
      count_prev_reg    <= 16'd0;
      window_prev_reg   <= 32'd0;
      elapsed_reg       <= 16'd0;
      restore_open_reg  <= 1'b0;
      restore_age_reg   <= 17'd0;
    end else begin
      cycle_reg       <= cycle_reg + 64'd1;
      count_prev_reg  <= rb_count_o;
      window_prev_reg <= rb_window_i;
      elapsed_reg     <= cycle_reg[15:0] - trigger_cycle_reg;
      if (!busy_o && trigger && rb_enable_i) trigger_cycle_reg <= cycle_reg[15:0];

      if (counted) begin
        older_start_reg   <= recent_start_reg;
        older_window_reg  <= recent_window_reg;
        recent_start_reg  <= begin_cycle;
        recent_window_reg <= window_prev_reg;
        if (starts_reg != 2'd2) starts_reg <= starts_reg + 2'd1;
      end

      if (core_rst_o) pc_written_reg <= 1'b0;
      else if (pc_we_o) pc_written_reg <= 1'b1;

      // Age of the restore step, 0 in the cycle of rs_start_o
      if (rs_start_o) begin
        restore_open_reg <= 1'b1;
        restore_age_reg  <= 17'd1;
      end else if (resume_o || core_rst_o || src_escalate_o) begin
        restore_open_reg <= 1'b0;
      end else if (restore_open_reg && restore_age_reg != 17'h1FFFF) begin
        restore_age_reg <= restore_age_reg + 17'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State legality and output coherence
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) state_reg <= STATE_FAIL)
  else $error("illegal sequencer state");

  a_hold_coherent :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (freeze_o == busy_o) && (halt_req_o == busy_o) && (commit_enable_o == !busy_o))
  else $error("freeze, halt request, busy and commit enable disagree");

  a_flush_coherent :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (core_flush_o == core_rst_o) && (cmp_flush_o == (core_rst_o || begin_rollback))
    && (!core_rst_o || busy_o))
  else $error("flush outputs do not follow the core reset step");

  a_fail_terminal :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (state_reg == STATE_FAIL) |=> (state_reg == STATE_FAIL) && busy_o && !core_rst_o && !resume_o)
  else $error("sequencer left the escalated state");

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (!busy_o && rb_enable_i && trigger) |=> busy_o && (core_rst_o || src_escalate_o))
  else $error("trigger did not start a rollback");

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (!busy_o && rb_enable_i && trigger && (rb_count_o != 16'hFFFF)) |=> rb_count_o == $past(
      rb_count_o
  ) + 16'd1)
  else $error("rollback start not counted");

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (!busy_o && !rb_enable_i && !mm_valid_i && !departure_i && !rs_ue_i) |=> !busy_o)
  else $error("rollback started while disabled");

  a_disabled_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (!busy_o && !rb_enable_i && mm_valid_i) |=> src_escalate_o && (state_reg == STATE_FAIL) && busy_o
                                                && !core_rst_o && !counted)
  else $error("mismatch with rollback disabled did not escalate");

  a_disabled_mismatch_cause :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (!busy_o && !rb_enable_i && mm_valid_i && !departure_i && !rs_ue_i) |=> src_escalate_info_o[3:0] == 4'd6)
  else $error("mismatch with rollback disabled escalated with another cause");

  a_busy_cause :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) $rose(
      busy_o
  ) |-> $past(
      (rb_enable_i && trigger) || mm_valid_i || departure_i || rs_ue_i
  ))
  else $error("freeze without a trigger");

  // ---------------------------------------------------------------------------
  // One rollback per first event, restarts
  // ---------------------------------------------------------------------------
  a_reset_absorbs :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) core_rst_o |=> !counted)
  else $error("event in the reset step started another rollback");

  a_reset_length :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) (core_rst_o && $past(
      core_rst_o, 1
  ) && $past(
      core_rst_o, 2
  ) && $past(
      core_rst_o, 3
  )) |=> !core_rst_o)
  else $error("core reset held longer than four cycles");

  a_reset_minimum :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) ($fell(
      core_rst_o
  ) && !src_escalate_o) |-> $past(
      core_rst_o, 2
  ) && $past(
      core_rst_o, 3
  ) && $past(
      core_rst_o, 4
  ))
  else $error("core reset shorter than four cycles");

  a_restart_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (busy_o && !core_rst_o && (state_reg != STATE_FAIL) && mm_valid_i) |=> (core_rst_o && counted) || src_escalate_o)
  else $error("mismatch after both cores were held did not restart");

  a_collector_never_restarts :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (busy_o && (react_rollback_i || sw_rollback_i) && !mm_valid_i) |=> !($rose(
      core_rst_o
  ) && !src_halt_tmo_o))
  else $error("collector or software request restarted a running rollback");

  a_count_changes_on_reset :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) counted |-> core_rst_o || src_escalate_o)
  else $error("rollback counted without a reset step");

  a_halt_timeout_restarts :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) src_halt_tmo_o |-> $past(
      state_reg == STATE_HALT
  ) && ((core_rst_o && counted) || src_escalate_o))
  else $error("halt time-out did not restart and count");

  // ---------------------------------------------------------------------------
  // Restore and resume
  // ---------------------------------------------------------------------------
  a_restore_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) rs_start_o |-> $past(
      halt_ack0_i && halt_ack1_i
  ) && !core_rst_o && !$past(
      core_rst_o, 1
  ) && !$past(
      core_rst_o, 2
  ) && !$past(
      core_rst_o, 3
  ))
  else $error("restore started before both cores acknowledged the halt");

  a_restore_writes :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (reg_we_o || csr_we_o || pc_we_o) |-> busy_o && !core_rst_o && $onehot(
      {reg_we_o, csr_we_o, pc_we_o}
  ))
  else $error("restore write outside the restore step or more than one at a time");

  a_resume_after_drain_and_restore :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) resume_o |-> pc_written_reg && $past(
      drain_done_i
  ) && $past(
      busy_o
  ) && !busy_o && !pc_we_o)
  else $error("resume before the drain finished or the pc was restored");

  a_resume_acks :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) resume_o |-> $past(
      halt_ack0_i && halt_ack1_i
  ))
  else $error("resume while a core had dropped its halt acknowledge");

  a_resume_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    resume_o |-> restore_open_reg && (restore_age_reg <= {1'b0, restore_tmo_i}))
  else $error("resume after the restore time-out");

  a_restore_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    restore_open_reg && !resume_o && !core_rst_o && (restore_age_reg == {1'b0, restore_tmo_i} + 17'd1)
      |-> src_restore_tmo_o && src_escalate_o && (state_reg == STATE_FAIL))
  else $error("restore step outlived its time-out without escalation");

  a_restore_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    src_restore_tmo_o |-> restore_open_reg && (restore_age_reg == {1'b0, restore_tmo_i} + 17'd1)
      && src_escalate_o && (state_reg == STATE_FAIL))
  else $error("restore time-out without cause");

  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) resume_o |=> !resume_o)
  else $error("resume longer than one cycle");

  a_duration :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) resume_o |=> rb_last_dur_o == elapsed_reg)
  else $error("last duration is not detection to resume");

  // ---------------------------------------------------------------------------
  // Escalation
  // ---------------------------------------------------------------------------
  a_escalate_departure :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    ((departure_i || rs_ue_i) && (state_reg != STATE_FAIL)) |=> src_escalate_o && (state_reg == STATE_FAIL))
  else $error("departure or restore error did not escalate");

  wire [15:0] elapsed_now = cycle_reg[15:0] - trigger_cycle_reg;

  a_drain_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (busy_o && (state_reg != STATE_FAIL) && !drain_done_i && (elapsed_now > drain_tmo_i) && (elapsed_now >= 16'd2))
      |=> src_drain_tmo_o && src_escalate_o)
  else $error("drain not done within the drain time-out but no escalation");

  a_drain_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n || split_i) src_drain_tmo_o |-> $past(
      !drain_done_i && (elapsed_now > drain_tmo_i) && (elapsed_now >= 16'd2)
  ) && src_escalate_o)
  else $error("drain time-out without cause");

  a_escalate_info :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    src_escalate_o |-> (src_escalate_info_o[31:16] == rb_count_o) && (src_escalate_info_o[15:4] == 12'd0)
                    && (src_escalate_info_o[3:0] >= 4'd1) && (src_escalate_info_o[3:0] <= 4'd6))
  else $error("escalation information word malformed");

  a_escalate_once :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    src_escalate_o |-> (state_reg == STATE_FAIL) && !$past(
      state_reg == STATE_FAIL
  ))
  else $error("escalation pulse outside the entry to the escalated state");

  a_escalate_disabled_only :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (src_escalate_o && (src_escalate_info_o[3:0] == 4'd6)) |-> $past(
      (state_reg == STATE_IDLE) && !rb_enable_i && mm_valid_i
  ))
  else $error("cause 6 without a mismatch in idle with rollback disabled");

  a_escalate_window :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    counted |-> window_expected == (src_escalate_o && (src_escalate_info_o[3:0] == 4'd1)))
  else $error("three-in-window escalation differs from the reference");

  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    counted |-> rb_count_o == count_prev_reg + 16'd1)
  else $error("rollback count jumped");

  // ---------------------------------------------------------------------------
  // Split mode
  // ---------------------------------------------------------------------------
  // The lock-mode properties above stand down in split mode, where the
  // sequencer must stay idle whatever arrives.
  a_split_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    split_i |-> (state_reg == STATE_IDLE) && !begin_rollback && !freeze_o && !halt_req_o && !core_rst_o
             && !cmp_flush_o && !rs_start_o && !reg_we_o && !csr_we_o && !pc_we_o && !resume_o
             && !src_escalate_o && !src_drain_tmo_o && !src_halt_tmo_o && !src_restore_tmo_o)
  else $error("rollback sequencer active in split mode");

  a_split_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && split_i && $past(split_i) |-> $stable(rb_count_o))
  else $error("rollback counted in split mode");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || split_i)
    (state_reg == STATE_IDLE) |-> !core_rst_o && !rs_start_o)
  else $error("reset or restore while idle");

endmodule

bind ksl_rollback ksl_rollback_sva u_ksl_rollback_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .split_i            (split_i),
    .mm_valid_i         (mm_valid_i),
    .react_rollback_i   (react_rollback_i),
    .sw_rollback_i      (sw_rollback_i),
    .rb_enable_i        (rb_enable_i),
    .rb_window_i        (rb_window_i),
    .drain_tmo_i        (drain_tmo_i),
    .restore_tmo_i      (restore_tmo_i),
    .halt_ack0_i        (halt_ack0_i),
    .halt_ack1_i        (halt_ack1_i),
    .drain_done_i       (drain_done_i),
    .departure_i        (departure_i),
    .rs_ue_i            (rs_ue_i),
    .rs_start_o         (rs_start_o),
    .freeze_o           (freeze_o),
    .core_flush_o       (core_flush_o),
    .cmp_flush_o        (cmp_flush_o),
    .commit_enable_o    (commit_enable_o),
    .resume_o           (resume_o),
    .busy_o             (busy_o),
    .core_rst_o         (core_rst_o),
    .halt_req_o         (halt_req_o),
    .reg_we_o           (reg_we_o),
    .csr_we_o           (csr_we_o),
    .pc_we_o            (pc_we_o),
    .src_escalate_o     (src_escalate_o),
    .src_escalate_info_o(src_escalate_info_o),
    .src_drain_tmo_o    (src_drain_tmo_o),
    .src_halt_tmo_o     (src_halt_tmo_o),
    .src_restore_tmo_o  (src_restore_tmo_o),
    .rb_count_o         (rb_count_o),
    .rb_last_dur_o      (rb_last_dur_o),
    .state_reg          (state_reg),
    .begin_rollback     (begin_rollback)
);
