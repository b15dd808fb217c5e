// =============================================================================
// ksl_fault_collector.v : fault reactions, capture, watchdog, fail-safe pair
// =============================================================================

`include "ksl_defs.vh"

module ksl_fault_collector #(
    // internal sources that the build raises
    parameter [`KSL_SRC_INT_N-1:0] RAISED = {`KSL_SRC_INT_N{1'b1}}
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // internal sources, one-cycle pulses, with information words
    input  wire [            `KSL_SRC_INT_N-1:0] src_int_i,
    input  wire [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] src_info_i,
    // alarm network root
    input  wire                                  alarm_valid_i,
    output wire                                  alarm_ack_o,
    input  wire [                           6:0] alarm_src_i,
    input  wire [                           1:0] alarm_kind_i,
    output wire                                  loopback_valid_o,
    output wire [                           6:0] loopback_src_o,
    // configuration
    input  wire [   `KSL_SRC_N*`KSL_REACT_W-1:0] react_i,
    input  wire                                  wdg_en_i,
    input  wire [                          31:0] wdg_open_i,
    input  wire [                          31:0] wdg_close_i,
    input  wire                                  wdg_service_i,
    input  wire                                  wdg_bad_i,
    input  wire                                  ff_clear_i,
    input  wire                                  reset_req_clear_i,
    input  wire [            `KSL_SRC_INT_N-1:0] w1c_int_i,
    input  wire [              `KSL_ALARM_N-1:0] w1c_ext_i,
    // reactions
    output wire                                  irq_fault_o,
    output wire                                  nmi_req_o,
    output wire                                  rollback_req_o,
    output wire                                  reset_req_o,
    output wire [                           1:0] fail_safe_o,
    // status
    output wire                                  fail_safe_active_o,
    output wire                                  ff_valid_o,
    output wire [                `KSL_SRC_W-1:0] ff_src_o,
    output wire [               `KSL_INFO_W-1:0] ff_info_o,
    output wire                                  multi_o,
    output wire [            `KSL_SRC_INT_N-1:0] sticky_int_o,
    output wire [              `KSL_ALARM_N-1:0] sticky_ext_o,
    // split-lock mode in force
    input  wire                                  split_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer INT_N = `KSL_SRC_INT_N;
  localparam integer ALARM_N = `KSL_ALARM_N;
  localparam integer REACT_W = `KSL_REACT_W;
  localparam integer INFO_W = `KSL_INFO_W;
  localparam integer SRC_W = `KSL_SRC_W;

  localparam [1:0] KIND_ALARM = `KSL_ALM_KIND_ALARM;
  localparam [1:0] KIND_LOOPBACK = `KSL_ALM_KIND_LOOPBACK;
  localparam [1:0] KIND_LEVEL = `KSL_ALM_KIND_LEVEL;

  localparam [1:0] RAIL_RESET = 2'b01;
  localparam [1:0] RAIL_FROZEN = 2'b00;

  // Information bits that each internal source defines. The rest read 0.
  function [INFO_W-1:0] info_bits;
    input integer source;
    begin
      case (source)
        `KSL_SRC_MISMATCH:  info_bits = 32'h0000_00FF;
        `KSL_SRC_ESCALATE:  info_bits = 32'hFFFF_000F;
        `KSL_SRC_DEPARTURE: info_bits = 32'h000F_FFFF;
        `KSL_SRC_ECC_CE:    info_bits = 32'h0000_00FF;
        `KSL_SRC_ECC_UE:    info_bits = 32'h0000_00FF;
        `KSL_SRC_CSR_UNSH:  info_bits = 32'h0000_0FFF;
        `KSL_SRC_WR_BUSERR: info_bits = 32'hFFFF_FFFF;
        `KSL_SRC_PROTOCOL:  info_bits = 32'hFFFF_FFFF;
        `KSL_SRC_CFG_INTEG: info_bits = 32'h0000_003F;
        `KSL_SRC_DEAD_LINK: info_bits = 32'h0000_001F;
        `KSL_SRC_SELFTEST:  info_bits = 32'h0000_7FFF;
        `KSL_SRC_VOTE_DIS:  info_bits = 32'h0000_033F;
        `KSL_SRC_VOTE_UE:   info_bits = 32'h0000_003F;
        `KSL_SRC_ALARM_PAR: info_bits = 32'h0000_03FF;
        `KSL_SRC_VOTE_RST:  info_bits = 32'h0000_033F;
        `KSL_SRC_MODE:      info_bits = 32'h0000_0007;
        default:            info_bits = 32'h0000_0000;
      endcase
    end
  endfunction

  // ===========================================================================
  // Reaction classes
  // ===========================================================================
  // Codes 6 and 7 act as fail-safe, and escalation always takes fail-safe,
  // even with code 0.
  wire [  INT_N-1:0] int_enabled;
  wire [  INT_N-1:0] int_is_irq;
  wire [  INT_N-1:0] int_is_nmi;
  wire [  INT_N-1:0] int_is_rollback;
  wire [  INT_N-1:0] int_is_reset;
  wire [  INT_N-1:0] int_is_fail_safe;
  wire [ALARM_N-1:0] ext_is_irq;
  wire [REACT_W-1:0] ext_react        [0:ALARM_N-1];

  genvar gi;
  generate
    for (gi = 0; gi < INT_N; gi = gi + 1) begin : g_int_class
      wire [REACT_W-1:0] react;
      if (gi == `KSL_SRC_ESCALATE) begin : g_fixed
        // The stored setting of this source is readable but has no effect.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [REACT_W-1:0] ignored_setting = react_i[gi*REACT_W+:REACT_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign react = `KSL_REACT_FAILSAFE;
      end else begin : g_configured
        assign react = react_i[gi*REACT_W+:REACT_W];
      end
      assign int_enabled[gi]      = (react != `KSL_REACT_DISABLED);
      assign int_is_irq[gi]       = (react == `KSL_REACT_IRQ);
      assign int_is_nmi[gi]       = (react == `KSL_REACT_NMI);
      assign int_is_rollback[gi]  = (react == `KSL_REACT_ROLLBACK);
      assign int_is_reset[gi]     = (react == `KSL_REACT_RESET);
      assign int_is_fail_safe[gi] = (react >= `KSL_REACT_FAILSAFE);
    end

    for (gi = 0; gi < ALARM_N; gi = gi + 1) begin : g_ext_class
      assign ext_react[gi]  = react_i[(INT_N+gi)*REACT_W+:REACT_W];
      assign ext_is_irq[gi] = (ext_react[gi] == `KSL_REACT_IRQ);
    end
  endgenerate

  // ===========================================================================
  // Alarm packets
  // ===========================================================================
  // The root is acknowledged from a register so that nothing is accepted
  // while the collector is in reset.
  reg [INT_N-1:0] sticky_int_reg;
  reg [ALARM_N-1:0] sticky_ext_reg;
  reg alarm_ack_reg;
  reg loopback_valid_reg;
  reg [6:0] loopback_src_reg;

  // A level report is an alarm of its source. Every alarm sets the sticky
  // bit, but only one that finds the bit clear acts, and only when enabled.
  wire alarm_take = alarm_valid_i & alarm_ack_reg;
  wire alarm_hit = alarm_take & ((alarm_kind_i == KIND_ALARM) | (alarm_kind_i == KIND_LEVEL));
  // One decode of the source number serves the sticky bits and both
  // selections below.
  wire [ALARM_N-1:0] alarm_select;

  generate
    for (gi = 0; gi < ALARM_N; gi = gi + 1) begin : g_ext_fire
      assign alarm_select[gi] = (alarm_src_i == gi);
    end
  endgenerate

  reg [REACT_W-1:0] alarm_react;

  integer source;
  always @(*) begin
    alarm_react = {REACT_W{1'b0}};
    for (source = 0; source < ALARM_N; source = source + 1) begin
      alarm_react = alarm_react | ({REACT_W{alarm_select[source]}} & ext_react[source]);
    end
  end

  wire [ALARM_N-1:0] ext_fire = {ALARM_N{alarm_hit}} & alarm_select;
  wire alarm_sticky = |(sticky_ext_reg & alarm_select);
  wire alarm_new = alarm_hit & ~alarm_sticky;
  wire alarm_act = alarm_new & (alarm_react != `KSL_REACT_DISABLED);

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_ack_reg      <= 1'b0;
      loopback_valid_reg <= 1'b0;
    end else begin
      alarm_ack_reg      <= 1'b1;
      loopback_valid_reg <= alarm_take & (alarm_kind_i == KIND_LOOPBACK);
    end
  end

  // Payload only, read together with its valid
  always @(posedge clk) begin
    loopback_src_reg <= alarm_src_i;
  end

  assign alarm_ack_o      = alarm_ack_reg;
  assign loopback_valid_o = loopback_valid_reg;
  assign loopback_src_o   = loopback_src_reg;

  // ===========================================================================
  // Windowed watchdog
  // ===========================================================================
  // The counter holds the cycles since the last service and is held at zero
  // while the watchdog is disabled. A missed window restarts it, so every
  // further missed window raises the source again.
  reg  [31:0] wdg_count_reg;
  reg         wdg_fault_reg;

  // A service is checked against the open limit and any other cycle against
  // the close limit, so one comparator serves both.
  wire [31:0] wdg_limit = wdg_service_i ? wdg_open_i : wdg_close_i;
  wire        wdg_below = (wdg_count_reg < wdg_limit);
  wire        wdg_early = wdg_service_i & wdg_below;
  wire        wdg_missed = ~wdg_service_i & ~wdg_below;
  wire        wdg_restart = wdg_service_i | wdg_missed;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdg_count_reg <= 32'd0;
      wdg_fault_reg <= 1'b0;
    end else if (!wdg_en_i) begin
      wdg_count_reg <= 32'd0;
      wdg_fault_reg <= 1'b0;
    end else begin
      wdg_count_reg <= wdg_restart ? 32'd1 : wdg_count_reg + 32'd1;
      wdg_fault_reg <= wdg_early | wdg_missed | wdg_bad_i;
    end
  end

  // ===========================================================================
  // Source pulses of this cycle
  // ===========================================================================
  // Reserved sources and those of another build are never raised, so they
  // get no sticky bit or decode.
  localparam [INT_N-1:0] WATCHDOG_BIT = {{(INT_N - 1) {1'b0}}, 1'b1} << `KSL_SRC_WATCHDOG;
  localparam [INT_N-1:0] DEFINED = RAISED & ({INT_N{1'b1}} >> (INT_N - `KSL_SRC_MODE - 1));

  wire [INT_N-1:0] int_fire = (src_int_i & DEFINED) | ({INT_N{wdg_fault_reg}} & WATCHDOG_BIT);
  wire [INFO_W-1:0] int_info[0:INT_N-1];

  generate
    for (gi = 0; gi < INT_N; gi = gi + 1) begin : g_info
      assign int_info[gi] = src_info_i[gi*INFO_W+:INFO_W] & info_bits(gi);
    end
  endgenerate

  // Sources that take a reaction and count for the first fault
  wire [INT_N-1:0] int_act = int_fire & int_enabled;
  wire int_any = |int_act;
  wire fire_any = int_any | alarm_act;

  // ===========================================================================
  // Reactions
  // ===========================================================================
  reg irq_reg;
  reg nmi_reg;
  reg rollback_reg;
  reg reset_req_reg;

  wire [INT_N-1:0] sticky_int_next = (sticky_int_reg & ~w1c_int_i & DEFINED) | int_fire;
  wire [ALARM_N-1:0] sticky_ext_next = (sticky_ext_reg & ~w1c_ext_i) | ext_fire;

  // The next sticky bits already hold the alarm of this cycle and the W1C,
  // so the interrupt term needs no reaction code from the selection.
  wire irq_next = |(sticky_int_next & int_is_irq) | |(sticky_ext_next & ext_is_irq);
  // Every class below implies an enabled source, so the terms take the
  // pulses without the enable.
  wire nmi_event = |(int_fire & int_is_nmi) | (alarm_new & (alarm_react == `KSL_REACT_NMI));
  wire rollback_reaction = |(int_fire & int_is_rollback) |
      (alarm_new & (alarm_react == `KSL_REACT_ROLLBACK));
  wire reset_reaction = |(int_fire & int_is_reset) | (alarm_new & (alarm_react == `KSL_REACT_RESET));

  // Split mode has no partner to roll back with, so a rollback reaction
  // becomes a reset request.
  wire rollback_event = rollback_reaction & ~split_i;
  wire reset_event = reset_reaction | (rollback_reaction & split_i);
  wire fail_safe_event = |(int_fire & int_is_fail_safe) |
      (alarm_new & (alarm_react >= `KSL_REACT_FAILSAFE));

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_int_reg <= {INT_N{1'b0}};
      sticky_ext_reg <= {ALARM_N{1'b0}};
      irq_reg        <= 1'b0;
      nmi_reg        <= 1'b0;
      rollback_reg   <= 1'b0;
      reset_req_reg  <= 1'b0;
    end else begin
      sticky_int_reg <= sticky_int_next;
      sticky_ext_reg <= sticky_ext_next;
      irq_reg        <= irq_next;
      nmi_reg        <= nmi_event;
      rollback_reg   <= rollback_event;
      reset_req_reg  <= (reset_req_reg & ~reset_req_clear_i) | reset_event;
    end
  end

  assign sticky_int_o   = sticky_int_reg;
  assign sticky_ext_o   = sticky_ext_reg;
  assign irq_fault_o    = irq_reg;
  assign nmi_req_o      = nmi_reg;
  assign rollback_req_o = rollback_reg;
  assign reset_req_o    = reset_req_reg;

  // ===========================================================================
  // First and multiple fault
  // ===========================================================================
  // Internal sources number below every alarm and at most one alarm arrives
  // per cycle, so only the internal vector needs a priority pick.
  reg     [ SRC_W-1:0] ff_src_reg;
  reg     [INFO_W-1:0] ff_info_reg;
  reg                  ff_valid_reg;
  reg                  multi_reg;

  reg     [ INT_N-1:0] int_below;
  wire    [ INT_N-1:0] int_lowest = int_act & ~int_below;

  integer              i;
  reg     [ SRC_W-1:0] int_lowest_src;
  reg     [INFO_W-1:0] int_lowest_info;

  always @(*) begin
    int_below[0] = 1'b0;
    for (i = 1; i < INT_N; i = i + 1) begin
      int_below[i] = int_below[i-1] | int_act[i-1];
    end
  end

  always @(*) begin
    int_lowest_src  = {SRC_W{1'b0}};
    int_lowest_info = {INFO_W{1'b0}};
    for (i = 0; i < INT_N; i = i + 1) begin
      int_lowest_src  = int_lowest_src | ({SRC_W{int_lowest[i]}} & i[SRC_W-1:0]);
      int_lowest_info = int_lowest_info | ({INFO_W{int_lowest[i]}} & int_info[i]);
    end
  end

  wire [SRC_W-1:0] alarm_src_number = `KSL_SRC_EXT_BASE + {{(SRC_W - 7) {1'b0}}, alarm_src_i};
  wire ff_held = ff_valid_reg & ~ff_clear_i;
  wire ff_capture = fire_any & ~ff_held;
  wire several = |(int_act & ~int_lowest) | (int_any & alarm_act);

  always @(posedge clk) begin
    if (!rst_n) begin
      ff_valid_reg <= 1'b0;
      multi_reg    <= 1'b0;
    end else begin
      ff_valid_reg <= ff_held | fire_any;
      multi_reg    <= (multi_reg & ~ff_clear_i) | (fire_any & ff_held) | several;
    end
  end

  // Capture bank, loaded only at a capture and in reset
  wire capture_clk;

  ksl_clock_gate u_capture_gate (
      .clk_i(clk),
      .en_i (ff_capture | ~rst_n),
      .clk_o(capture_clk)
  );

  // The information word of an alarm is 0, and so is int_lowest_info when no
  // internal source acts.
  always @(posedge capture_clk) begin
    if (!rst_n) begin
      ff_src_reg  <= {SRC_W{1'b0}};
      ff_info_reg <= {INFO_W{1'b0}};
    end else begin
      ff_src_reg  <= int_any ? int_lowest_src : alarm_src_number;
      ff_info_reg <= int_lowest_info;
    end
  end

  assign ff_valid_o = ff_valid_reg;
  assign ff_src_o   = ff_src_reg;
  assign ff_info_o  = ff_info_reg;
  assign multi_o    = multi_reg;

  // ===========================================================================
  // Dual-rail fail-safe output
  // ===========================================================================
  // Two frozen flags each force 00 and re-arm one another, and a pair that
  // stops alternating freezes as well, so one upset flop can neither thaw
  // the output nor leave it stuck in a healthy-looking state.
  reg        frozen_a_reg;
  reg        frozen_b_reg;
  reg  [1:0] rail_reg;

  wire       frozen = frozen_a_reg | frozen_b_reg;
  wire       rail_broken = (rail_reg[0] == rail_reg[1]);
  wire       freeze_next = frozen | fail_safe_event | rail_broken;

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_a_reg <= 1'b0;
      frozen_b_reg <= 1'b0;
      rail_reg     <= RAIL_RESET;
    end else begin
      frozen_a_reg <= freeze_next;
      frozen_b_reg <= freeze_next;
      rail_reg     <= frozen ? RAIL_FROZEN : {rail_reg[0], rail_reg[1]};
    end
  end

  assign fail_safe_o        = rail_reg & {2{~frozen}};
  assign fail_safe_active_o = frozen;

endmodule
