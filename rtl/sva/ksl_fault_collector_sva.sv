// =============================================================================
// ksl_fault_collector_sva.sv : fault collector assertions
// =============================================================================

`include "ksl_defs.vh"

module ksl_fault_collector_sva #(
    parameter logic [`KSL_SRC_INT_N-1:0] RAISED = '1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [            `KSL_SRC_INT_N-1:0] src_int_i,
    input logic [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] src_info_i,
    input logic                                 alarm_valid_i,
    input logic                                 alarm_ack_o,
    input logic [                           6:0] alarm_src_i,
    input logic [                           1:0] alarm_kind_i,
    input logic                                 ff_clear_i,
    input logic                                 reset_req_clear_i,
    input logic                                 nmi_req_o,
    input logic                                 rollback_req_o,
    input logic                                 reset_req_o,
    input logic [                           1:0] fail_safe_o,
    input logic                                 fail_safe_active_o,
    input logic                                 ff_valid_o,
    input logic [                `KSL_SRC_W-1:0] ff_src_o,
    input logic [               `KSL_INFO_W-1:0] ff_info_o,
    input logic                                 multi_o,
    input logic [            `KSL_SRC_INT_N-1:0] sticky_int_o,
    input logic [              `KSL_ALARM_N-1:0] sticky_ext_o,
    input logic [   `KSL_SRC_N*`KSL_REACT_W-1:0] react_i,
    input logic                                 frozen_a_reg,
    input logic                                 frozen_b_reg,
    input logic [                           1:0] rail_reg,
    input logic [            `KSL_SRC_INT_N-1:0] int_fire,
    input logic [            `KSL_SRC_INT_N-1:0] int_act,
    input logic                                 alarm_hit,
    input logic                                 alarm_act,
    input logic                                 fire_any,
    input logic                                 nmi_event,
    input logic                                 rollback_event,
    input logic                                 fail_safe_event,
    input logic                                 rollback_reaction,
    input logic                                 reset_reaction,
    input logic                                 split_i
);

  function automatic logic [`KSL_SRC_W-1:0] lowest_index(input logic [`KSL_SRC_INT_N-1:0] vector);
    lowest_index = '0;
    for (int k = `KSL_SRC_INT_N - 1; k >= 0; k--) begin
      if (vector[k]) lowest_index = k[`KSL_SRC_W-1:0];
    end
  endfunction

  // Code in force for a source, with escalation fixed at fail-safe
  function automatic logic [`KSL_REACT_W-1:0] code_of(
      input logic [`KSL_SRC_N*`KSL_REACT_W-1:0] table_bits, input logic [`KSL_SRC_W-1:0] source);
    if (source == `KSL_SRC_W'(`KSL_SRC_ESCALATE)) code_of = `KSL_REACT_FAILSAFE;
    else code_of = table_bits[source*`KSL_REACT_W+:`KSL_REACT_W];
  endfunction

  // Fields of the information-word table, by bit range
  function automatic logic [`KSL_INFO_W-1:0] field(input int high, input int low);
    field = '0;
    for (int b = low; b <= high; b++) field[b] = 1'b1;
  endfunction

  function automatic logic [`KSL_INFO_W-1:0] table_fields(input logic [`KSL_SRC_W-1:0] source);
    case (source)
      0:       table_fields = field(7, 0);
      1:       table_fields = field(3, 0) | field(31, 16);
      2:       table_fields = field(7, 0) | field(15, 8) | field(19, 16);
      3, 4:    table_fields = field(5, 0) | field(7, 6);
      6:       table_fields = field(11, 0);
      7, 8:    table_fields = field(31, 0);
      9:       table_fields = field(5, 0);
      13:      table_fields = field(4, 0);
      14:      table_fields = field(7, 0) | field(11, 8) | field(13, 12) | field(14, 14);
      16, 20:  table_fields = field(5, 0) | field(9, 8);
      17:      table_fields = field(5, 0);
      18:      table_fields = field(9, 0);
      21:      table_fields = field(2, 0);
      default: table_fields = '0;
    endcase
  endfunction

  function automatic logic [`KSL_INFO_W-1:0] table_info(
      input logic [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] words, input logic [`KSL_SRC_W-1:0] source);
    table_info = words[source*`KSL_INFO_W+:`KSL_INFO_W] & table_fields(source);
  endfunction

  logic [`KSL_SRC_INT_N-1:0] enabled;

  always_comb begin
    for (int k = 0; k < `KSL_SRC_INT_N; k++) begin
      enabled[k] = code_of(react_i, `KSL_SRC_W'(k)) != `KSL_REACT_DISABLED;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Alarm handshake
  // ---------------------------------------------------------------------------
  a_alarm_hold :
  assert property (alarm_valid_i && !alarm_ack_o |=> alarm_valid_i && $stable(
      alarm_src_i
  ) && $stable(
      alarm_kind_i
  ));

  // ---------------------------------------------------------------------------
  // Fail-safe pair
  // ---------------------------------------------------------------------------
  a_fail_safe_sticky :
  assert property (fail_safe_active_o |=> fail_safe_active_o);

  a_fail_safe_frozen :
  assert property (fail_safe_active_o |-> fail_safe_o == 2'b00);

  a_frozen_flags_agree :
  assert property (frozen_a_reg |=> frozen_b_reg);

  a_frozen_flags_agree_b :
  assert property (frozen_b_reg |=> frozen_a_reg);

  a_frozen_pair_held :
  assert property (fail_safe_active_o |=> rail_reg == 2'b00);

  a_healthy_antiphase :
  assert property (!fail_safe_active_o |-> fail_safe_o == 2'b01 || fail_safe_o == 2'b10);

  a_healthy_toggles :
  assert property (!fail_safe_active_o ##1 !fail_safe_active_o |-> fail_safe_o == ~$past(
      fail_safe_o
  ));

  a_fail_safe_reaction :
  assert property (fail_safe_event |=> fail_safe_active_o);

  a_escalation_fixed :
  assert property (src_int_i[`KSL_SRC_ESCALATE] |=> fail_safe_active_o);

  // ---------------------------------------------------------------------------
  // Sticky status
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < `KSL_SRC_INT_N; k++) begin : g_sticky
    if (k <= `KSL_SRC_MODE && RAISED[k]) begin : g_defined
      a_sticky_set :
      assert property (src_int_i[k] |=> sticky_int_o[k]);
    end else if (k <= `KSL_SRC_MODE) begin : g_other_build
      a_other_build_quiet :
      assert property (!src_int_i[k] && !sticky_int_o[k]);
    end else begin : g_reserved
      a_reserved_quiet :
      assert property (!sticky_int_o[k] && !int_fire[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pulsed reactions
  // ---------------------------------------------------------------------------
  a_nmi_pulse :
  assert property (nmi_event |=> nmi_req_o);

  a_nmi_only_on_event :
  assert property (!nmi_event |=> !nmi_req_o);

  a_rollback_pulse :
  assert property (rollback_event |=> rollback_req_o);

  a_rollback_only_on_event :
  assert property (!rollback_event |=> !rollback_req_o);

  a_reset_req_level :
  assert property (reset_req_o && !reset_req_clear_i |=> reset_req_o);

  a_reset_req_reaction :
  assert property (reset_reaction |=> reset_req_o);

  // ---------------------------------------------------------------------------
  // Split mode: a rollback reaction is a reset request
  // ---------------------------------------------------------------------------
  a_split_rollback_to_reset :
  assert property (split_i && rollback_reaction |=> reset_req_o && !rollback_req_o);

  a_split_no_rollback :
  assert property (split_i && $past(split_i) |-> !rollback_req_o);

  a_lock_rollback_kept :
  assert property (!split_i && rollback_reaction |=> rollback_req_o);

  a_reset_req_cause :
  assert property (!reset_req_o ##1 reset_req_o |-> $past(
      reset_reaction
  ) || $past(
      split_i && rollback_reaction
  ));

  // ---------------------------------------------------------------------------
  // First and multiple fault
  // ---------------------------------------------------------------------------
  a_first_fault_capture :
  assert property (fire_any |=> ff_valid_o);

  a_first_fault_stable :
  assert property (ff_valid_o && !ff_clear_i |=> ff_valid_o && $stable(
      ff_src_o
  ) && $stable(
      ff_info_o
  ));

  a_first_fault_clear :
  assert property (ff_clear_i && !fire_any |=> !ff_valid_o && !multi_o);

  a_multiple_fault :
  assert property (ff_valid_o && !ff_clear_i && fire_any |=> multi_o);

  a_lowest_internal_wins :
  assert property (!ff_valid_o && int_act != '0 |=> ff_src_o == $past(lowest_index(int_act)));

  // Only the fields of the source table reach the information word
  a_info_fields :
  assert property (ff_valid_o && ff_src_o == `KSL_SRC_W'(`KSL_SRC_WATCHDOG) |-> ff_info_o == '0);

  a_info_table :
  assert property ((!ff_valid_o || ff_clear_i) && int_act != '0 |=>
      ff_info_o == $past(table_info(src_info_i, lowest_index(int_act))));

  a_info_alarm :
  assert property (ff_valid_o && ff_src_o >= `KSL_SRC_W'(`KSL_SRC_EXT_BASE) |-> ff_info_o == '0);

  a_alarm_source_number :
  assert property (!ff_valid_o && int_act == '0 && alarm_act |=>
      ff_src_o == `KSL_SRC_EXT_BASE + $past(
      alarm_src_i
  ));

  // ---------------------------------------------------------------------------
  // Disabled sources and external repeats
  // ---------------------------------------------------------------------------
  a_disabled_never_captured :
  assert property (fire_any && !(ff_valid_o && !ff_clear_i) |=> code_of(
      $past(react_i), ff_src_o
  ) != `KSL_REACT_DISABLED);

  a_disabled_internal_quiet :
  assert property ((int_fire & enabled) == '0 && !alarm_act |->
      !fire_any && !nmi_event && !rollback_event && !fail_safe_event);

  a_external_acts_on_rise :
  assert property (alarm_act |-> !sticky_ext_o[alarm_src_i]);

  a_external_rise_sets :
  assert property (alarm_act |=> sticky_ext_o[$past(alarm_src_i)]);

  a_external_disabled_quiet :
  assert property (alarm_hit && code_of(
      react_i, `KSL_SRC_W'(`KSL_SRC_EXT_BASE) + `KSL_SRC_W'(alarm_src_i)
  ) == `KSL_REACT_DISABLED |-> !alarm_act);

  a_external_repeat_quiet :
  assert property (alarm_hit && sticky_ext_o[alarm_src_i] |-> !alarm_act);

  a_external_sticky_any_code :
  assert property (alarm_hit |=> sticky_ext_o[$past(alarm_src_i)]);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_fail_safe :
  cover property (fail_safe_event);

  c_multi :
  cover property ($rose(multi_o));

  c_external_repeat :
  cover property (alarm_hit && sticky_ext_o[alarm_src_i]);

  c_disabled_fire :
  cover property (int_fire != '0 && int_act == '0);

endmodule

bind ksl_fault_collector ksl_fault_collector_sva #(.RAISED(RAISED)) u_ksl_fault_collector_sva (.*);
