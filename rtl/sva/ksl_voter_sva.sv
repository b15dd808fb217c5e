// =============================================================================
// ksl_voter_sva.sv : vote, reports, input queues and restore sequence
// =============================================================================

`include "ksl_defs.vh"

// =============================================================================
// Voter
// =============================================================================
module ksl_voter_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire [       `KSL_CO_W-1:0] copy0_i,
    input wire [       `KSL_CO_W-1:0] copy1_i,
    input wire [       `KSL_CO_W-1:0] copy2_i,
    input wire                        core_rst_n_i,
    input wire                        restore_busy_i,
    input wire                        restore_held_i,
    input wire                        restore_start_i,
    input wire                        sw_inj_valid_i,
    input wire                        st_inj_valid_i,
    input wire [`KSL_FIELD_IDX_W-1:0] st_inj_field_i,
    input wire [                 1:0] st_inj_copy_i,
    input wire                        st_hit_o,
    input wire [       `KSL_CO_W-1:0] vote_o,
    input wire                        rec_valid_o,
    input wire                        src_dis_o,
    input wire [     `KSL_INFO_W-1:0] src_dis_info_o,
    input wire                        src_nomaj_o,
    input wire [     `KSL_INFO_W-1:0] src_nomaj_info_o,
    input wire                        src_restore_dis_o
);

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Own delay lines and a field map taken bit by bit from the bundle layout,
  // apart from the design's realignment stages and field table.
  localparam integer WIDTH = `KSL_CO_W;
  localparam integer FIELD_N = `KSL_FIELD_N;

  function automatic [5:0] field_of_bit(input integer position);
    begin
      if (position >= `KSL_CO_HALT_ACK) field_of_bit = 6'd44;
      else if (position >= `KSL_CO_R_CAUSE) field_of_bit = 6'd43;
      else if (position >= `KSL_CO_R_TRAP) field_of_bit = 6'd42;
      else if (position >= `KSL_CO_R_CSR_DATA) field_of_bit = 6'd41;
      else if (position >= `KSL_CO_R_CSR_ADDR) field_of_bit = 6'd40;
      else if (position >= `KSL_CO_R_CSR_WE) field_of_bit = 6'd39;
      else if (position >= `KSL_CO_R_RD_DATA) field_of_bit = 6'd38;
      else if (position >= `KSL_CO_R_RD_ADDR) field_of_bit = 6'd37;
      else if (position >= `KSL_CO_R_INSN) field_of_bit = 6'd36;
      else if (position >= `KSL_CO_R_PC) field_of_bit = 6'd35;
      else if (position >= `KSL_CO_R_VALID) field_of_bit = 6'd34;
      else if (position >= `KSL_CO_D_RREADY) field_of_bit = 6'd33;
      else if (position >= `KSL_CO_D_ARPROT) field_of_bit = 6'd32;
      else if (position >= `KSL_CO_D_ARCACHE) field_of_bit = 6'd31;
      else if (position >= `KSL_CO_D_ARLOCK) field_of_bit = 6'd30;
      else if (position >= `KSL_CO_D_ARBURST) field_of_bit = 6'd29;
      else if (position >= `KSL_CO_D_ARSIZE) field_of_bit = 6'd28;
      else if (position >= `KSL_CO_D_ARLEN) field_of_bit = 6'd27;
      else if (position >= `KSL_CO_D_ARADDR) field_of_bit = 6'd26;
      else if (position >= `KSL_CO_D_ARID) field_of_bit = 6'd25;
      else if (position >= `KSL_CO_D_ARVALID) field_of_bit = 6'd24;
      else if (position >= `KSL_CO_D_BREADY) field_of_bit = 6'd23;
      else if (position >= `KSL_CO_D_WLAST) field_of_bit = 6'd22;
      else if (position >= `KSL_CO_D_WSTRB) field_of_bit = 6'd21;
      else if (position >= `KSL_CO_D_WDATA) field_of_bit = 6'd20;
      else if (position >= `KSL_CO_D_WVALID) field_of_bit = 6'd19;
      else if (position >= `KSL_CO_D_AWPROT) field_of_bit = 6'd18;
      else if (position >= `KSL_CO_D_AWCACHE) field_of_bit = 6'd17;
      else if (position >= `KSL_CO_D_AWLOCK) field_of_bit = 6'd16;
      else if (position >= `KSL_CO_D_AWBURST) field_of_bit = 6'd15;
      else if (position >= `KSL_CO_D_AWSIZE) field_of_bit = 6'd14;
      else if (position >= `KSL_CO_D_AWLEN) field_of_bit = 6'd13;
      else if (position >= `KSL_CO_D_AWADDR) field_of_bit = 6'd12;
      else if (position >= `KSL_CO_D_AWID) field_of_bit = 6'd11;
      else if (position >= `KSL_CO_D_AWVALID) field_of_bit = 6'd10;
      else if (position >= `KSL_CO_I_RREADY) field_of_bit = 6'd9;
      else if (position >= `KSL_CO_I_ARPROT) field_of_bit = 6'd8;
      else if (position >= `KSL_CO_I_ARCACHE) field_of_bit = 6'd7;
      else if (position >= `KSL_CO_I_ARLOCK) field_of_bit = 6'd6;
      else if (position >= `KSL_CO_I_ARBURST) field_of_bit = 6'd5;
      else if (position >= `KSL_CO_I_ARSIZE) field_of_bit = 6'd4;
      else if (position >= `KSL_CO_I_ARLEN) field_of_bit = 6'd3;
      else if (position >= `KSL_CO_I_ARADDR) field_of_bit = 6'd2;
      else if (position >= `KSL_CO_I_ARID) field_of_bit = 6'd1;
      else field_of_bit = 6'd0;
    end
  endfunction

  reg  [WIDTH-1:0] ref0_d1;
  reg  [WIDTH-1:0] ref0_d2;
  reg  [WIDTH-1:0] ref1_d1;
  reg  [      1:0] rst_hist;
  reg  [      2:0] warm;
  wire             frame_ok;

  always @(posedge clk) begin
    ref0_d1 <= copy0_i;
    ref0_d2 <= ref0_d1;
    ref1_d1 <= copy1_i;
    if (!rst_n) begin
      rst_hist <= 2'b00;
      warm     <= 3'd0;
    end else begin
      rst_hist <= {rst_hist[0], core_rst_n_i};
      if (warm != 3'd7) warm <= warm + 3'd1;
    end
  end

  assign frame_ok = rst_hist[1];

  // Per-field pair differences and the lone copy of each field
  reg     [FIELD_N-1:0] pair01;
  reg     [FIELD_N-1:0] pair12;
  reg     [FIELD_N-1:0] pair02;
  reg     [FIELD_N-1:0] lone;
  reg     [FIELD_N-1:0] three_way;
  reg                   any_lone;
  reg                   any_three;
  reg     [        5:0] lone_field;
  reg     [        1:0] lone_copy;
  reg     [        5:0] three_field;
  integer               position;
  integer               field;

  always @(*) begin
    pair01 = {FIELD_N{1'b0}};
    pair12 = {FIELD_N{1'b0}};
    pair02 = {FIELD_N{1'b0}};
    for (position = 0; position < WIDTH; position = position + 1) begin
      if (ref0_d2[position] != ref1_d1[position]) pair01[field_of_bit(position)] = 1'b1;
      if (ref1_d1[position] != copy2_i[position]) pair12[field_of_bit(position)] = 1'b1;
      if (ref0_d2[position] != copy2_i[position]) pair02[field_of_bit(position)] = 1'b1;
    end
    lone = (pair01 & pair02 & ~pair12) | (pair01 & pair12 & ~pair02) | (pair12 & pair02 & ~pair01);
    three_way = pair01 & pair12 & pair02;
    any_lone = 1'b0;
    any_three = 1'b0;
    lone_field = 6'd0;
    lone_copy = 2'd0;
    three_field = 6'd0;
    for (field = FIELD_N - 1; field >= 0; field = field - 1) begin
      if (lone[field]) begin
        any_lone   = 1'b1;
        lone_field = field[5:0];
        lone_copy  = !pair12[field] ? 2'd0 : (!pair02[field] ? 2'd1 : 2'd2);
      end
      if (three_way[field]) begin
        any_three   = 1'b1;
        three_field = field[5:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------
  // The vote is checked against the majority of the delayed copies. A
  // software injection flips copy 1 only, so wherever copies 0 and 2 agree
  // the vote must still equal them.
  wire [WIDTH-1:0] ref_vote;
  wire [WIDTH-1:0] agree02;

  assign ref_vote = (ref0_d2 & ref1_d1) | (ref1_d1 & copy2_i) | (ref0_d2 & copy2_i);
  assign agree02  = ~(ref0_d2 ^ copy2_i);

  a_vote_majority :
  assert property (@(posedge clk) disable iff (!rst_n)
    (warm >= 3'd2 && !sw_inj_valid_i) |-> vote_o == ref_vote)
  else $error("vote differs from the reference majority");

  a_vote_masks_injection :
  assert property (@(posedge clk) disable iff (!rst_n)
    (warm >= 3'd2) |-> ((vote_o ^ copy2_i) & agree02) == {WIDTH{1'b0}})
  else $error("vote departs from two agreeing copies");

  // ---------------------------------------------------------------------------
  // Reports, two cycles after the frame
  // ---------------------------------------------------------------------------
  wire frame_lone;
  wire frame_three;

  assign frame_lone  = warm >= 3'd2 && frame_ok && !sw_inj_valid_i && any_lone;
  assign frame_three = warm >= 3'd2 && frame_ok && !sw_inj_valid_i && any_three;

  a_dis_reported :
  assert property (@(posedge clk) disable iff (!rst_n) frame_lone |=> ##1 (src_dis_o || $past(
      restore_busy_i || restore_start_i
  )))
  else $error("disagreement not reported in T+2");

  a_dis_field :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_lone |=> ##1 (!(src_dis_o || src_restore_dis_o) ||
                        src_dis_info_o[9:0] == {$past(
      lone_copy, 2
  ), 2'b00, $past(
      lone_field, 2
  )}))
  else $error("disagreement reported with the wrong field or copy");

  a_dis_during_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_lone |=> ##1 (src_restore_dis_o || $past(
      !restore_held_i || restore_start_i
  )))
  else $error("disagreement during a restore not reported");

  a_dis_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (src_dis_o || src_restore_dis_o) |-> $past(
      (any_lone && frame_ok) || sw_inj_valid_i, 2
  ))
  else $error("disagreement reported without a lone copy");

  a_dis_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(src_dis_o && src_restore_dis_o))
  else $error("source 16 and 20 together");

  a_nomaj_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_three |=> ##1 (src_nomaj_o && src_nomaj_info_o[5:0] == $past(
      three_field, 2
  )))
  else $error("field without majority not reported");

  a_nomaj_cause :
  assert property (@(posedge clk) disable iff (!rst_n) src_nomaj_o |-> $past(
      (any_three && frame_ok) || sw_inj_valid_i, 2
  ))
  else $error("no-majority source without a three-way field");

  a_rec_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_o |-> $past(
      frame_ok && vote_o[`KSL_CO_R_VALID]
  ))
  else $error("retire record passed from a frame in reset");

  // ---------------------------------------------------------------------------
  // Self-test flag
  // ---------------------------------------------------------------------------
  wire    [WIDTH-1:0] low_bits_equal;
  reg                 st_low_equal;
  integer             low_position;

  assign low_bits_equal = ~(ref0_d2 ^ ref1_d1) & ~(ref1_d1 ^ copy2_i);

  // The flag follows the lowest bit of the chosen field. With that bit equal
  // in all three copies the injected copy stands alone.
  always @(*) begin
    st_low_equal = 1'b0;
    for (low_position = WIDTH - 1; low_position >= 0; low_position = low_position - 1) begin
      if (field_of_bit(low_position) == st_inj_field_i) st_low_equal = low_bits_equal[low_position];
    end
  end

  a_st_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (warm >= 3'd2 && st_inj_valid_i && !sw_inj_valid_i && st_inj_copy_i != 2'd3 &&
     st_inj_field_i < 6'd45 && st_low_equal) |=> st_hit_o)
  else $error("self-test injection not seen");

  a_st_hit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) st_hit_o |-> $past(st_inj_valid_i))
  else $error("self-test flag without an injection");

endmodule

bind ksl_voter ksl_voter_sva u_ksl_voter_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .copy0_i          (copy0_i),
    .copy1_i          (copy1_i),
    .copy2_i          (copy2_i),
    .core_rst_n_i     (core_rst_n_i),
    .restore_busy_i   (restore_busy_i),
    .restore_held_i   (restore_held_i),
    .restore_start_i  (restore_start_i),
    .sw_inj_valid_i   (sw_inj_valid_i),
    .st_inj_valid_i   (st_inj_valid_i),
    .st_inj_field_i   (st_inj_field_i),
    .st_inj_copy_i    (st_inj_copy_i),
    .st_hit_o         (st_hit_o),
    .vote_o           (vote_o),
    .rec_valid_o      (rec_valid_o),
    .src_dis_o        (src_dis_o),
    .src_dis_info_o   (src_dis_info_o),
    .src_nomaj_o      (src_nomaj_o),
    .src_nomaj_info_o (src_nomaj_info_o),
    .src_restore_dis_o(src_restore_dis_o)
);

// =============================================================================
// Input queues in front of the gate
// =============================================================================
module ksl_gate_skid_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        flush_i,
    input wire        hold_i,
    input wire        run_reg,
    input wire        lead_instr_arready_o,
    input wire        lead_data_awready_o,
    input wire        lead_data_wready_o,
    input wire        lead_data_arready_o,
    input wire        lead_data_bvalid_o,
    input wire        instr_take,
    input wire        ar_take,
    input wire        aw_take,
    input wire        w_take,
    input wire        write_start,
    input wire        write_end,
    input wire        aw_ends,
    input wire        w_ends,
    input wire [ 3:0] balance_reg,
    input wire [ 2:0] instr_count,
    input wire [ 3:0] order_count,
    input wire [ 2:0] aw_count,
    input wire [ 2:0] w_count,
    input wire [ 2:0] ar_count,
    input wire [ 2:0] aw_id_count,
    input wire        instr_pop,
    input wire        order_pop,
    input wire        g_instr_arvalid,
    input wire        g_instr_arready,
    input wire [31:0] g_instr_araddr,
    input wire        g_data_awvalid,
    input wire        g_data_wvalid,
    input wire        g_data_arvalid,
    input wire        g_data_awready,
    input wire        g_data_wready,
    input wire        g_data_arready,
    input wire [31:0] g_data_awaddr,
    input wire [31:0] g_data_wdata,
    input wire [31:0] g_data_araddr
);

  localparam [2:0] DEPTH = 3'd4;
  localparam [3:0] ORDER_DEPTH = 4'd8;

  // Readies given to core 0 in the last two cycles, own copy
  reg [1:0] instr_given;
  reg [1:0] ar_given;
  reg [1:0] aw_given;
  reg [1:0] w_given;

  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      instr_given <= 2'b00;
      ar_given    <= 2'b00;
      aw_given    <= 2'b00;
      w_given     <= 2'b00;
    end else begin
      instr_given <= {instr_given[0], lead_instr_arready_o};
      ar_given    <= {ar_given[0], lead_data_arready_o};
      aw_given    <= {aw_given[0], lead_data_awready_o};
      w_given     <= {w_given[0], lead_data_wready_o};
    end
  end

  // Queue bounds
  a_instr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) instr_count <= DEPTH)
  else $error("instruction queue overflow");

  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_DEPTH)
  else $error("data order queue overflow");

  a_channel_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_count <= DEPTH && aw_count <= DEPTH && w_count <= DEPTH)
  else $error("data channel queue overflow");

  a_instr_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    instr_take |-> (instr_count < DEPTH || instr_pop))
  else $error("instruction request pushed into a full queue");

  a_order_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_start || ar_take) |->
      ({1'b0, order_count} + write_start + ar_take) <= ({1'b0, ORDER_DEPTH} + order_pop))
  else $error("data request pushed into a full order queue");

  a_channel_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, aw_count} <= order_count && {1'b0, w_count} <= order_count &&
      {1'b0, ar_count} <= order_count)
  else $error("channel queue holds a request without an order entry");

  a_balance_range :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      balance_reg
  ) <= 4 && $signed(
      balance_reg
  ) >= -4)
  else $error("write halves out of balance");

  a_id_queue :
  assert property (@(posedge clk) disable iff (!rst_n) aw_id_count == ($signed(
      balance_reg
  ) > 0 ? balance_reg[2:0] : 3'd0))
  else $error("waiting AW IDs do not match the write balance");

  // Space for every ready given, whatever arrives
  a_instr_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    lead_instr_arready_o |-> ({1'b0, instr_count} + instr_given[0] + instr_given[1]) < 4'd4)
  else $error("instruction ready given without backing space");

  a_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lead_data_arready_o |-> ({1'b0, ar_count} + ar_given[0] + ar_given[1]) < 4'd4) and
    (lead_data_awready_o |-> ({1'b0, aw_count} + aw_given[0] + aw_given[1]) < 4'd4) and
    (lead_data_wready_o |-> ({1'b0, w_count} + w_given[0] + w_given[1]) < 4'd4))
  else $error("data ready given without backing space");

  // Room in every queue is answered with a ready, so the queues never set
  // the rate of the port. A new data request is offered on all three
  // channels together.
  wire data_room = (({1'b0, ar_count} + ar_given[0] + ar_given[1]) < 4'd4) &&
      (({1'b0, aw_count} + aw_given[0] + aw_given[1]) < 4'd4) &&
      (({1'b0, w_count} + w_given[0] + w_given[1]) < 4'd4);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (run_reg && !hold_i) |->
      (data_room == lead_data_arready_o) &&
      (!data_room || (lead_data_awready_o && lead_data_wready_o)) &&
      ((({1'b0, instr_count} + instr_given[0] + instr_given[1]) < 4'd4) == lead_instr_arready_o))
  else $error("ready withheld with room in its queue");

  a_start_backed :
  assert property (@(posedge clk) disable iff (!rst_n) (write_start || ar_take) |-> ar_given[1])
  else $error("data request started on a second-half ready");

  a_instr_push_backed :
  assert property (@(posedge clk) disable iff (!rst_n) instr_take |-> instr_given[1])
  else $error("instruction request taken without a ready two cycles before");

  a_data_push_backed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ar_take |-> ar_given[1]) and (aw_take |-> aw_given[1]) and (w_take |-> w_given[1]))
  else $error("data request taken without a ready two cycles before");

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_ends && w_ends))
  else $error("two writes completed in one frame");

  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i) write_end |=> lead_data_bvalid_o)
  else $error("completed write without a posted response");

  a_response_backed :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i) lead_data_bvalid_o |-> $past(
      write_end
  ))
  else $error("posted response without a completed write");

  // Readies come from a register, so they fall from the first edge that
  // samples rst_n low
  a_ready_hold :
  assert property (@(posedge clk)
    (hold_i || !run_reg) |->
      !(lead_instr_arready_o || lead_data_arready_o || lead_data_awready_o || lead_data_wready_o))
  else $error("ready toward core 0 while held or in reset");

  a_ready_reset :
  assert property (@(posedge clk)
    !rst_n |=>
      !(lead_instr_arready_o || lead_data_arready_o || lead_data_awready_o || lead_data_wready_o))
  else $error("ready toward core 0 after an edge in reset");

  // Gate side handshakes
  a_instr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (g_instr_arvalid && !g_instr_arready) |=> (g_instr_arvalid && $stable(
      g_instr_araddr
  )))
  else $error("instruction request dropped or changed before its handshake");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (g_data_arvalid && !g_data_arready) |=> (g_data_arvalid && $stable(
      g_data_araddr
  )))
  else $error("data read dropped or changed before its handshake");

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (g_data_awvalid && !(g_data_awready && g_data_wready)) |=>
      (g_data_awvalid && $stable(
      g_data_awaddr
  ) && $stable(
      g_data_wdata
  )))
  else $error("write dropped or changed before its handshake");

  a_write_together :
  assert property (@(posedge clk) g_data_awvalid == g_data_wvalid)
  else $error("AW and W shown apart to the gate");

  a_one_data_channel :
  assert property (@(posedge clk) !(g_data_awvalid && g_data_arvalid))
  else $error("read and write shown together to the gate");

endmodule

bind ksl_gate_skid ksl_gate_skid_sva u_ksl_gate_skid_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .flush_i             (flush_i),
    .hold_i              (hold_i),
    .run_reg             (run_reg),
    .lead_instr_arready_o(lead_instr_arready_o),
    .lead_data_awready_o (lead_data_awready_o),
    .lead_data_wready_o  (lead_data_wready_o),
    .lead_data_arready_o (lead_data_arready_o),
    .lead_data_bvalid_o  (lead_data_bvalid_o),
    .instr_take          (instr_take),
    .ar_take             (ar_take),
    .aw_take             (aw_take),
    .w_take              (w_take),
    .write_start         (write_start),
    .write_end           (write_end),
    .aw_ends             (aw_ends),
    .w_ends              (w_ends),
    .balance_reg         (balance_reg),
    .instr_count         (instr_count),
    .order_count         (order_count),
    .aw_count            (aw_count),
    .w_count             (w_count),
    .ar_count            (ar_count),
    .aw_id_count         (aw_id_count),
    .instr_pop           (instr_valid & g_instr_arready),
    .order_pop           (order_pop),
    .g_instr_arvalid     (g_instr_arvalid),
    .g_instr_arready     (g_instr_arready),
    .g_instr_araddr      (g_instr_araddr),
    .g_data_awvalid      (g_data_awvalid),
    .g_data_wvalid       (g_data_wvalid),
    .g_data_arvalid      (g_data_arvalid),
    .g_data_awready      (g_data_awready),
    .g_data_wready       (g_data_wready),
    .g_data_arready      (g_data_arready),
    .g_data_awaddr       (g_data_awaddr),
    .g_data_wdata        (g_data_wdata),
    .g_data_araddr       (g_data_araddr)
);

// =============================================================================
// Restore sequence
// =============================================================================
module ksl_voter_restore_sva (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   dis_i,
    input wire                   nomaj_i,
    input wire                   restore_dis_i,
    input wire                   react_restore_i,
    input wire                   sw_restore_i,
    input wire                   rb_enable_i,
    input wire                   rs_ue_i,
    input wire                   vote_halt_ack_i,
    input wire                   skid_empty_i,
    input wire [ `KSL_SEQ_W-1:0] next_seq_i,
    input wire [ `KSL_SEQ_W-1:0] commit_mem_count_i,
    input wire                   drain_done_i,
    input wire                   halt_ack0_i,
    input wire                   halt_ack1_i,
    input wire                   halt_ack2_i,
    input wire                   rs_valid_i,
    input wire                   rs_last_i,
    input wire                   rs_start_o,
    input wire                   freeze_o,
    input wire                   commit_enable_o,
    input wire                   resume_o,
    input wire                   busy_o,
    input wire                   held_o,
    input wire                   core_rst_o,
    input wire                   halt_req_o,
    input wire                   reg_we_o,
    input wire                   csr_we_o,
    input wire                   pc_we_o,
    input wire                   start_o,
    input wire                   src_escalate_o,
    input wire [`KSL_INFO_W-1:0] src_escalate_info_o,
    input wire                   src_halt_tmo_o,
    input wire [           15:0] rb_count_o
);

  wire acks_all;
  wire trigger;

  assign acks_all = halt_ack0_i & halt_ack1_i & halt_ack2_i;
  assign trigger  = dis_i | nomaj_i | react_restore_i | sw_restore_i;

  // Stream and pc seen since the restore step began
  reg stream_ended;
  reg pc_seen;
  reg failed;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_ended <= 1'b0;
      pc_seen      <= 1'b0;
      failed       <= 1'b0;
    end else begin
      if (rs_start_o) stream_ended <= 1'b0;
      else if (rs_valid_i && rs_last_i && held_o) stream_ended <= 1'b1;
      if (rs_start_o) pc_seen <= 1'b0;
      else if (pc_we_o) pc_seen <= 1'b1;
      if (src_escalate_o) failed <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Start and escalation from idle
  // ---------------------------------------------------------------------------
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!busy_o && rb_enable_i && trigger) |-> start_o ##1 busy_o)
  else $error("trigger did not start a restore");

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!busy_o && rb_enable_i && trigger && (rb_count_o != 16'hFFFF)) |=> rb_count_o == $past(
      rb_count_o
  ) + 16'd1)
  else $error("restore start not counted");

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!busy_o && !rb_enable_i && !nomaj_i && !rs_ue_i) |=> !busy_o)
  else $error("restore started while disabled");

  a_disabled_nomaj :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!busy_o && !rb_enable_i && nomaj_i) |=> src_escalate_o && busy_o && core_rst_o
                                             && (rb_count_o == $past(rb_count_o)))
  else $error("no majority with restore disabled did not escalate");

  a_disabled_nomaj_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!busy_o && !rb_enable_i && nomaj_i && !rs_ue_i) |=> src_escalate_info_o == {
      $past(rb_count_o), 12'd0, 4'd6
  })
  else $error("no majority with restore disabled escalated with another cause or count");

  a_escalate_disabled_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (src_escalate_o && (src_escalate_info_o[3:0] == 4'd6)) |-> $past(
      !busy_o && !rb_enable_i && nomaj_i
  ))
  else $error("cause 6 without a field with no majority in idle with restore disabled");

  a_escalate_info :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_escalate_o |-> (src_escalate_info_o[31:16] == rb_count_o) && (src_escalate_info_o[15:4] == 12'd0)
                    && (src_escalate_info_o[3:0] inside {4'd1, 4'd2, 4'd3, 4'd5, 4'd6}))
  else $error("escalation information word malformed");

  a_busy_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      busy_o
  ) |-> $past(
      (rb_enable_i && trigger) || nomaj_i || rs_ue_i
  ))
  else $error("restore or escalation without a trigger");

  // A disagreement in the restore step restarts, and so does a halt
  // time-out. No other trigger starts a restore while one runs.
  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy_o && start_o && !(held_o && restore_dis_i)) |=> src_halt_tmo_o)
  else $error("a trigger during a restore started a new one");

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  a_quiesce_point :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      freeze_o
  ) && !core_rst_o) |-> $past(
      vote_halt_ack_i && skid_empty_i && next_seq_i == commit_mem_count_i
  ))
  else $error("freeze before the quiesce point");

  a_halt_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o |-> halt_req_o)
  else $error("halt request low during a restore");

  a_reset_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_rst_o |-> (freeze_o && halt_req_o && !commit_enable_o))
  else $error("core reset without freeze and halt request");

  a_commit_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_o |-> !commit_enable_o)
  else $error("commit enabled while frozen");

  a_stream_start :
  assert property (@(posedge clk) disable iff (!rst_n) rs_start_o |-> $past(acks_all))
  else $error("restore stream started before all halt acknowledges");

  a_writes_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reg_we_o || csr_we_o || pc_we_o) |-> (busy_o && !core_rst_o))
  else $error("restore write outside the restore step");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({reg_we_o, csr_we_o, pc_we_o}))
  else $error("two restore writes in one cycle");

  a_resume_ready :
  assert property (@(posedge clk) disable iff (!rst_n) resume_o |-> $past(
      stream_ended && pc_seen && drain_done_i && acks_all && held_o
  ))
  else $error("resume before the restore was complete");

  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) resume_o |=> !resume_o)
  else $error("resume longer than one cycle");

  a_fail_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    failed |-> (core_rst_o && halt_req_o && !resume_o))
  else $error("cores released after an escalation");

endmodule

bind ksl_voter_restore ksl_voter_restore_sva u_ksl_voter_restore_sva (.*);
