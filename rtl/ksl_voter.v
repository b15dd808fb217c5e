// =============================================================================
// ksl_voter.v : realign and vote the three core copies
// =============================================================================

`include "ksl_defs.vh"

module ksl_voter (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [       `KSL_CO_W-1:0] copy0_i,
    input  wire [       `KSL_CO_W-1:0] copy1_i,
    input  wire [       `KSL_CO_W-1:0] copy2_i,
    input  wire                        core_rst_n_i,
    input  wire                        restore_busy_i,
    input  wire                        restore_held_i,
    input  wire                        restore_start_i,
    input  wire                        sw_inj_valid_i,
    input  wire [`KSL_FIELD_IDX_W-1:0] sw_inj_field_i,
    input  wire                        st_inj_valid_i,
    input  wire [`KSL_FIELD_IDX_W-1:0] st_inj_field_i,
    input  wire [                 1:0] st_inj_copy_i,
    output reg                         st_hit_o,
    output wire [  `KSL_ST_IDLE_W-1:0] st_idle_o,
    output wire [       `KSL_CO_W-1:0] vote_o,
    output wire                        instr_bad_o,
    output wire                        data_ar_bad_o,
    output wire                        data_wr_bad_o,
    output reg  [      `KSL_REC_W-1:0] rec_o,
    output reg                         rec_valid_o,
    output reg                         rec_checked_o,
    output reg                         rec_pc_eq_o,
    output reg                         halt_ack_o,
    output reg                         src_dis_o,
    output wire [     `KSL_INFO_W-1:0] src_dis_info_o,
    output reg                         src_nomaj_o,
    output wire [     `KSL_INFO_W-1:0] src_nomaj_info_o,
    output reg                         src_restore_dis_o,
    output wire [     `KSL_INFO_W-1:0] src_restore_dis_info_o,
    output wire [                31:0] vote_status_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer WIDTH = `KSL_CO_W;
  localparam integer FIELD_N = `KSL_FIELD_N;
  localparam integer IDX_W = `KSL_FIELD_IDX_W;
  localparam integer TREE_N = 64;
  localparam integer TREE_LEVELS = 6;
  localparam integer ENC_W = IDX_W + 2;

  // ---------------------------------------------------------------------------
  // Field table
  // ---------------------------------------------------------------------------
  `include "ksl_field_lsb.vh"

  // Lowest flagged field as {any, copy, index}. A balanced tree of two-input
  // merges, lower index winning, keeps the depth at six levels.
  function [ENC_W:0] encode_lowest;
    input [FIELD_N-1:0] flag;
    input [2*FIELD_N-1:0] copy;
    reg     [      TREE_N-1:0] any_level;
    reg     [TREE_N*ENC_W-1:0] code_level;
    reg     [      TREE_N-1:0] any_next;
    reg     [TREE_N*ENC_W-1:0] code_next;
    reg     [       IDX_W-1:0] index_value;
    integer                    level;
    integer                    node;
    begin
      any_level  = {TREE_N{1'b0}};
      code_level = {TREE_N * ENC_W{1'b0}};
      for (node = 0; node < FIELD_N; node = node + 1) begin
        index_value = node[IDX_W-1:0];
        any_level[node] = flag[node];
        code_level[node*ENC_W+:ENC_W] = flag[node] ? {copy[2*node+:2], index_value} : {ENC_W{1'b0}};
      end

      for (level = 0; level < TREE_LEVELS; level = level + 1) begin
        any_next  = {TREE_N{1'b0}};
        code_next = {TREE_N * ENC_W{1'b0}};
        for (node = 0; node < TREE_N / 2; node = node + 1) begin
          any_next[node] = any_level[2*node] | any_level[2*node+1];
          code_next[node*ENC_W+:ENC_W] = any_level[2*node]
                                       ? code_level[(2*node)*ENC_W+:ENC_W]
                                       : code_level[(2*node+1)*ENC_W+:ENC_W];
        end
        any_level  = any_next;
        code_level = code_next;
      end

      encode_lowest = {any_level[0], code_level[ENC_W-1:0]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Realignment to the frame of copy 2
  // ---------------------------------------------------------------------------
  // Copy 0 passes a true stage and an inverted stage, copy 1 one true stage,
  // so the two realigned copies are held in opposite polarity and a common
  // upset of both stage banks cannot turn them the same way.
  reg [WIDTH-1:0] copy0_true_reg;
  reg [WIDTH-1:0] copy0_inv_reg;
  reg [WIDTH-1:0] copy1_true_reg;

  always @(posedge clk) begin
    copy0_true_reg <= copy0_i;
    copy0_inv_reg  <= ~copy0_true_reg;
    copy1_true_reg <= copy1_i;
  end

  // ---------------------------------------------------------------------------
  // Frame validity
  // ---------------------------------------------------------------------------
  // The frame of cycle T holds what copy 0 presented in T-2, so it is voted
  // for reports only when copy 0 was out of its reset two cycles ago.
  reg  [1:0] rst_hist_reg;
  wire       frame_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_hist_reg <= 2'b00;
    end else begin
      rst_hist_reg <= {rst_hist_reg[0], core_rst_n_i};
    end
  end

  assign frame_ok = rst_hist_reg[1];

  // ---------------------------------------------------------------------------
  // Injection masks
  // ---------------------------------------------------------------------------
  // A software injection flips the lowest bit of a field of copy 1 for the
  // vote and the compare alike. A self-test injection reaches only the pair
  // compares of the lowest bit, so the vote never sees it.
  reg     [WIDTH-1:0] sw_flip;
  reg     [WIDTH-1:0] st_flip;
  integer             flip_field;

  always @(*) begin
    sw_flip = {WIDTH{1'b0}};
    st_flip = {WIDTH{1'b0}};
    for (flip_field = 0; flip_field < FIELD_N; flip_field = flip_field + 1) begin
      sw_flip[field_lsb(flip_field)] = sw_inj_valid_i & (sw_inj_field_i == flip_field[IDX_W-1:0]);
      st_flip[field_lsb(flip_field)] = st_inj_valid_i & (st_inj_field_i == flip_field[IDX_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Vote, frame T
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] value0;
  wire [WIDTH-1:0] value1;
  wire [WIDTH-1:0] value2;

  assign value0 = ~copy0_inv_reg;
  assign value1 = copy1_true_reg ^ sw_flip;
  assign value2 = copy2_i;
  assign vote_o = (value0 & value1) | (value1 & value2) | (value0 & value2);

  // ---------------------------------------------------------------------------
  // Pair compares, frame T
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] bit_diff01;
  wire [WIDTH-1:0] bit_diff12;
  wire [WIDTH-1:0] bit_diff02;
  wire [WIDTH-1:0] test_diff01;
  wire [WIDTH-1:0] test_diff12;
  wire [WIDTH-1:0] test_diff02;
  wire             st_copy0;
  wire             st_copy1;
  wire             st_copy2;

  assign bit_diff01  = ~(copy0_inv_reg ^ copy1_true_reg) ^ sw_flip;
  assign bit_diff12  = copy1_true_reg ^ copy2_i ^ sw_flip;
  assign bit_diff02  = ~(copy0_inv_reg ^ copy2_i);

  assign st_copy0    = (st_inj_copy_i == 2'd0);
  assign st_copy1    = (st_inj_copy_i == 2'd1);
  assign st_copy2    = (st_inj_copy_i == 2'd2);

  assign test_diff01 = bit_diff01 ^ (st_flip & {WIDTH{st_copy0 | st_copy1}});
  assign test_diff12 = bit_diff12 ^ (st_flip & {WIDTH{st_copy1 | st_copy2}});
  assign test_diff02 = bit_diff02 ^ (st_flip & {WIDTH{st_copy0 | st_copy2}});

  wire [FIELD_N-1:0] diff01;
  wire [FIELD_N-1:0] diff12;
  wire [FIELD_N-1:0] diff02;
  wire [FIELD_N-1:0] no_majority;
  wire [FIELD_N-1:0] st_field_hit;

  genvar field;
  generate
    for (field = 0; field < FIELD_N; field = field + 1) begin : g_field
      localparam integer LSB = field_lsb(field);
      localparam integer FIELD_W = field_lsb(field + 1) - field_lsb(field);
      localparam [IDX_W-1:0] INDEX = field;

      wire low01;
      wire low12;
      wire low02;
      wire select;

      assign diff01[field] = |bit_diff01[LSB+:FIELD_W];
      assign diff12[field] = |bit_diff12[LSB+:FIELD_W];
      assign diff02[field] = |bit_diff02[LSB+:FIELD_W];
      assign no_majority[field] = diff01[field] & diff12[field] & diff02[field];

      // The injected copy must stand alone on the lowest bit
      assign low01 = test_diff01[LSB];
      assign low12 = test_diff12[LSB];
      assign low02 = test_diff02[LSB];
      assign select = st_inj_valid_i & (st_inj_field_i == INDEX);
      assign st_field_hit[field] = select & ((st_copy0 & low01 & low02 & ~low12) |
                                             (st_copy1 & low01 & low12 & ~low02) |
                                             (st_copy2 & low12 & low02 & ~low01));
    end
  endgenerate

  // Requests without a majority never reach the gate
  assign instr_bad_o = |no_majority[`KSL_FLD_I_FIRST+8:`KSL_FLD_I_FIRST+1];
  assign data_wr_bad_o = (|no_majority[`KSL_FLD_AW_FIRST+8:`KSL_FLD_AW_FIRST+1]) |
                         (|no_majority[`KSL_FLD_W_FIRST+3:`KSL_FLD_W_FIRST+1]);
  assign data_ar_bad_o = |no_majority[`KSL_FLD_AR_FIRST+8:`KSL_FLD_AR_FIRST+1];

  // Valids, readies and single-bit fields always have a majority
  wire unused_majority = &{1'b0, no_majority[`KSL_FLD_HALT_ACK], no_majority[`KSL_FLD_R_FIRST],
      no_majority[`KSL_FLD_AR_FIRST+9:`KSL_FLD_AR_FIRST+9], no_majority[`KSL_FLD_AR_FIRST],
      no_majority[`KSL_FLD_W_FIRST+4], no_majority[`KSL_FLD_W_FIRST],
      no_majority[`KSL_FLD_AW_FIRST], no_majority[`KSL_FLD_I_FIRST+9], no_majority[`KSL_FLD_I_FIRST]};

  // Idle channels of this frame, valid low in all three copies
  assign st_idle_o[`KSL_ST_IDLE_INSTR]   = ~value0[`KSL_CO_I_ARVALID] & ~value1[`KSL_CO_I_ARVALID] &
                                           ~value2[`KSL_CO_I_ARVALID];
  assign st_idle_o[`KSL_ST_IDLE_DATA_AW] = ~value0[`KSL_CO_D_AWVALID] & ~value1[`KSL_CO_D_AWVALID] &
                                           ~value2[`KSL_CO_D_AWVALID];
  assign st_idle_o[`KSL_ST_IDLE_DATA_W]  = ~value0[`KSL_CO_D_WVALID] & ~value1[`KSL_CO_D_WVALID] &
                                           ~value2[`KSL_CO_D_WVALID];
  assign st_idle_o[`KSL_ST_IDLE_DATA_AR] = ~value0[`KSL_CO_D_ARVALID] & ~value1[`KSL_CO_D_ARVALID] &
                                           ~value2[`KSL_CO_D_ARVALID];
  assign st_idle_o[`KSL_ST_IDLE_RETIRE]  = ~value0[`KSL_CO_R_VALID] & ~value1[`KSL_CO_R_VALID] &
                                           ~value2[`KSL_CO_R_VALID];
  assign st_idle_o[`KSL_ST_IDLE_RESTORE] = ~value0[`KSL_CO_HALT_ACK] & ~value1[`KSL_CO_HALT_ACK] &
                                           ~value2[`KSL_CO_HALT_ACK];

  // ---------------------------------------------------------------------------
  // Frame registers, seen in T+1
  // ---------------------------------------------------------------------------
  reg [FIELD_N-1:0] diff01_reg;
  reg [FIELD_N-1:0] diff12_reg;
  reg [FIELD_N-1:0] diff02_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff01_reg    <= {FIELD_N{1'b0}};
      diff12_reg    <= {FIELD_N{1'b0}};
      diff02_reg    <= {FIELD_N{1'b0}};
      rec_valid_o   <= 1'b0;
      rec_checked_o <= 1'b0;
      rec_pc_eq_o   <= 1'b0;
      halt_ack_o    <= 1'b0;
      st_hit_o      <= 1'b0;
    end else begin
      diff01_reg <= diff01 & {FIELD_N{frame_ok}};
      diff12_reg <= diff12 & {FIELD_N{frame_ok}};
      diff02_reg <= diff02 & {FIELD_N{frame_ok}};
      rec_valid_o <= vote_o[`KSL_CO_R_VALID] & frame_ok;
      rec_checked_o <= vote_o[`KSL_CO_R_VALID] & frame_ok &
                       ~(|no_majority[`KSL_FLD_R_FIRST+9:`KSL_FLD_R_FIRST+1]);
      rec_pc_eq_o <= vote_o[`KSL_CO_R_VALID] & frame_ok & ~no_majority[`KSL_FLD_R_FIRST+1];
      halt_ack_o <= vote_o[`KSL_CO_HALT_ACK] & frame_ok;
      st_hit_o <= |st_field_hit;
    end
  end

  always @(posedge clk) begin
    rec_o <= vote_o[`KSL_CO_HALT_ACK-1:`KSL_CO_R_VALID];
  end

  // ---------------------------------------------------------------------------
  // Disagreement and no majority, encoded in T+1
  // ---------------------------------------------------------------------------
  // The copy that stands alone is the one whose two pair compares differ
  // while the third pair agrees.
  wire    [  FIELD_N-1:0] alone0;
  wire    [  FIELD_N-1:0] alone1;
  wire    [  FIELD_N-1:0] alone2;
  wire    [  FIELD_N-1:0] disagree;
  wire    [  FIELD_N-1:0] three_way;
  reg     [2*FIELD_N-1:0] alone_copy;
  wire    [      ENC_W:0] dis_code;
  wire    [      ENC_W:0] nomaj_code;
  integer                 copy_field;

  assign alone0    = diff01_reg & diff02_reg & ~diff12_reg;
  assign alone1    = diff01_reg & diff12_reg & ~diff02_reg;
  assign alone2    = diff12_reg & diff02_reg & ~diff01_reg;
  assign disagree  = alone0 | alone1 | alone2;
  assign three_way = diff01_reg & diff12_reg & diff02_reg;

  always @(*) begin
    for (copy_field = 0; copy_field < FIELD_N; copy_field = copy_field + 1) begin
      alone_copy[2*copy_field]   = alone1[copy_field];
      alone_copy[2*copy_field+1] = alone2[copy_field];
    end
  end

  assign dis_code   = encode_lowest(disagree, alone_copy);
  assign nomaj_code = encode_lowest(three_way, {2 * FIELD_N{1'b0}});

  // ---------------------------------------------------------------------------
  // Collector sources, seen in T+2
  // ---------------------------------------------------------------------------
  reg  [IDX_W-1:0] dis_field_reg;
  reg  [      1:0] dis_copy_reg;
  reg  [IDX_W-1:0] nomaj_field_reg;
  reg  [IDX_W-1:0] last_field_reg;
  reg  [      1:0] last_copy_reg;
  reg  [     15:0] dis_count_reg;
  wire             report;

  assign report = src_dis_o | src_restore_dis_o;

  // A restore counts as running from the cycle in which its trigger is
  // taken. The next frame is encoded in that cycle, before busy or the restart
  // shows, and would report the same fault a second time.
  always @(posedge clk) begin
    if (!rst_n) begin
      src_dis_o         <= 1'b0;
      src_restore_dis_o <= 1'b0;
      src_nomaj_o       <= 1'b0;
      dis_field_reg     <= {IDX_W{1'b0}};
      dis_copy_reg      <= 2'd0;
      nomaj_field_reg   <= {IDX_W{1'b0}};
      last_field_reg    <= {IDX_W{1'b0}};
      last_copy_reg     <= 2'd0;
      dis_count_reg     <= 16'd0;
    end else begin
      src_dis_o         <= dis_code[ENC_W] & ~restore_busy_i & ~restore_start_i;
      src_restore_dis_o <= dis_code[ENC_W] & restore_held_i & ~restore_start_i;
      src_nomaj_o       <= nomaj_code[ENC_W];
      dis_field_reg     <= dis_code[IDX_W-1:0];
      dis_copy_reg      <= dis_code[ENC_W-1:IDX_W];
      nomaj_field_reg   <= nomaj_code[IDX_W-1:0];

      if (report) begin
        last_field_reg <= dis_field_reg;
        last_copy_reg  <= dis_copy_reg;
      end
      if (report && dis_count_reg != 16'hFFFF) begin
        dis_count_reg <= dis_count_reg + 16'd1;
      end
    end
  end

  assign src_dis_info_o         = {{(`KSL_INFO_W - 10) {1'b0}}, dis_copy_reg, 2'b00, dis_field_reg};
  assign src_restore_dis_info_o = src_dis_info_o;
  assign src_nomaj_info_o       = {{(`KSL_INFO_W - IDX_W) {1'b0}}, nomaj_field_reg};
  assign vote_status_o          = {dis_count_reg, 6'd0, last_copy_reg, 2'b00, last_field_reg};

endmodule
