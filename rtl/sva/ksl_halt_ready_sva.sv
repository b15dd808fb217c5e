// =============================================================================
// ksl_halt_ready_sva.sv : core readies in a halt and after an escalation
// =============================================================================

`include "ksl_defs.vh"

module ksl_halt_ready_sva #(
    parameter integer COPIES = 2,
    parameter integer STEP   = `KSL_SKEW,
    parameter integer VOTED  = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [     COPIES-1:0] halt_req,
    input wire [     COPIES-1:0] resume,
    input wire [     COPIES-1:0] core_rst_n,
    input wire [     COPIES-1:0] instr_arready,
    input wire [     COPIES-1:0] data_arready,
    input wire [     COPIES-1:0] data_awready,
    input wire [     COPIES-1:0] data_wready,
    input wire [     COPIES-1:0] instr_rvalid,
    input wire [     COPIES-1:0] instr_rready,
    input wire [     COPIES-1:0] data_rvalid,
    input wire [     COPIES-1:0] data_rready,
    input wire [     COPIES-1:0] data_bvalid,
    input wire [     COPIES-1:0] data_bready,
    input wire                   escalate,
    input wire [`KSL_INFO_W-1:0] escalate_info,
    input wire                   freeze,
    input wire                   voted_halt_ack,
    input wire                   restore_busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer DEPTH = (COPIES - 1) * STEP;
  localparam [3:0] CAUSE_NOMAJ_OFF = 4'd6;

  // ---------------------------------------------------------------------------
  // Readies and new responses
  // ---------------------------------------------------------------------------
  reg  [COPIES-1:0] instr_kept_reg;
  reg  [COPIES-1:0] data_kept_reg;
  reg  [COPIES-1:0] write_kept_reg;
  wire [COPIES-1:0] ready_any;
  wire [COPIES-1:0] response_new;

  assign ready_any = instr_arready | data_arready | data_awready | data_wready;

  // A response shown and not taken may stay shown in the next cycle
  assign response_new = (instr_rvalid & ~instr_kept_reg) | (data_rvalid & ~data_kept_reg) |
      (data_bvalid & ~write_kept_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      instr_kept_reg <= {COPIES{1'b0}};
      data_kept_reg  <= {COPIES{1'b0}};
      write_kept_reg <= {COPIES{1'b0}};
    end else begin
      instr_kept_reg <= instr_rvalid & ~instr_rready;
      data_kept_reg  <= data_rvalid & ~data_rready;
      write_kept_reg <= data_bvalid & ~data_bready;
    end
  end

  // ---------------------------------------------------------------------------
  // Halt window of each core
  // ---------------------------------------------------------------------------
  // From the first cycle of the core's own halt request up to the cycle
  // before its resume pulse. A request high in the resume cycle opens a new
  // window.
  reg  [COPIES-1:0] halt_open_reg;
  wire [COPIES-1:0] halt_window;

  assign halt_window = halt_req | (halt_open_reg & ~resume);

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_open_reg <= {COPIES{1'b0}};
    end else begin
      halt_open_reg <= halt_window;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore window, in core 0's time
  // ---------------------------------------------------------------------------
  // The voted build keeps taking requests in the quiesce step. Its readies
  // stop at the freeze, or after a frame whose voted halt acknowledge is
  // high, and stay low up to the cycle before resume.
  reg  restore_open_reg;
  wire restore_window;

  assign restore_window = freeze || (voted_halt_ack && restore_busy) ||
      (restore_open_reg && !resume[0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      restore_open_reg <= 1'b0;
    end else begin
      restore_open_reg <= restore_window;
    end
  end

  // ---------------------------------------------------------------------------
  // Escalation, in core 0's time
  // ---------------------------------------------------------------------------
  // Held from the source 1 pulse until rst_n. In the voted build only the
  // restore failures are taken, because only for them are the cores held.
  reg  escalated_reg;
  wire escalate_held;
  wire escalated;

  assign escalate_held = escalate &&
      ((VOTED == 0) || (escalate_info[3:0] != CAUSE_NOMAJ_OFF));
  assign escalated = escalate_held || escalated_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      escalated_reg <= 1'b0;
    end else begin
      escalated_reg <= escalated;
    end
  end

  // ---------------------------------------------------------------------------
  // Copy delay
  // ---------------------------------------------------------------------------
  // Copy k sees core 0's inputs k times STEP cycles later
  reg  [DEPTH-1:0] restore_line_reg;
  reg  [DEPTH-1:0] escalated_line_reg;
  wire [  DEPTH:0] restore_tap;
  wire [  DEPTH:0] escalated_tap;

  assign restore_tap   = {restore_line_reg, restore_window};
  assign escalated_tap = {escalated_line_reg, escalated};

  always @(posedge clk) begin
    if (!rst_n) begin
      restore_line_reg   <= {DEPTH{1'b0}};
      escalated_line_reg <= {DEPTH{1'b0}};
    end else begin
      restore_line_reg   <= restore_tap[DEPTH-1:0];
      escalated_line_reg <= escalated_tap[DEPTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of each core
  // ---------------------------------------------------------------------------
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      localparam integer TAP = copy * STEP;

      if (VOTED == 0) begin : g_dual
        a_halt_no_ready :
        assert property (@(posedge clk) disable iff (!rst_n)
          halt_window[copy] |-> !ready_any[copy])
        else $error("ready toward core %0d between its halt request and its resume", copy);

        a_escalate_halted :
        assert property (@(posedge clk) disable iff (!rst_n)
          escalated_tap[TAP] |-> halt_req[copy] && core_rst_n[copy])
        else $error("core %0d not held halted out of reset after an escalation", copy);
      end else begin : g_voted
        a_restore_no_ready :
        assert property (@(posedge clk) disable iff (!rst_n)
          restore_tap[TAP] |-> !ready_any[copy])
        else $error("ready toward core %0d between the freeze and its resume", copy);

        a_escalate_reset :
        assert property (@(posedge clk) disable iff (!rst_n)
          escalated_tap[TAP] |-> !core_rst_n[copy])
        else $error("core %0d not held in reset after a restore failure", copy);
      end

      a_escalate_no_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
        escalated_tap[TAP] |-> !ready_any[copy])
      else $error("ready toward core %0d after an escalation", copy);

      a_escalate_no_response :
      assert property (@(posedge clk) disable iff (!rst_n)
        escalated_tap[TAP] |-> !response_new[copy])
      else $error("new response toward core %0d after an escalation", copy);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_halt_at_resume :
  cover property (@(posedge clk) disable iff (!rst_n) resume[0] ##1 halt_req[0]);

  c_escalate_at_resume :
  cover property (@(posedge clk) disable iff (!rst_n) resume[0] ##1 escalate_held);

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------
bind ksl_dual_top ksl_halt_ready_sva #(
    .COPIES(2),
    .STEP  (`KSL_SKEW),
    .VOTED (0)
) u_ksl_halt_ready_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .halt_req      ({c1_halt_req_o, c0_halt_req_o}),
    .resume        ({c1_resume_o, c0_resume_o}),
    .core_rst_n    ({c1_rst_n_o, c0_rst_n_o}),
    .instr_arready ({s_c1_instr_arready, s_c0_instr_arready}),
    .data_arready  ({s_c1_data_arready, s_c0_data_arready}),
    .data_awready  ({s_c1_data_awready, s_c0_data_awready}),
    .data_wready   ({s_c1_data_wready, s_c0_data_wready}),
    .instr_rvalid  ({s_c1_instr_rvalid, s_c0_instr_rvalid}),
    .instr_rready  ({s_c1_instr_rready, s_c0_instr_rready}),
    .data_rvalid   ({s_c1_data_rvalid, s_c0_data_rvalid}),
    .data_rready   ({s_c1_data_rready, s_c0_data_rready}),
    .data_bvalid   ({s_c1_data_bvalid, s_c0_data_bvalid}),
    .data_bready   ({s_c1_data_bready, s_c0_data_bready}),
    .escalate      (seq_escalate),
    .escalate_info (seq_escalate_info),
    .freeze        (1'b0),
    .voted_halt_ack(1'b0),
    .restore_busy  (1'b0)
);

bind ksl_triple_top ksl_halt_ready_sva #(
    .COPIES(3),
    .STEP  (1),
    .VOTED (1)
) u_ksl_halt_ready_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .halt_req      ({c2_halt_req_o, c1_halt_req_o, c0_halt_req_o}),
    .resume        ({c2_resume_o, c1_resume_o, c0_resume_o}),
    .core_rst_n    ({c2_rst_n_o, c1_rst_n_o, c0_rst_n_o}),
    .instr_arready ({s_c2_instr_arready, s_c1_instr_arready, s_c0_instr_arready}),
    .data_arready  ({s_c2_data_arready, s_c1_data_arready, s_c0_data_arready}),
    .data_awready  ({s_c2_data_awready, s_c1_data_awready, s_c0_data_awready}),
    .data_wready   ({s_c2_data_wready, s_c1_data_wready, s_c0_data_wready}),
    .instr_rvalid  ({s_c2_instr_rvalid, s_c1_instr_rvalid, s_c0_instr_rvalid}),
    .instr_rready  ({s_c2_instr_rready, s_c1_instr_rready, s_c0_instr_rready}),
    .data_rvalid   ({s_c2_data_rvalid, s_c1_data_rvalid, s_c0_data_rvalid}),
    .data_rready   ({s_c2_data_rready, s_c1_data_rready, s_c0_data_rready}),
    .data_bvalid   ({s_c2_data_bvalid, s_c1_data_bvalid, s_c0_data_bvalid}),
    .data_bready   ({s_c2_data_bready, s_c1_data_bready, s_c0_data_bready}),
    .escalate      (rst_escalate),
    .escalate_info (rst_escalate_info),
    .freeze        (rst_freeze),
    .voted_halt_ack(vote_halt_ack),
    .restore_busy  (restore_busy)
);
