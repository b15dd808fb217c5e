// =============================================================================
// ksl_voter_restore.v : quiesce and restore of the three cores
// =============================================================================

`include "ksl_defs.vh"

module ksl_voter_restore (
    input  wire                       clk,
    input  wire                       rst_n,
    // triggers
    input  wire                       dis_i,
    input  wire                       nomaj_i,
    input  wire                       restore_dis_i,
    input  wire                       react_restore_i,
    input  wire                       sw_restore_i,
    // configuration
    input  wire                       rb_enable_i,
    input  wire [               31:0] rb_window_i,
    input  wire [               15:0] drain_tmo_i,
    input  wire [               15:0] halt_tmo_i,
    input  wire [               15:0] restore_tmo_i,
    // quiesce point
    input  wire                       vote_halt_ack_i,
    input  wire                       skid_empty_i,
    input  wire [     `KSL_SEQ_W-1:0] next_seq_i,
    input  wire [     `KSL_SEQ_W-1:0] commit_mem_count_i,
    input  wire                       drain_done_i,
    // cores
    input  wire                       halt_ack0_i,
    input  wire                       halt_ack1_i,
    input  wire                       halt_ack2_i,
    // restore stream
    input  wire                       rs_ue_i,
    output reg                        rs_start_o,
    input  wire                       rs_valid_i,
    input  wire [                1:0] rs_kind_i,
    input  wire [`KSL_CSR_ADDR_W-1:0] rs_addr_i,
    input  wire [    `KSL_DATA_W-1:0] rs_data_i,
    input  wire                       rs_last_i,
    // control
    output wire                       freeze_o,
    output wire                       core_flush_o,
    output wire                       commit_enable_o,
    output reg                        resume_o,
    output wire                       busy_o,
    output wire                       start_o,
    output wire                       held_o,
    output wire                       core_rst_o,
    output wire                       halt_req_o,
    output reg                        reg_we_o,
    output wire [`KSL_REG_ADDR_W-1:0] reg_addr_o,
    output wire [    `KSL_DATA_W-1:0] reg_data_o,
    output reg                        csr_we_o,
    output wire [`KSL_CSR_ADDR_W-1:0] csr_addr_o,
    output wire [    `KSL_DATA_W-1:0] csr_data_o,
    output reg                        pc_we_o,
    output wire [    `KSL_ADDR_W-1:0] pc_o,
    // collector sources and status
    output wire                       src_escalate_o,
    output wire [    `KSL_INFO_W-1:0] src_escalate_info_o,
    output wire                       src_drain_tmo_o,
    output wire                       src_halt_tmo_o,
    output wire                       src_restore_tmo_o,
    output wire [               15:0] rb_count_o,
    output wire [               15:0] rb_last_dur_o
);

  // ---------------------------------------------------------------------------
  // States and constants
  // ---------------------------------------------------------------------------
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_QUIESCE = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_RESET = 3'd3;
  localparam [2:0] STATE_HALT = 3'd4;
  localparam [2:0] STATE_RESTORE = 3'd5;
  localparam [2:0] STATE_FINISH = 3'd6;
  localparam [2:0] STATE_FAIL = 3'd7;

  localparam [15:0] RESET_LAST = 16'd3;
  localparam [15:0] DRAIN_SETTLE = 16'd2;

  localparam [3:0] CAUSE_WINDOW = 4'd1;
  localparam [3:0] CAUSE_RESTORE_UE = 4'd2;
  localparam [3:0] CAUSE_DRAIN_TMO = 4'd3;
  localparam [3:0] CAUSE_RESTORE_TMO = 4'd5;
  localparam [3:0] CAUSE_NOMAJ_OFF = 4'd6;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg  [ 2:0] state_reg;
  reg  [ 2:0] state_next;
  reg  [15:0] timer_reg;
  reg  [15:0] restore_timer_reg;
  reg  [15:0] duration_reg;
  reg  [15:0] last_dur_reg;
  reg  [15:0] count_reg;
  reg  [31:0] window_recent_reg;
  reg  [31:0] window_older_reg;
  reg         stream_busy_reg;
  reg         stream_live_reg;
  reg         pc_written_reg;
  reg         escalate_reg;
  reg  [ 3:0] escalate_cause_reg;
  reg         drain_tmo_reg;
  reg         drain_expired_reg;
  reg         halt_tmo_reg;
  reg         restore_tmo_reg;
  reg         restore_expired_reg;

  // ---------------------------------------------------------------------------
  // Triggers and conditions
  // ---------------------------------------------------------------------------
  wire        idle;
  wire        before_reset;
  wire        held;
  wire        start;
  wire        quiesced;
  wire        acks_all;
  wire        acks_ok;
  wire        halt_timeout;
  wire        restart;
  wire        begin_restore;
  wire        window_hit;
  wire        drain_timeout;
  wire        restore_timeout;
  wire        disabled_nomaj;
  wire        escalate;
  reg  [ 3:0] escalate_cause;

  assign idle = (state_reg == STATE_IDLE);
  assign before_reset = (state_reg == STATE_QUIESCE) | (state_reg == STATE_DRAIN);
  assign held = (state_reg == STATE_RESTORE) | (state_reg == STATE_FINISH);

  assign start = idle & rb_enable_i & (dis_i | nomaj_i | react_restore_i | sw_restore_i);

  // Every accepted data request belongs to a committed instruction once the
  // committed memory count has reached the gate's next sequence number.
  assign quiesced = vote_halt_ack_i & skid_empty_i & (next_seq_i == commit_mem_count_i);

  // Core 2 leaves reset two cycles after the halt step begins, so the
  // acknowledges are taken from the third cycle on.
  assign acks_all = halt_ack0_i & halt_ack1_i & halt_ack2_i;
  assign acks_ok = acks_all & (|timer_reg[15:1]);
  assign halt_timeout = (state_reg == STATE_HALT) & ~acks_ok & (timer_reg == halt_tmo_i);

  assign restart = ((state_reg == STATE_HALT) & halt_timeout) | (held & restore_dis_i);
  assign begin_restore = start | restart;

  // The older window counter is above one while the restore two back
  // started fewer than rb_window_i cycles ago.
  assign window_hit = begin_restore & (|window_older_reg[31:1]);

  // Both limits are compared in a register, to keep the compare out of the
  // escalation path.
  assign drain_timeout = before_reset & drain_expired_reg;
  assign restore_timeout = held & restore_expired_reg;

  // With restore disabled a field with no majority in idle escalates. The
  // voter has stopped the commit or held back the request, and only a
  // restore releases them.
  assign disabled_nomaj = idle & ~rb_enable_i & nomaj_i;

  assign escalate = (state_reg != STATE_FAIL) &
                    (window_hit | rs_ue_i | drain_timeout | restore_timeout | disabled_nomaj);

  always @(*) begin
    if (window_hit) begin
      escalate_cause = CAUSE_WINDOW;
    end else if (rs_ue_i) begin
      escalate_cause = CAUSE_RESTORE_UE;
    end else if (drain_timeout) begin
      escalate_cause = CAUSE_DRAIN_TMO;
    end else if (restore_timeout) begin
      escalate_cause = CAUSE_RESTORE_TMO;
    end else begin
      escalate_cause = CAUSE_NOMAJ_OFF;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (start) begin
          state_next = STATE_QUIESCE;
        end
      end

      STATE_QUIESCE: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (quiesced) begin
          state_next = STATE_DRAIN;
        end
      end

      // drain_done_i is a register of the gate, so it is read only once the
      // freeze has had time to reach it.
      STATE_DRAIN: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (drain_done_i && timer_reg >= DRAIN_SETTLE) begin
          state_next = STATE_RESET;
        end
      end

      STATE_RESET: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (timer_reg == RESET_LAST) begin
          state_next = STATE_HALT;
        end
      end

      STATE_HALT: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (restart) begin
          state_next = STATE_RESET;
        end else if (acks_ok && !stream_busy_reg) begin
          state_next = STATE_RESTORE;
        end
      end

      STATE_RESTORE: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (restart) begin
          state_next = STATE_RESET;
        end else if (rs_valid_i && rs_last_i && stream_live_reg) begin
          state_next = STATE_FINISH;
        end
      end

      STATE_FINISH: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (restart) begin
          state_next = STATE_RESET;
        end else if (pc_written_reg && drain_done_i && acks_all) begin
          state_next = STATE_IDLE;
        end
      end

      STATE_FAIL: begin
        state_next = STATE_FAIL;
      end

      default: begin
        state_next = STATE_FAIL;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  // Saturating decrement with a log-depth borrow network, as in the rollback
  // sequencer, so the 32-bit window counters stay off the critical path.
  function [31:0] saturating_dec;
    input [31:0] value;
    reg     [31:0] lower_zero;
    reg     [31:0] level_next;
    integer        level;
    integer        index;
    begin
      lower_zero = {~value[30:0], 1'b1};
      for (level = 1; level < 32; level = level * 2) begin
        level_next = lower_zero;
        for (index = level; index < 32; index = index + 1) begin
          level_next[index] = lower_zero[index] & lower_zero[index-level];
        end
        lower_zero = level_next;
      end

      if (lower_zero[31] && !value[31]) begin
        saturating_dec = 32'd0;
      end else begin
        saturating_dec = value ^ lower_zero;
      end
    end
  endfunction

  wire [15:0] duration_inc;
  wire [31:0] window_recent_dec;
  wire [31:0] window_older_dec;
  wire        enter_restore;

  assign duration_inc      = (duration_reg == 16'hFFFF) ? duration_reg : duration_reg + 16'd1;
  assign window_recent_dec = saturating_dec(window_recent_reg);
  assign window_older_dec  = saturating_dec(window_older_reg);
  assign enter_restore     = (state_reg == STATE_HALT) & (state_next == STATE_RESTORE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= STATE_IDLE;
      timer_reg           <= 16'd0;
      restore_timer_reg   <= 16'd0;
      duration_reg        <= 16'd0;
      last_dur_reg        <= 16'd0;
      count_reg           <= 16'd0;
      window_recent_reg   <= 32'd0;
      window_older_reg    <= 32'd0;
      stream_busy_reg     <= 1'b0;
      stream_live_reg     <= 1'b0;
      pc_written_reg      <= 1'b0;
      rs_start_o          <= 1'b0;
      resume_o            <= 1'b0;
      escalate_reg        <= 1'b0;
      escalate_cause_reg  <= 4'd0;
      drain_tmo_reg       <= 1'b0;
      drain_expired_reg   <= 1'b0;
      halt_tmo_reg        <= 1'b0;
      restore_tmo_reg     <= 1'b0;
      restore_expired_reg <= 1'b0;
    end else begin
      state_reg <= state_next;

      // Step timer
      if (state_next != state_reg) begin
        timer_reg <= 16'd0;
      end else if (timer_reg != 16'hFFFF) begin
        timer_reg <= timer_reg + 16'd1;
      end

      // Restore step timer, from the step's start to resume
      if (enter_restore) begin
        restore_timer_reg <= 16'd1;
      end else if (held && restore_timer_reg != 16'hFFFF) begin
        restore_timer_reg <= restore_timer_reg + 16'd1;
      end
      restore_expired_reg <= ~enter_restore & held & (restore_timer_reg >= restore_tmo_i);

      // Quiesce and drain limit, true from the cycle after the limit
      drain_expired_reg   <= ~start & (duration_reg >= drain_tmo_i);

      // Duration from the trigger, restarts included
      if (start) begin
        duration_reg <= 16'd1;
      end else if (!idle) begin
        duration_reg <= duration_inc;
      end

      if (state_reg == STATE_FINISH && state_next == STATE_IDLE) begin
        last_dur_reg <= duration_inc;
      end

      // Restore count and window
      if (begin_restore && count_reg != 16'hFFFF) begin
        count_reg <= count_reg + 16'd1;
      end

      if (begin_restore) begin
        window_recent_reg <= rb_window_i;
        window_older_reg  <= window_recent_dec;
      end else begin
        window_recent_reg <= window_recent_dec;
        window_older_reg  <= window_older_dec;
      end

      // Restore stream ownership
      if (enter_restore) begin
        stream_busy_reg <= 1'b1;
      end else if (rs_valid_i && rs_last_i) begin
        stream_busy_reg <= 1'b0;
      end

      if (enter_restore) begin
        stream_live_reg <= 1'b1;
      end else if ((rs_valid_i && rs_last_i) || state_next != STATE_RESTORE) begin
        stream_live_reg <= 1'b0;
      end

      if (enter_restore) begin
        pc_written_reg <= 1'b0;
      end else if (pc_we_o) begin
        pc_written_reg <= 1'b1;
      end

      rs_start_o   <= enter_restore;
      resume_o     <= (state_reg == STATE_FINISH) & (state_next == STATE_IDLE);

      // Collector sources
      escalate_reg <= escalate;
      if (escalate) begin
        escalate_cause_reg <= escalate_cause;
      end
      drain_tmo_reg   <= drain_timeout & (state_reg != STATE_FAIL);
      halt_tmo_reg    <= halt_timeout;
      restore_tmo_reg <= restore_timeout & (state_reg != STATE_FAIL);
    end
  end

  // ---------------------------------------------------------------------------
  // Restore port
  // ---------------------------------------------------------------------------
  // Stream items are forwarded one cycle after arrival. Items of a stream
  // that a restart has orphaned are dropped, so a core in reset is never
  // written.
  wire forward;

  assign forward = rs_valid_i & stream_live_reg &
                   (state_next == STATE_RESTORE | state_next == STATE_FINISH);

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_we_o <= 1'b0;
      csr_we_o <= 1'b0;
      pc_we_o  <= 1'b0;
    end else begin
      reg_we_o <= forward & (rs_kind_i == `KSL_RS_GPR);
      csr_we_o <= forward & (rs_kind_i == `KSL_RS_CSR);
      pc_we_o  <= forward & (rs_kind_i == `KSL_RS_PC);
    end
  end

  // One address and one data register serve the three write ports, because
  // at most one write enable is high in a cycle.
  reg [`KSL_CSR_ADDR_W-1:0] item_addr_reg;
  reg [    `KSL_DATA_W-1:0] item_data_reg;

  always @(posedge clk) begin
    item_addr_reg <= rs_addr_i;
    item_data_reg <= rs_data_i;
  end

  assign reg_addr_o          = item_addr_reg[`KSL_REG_ADDR_W-1:0];
  assign reg_data_o          = item_data_reg;
  assign csr_addr_o          = item_addr_reg;
  assign csr_data_o          = item_data_reg;
  assign pc_o                = item_data_reg;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The gate and the shadow state keep running through the quiesce step, so
  // the cores reach their halt with every access released and committed.
  assign freeze_o            = ~idle & ~(state_reg == STATE_QUIESCE);
  assign halt_req_o          = ~idle;
  assign busy_o              = ~idle;
  assign start_o             = begin_restore;
  assign held_o              = held;
  assign commit_enable_o     = idle | (state_reg == STATE_QUIESCE);
  assign core_rst_o          = (state_reg == STATE_RESET) | (state_reg == STATE_FAIL);
  assign core_flush_o        = core_rst_o;
  assign src_escalate_o      = escalate_reg;
  assign src_escalate_info_o = {count_reg, 12'd0, escalate_cause_reg};
  assign src_drain_tmo_o     = drain_tmo_reg;
  assign src_halt_tmo_o      = halt_tmo_reg;
  assign src_restore_tmo_o   = restore_tmo_reg;
  assign rb_count_o          = count_reg;
  assign rb_last_dur_o       = last_dur_reg;

endmodule
