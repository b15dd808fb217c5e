// =============================================================================
// ksl_rollback.v : rollback sequencer for the dual build
// =============================================================================

`include "ksl_defs.vh"

module ksl_rollback (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       split_i,
    input  wire                       mm_valid_i,
    input  wire                       react_rollback_i,
    input  wire                       sw_rollback_i,
    input  wire                       rb_enable_i,
    input  wire [               31:0] rb_window_i,
    input  wire [               15:0] drain_tmo_i,
    input  wire [               15:0] halt_tmo_i,
    input  wire [               15:0] restore_tmo_i,
    input  wire                       halt_ack0_i,
    input  wire                       halt_ack1_i,
    input  wire                       drain_done_i,
    input  wire                       departure_i,
    input  wire                       rs_ue_i,
    output reg                        rs_start_o,
    input  wire                       rs_valid_i,
    input  wire [                1:0] rs_kind_i,
    input  wire [`KSL_CSR_ADDR_W-1:0] rs_addr_i,
    input  wire [    `KSL_DATA_W-1:0] rs_data_i,
    input  wire                       rs_last_i,
    output wire                       freeze_o,
    output wire                       core_flush_o,
    output wire                       cmp_flush_o,
    output wire                       commit_enable_o,
    output reg                        resume_o,
    output wire                       busy_o,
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
  localparam [2:0] STATE_RESET = 3'd1;
  localparam [2:0] STATE_HALT = 3'd2;
  localparam [2:0] STATE_RESTORE = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_FAIL = 3'd5;

  localparam [15:0] RESET_LAST = 16'd3;

  localparam [3:0] CAUSE_WINDOW = 4'd1;
  localparam [3:0] CAUSE_RESTORE_UE = 4'd2;
  localparam [3:0] CAUSE_DRAIN_TMO = 4'd3;
  localparam [3:0] CAUSE_DEPARTURE = 4'd4;
  localparam [3:0] CAUSE_RESTORE_TMO = 4'd5;
  localparam [3:0] CAUSE_MISMATCH_OFF = 4'd6;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg  [ 2:0] state_reg;
  reg  [ 2:0] state_next;
  reg  [15:0] timer_reg;
  reg  [15:0] duration_reg;
  reg  [15:0] last_dur_reg;
  reg  [15:0] count_reg;
  reg  [31:0] window_recent_reg;
  reg  [31:0] window_older_reg;
  reg         stream_busy_reg;
  reg         stream_live_reg;
  reg         hold_reg;
  reg         core_rst_reg;
  reg         escalate_reg;
  reg  [ 3:0] escalate_cause_reg;
  reg         drain_tmo_reg;
  reg         drain_expired_reg;
  reg         halt_tmo_reg;
  reg         restore_tmo_reg;
  reg         pc_done_reg;

  // ---------------------------------------------------------------------------
  // Triggers and conditions
  // ---------------------------------------------------------------------------
  wire        idle;
  wire        held;
  wire        running;
  wire        start;
  wire        acks_ok;
  wire        halt_timeout;
  wire        restart;
  wire        begin_rollback;
  wire        window_hit;
  wire        drain_timeout;
  wire        restore_step;
  wire        restore_timeout;
  wire        resume_ready;
  wire        disabled_mismatch;
  wire        escalate;
  reg  [ 3:0] escalate_cause;

  assign idle = (state_reg == STATE_IDLE);
  assign held    = (state_reg == STATE_HALT) | (state_reg == STATE_RESTORE) | (state_reg == STATE_DRAIN);
  assign running = (state_reg == STATE_RESET) | held;

  // Only an idle sequencer starts. Events in the reset step are absorbed.
  // In split mode the cores have no common state to return to, so nothing
  // starts and the sequencer stays idle from reset to reset.
  assign start = idle & rb_enable_i & ~split_i & (mm_valid_i | react_rollback_i | sw_rollback_i);

  // Core 1 leaves reset two cycles after the halt step begins, so the
  // acknowledges are taken from the third cycle on and one from before its
  // reset is never seen.
  assign acks_ok = halt_ack0_i & halt_ack1_i & (|timer_reg[15:1]);

  // The halt wait and the restore step share one limit compare
  wire [15:0] step_limit = (state_reg == STATE_HALT) ? halt_tmo_i : restore_tmo_i;
  wire        step_expired = (timer_reg == step_limit);

  assign halt_timeout = (state_reg == STATE_HALT) & ~acks_ok & step_expired;

  assign restart = held & ~split_i & (mm_valid_i | halt_timeout);
  assign begin_rollback = start | restart;

  // The older window counter is above two while the rollback two back
  // started fewer than rb_window_i cycles ago. Both counters leave reset at
  // zero, so the first two rollbacks never reach it.
  assign window_hit = begin_rollback & ((|window_older_reg[31:2]) | (&window_older_reg[1:0]));

  // The drain is timed from the first trigger, so a restart does not extend
  // it. The limit compare is registered to keep the subtractor out of the
  // escalation path.
  assign drain_timeout = running & ~drain_done_i & drain_expired_reg;

  // The restore step runs from the start of the stream to the resume, and
  // its timer is not cleared between the restore and drain states. A core
  // that drops its halt acknowledge holds off the resume until the time-out.
  assign restore_step = (state_reg == STATE_RESTORE) | (state_reg == STATE_DRAIN);
  assign restore_timeout = restore_step & step_expired;
  assign resume_ready = drain_done_i & (pc_done_reg | pc_we_o) & halt_ack0_i & halt_ack1_i;

  // With rollback disabled a mismatch in idle escalates. The gate and the
  // shadow state stop on the event itself and only a restore releases them.
  assign disabled_mismatch = idle & ~rb_enable_i & mm_valid_i;

  // A departure or a restore error from idle would halt both cores, which
  // split mode must not do.
  assign escalate = (state_reg != STATE_FAIL) & ~split_i &
      (window_hit | rs_ue_i | drain_timeout | departure_i | restore_timeout | disabled_mismatch);

  always @(*) begin
    if (window_hit) begin
      escalate_cause = CAUSE_WINDOW;
    end else if (rs_ue_i) begin
      escalate_cause = CAUSE_RESTORE_UE;
    end else if (drain_timeout) begin
      escalate_cause = CAUSE_DRAIN_TMO;
    end else if (departure_i) begin
      escalate_cause = CAUSE_DEPARTURE;
    end else if (restore_timeout) begin
      escalate_cause = CAUSE_RESTORE_TMO;
    end else begin
      escalate_cause = CAUSE_MISMATCH_OFF;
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
          state_next = STATE_DRAIN;
        end
      end

      STATE_DRAIN: begin
        if (escalate) begin
          state_next = STATE_FAIL;
        end else if (restart) begin
          state_next = STATE_RESET;
        end else if (resume_ready) begin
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
  wire [15:0] duration_inc;

  assign duration_inc = (duration_reg == 16'hFFFF) ? duration_reg : duration_reg + 16'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      timer_reg         <= 16'd0;
      duration_reg      <= 16'd0;
      stream_busy_reg   <= 1'b0;
      stream_live_reg   <= 1'b0;
      hold_reg          <= 1'b0;
      core_rst_reg      <= 1'b0;
      rs_start_o        <= 1'b0;
      resume_o          <= 1'b0;
      escalate_reg      <= 1'b0;
      drain_tmo_reg     <= 1'b0;
      drain_expired_reg <= 1'b0;
      halt_tmo_reg      <= 1'b0;
      restore_tmo_reg   <= 1'b0;
      pc_done_reg       <= 1'b0;
    end else begin
      state_reg <= state_next;

      // Step timer. It wraps only in idle and escalated, where it is not
      // read, because every timed state ends at its 16-bit limit.
      if (state_next != state_reg && state_next != STATE_DRAIN) begin
        timer_reg <= 16'd0;
      end else begin
        timer_reg <= timer_reg + 16'd1;
      end

      // Drain limit, true from the cycle after the limit
      drain_expired_reg <= ~start & (duration_reg >= drain_tmo_i);

      // Duration from detection, restarts included. It also runs on while
      // idle, where only the copy taken at the resume is read.
      if (start) begin
        duration_reg <= 16'd1;
      end else begin
        duration_reg <= duration_inc;
      end

      // Restore stream ownership
      if (state_reg == STATE_HALT && state_next == STATE_RESTORE) begin
        stream_busy_reg <= 1'b1;
      end else if (rs_valid_i && rs_last_i) begin
        stream_busy_reg <= 1'b0;
      end

      if (state_reg == STATE_HALT && state_next == STATE_RESTORE) begin
        pc_done_reg <= 1'b0;
      end else if (pc_we_o) begin
        pc_done_reg <= 1'b1;
      end

      if (state_reg == STATE_HALT && state_next == STATE_RESTORE) begin
        stream_live_reg <= 1'b1;
      end else if ((rs_valid_i && rs_last_i) || state_next != STATE_RESTORE) begin
        stream_live_reg <= 1'b0;
      end

      // Core control
      hold_reg        <= (state_next != STATE_IDLE);
      core_rst_reg    <= (state_next == STATE_RESET);
      rs_start_o      <= (state_reg == STATE_HALT) & (state_next == STATE_RESTORE);
      resume_o        <= (state_reg == STATE_DRAIN) & (state_next == STATE_IDLE);

      // Collector sources
      escalate_reg    <= escalate;
      drain_tmo_reg   <= drain_timeout & (state_reg != STATE_FAIL);
      halt_tmo_reg    <= halt_timeout;
      restore_tmo_reg <= restore_timeout;
    end
  end

  // The cause is read only with the escalation pulse
  always @(posedge clk) begin
    escalate_cause_reg <= escalate_cause;
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // Both banks hold between loads, so each loads through its own clock gate,
  // which is also open in reset.
  wire last_load = ~rst_n | resume_o;
  wire count_load = ~rst_n | (begin_rollback & (count_reg != 16'hFFFF));
  wire last_clk;
  wire count_clk;

  ksl_clock_gate u_last_gate (
      .clk_i(clk),
      .en_i (last_load),
      .clk_o(last_clk)
  );

  ksl_clock_gate u_count_gate (
      .clk_i(clk),
      .en_i (count_load),
      .clk_o(count_clk)
  );

  // The duration holds once idle, so it is copied in the resume cycle
  always @(posedge last_clk) begin
    if (!rst_n) begin
      last_dur_reg <= 16'd0;
    end else begin
      last_dur_reg <= duration_reg;
    end
  end

  always @(posedge count_clk) begin
    if (!rst_n) begin
      count_reg <= 16'd0;
    end else begin
      count_reg <= count_reg + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------
  // A counter at zero has its clock stopped, so the decrement needs no
  // saturation. The older counter takes the recent one before its decrement
  // and so runs one above the time left to the rollback two back.
  wire        recent_live = |window_recent_reg;
  wire        older_live = |window_older_reg;
  wire        recent_load = ~rst_n | begin_rollback | recent_live;
  wire        older_load = ~rst_n | begin_rollback | older_live;
  wire        recent_clk;
  wire        older_clk;
  wire [31:0] recent_dec = window_recent_reg - 32'd1;
  wire [31:0] older_dec = window_older_reg - 32'd1;

  ksl_clock_gate u_recent_gate (
      .clk_i(clk),
      .en_i (recent_load),
      .clk_o(recent_clk)
  );

  ksl_clock_gate u_older_gate (
      .clk_i(clk),
      .en_i (older_load),
      .clk_o(older_clk)
  );

  always @(posedge recent_clk) begin
    if (!rst_n) begin
      window_recent_reg <= 32'd0;
    end else if (begin_rollback) begin
      window_recent_reg <= rb_window_i;
    end else begin
      window_recent_reg <= recent_dec;
    end
  end

  always @(posedge older_clk) begin
    if (!rst_n) begin
      window_older_reg <= 32'd0;
    end else if (begin_rollback) begin
      window_older_reg <= window_recent_reg;
    end else begin
      window_older_reg <= older_dec;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore port
  // ---------------------------------------------------------------------------
  // Stream items are forwarded one cycle after arrival. Items of a stream
  // that a restart has orphaned are dropped, so a core in reset is never
  // written.
  wire forward;

  assign forward = rs_valid_i & stream_live_reg & (state_next == STATE_RESTORE | state_next == STATE_DRAIN);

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

  // One address and one data register serve all three write ports, because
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
  assign freeze_o            = hold_reg;
  assign halt_req_o          = hold_reg;
  assign busy_o              = hold_reg;
  assign commit_enable_o     = ~hold_reg;
  assign core_rst_o          = core_rst_reg;
  assign core_flush_o        = core_rst_reg;
  // The flush starts with the trigger itself, so that the compare drops the
  // event of the next cycle, which comes from the same upset.
  assign cmp_flush_o         = core_rst_reg | begin_rollback;
  assign src_escalate_o      = escalate_reg;
  assign src_escalate_info_o = {count_reg, 12'd0, escalate_cause_reg};
  assign src_drain_tmo_o     = drain_tmo_reg;
  assign src_halt_tmo_o      = halt_tmo_reg;
  assign src_restore_tmo_o   = restore_tmo_reg;
  assign rb_count_o          = count_reg;
  assign rb_last_dur_o       = last_dur_reg;

endmodule
