// =============================================================================
// ksl_cover_sva.sv : cover points of the test plan
// =============================================================================

`include "ksl_defs.vh"

// -----------------------------------------------------------------------------
// Commit gate
// -----------------------------------------------------------------------------
module ksl_commit_gate_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          s_instr_arvalid,
    input wire                          s_instr_arready,
    input wire [     `KSL_SIZE_W-1:0]   s_instr_arsize,
    input wire [    `KSL_BURST_W-1:0]   s_instr_arburst,
    input wire                          s_data_arvalid,
    input wire                          s_data_arready,
    input wire [      `KSL_LEN_W-1:0]   s_data_arlen,
    input wire [     `KSL_SIZE_W-1:0]   s_data_arsize,
    input wire                          s_data_awvalid,
    input wire                          s_data_awready,
    input wire [      `KSL_LEN_W-1:0]   s_data_awlen,
    input wire [     `KSL_SIZE_W-1:0]   s_data_awsize,
    input wire                          m_instr_arvalid,
    input wire                          m_instr_arready,
    input wire [     `KSL_ADDR_W-1:0]   m_instr_araddr,
    input wire                          m_data_arvalid,
    input wire                          m_data_arready,
    input wire [     `KSL_ADDR_W-1:0]   m_data_araddr,
    input wire                          m_data_awvalid,
    input wire                          m_data_awready,
    input wire [     `KSL_ADDR_W-1:0]   m_data_awaddr,
    input wire [  `KSL_WIN_N*32-1:0]    win_base_i,
    input wire [  `KSL_WIN_N*32-1:0]    win_mask_i,
    input wire                          freeze_i,
    input wire                          mm_valid_i,
    input wire                          s_data_rvalid,
    input wire                          s_data_rready,
    input wire                          s_data_bvalid,
    input wire                          s_data_bready,
    input wire                          log_resp_valid_o,
    input wire                          src_protocol_o,
    input wire [                 2:0]   hold_occ_o
);

  // Normal memory: an enabled window whose base matches under its mask
  function automatic in_window(input [`KSL_ADDR_W-1:0] addr);
    integer w;
    begin
      in_window = 1'b0;
      for (w = 0; w < `KSL_WIN_N; w = w + 1) begin
        if (win_base_i[w*32] && ((addr[31:12] ^ win_base_i[w*32+12+:20]) & win_mask_i[w*32+12+:20]) == 20'd0) begin
          in_window = 1'b1;
        end
      end
    end
  endfunction

  wire instr_ar = m_instr_arvalid && m_instr_arready;
  wire data_ar  = m_data_arvalid && m_data_arready;
  wire data_aw  = m_data_awvalid && m_data_awready;

  // Request classes toward the system
  c_fetch_window : cover property (@(posedge clk) disable iff (!rst_n) instr_ar && in_window(m_instr_araddr));
  c_fetch_device : cover property (@(posedge clk) disable iff (!rst_n) instr_ar && !in_window(m_instr_araddr));
  c_read_window  : cover property (@(posedge clk) disable iff (!rst_n) data_ar && in_window(m_data_araddr));
  c_read_device  : cover property (@(posedge clk) disable iff (!rst_n) data_ar && !in_window(m_data_araddr));
  c_write_window : cover property (@(posedge clk) disable iff (!rst_n) data_aw && in_window(m_data_awaddr));
  c_write_device : cover property (@(posedge clk) disable iff (!rst_n) data_aw && !in_window(m_data_awaddr));

  // Illegal shapes taken from core 0
  c_illegal_fetch : cover property (@(posedge clk) disable iff (!rst_n)
    s_instr_arvalid && s_instr_arready && (s_instr_arsize != 3'd2 || s_instr_arburst == `KSL_BURST_FIXED));
  c_illegal_read : cover property (@(posedge clk) disable iff (!rst_n)
    s_data_arvalid && s_data_arready && (s_data_arlen != 8'd0 || s_data_arsize > 3'd2));
  c_illegal_write : cover property (@(posedge clk) disable iff (!rst_n)
    s_data_awvalid && s_data_awready && (s_data_awlen != 8'd0 || s_data_awsize > 3'd2));
  c_protocol_source : cover property (@(posedge clk) disable iff (!rst_n) src_protocol_o);

  // Occupancy and late answers
  c_hold_full : cover property (@(posedge clk) disable iff (!rst_n) hold_occ_o == 3'd4);
  c_logged_response_frozen : cover property (@(posedge clk) disable iff (!rst_n) log_resp_valid_o && freeze_i);
  c_response_held_frozen : cover property (@(posedge clk) disable iff (!rst_n)
    (mm_valid_i || freeze_i) && ((s_data_rvalid && !s_data_rready) || (s_data_bvalid && !s_data_bready)));

endmodule

// -----------------------------------------------------------------------------
// I/O log
// -----------------------------------------------------------------------------
module ksl_io_log_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire [      `KSL_KIND_W-1:0]  rq_kind_i,
    input wire                          rq_hit_o,
    input wire                          rq_match_o,
    input wire                          rq_take_i,
    input wire                          departure_o,
    input wire [   `KSL_LOG_IDX_W:0]    occupancy_o
);

  c_log_full : cover property (@(posedge clk) disable iff (!rst_n) occupancy_o == `KSL_LOG_DEPTH);

  // Replay answers and departure
  c_replay_read : cover property (@(posedge clk) disable iff (!rst_n)
    rq_hit_o && rq_match_o && rq_take_i && rq_kind_i == `KSL_KIND_READ);
  c_replay_write : cover property (@(posedge clk) disable iff (!rst_n)
    rq_hit_o && rq_match_o && rq_take_i && rq_kind_i == `KSL_KIND_WRITE);
  c_departure : cover property (@(posedge clk) disable iff (!rst_n) departure_o);

endmodule

// -----------------------------------------------------------------------------
// Rollback sequencer
// -----------------------------------------------------------------------------
module ksl_rollback_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          mm_valid_i,
    input wire                          halt_ack0_i,
    input wire                          halt_ack1_i,
    input wire                          busy_o,
    input wire                          src_escalate_o,
    input wire [      `KSL_INFO_W-1:0]  src_escalate_info_o,
    input wire                          src_drain_tmo_o,
    input wire                          src_halt_tmo_o,
    input wire                          src_restore_tmo_o
);

  // Escalation causes
  c_escalate_window : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd1);
  c_escalate_restore_ue : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd2);
  c_escalate_drain : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd3);
  c_escalate_departure : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd4);
  c_escalate_restore_tmo : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd5);
  c_escalate_rb_off : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd6);

  // Step time-outs
  c_drain_tmo   : cover property (@(posedge clk) disable iff (!rst_n) src_drain_tmo_o);
  c_halt_tmo    : cover property (@(posedge clk) disable iff (!rst_n) src_halt_tmo_o);
  c_restore_tmo : cover property (@(posedge clk) disable iff (!rst_n) src_restore_tmo_o);

  c_mismatch_held : cover property (@(posedge clk) disable iff (!rst_n)
    busy_o && halt_ack0_i && halt_ack1_i && mm_valid_i);

endmodule

// -----------------------------------------------------------------------------
// Restore controller of the triple build
// -----------------------------------------------------------------------------
module ksl_voter_restore_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          restore_dis_i,
    input wire                          held_o,
    input wire                          src_escalate_o,
    input wire [      `KSL_INFO_W-1:0]  src_escalate_info_o,
    input wire                          src_drain_tmo_o,
    input wire                          src_halt_tmo_o,
    input wire                          src_restore_tmo_o
);

  // Escalation causes
  c_escalate_window : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd1);
  c_escalate_restore_ue : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd2);
  c_escalate_drain : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd3);
  c_escalate_restore_tmo : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd5);
  c_escalate_nomaj_off : cover property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o && src_escalate_info_o[3:0] == 4'd6);

  // Step time-outs
  c_drain_tmo   : cover property (@(posedge clk) disable iff (!rst_n) src_drain_tmo_o);
  c_halt_tmo    : cover property (@(posedge clk) disable iff (!rst_n) src_halt_tmo_o);
  c_restore_tmo : cover property (@(posedge clk) disable iff (!rst_n) src_restore_tmo_o);

  c_disagree_held : cover property (@(posedge clk) disable iff (!rst_n) held_o && restore_dis_i);

endmodule

// -----------------------------------------------------------------------------
// Fault collector
// -----------------------------------------------------------------------------
module ksl_fault_collector_cover (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [           `KSL_SRC_INT_N-1:0] src_int_i,
    input wire [`KSL_SRC_N*`KSL_REACT_W-1:0]   react_i,
    input wire                                 irq_fault_o,
    input wire                                 nmi_req_o,
    input wire                                 rollback_req_o,
    input wire                                 reset_req_o,
    input wire [                          1:0] fail_safe_o
);

  // An internal source that fires with reaction code 0 (disabled)
  function automatic fired_disabled(input integer unused);
    integer s;
    begin
      fired_disabled = 1'b0;
      for (s = 0; s < `KSL_SRC_INT_N; s = s + 1) begin
        if (src_int_i[s] && react_i[s*`KSL_REACT_W+:`KSL_REACT_W] == 0) begin
          fired_disabled = 1'b1;
        end
      end
    end
  endfunction

  // Reactions
  c_react_disabled  : cover property (@(posedge clk) disable iff (!rst_n) fired_disabled(0));
  c_react_interrupt : cover property (@(posedge clk) disable iff (!rst_n) irq_fault_o);
  c_react_nmi       : cover property (@(posedge clk) disable iff (!rst_n) nmi_req_o);
  c_react_rollback  : cover property (@(posedge clk) disable iff (!rst_n) rollback_req_o);
  c_react_reset     : cover property (@(posedge clk) disable iff (!rst_n) reset_req_o);
  c_react_fail_safe : cover property (@(posedge clk) disable iff (!rst_n) fail_safe_o == 2'b00);

endmodule

// -----------------------------------------------------------------------------
// Alarm network
// -----------------------------------------------------------------------------
module ksl_alarm_tree_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire [     `KSL_ALARM_N-1:0]  alarm_i,
    input wire                          src_dead_o,
    input wire                          src_parity_o
);

  c_all_alarms : cover property (@(posedge clk) disable iff (!rst_n) &alarm_i);
  c_dead_link  : cover property (@(posedge clk) disable iff (!rst_n) src_dead_o);
  c_parity     : cover property (@(posedge clk) disable iff (!rst_n) src_parity_o);

endmodule

// -----------------------------------------------------------------------------
// Self-test
// -----------------------------------------------------------------------------
module ksl_selftest_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          st_inj_valid_o,
    input wire                          st_hit_i,
    input wire                          st_ecc_valid_o,
    input wire                          st_ecc_ready_i,
    input wire [  `KSL_ECC_CODE_W-1:0]  st_ecc_flip_o,
    input wire                          st_ecc_done_i,
    input wire [  `KSL_ECC_DATA_W-1:0]  st_ecc_data_i,
    input wire                          st_ecc_ce_i,
    input wire                          st_ecc_ue_i,
    input wire                          lb_valid_o,
    input wire [    `KSL_ALM_SRC_W-1:0] lb_leaf_o,
    input wire                          loopback_valid_i,
    input wire [    `KSL_ALM_SRC_W-1:0] loopback_src_i,
    input wire                          src_fail_o,
    input wire [      `KSL_INFO_W-1:0]  src_fail_info_o
);

  localparam [`KSL_ECC_DATA_W-1:0] ECC_PATTERN = 32'hA5C3_0F96;

  // Kind of the ECC check and leaf of the loopback check in flight
  reg                      inj_last_reg;
  reg                      ecc_double_reg;
  reg                      lb_pending_reg;
  reg [`KSL_ALM_SRC_W-1:0] lb_leaf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_last_reg   <= 1'b0;
      ecc_double_reg <= 1'b0;
      lb_pending_reg <= 1'b0;
      lb_leaf_reg    <= '0;
    end else begin
      inj_last_reg <= st_inj_valid_o;
      if (st_ecc_valid_o && st_ecc_ready_i) begin
        ecc_double_reg <= $countones(st_ecc_flip_o) == 2;
      end
      if (lb_valid_o) begin
        lb_pending_reg <= 1'b1;
        lb_leaf_reg    <= lb_leaf_o;
      end else if (loopback_valid_i && loopback_src_i == lb_leaf_reg) begin
        lb_pending_reg <= 1'b0;
      end
    end
  end

  // Checks that pass
  c_pass_comparator : cover property (@(posedge clk) disable iff (!rst_n) inj_last_reg && st_hit_i);
  c_pass_ecc_correction : cover property (@(posedge clk) disable iff (!rst_n)
    st_ecc_done_i && !ecc_double_reg && st_ecc_ce_i && !st_ecc_ue_i && st_ecc_data_i == ECC_PATTERN);
  c_pass_ecc_detection : cover property (@(posedge clk) disable iff (!rst_n)
    st_ecc_done_i && ecc_double_reg && st_ecc_ue_i && !st_ecc_ce_i);
  c_pass_loopback : cover property (@(posedge clk) disable iff (!rst_n)
    lb_pending_reg && loopback_valid_i && loopback_src_i == lb_leaf_reg);

  // Checks that fail
  c_fail_comparator : cover property (@(posedge clk) disable iff (!rst_n)
    src_fail_o && src_fail_info_o[11:8] == 4'd1);
  c_fail_ecc_correction : cover property (@(posedge clk) disable iff (!rst_n)
    src_fail_o && src_fail_info_o[11:8] == 4'd2);
  c_fail_ecc_detection : cover property (@(posedge clk) disable iff (!rst_n)
    src_fail_o && src_fail_info_o[11:8] == 4'd3);
  c_fail_loopback : cover property (@(posedge clk) disable iff (!rst_n)
    src_fail_o && src_fail_info_o[11:8] == 4'd4);

endmodule

// -----------------------------------------------------------------------------
// Top-level ports of the dual build
// -----------------------------------------------------------------------------
module ksl_dual_top_cover (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           c0_retire_valid_i,
    input wire [      `KSL_ADDR_W-1:0]   c0_retire_pc_i,
    input wire                           c0_retire_trap_i,
    input wire [     `KSL_CAUSE_W-1:0]   c0_retire_cause_i,
    input wire                           c1_retire_valid_i,
    input wire [      `KSL_ADDR_W-1:0]   c1_retire_pc_i,
    input wire                           c1_retire_trap_i,
    input wire [     `KSL_CAUSE_W-1:0]   c1_retire_cause_i,
    input wire                           c0_rst_n_o,
    input wire                           m_instr_arvalid,
    input wire                           m_instr_arready,
    input wire                           m_instr_rvalid,
    input wire                           m_instr_rready,
    input wire                           m_instr_rlast,
    input wire                           m_data_arvalid,
    input wire                           m_data_arready,
    input wire                           m_data_rvalid,
    input wire                           m_data_rready,
    input wire                           m_data_awvalid,
    input wire                           m_data_awready,
    input wire                           m_data_bvalid,
    input wire                           m_data_bready
);

  // System transactions outstanding. The reset cover waits for one cycle with
  // rst_n high, because the count holds no value before the first reset.
  reg  [7:0] outstanding_reg;
  reg        c0_rst_n_reg;
  reg        rst_n_reg;
  wire [7:0] issued = {7'd0, m_instr_arvalid && m_instr_arready} + {7'd0, m_data_arvalid && m_data_arready} +
                      {7'd0, m_data_awvalid && m_data_awready};
  wire [7:0] answered = {7'd0, m_instr_rvalid && m_instr_rready && m_instr_rlast} +
                        {7'd0, m_data_rvalid && m_data_rready} + {7'd0, m_data_bvalid && m_data_bready};

  initial rst_n_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 8'd0;
      c0_rst_n_reg    <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_reg + issued - answered;
      c0_rst_n_reg    <= c0_rst_n_o;
    end
    rst_n_reg <= rst_n;
  end

  // Resets with the system side busy
  c_reset_mid_traffic : cover property (@(posedge clk) rst_n_reg && !rst_n && outstanding_reg != 8'd0);
  c_core_reset_mid_traffic : cover property (@(posedge clk) disable iff (!rst_n)
    c0_rst_n_reg && !c0_rst_n_o && outstanding_reg != 8'd0);

  // A difference at an interrupt entry, core 1 two cycles behind
  wire c0_irq_entry = c0_retire_valid_i && c0_retire_trap_i && c0_retire_cause_i[`KSL_CAUSE_W-1];
  wire c1_irq_entry = c1_retire_valid_i && c1_retire_trap_i && c1_retire_cause_i[`KSL_CAUSE_W-1];
  wire [`KSL_ADDR_W+`KSL_CAUSE_W+1:0] c0_record = {c0_retire_valid_i, c0_retire_trap_i, c0_retire_cause_i, c0_retire_pc_i};
  wire [`KSL_ADDR_W+`KSL_CAUSE_W+1:0] c1_record = {c1_retire_valid_i, c1_retire_trap_i, c1_retire_cause_i, c1_retire_pc_i};

  c_fault_at_irq_entry : cover property (@(posedge clk) disable iff (!rst_n)
    ($past(c0_irq_entry, 2) || c1_irq_entry) && c1_record != $past(c0_record, 2));

endmodule

// -----------------------------------------------------------------------------
// Top-level ports of the triple build
// -----------------------------------------------------------------------------
module ksl_triple_top_cover (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           c0_retire_valid_i,
    input wire [      `KSL_ADDR_W-1:0]   c0_retire_pc_i,
    input wire                           c0_retire_trap_i,
    input wire [     `KSL_CAUSE_W-1:0]   c0_retire_cause_i,
    input wire                           c1_retire_valid_i,
    input wire [      `KSL_ADDR_W-1:0]   c1_retire_pc_i,
    input wire                           c1_retire_trap_i,
    input wire [     `KSL_CAUSE_W-1:0]   c1_retire_cause_i,
    input wire                           c2_retire_valid_i,
    input wire [      `KSL_ADDR_W-1:0]   c2_retire_pc_i,
    input wire                           c2_retire_trap_i,
    input wire [     `KSL_CAUSE_W-1:0]   c2_retire_cause_i,
    input wire                           c0_rst_n_o,
    input wire                           m_instr_arvalid,
    input wire                           m_instr_arready,
    input wire                           m_instr_rvalid,
    input wire                           m_instr_rready,
    input wire                           m_instr_rlast,
    input wire                           m_data_arvalid,
    input wire                           m_data_arready,
    input wire                           m_data_rvalid,
    input wire                           m_data_rready,
    input wire                           m_data_awvalid,
    input wire                           m_data_awready,
    input wire                           m_data_bvalid,
    input wire                           m_data_bready
);

  // System transactions outstanding. The reset cover waits for one cycle with
  // rst_n high, because the count holds no value before the first reset.
  reg  [7:0] outstanding_reg;
  reg        c0_rst_n_reg;
  reg        rst_n_reg;
  wire [7:0] issued = {7'd0, m_instr_arvalid && m_instr_arready} + {7'd0, m_data_arvalid && m_data_arready} +
                      {7'd0, m_data_awvalid && m_data_awready};
  wire [7:0] answered = {7'd0, m_instr_rvalid && m_instr_rready && m_instr_rlast} +
                        {7'd0, m_data_rvalid && m_data_rready} + {7'd0, m_data_bvalid && m_data_bready};

  initial rst_n_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 8'd0;
      c0_rst_n_reg    <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_reg + issued - answered;
      c0_rst_n_reg    <= c0_rst_n_o;
    end
    rst_n_reg <= rst_n;
  end

  // Resets with the system side busy
  c_reset_mid_traffic : cover property (@(posedge clk) rst_n_reg && !rst_n && outstanding_reg != 8'd0);
  c_core_reset_mid_traffic : cover property (@(posedge clk) disable iff (!rst_n)
    c0_rst_n_reg && !c0_rst_n_o && outstanding_reg != 8'd0);

  // A difference at an interrupt entry, copy k k cycles behind copy 0
  wire c0_irq_entry = c0_retire_valid_i && c0_retire_trap_i && c0_retire_cause_i[`KSL_CAUSE_W-1];
  wire [`KSL_ADDR_W+`KSL_CAUSE_W+1:0] c0_record = {c0_retire_valid_i, c0_retire_trap_i, c0_retire_cause_i, c0_retire_pc_i};
  wire [`KSL_ADDR_W+`KSL_CAUSE_W+1:0] c1_record = {c1_retire_valid_i, c1_retire_trap_i, c1_retire_cause_i, c1_retire_pc_i};
  wire [`KSL_ADDR_W+`KSL_CAUSE_W+1:0] c2_record = {c2_retire_valid_i, c2_retire_trap_i, c2_retire_cause_i, c2_retire_pc_i};

  c_fault_at_irq_entry : cover property (@(posedge clk) disable iff (!rst_n)
    $past(c0_irq_entry, 2) && ($past(c1_record, 1) != $past(c0_record, 2) || c2_record != $past(c0_record, 2)));

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------
bind ksl_commit_gate ksl_commit_gate_cover u_cover (.*);
bind ksl_io_log ksl_io_log_cover u_cover (.*);
bind ksl_rollback ksl_rollback_cover u_cover (.*);
bind ksl_voter_restore ksl_voter_restore_cover u_cover (.*);
bind ksl_fault_collector ksl_fault_collector_cover u_cover (.*);
bind ksl_alarm_tree ksl_alarm_tree_cover u_cover (.*);
bind ksl_selftest ksl_selftest_cover u_cover (.*);
bind ksl_dual_top ksl_dual_top_cover u_cover (.*);
bind ksl_triple_top ksl_triple_top_cover u_cover (.*);
