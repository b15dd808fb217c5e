// =============================================================================
// ksl_shadow_commit.v : commit of the checked retire stream
// =============================================================================

`include "ksl_defs.vh"
`include "ksl_seq.vh"

module ksl_shadow_commit #(
    parameter [31:0] NMI_VECTOR   = 32'h0000_0100,
    parameter [31:0] RESET_VECTOR = 32'h0000_0000
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // checked retire stream
    input  wire [      `KSL_REC_W-1:0] rec_i,
    input  wire                        rec_valid_i,
    input  wire                        rec_checked_i,
    input  wire                        rec_pc_eq_i,
    input  wire                        diff_any_i,
    input  wire                        mm_valid_i,
    // sequencer
    input  wire                        freeze_i,
    input  wire                        commit_enable_i,
    // gate
    input  wire [      `KSL_SEQ_W-1:0] next_seq_i,
    input  wire [  `KSL_ERR_VEC_W-1:0] load_err_vec_i,
    input  wire                        replay_active_i,
    input  wire [      `KSL_SEQ_W-1:0] replay_seq_i,
    output wire                        store_checked_o,
    output wire [      `KSL_SEQ_W-1:0] commit_mem_count_o,
    // fan-out
    output wire                        nmi_taken_o,
    // head write to the SRAM port
    output wire                        hw_valid_o,
    input  wire                        hw_ready_i,
    output wire [`KSL_SRAM_ADDR_W-1:0] hw_word_o,
    output wire [     `KSL_DATA_W-1:0] hw_data_o,
    input  wire [ `KSL_ECC_CODE_W-1:0] hw_code_i,
    output wire                        rq_high_o,
    output wire                        rq_sealed_o,
    // restore values
    output wire [ `KSL_ECC_CODE_W-1:0] pc_code_o,
    output wire [                 3:0] mstatus_o,
    // protected register errors: pc, count, mtvec, mstatus
    output wire [                 3:0] flop_ce_o,
    output wire [                 3:0] flop_ue_o,
    // collector sources
    output wire                        src_wq_ovf_o,
    output wire                        src_csr_unsh_o,
    output wire [     `KSL_INFO_W-1:0] src_csr_unsh_info_o,
    // status
    output wire [     `KSL_ADDR_W-1:0] commit_pc_o,
    output wire [                31:0] commit_count_o
);

  `KSL_SEQ_FUNCTIONS

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // Record queue depth: the watermark, the records already retired by core 0
  // when the throttle reaches it, and the records a core may retire after its
  // last instruction beat.
  localparam integer RQ_MARK = 2;
  localparam integer RQ_PIPE = 3;
  localparam integer RQ_DEPTH = RQ_MARK + RQ_PIPE + `KSL_RETIRE_AHEAD;
  localparam integer RQ_IDX_W = 4;
  localparam integer RQ_CNT_W = 4;
  localparam integer RQ_LAST = RQ_DEPTH - 1;

  localparam integer SEQ_W = `KSL_SEQ_W;
  localparam integer CODE_W = `KSL_ECC_CODE_W;
  localparam integer DATA_W = `KSL_DATA_W;
  localparam integer WORD_W = `KSL_SRAM_ADDR_W;

  // Record fields, relative to the valid bit
  localparam integer R_PC = `KSL_CO_R_PC - `KSL_CO_R_VALID;
  localparam integer R_INSN = `KSL_CO_R_INSN - `KSL_CO_R_VALID;
  localparam integer R_RD_ADDR = `KSL_CO_R_RD_ADDR - `KSL_CO_R_VALID;
  localparam integer R_RD_DATA = `KSL_CO_R_RD_DATA - `KSL_CO_R_VALID;
  localparam integer R_CSR_WE = `KSL_CO_R_CSR_WE - `KSL_CO_R_VALID;
  localparam integer R_CSR_ADDR = `KSL_CO_R_CSR_ADDR - `KSL_CO_R_VALID;
  localparam integer R_CSR_DATA = `KSL_CO_R_CSR_DATA - `KSL_CO_R_VALID;
  localparam integer R_TRAP = `KSL_CO_R_TRAP - `KSL_CO_R_VALID;
  localparam integer R_CAUSE = `KSL_CO_R_CAUSE - `KSL_CO_R_VALID;

  // Record kinds. Bit 3 marks a trap entry.
  localparam integer KIND_W = 4;
  localparam integer KIND_TRAP_BIT = 3;
  localparam [KIND_W-1:0] KIND_PLAIN = 4'd0;
  localparam [KIND_W-1:0] KIND_LOAD = 4'd1;
  localparam [KIND_W-1:0] KIND_STORE = 4'd2;
  localparam [KIND_W-1:0] KIND_WFI = 4'd3;
  localparam [KIND_W-1:0] KIND_MRET = 4'd4;
  localparam [KIND_W-1:0] KIND_HALT = 4'd5;
  localparam [KIND_W-1:0] KIND_TRAP = 4'd8;
  localparam [KIND_W-1:0] KIND_NMI = 4'd9;
  localparam [KIND_W-1:0] KIND_LOAD_FAULT = 4'd10;

  // CSR write codes: a table index, an unshadowed CSR or none
  localparam [3:0] CSR_LAST_IDX = 4'd8;
  localparam [3:0] CSR_UNSH = 4'd14;
  localparam [3:0] CSR_NONE = 4'd15;

  // Table indices with side effects in the protected registers
  localparam [3:0] CSR_IDX_MSTATUS = 4'd0;
  localparam [3:0] CSR_IDX_MTVEC = 4'd2;

  // Trap-entry words
  localparam [WORD_W-1:0] WORD_MEPC = `KSL_SRAM_CSR_BASE + 6'd4;
  localparam [WORD_W-1:0] WORD_MCAUSE = `KSL_SRAM_CSR_BASE + 6'd5;
  localparam [WORD_W-1:0] WORD_MTVAL = `KSL_SRAM_CSR_BASE + 6'd6;

  // mstatus reset: MPP = 3, MPIE = 0, MIE = 0, with its check bits
  localparam [3:0] MSTATUS_RESET = 4'b1100;
  localparam [6:0] MSTATUS_RESET_CHECK = 7'h60;

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  wire [`KSL_ADDR_W-1:0] rec_pc = rec_i[R_PC+:`KSL_ADDR_W];
  wire [31:0] rec_insn = rec_i[R_INSN+:32];
  wire [`KSL_REG_ADDR_W-1:0] rec_rd = rec_i[R_RD_ADDR+:`KSL_REG_ADDR_W];
  wire [DATA_W-1:0] rec_rd_data = rec_i[R_RD_DATA+:DATA_W];
  wire rec_csr_we = rec_i[R_CSR_WE];
  wire [`KSL_CSR_ADDR_W-1:0] rec_csr_addr = rec_i[R_CSR_ADDR+:`KSL_CSR_ADDR_W];
  wire [DATA_W-1:0] rec_csr_data = rec_i[R_CSR_DATA+:DATA_W];
  wire rec_trap = rec_i[R_TRAP];
  wire [`KSL_CAUSE_W-1:0] rec_cause = rec_i[R_CAUSE+:`KSL_CAUSE_W];

  // ---------------------------------------------------------------------------
  // Record decode
  // ---------------------------------------------------------------------------
  wire rec_halt = rec_trap & (rec_cause == `KSL_CAUSE_HALT);
  wire rec_entry = rec_trap & ~rec_halt;

  // RV32I loads and stores, and c.lw, c.sw, c.lwsp, c.swsp
  wire insn_full = (rec_insn[1:0] == 2'b11);
  wire insn_c_q0 = (rec_insn[1:0] == 2'b00);
  wire insn_c_q2 = (rec_insn[1:0] == 2'b10);
  wire insn_c_word = (rec_insn[15:13] == 3'b010);
  wire insn_c_store = (rec_insn[15:13] == 3'b110);
  wire insn_c_mem = insn_c_q0 | insn_c_q2;
  wire insn_load = insn_full ? (rec_insn[6:0] == 7'b0000011) : (insn_c_mem & insn_c_word);
  wire insn_store = insn_full ? (rec_insn[6:0] == 7'b0100011) : (insn_c_mem & insn_c_store);

  wire rec_store = ~rec_trap & insn_store;
  wire rec_wfi = ~rec_trap & (rec_insn == `KSL_INSN_WFI);

  reg [KIND_W-1:0] rec_kind;

  always @(*) begin
    if (rec_halt) begin
      rec_kind = KIND_HALT;
    end else if (rec_entry && rec_cause == `KSL_CAUSE_NMI) begin
      rec_kind = KIND_NMI;
    end else if (rec_entry && rec_cause == `KSL_CAUSE_LOAD_ACC) begin
      rec_kind = KIND_LOAD_FAULT;
    end else if (rec_entry) begin
      rec_kind = KIND_TRAP;
    end else if (insn_load) begin
      rec_kind = KIND_LOAD;
    end else if (insn_store) begin
      rec_kind = KIND_STORE;
    end else if (rec_wfi) begin
      rec_kind = KIND_WFI;
    end else if (rec_insn == `KSL_INSN_MRET) begin
      rec_kind = KIND_MRET;
    end else begin
      rec_kind = KIND_PLAIN;
    end
  end

  // Shadowed CSR table
  reg [3:0] rec_csr_idx;
  reg rec_csr_hit;

  always @(*) begin
    rec_csr_hit = 1'b1;
    case (rec_csr_addr)
      `KSL_CSR_MSTATUS:  rec_csr_idx = 4'd0;
      `KSL_CSR_MIE:      rec_csr_idx = 4'd1;
      `KSL_CSR_MTVEC:    rec_csr_idx = 4'd2;
      `KSL_CSR_MSCRATCH: rec_csr_idx = 4'd3;
      `KSL_CSR_MEPC:     rec_csr_idx = 4'd4;
      `KSL_CSR_MCAUSE:   rec_csr_idx = 4'd5;
      `KSL_CSR_MTVAL:    rec_csr_idx = 4'd6;
      `KSL_CSR_MIRQEN0:  rec_csr_idx = 4'd7;
      `KSL_CSR_MIRQEN1:  rec_csr_idx = 4'd8;
      default: begin
        rec_csr_idx = 4'd0;
        rec_csr_hit = 1'b0;
      end
    endcase
  end

  wire rec_csr_unsh = ~rec_trap & rec_csr_we & ~rec_csr_hit;
  wire [3:0] rec_csr_code = rec_entry ? {1'b1, rec_pc[2:0]} :
                            (rec_trap | ~rec_csr_we) ? CSR_NONE :
                            rec_csr_hit ? rec_csr_idx : CSR_UNSH;

  // A trap or halt record never writes a register. A trap entry keeps pc
  // bits 7 to 3 in the rd field, and a halt record keeps x0.
  wire [`KSL_REG_ADDR_W-1:0] rec_rd_store = rec_entry ? rec_pc[7:3] :
                                            rec_trap ? {`KSL_REG_ADDR_W{1'b0}} : rec_rd;

  // The gate counts these against its write entries, commit or not.
  assign store_checked_o = rec_valid_i & rec_checked_i & rec_store;

  // ---------------------------------------------------------------------------
  // Commit stop
  // ---------------------------------------------------------------------------
  reg stop_reg;

  wire hold = stop_reg | diff_any_i | mm_valid_i | freeze_i | ~commit_enable_i;
  wire accept = ~hold & rec_valid_i & rec_checked_i;
  wire unchecked = commit_enable_i & rec_valid_i & ~rec_checked_i;

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  // Checked records wait here for their next pc and, for a store, for the
  // gate to accept its write. A record is sealed at the seal pointer, which
  // reads only its kind and next-equal bit, and applied from the head, which
  // writes its SRAM words and updates the protected registers. Sealed
  // records sit between the head and the seal pointer. Payloads carry no
  // reset.
  // A trap entry keeps its own pc for mepc in the rd, register-data and CSR
  // code fields, around its cause. An unshadowed CSR write keeps the CSR
  // address in the CSR-data field.
  // The pc field of a wfi holds its own pc, and that of any other record
  // the pc of the record after it, written when that record arrives.
  wire [`KSL_ADDR_W-1:0] q_pc[0:RQ_DEPTH-1];
  wire [`KSL_REG_ADDR_W-1:0] q_rd[0:RQ_DEPTH-1];
  wire [DATA_W-1:0] q_rd_data[0:RQ_DEPTH-1];
  wire [3:0] q_csr_code[0:RQ_DEPTH-1];
  wire [DATA_W-1:0] q_csr_data[0:RQ_DEPTH-1];
  wire [KIND_W-1:0] q_kind[0:RQ_DEPTH-1];
  wire q_next_eq[0:RQ_DEPTH-1];

  reg [RQ_IDX_W-1:0] rq_head_reg;
  reg [RQ_IDX_W-1:0] rq_seal_reg;
  reg [RQ_IDX_W-1:0] rq_tail_reg;
  reg [RQ_CNT_W-1:0] rq_open_reg;
  reg [RQ_CNT_W-1:0] rq_sealed_reg;
  reg rq_last_self_reg;

  // Open and sealed records make up the fill.
  wire [RQ_CNT_W-1:0] rq_count = rq_open_reg + rq_sealed_reg;
  wire rq_full = (rq_count == RQ_DEPTH[RQ_CNT_W-1:0]);
  wire rq_head_last = (rq_head_reg == RQ_LAST[RQ_IDX_W-1:0]);
  wire rq_seal_last = (rq_seal_reg == RQ_LAST[RQ_IDX_W-1:0]);
  wire rq_tail_last = (rq_tail_reg == RQ_LAST[RQ_IDX_W-1:0]);
  wire push = accept & ~rq_full;
  wire overflow = accept & rq_full;

  wire [RQ_IDX_W-1:0] head_next_idx = rq_head_last ? {RQ_IDX_W{1'b0}} : rq_head_reg + 1'b1;
  wire [RQ_IDX_W-1:0] seal_next_idx = rq_seal_last ? {RQ_IDX_W{1'b0}} : rq_seal_reg + 1'b1;

  // Trap entries and wfi confirm their own next pc.
  wire rec_self = rec_entry | rec_wfi;

  // ---------------------------------------------------------------------------
  // Seal decision
  // ---------------------------------------------------------------------------
  reg [SEQ_W-1:0] mem_count_reg;

  wire seal_valid = (rq_open_reg != {RQ_CNT_W{1'b0}});
  wire next_in_queue = (rq_open_reg > {{(RQ_CNT_W - 1) {1'b0}}, 1'b1});
  wire [KIND_W-1:0] seal_kind = q_kind[rq_seal_reg];

  wire seal_trap = seal_kind[KIND_TRAP_BIT];
  wire seal_halt = (seal_kind == KIND_HALT);
  wire seal_wfi = (seal_kind == KIND_WFI);
  wire seal_store = (seal_kind == KIND_STORE);
  wire seal_load = (seal_kind == KIND_LOAD);
  wire seal_nmi = (seal_kind == KIND_NMI);
  wire seal_load_fault = (seal_kind == KIND_LOAD_FAULT);

  // The arriving record confirms the last open record in the same cycle.
  wire next_confirms = next_in_queue ? q_next_eq[rq_seal_reg] : (push & rec_pc_eq_i);

  // A store's own number is the committed count; it must be older than the
  // gate's next number, so its write sits in the hold buffer.
  wire store_taken = ksl_seq_older(mem_count_reg, next_seq_i);

  // During replay a store at or after the replay entry waits until the log
  // has taken its re-executed write, so that the entry never leaves the log
  // while the gate can still release the write. The replay position is
  // registered to keep the log's entry multiplexer off the seal path. The
  // copy lags by one cycle. Within a replay the pointer only moves forward,
  // and a new replay starts at a resume, when no record is open, so the lag
  // can only hold a store one cycle longer.
  reg replay_active_reg;
  reg [SEQ_W-1:0] replay_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_active_reg <= 1'b0;
    end else begin
      replay_active_reg <= replay_active_i;
    end
    replay_seq_reg <= replay_seq_i;
  end

  wire store_logged = replay_active_reg & ~ksl_seq_older(mem_count_reg, replay_seq_reg);
  wire store_ready = store_taken & ~store_logged;

  wire confirmed = seal_trap | seal_wfi | next_confirms;

  // Sealing waits neither for the SRAM port nor for the head. A sealed
  // record is committed and is applied from the head whatever happens after
  // it.
  wire seal = seal_valid & ~hold & ~seal_halt & confirmed & (~seal_store | store_ready);

  // A halt record has confirmed its predecessor already. It passes the seal
  // pointer and the head without any update.
  wire pass = seal_valid & ~hold & seal_halt;

  wire advance = seal | pass;

  wire load_fault = seal_load_fault & load_err_vec_i[mem_count_reg[3:0]];
  wire mem_commit = seal_store | seal_load | load_fault;

  // ---------------------------------------------------------------------------
  // Head fields
  // ---------------------------------------------------------------------------
  wire drain_valid = (rq_sealed_reg != {RQ_CNT_W{1'b0}});
  wire [KIND_W-1:0] head_kind = q_kind[rq_head_reg];
  wire [`KSL_ADDR_W-1:0] head_pc_field = q_pc[rq_head_reg];
  wire [`KSL_REG_ADDR_W-1:0] head_rd = q_rd[rq_head_reg];
  wire [DATA_W-1:0] head_rd_data = q_rd_data[rq_head_reg];
  wire [3:0] head_csr_code = q_csr_code[rq_head_reg];
  wire [DATA_W-1:0] head_csr_data = q_csr_data[rq_head_reg];
  wire [`KSL_CAUSE_W-1:0] head_cause = head_rd_data[`KSL_CAUSE_W-1:0];
  wire [`KSL_CSR_ADDR_W-1:0] head_csr_addr = head_csr_data[`KSL_CSR_ADDR_W-1:0];
  wire [`KSL_ADDR_W-1:0] head_mepc = {
    head_rd_data[DATA_W-1:`KSL_CAUSE_W], head_rd, head_csr_code[2:0]
  };

  wire head_trap = head_kind[KIND_TRAP_BIT];
  wire head_halt = (head_kind == KIND_HALT);
  wire head_wfi = (head_kind == KIND_WFI);
  wire head_mret = (head_kind == KIND_MRET);
  wire head_nmi = (head_kind == KIND_NMI);

  // ---------------------------------------------------------------------------
  // Protected registers
  // ---------------------------------------------------------------------------
  reg [CODE_W-1:0] pc_code_reg;
  reg [CODE_W-1:0] count_code_reg;
  reg [CODE_W-1:0] mtvec_code_reg;
  reg [3:0] mstatus_data_reg;
  reg [6:0] mstatus_check_reg;
  reg [3:0] ue_seen_reg;
  reg vector_valid_reg;

  // One decoder serves the count and the mtvec copy. It takes mtvec while a
  // trap entry at the head waits for its vector, and in every other cycle
  // without a sealed record, because no record can leave the head in those
  // cycles. The select is registered, predicted from the next queue state,
  // so that the head multiplexer stays off the count's decode, increment and
  // encode.
  reg flop_phase_reg;
  reg check_mtvec_reg;

  wire check_mtvec = check_mtvec_reg;

  wire [DATA_W-1:0] flop_value;
  wire [CODE_W-1:0] flop_fixed;
  wire flop_ce;
  wire flop_ue_found;

  ksl_secded_dec u_flop_dec (
      .code_i(check_mtvec ? mtvec_code_reg : count_code_reg),
      .data_o(flop_value),
      .code_o(flop_fixed),
      .ce_o  (flop_ce),
      .ue_o  (flop_ue_found)
  );

  wire [DATA_W-1:0] count_value = flop_value;
  wire [DATA_W-1:0] mtvec_value = flop_value;
  wire count_ce = ~check_mtvec & flop_ce;
  wire count_ue = ~check_mtvec & flop_ue_found;
  wire mtvec_ce = check_mtvec & flop_ce;
  wire mtvec_ue = check_mtvec & flop_ue_found;

  // Only the four low data bits of the mstatus code are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] mstatus_value;
  wire [CODE_W-1:0] mstatus_fixed;
  wire [CODE_W-1:0] mstatus_code_new;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mstatus_ce;
  wire mstatus_ue;

  // mstatus keeps four data bits; the upper data bits are constant zero.
  ksl_secded_dec #(
      .USED_W(4)
  ) u_mstatus_dec (
      .code_i({mstatus_check_reg, 28'd0, mstatus_data_reg}),
      .data_o(mstatus_value),
      .code_o(mstatus_fixed),
      .ce_o  (mstatus_ce),
      .ue_o  (mstatus_ue)
  );

  wire mstatus_mie = mstatus_value[0];
  wire mstatus_mpie = mstatus_value[1];
  wire [3:0] mstatus_bits = mstatus_value[3:0];

  // ---------------------------------------------------------------------------
  // Trap vector
  // ---------------------------------------------------------------------------
  // The vector of the trap entry at the head is registered before the
  // record leaves the head, which keeps the mtvec correction and the add
  // off the pc encode path. Every older record has updated mtvec by then.
  reg [`KSL_ADDR_W-1:0] vector_reg;

  wire [`KSL_ADDR_W-1:0] trap_base = {mtvec_value[31:2], 2'b00};
  wire trap_vectored = (mtvec_value[1:0] == 2'b01) & head_cause[7];
  wire [`KSL_ADDR_W-1:0] trap_offset = trap_vectored ? {23'd0, head_cause[6:0], 2'b00} :
                                       {`KSL_ADDR_W{1'b0}};
  wire [`KSL_ADDR_W-1:0] trap_vector = head_nmi ? NMI_VECTOR : trap_base + trap_offset;

  wire vector_take = check_mtvec & drain_valid & head_trap;

  wire vector_clk;

  ksl_clock_gate u_vector_gate (
      .clk_i(clk),
      .en_i (vector_take),
      .clk_o(vector_clk)
  );

  always @(posedge vector_clk) begin
    vector_reg <= trap_vector;
  end

  // ---------------------------------------------------------------------------
  // Head write
  // ---------------------------------------------------------------------------
  wire head_rd_we = ~head_trap & (head_rd != {`KSL_REG_ADDR_W{1'b0}});
  wire head_csr_we = ~head_trap & (head_csr_code <= CSR_LAST_IDX);
  wire head_csr_unsh = ~head_trap & (head_csr_code == CSR_UNSH);
  wire [3:0] head_csr_idx = head_csr_code;

  // The head record writes its words one per port cycle, in step order. A
  // record without a word leaves the head at once. It leaves only while the
  // shared decoder takes the count, and a trap entry only with its vector.
  reg [1:0] head_step_reg;

  wire head_writes = head_trap | head_rd_we | head_csr_we;
  wire head_last_step = head_trap ? (head_step_reg == 2'd2) :
                        (head_rd_we & head_csr_we) ? (head_step_reg == 2'd1) : 1'b1;
  wire head_leave_ok = ~check_mtvec_reg & (~head_trap | vector_valid_reg);
  wire head_write = drain_valid & head_writes & (~head_last_step | head_leave_ok);

  // The head ignores the stop terms and commit_enable_i.
  wire drain = drain_valid & head_leave_ok & (~head_writes | (hw_ready_i & head_last_step));

  // A record leaving the head updates the protected registers, except a halt.
  wire apply = drain & ~head_halt;

  // ---------------------------------------------------------------------------
  // New protected values
  // ---------------------------------------------------------------------------
  wire mstatus_csr_write = head_csr_we & (head_csr_idx == CSR_IDX_MSTATUS);
  wire mtvec_csr_write = head_csr_we & (head_csr_idx == CSR_IDX_MTVEC);

  reg [3:0] mstatus_new;
  wire mstatus_change = head_trap | mstatus_csr_write | head_mret;

  always @(*) begin
    if (head_trap) begin
      mstatus_new = {2'b11, mstatus_mie, 1'b0};
    end else if (mstatus_csr_write) begin
      mstatus_new = {
        head_csr_data[`KSL_MSTATUS_MPP_HI:`KSL_MSTATUS_MPP_LO],
        head_csr_data[`KSL_MSTATUS_MPIE],
        head_csr_data[`KSL_MSTATUS_MIE]
      };
    end else begin
      mstatus_new = {2'b11, 1'b1, mstatus_mpie};
    end
  end

  wire [`KSL_ADDR_W-1:0] pc_new = head_trap ? vector_reg :
                                  head_wfi ? head_pc_field + 32'd4 : head_pc_field;

  wire [CODE_W-1:0] pc_code_new;
  wire [CODE_W-1:0] count_code_new;
  // An mtvec write is applied only with its own word at the SRAM port, so
  // the store's head encoder already holds the new code.
  wire [CODE_W-1:0] mtvec_code_new = hw_code_i;

  // The reset vector is encoded by the same encoder while reset is held.
  ksl_secded_enc u_pc_enc (
      .data_i(rst_n ? pc_new : RESET_VECTOR),
      .code_o(pc_code_new)
  );

  ksl_secded_enc u_count_enc (
      .data_i(count_value + 32'd1),
      .code_o(count_code_new)
  );

  ksl_secded_enc #(
      .USED_W(4)
  ) u_mstatus_enc (
      .data_i({28'd0, mstatus_new}),
      .code_o(mstatus_code_new)
  );

  // ---------------------------------------------------------------------------
  // Head word
  // ---------------------------------------------------------------------------
  reg  [WORD_W-1:0] head_word;
  reg  [DATA_W-1:0] head_data;

  wire [WORD_W-1:0] csr_word = `KSL_SRAM_CSR_BASE + {2'b00, head_csr_idx};
  wire [WORD_W-1:0] gpr_word = {1'b0, head_rd};
  wire [DATA_W-1:0] mcause_new = {head_cause[7], 24'd0, head_cause[6:0]};

  always @(*) begin
    head_word = csr_word;
    head_data = head_csr_data;

    if (head_trap) begin
      case (head_step_reg)
        2'd0: begin
          head_word = WORD_MEPC;
          head_data = head_mepc;
        end
        2'd1: begin
          head_word = WORD_MCAUSE;
          head_data = mcause_new;
        end
        default: begin
          head_word = WORD_MTVAL;
        end
      endcase
    end else if (head_rd_we && head_step_reg == 2'd0) begin
      head_word = gpr_word;
      head_data = head_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_step_reg <= 2'd0;
    end else if (drain) begin
      head_step_reg <= 2'd0;
    end else if (head_write & hw_ready_i) begin
      head_step_reg <= head_step_reg + 2'd1;
    end
  end

  assign hw_valid_o = head_write;
  assign hw_word_o  = head_word;
  assign hw_data_o  = head_data;

  // ---------------------------------------------------------------------------
  // Queue counts
  // ---------------------------------------------------------------------------
  wire [RQ_CNT_W-1:0] push_n = {{(RQ_CNT_W - 1) {1'b0}}, push};
  wire [RQ_CNT_W-1:0] advance_n = {{(RQ_CNT_W - 1) {1'b0}}, advance};
  wire [RQ_CNT_W-1:0] drain_n = {{(RQ_CNT_W - 1) {1'b0}}, drain};

  wire [RQ_CNT_W-1:0] rq_open_next = rq_open_reg + push_n - advance_n;
  wire [RQ_CNT_W-1:0] rq_sealed_next = rq_sealed_reg + advance_n - drain_n;

  // The throttle sees the next fill, which keeps the records that arrive
  // before the cores stop within the queue. Sealed records count until
  // they leave the head.
  wire [RQ_CNT_W-1:0] rq_count_next = rq_open_next + rq_sealed_next;

  // ---------------------------------------------------------------------------
  // Shared decoder select
  // ---------------------------------------------------------------------------
  wire sealed_next = (rq_sealed_next != {RQ_CNT_W{1'b0}});
  wire [RQ_IDX_W-1:0] head_idx_next = drain ? head_next_idx : rq_head_reg;
  wire head_trap_next = q_kind[head_idx_next][KIND_TRAP_BIT];
  wire vector_valid_next = (vector_valid_reg & ~drain) | vector_take;
  wire check_mtvec_next = (sealed_next & head_trap_next & ~vector_valid_next) |
                          (~sealed_next & ~flop_phase_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      check_mtvec_reg  <= 1'b0;
      vector_valid_reg <= 1'b0;
    end else begin
      check_mtvec_reg  <= check_mtvec_next;
      vector_valid_reg <= vector_valid_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue and stop registers
  // ---------------------------------------------------------------------------
  reg src_wq_ovf_reg;
  reg src_csr_unsh_reg;
  reg [`KSL_CSR_ADDR_W-1:0] src_csr_unsh_addr_reg;
  reg nmi_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg         <= 1'b0;
      rq_head_reg      <= {RQ_IDX_W{1'b0}};
      rq_seal_reg      <= {RQ_IDX_W{1'b0}};
      rq_tail_reg      <= {RQ_IDX_W{1'b0}};
      rq_open_reg      <= {RQ_CNT_W{1'b0}};
      rq_sealed_reg    <= {RQ_CNT_W{1'b0}};
      rq_last_self_reg <= 1'b0;
    end else begin
      if (drain) begin
        rq_head_reg <= head_next_idx;
      end
      rq_sealed_reg <= rq_sealed_next;

      if (!commit_enable_i) begin
        // Open records are dropped and sealed ones are kept for the head.
        stop_reg         <= 1'b0;
        rq_tail_reg      <= rq_seal_reg;
        rq_open_reg      <= {RQ_CNT_W{1'b0}};
        rq_last_self_reg <= 1'b1;
      end else begin
        if (diff_any_i | mm_valid_i | freeze_i | unchecked | overflow) begin
          stop_reg <= 1'b1;
        end

        if (push) begin
          rq_tail_reg      <= rq_tail_last ? {RQ_IDX_W{1'b0}} : rq_tail_reg + 1'b1;
          rq_last_self_reg <= rec_self;
        end
        if (advance) begin
          rq_seal_reg <= seal_next_idx;
        end
        rq_open_reg <= rq_open_next;
      end
    end
  end

  // Record payload, one clock gate per entry
  wire [DATA_W-1:0] rec_data_store = rec_entry ? {rec_pc[DATA_W-1:`KSL_CAUSE_W], rec_cause} :
                                     rec_rd_data;
  wire [DATA_W-1:0] rec_csr_store = rec_csr_unsh ?
                                    {{(DATA_W - `KSL_CSR_ADDR_W) {1'b0}}, rec_csr_addr} :
                                    rec_csr_data;

  genvar g;
  generate
    for (g = 0; g < RQ_DEPTH; g = g + 1) begin : g_record
      wire entry_clk;

      ksl_clock_gate u_gate (
          .clk_i(clk),
          .en_i (push && (rq_tail_reg == g[RQ_IDX_W-1:0])),
          .clk_o(entry_clk)
      );

      reg [`KSL_REG_ADDR_W-1:0] rd_reg;
      reg [DATA_W-1:0] rd_data_reg;
      reg [3:0] csr_code_reg;
      reg [DATA_W-1:0] csr_data_reg;
      reg [KIND_W-1:0] kind_reg;

      always @(posedge entry_clk) begin
        rd_reg       <= rec_rd_store;
        rd_data_reg  <= rec_data_store;
        csr_code_reg <= rec_csr_code;
        csr_data_reg <= rec_csr_store;
        kind_reg     <= rec_kind;
      end

      // pc field, from the record itself or from the next one
      localparam integer AFTER = (g == RQ_LAST) ? 0 : g + 1;

      wire pc_clk;
      wire pc_own = (rq_tail_reg == g[RQ_IDX_W-1:0]) && rec_wfi;
      wire pc_next = (rq_tail_reg == AFTER[RQ_IDX_W-1:0]) && !rq_last_self_reg;

      ksl_clock_gate u_pc_gate (
          .clk_i(clk),
          .en_i (push && (pc_own || pc_next)),
          .clk_o(pc_clk)
      );

      reg [`KSL_ADDR_W-1:0] pc_reg;
      reg next_eq_reg;

      always @(posedge pc_clk) begin
        pc_reg      <= rec_pc;
        next_eq_reg <= rec_pc_eq_i;
      end

      assign q_pc[g]       = pc_reg;
      assign q_rd[g]       = rd_reg;
      assign q_rd_data[g]  = rd_data_reg;
      assign q_csr_code[g] = csr_code_reg;
      assign q_csr_data[g] = csr_data_reg;
      assign q_kind[g]     = kind_reg;
      assign q_next_eq[g]  = next_eq_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Committed state
  // ---------------------------------------------------------------------------
  // Each protected word has its own clock gate. Reset loads the reset value
  // through the same data path.
  wire pc_load = ~rst_n | apply;
  wire count_load = ~rst_n | apply | count_ce;
  wire mtvec_load = ~rst_n | (apply & mtvec_csr_write) | mtvec_ce;
  wire mstatus_load = ~rst_n | (apply & mstatus_change) | mstatus_ce;

  wire pc_clk_gated;
  wire count_clk;
  wire mtvec_clk;
  wire mstatus_clk;

  ksl_clock_gate u_pc_word_gate (
      .clk_i(clk),
      .en_i (pc_load),
      .clk_o(pc_clk_gated)
  );

  ksl_clock_gate u_count_gate (
      .clk_i(clk),
      .en_i (count_load),
      .clk_o(count_clk)
  );

  ksl_clock_gate u_mtvec_gate (
      .clk_i(clk),
      .en_i (mtvec_load),
      .clk_o(mtvec_clk)
  );

  ksl_clock_gate u_mstatus_gate (
      .clk_i(clk),
      .en_i (mstatus_load),
      .clk_o(mstatus_clk)
  );

  always @(posedge pc_clk_gated) begin
    pc_code_reg <= pc_code_new;
  end

  always @(posedge count_clk) begin
    if (!rst_n) begin
      count_code_reg <= {CODE_W{1'b0}};
    end else if (apply) begin
      count_code_reg <= count_code_new;
    end else begin
      count_code_reg <= flop_fixed;
    end
  end

  always @(posedge mtvec_clk) begin
    if (!rst_n) begin
      mtvec_code_reg <= {CODE_W{1'b0}};
    end else if (apply & mtvec_csr_write) begin
      mtvec_code_reg <= mtvec_code_new;
    end else begin
      mtvec_code_reg <= flop_fixed;
    end
  end

  always @(posedge mstatus_clk) begin
    if (!rst_n) begin
      mstatus_data_reg  <= MSTATUS_RESET;
      mstatus_check_reg <= MSTATUS_RESET_CHECK;
    end else if (apply & mstatus_change) begin
      mstatus_data_reg  <= mstatus_code_new[3:0];
      mstatus_check_reg <= mstatus_code_new[CODE_W-1:DATA_W];
    end else begin
      mstatus_data_reg  <= mstatus_fixed[3:0];
      mstatus_check_reg <= mstatus_fixed[CODE_W-1:DATA_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_count_reg  <= {SEQ_W{1'b0}};
      ue_seen_reg    <= 4'd0;
      flop_phase_reg <= 1'b0;
    end else begin
      if (seal & mem_commit) begin
        mem_count_reg <= mem_count_reg + 1'b1;
      end

      flop_phase_reg <= ~flop_phase_reg;

      // An uncorrectable word is reported once, until it is checked clean.
      ue_seen_reg[3] <= mstatus_ue;
      if (check_mtvec) begin
        ue_seen_reg[2] <= mtvec_ue;
      end else begin
        ue_seen_reg[1] <= count_ue;
      end
      ue_seen_reg[0] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      src_wq_ovf_reg   <= 1'b0;
      src_csr_unsh_reg <= 1'b0;
      nmi_taken_reg    <= 1'b0;
    end else begin
      src_wq_ovf_reg   <= overflow;
      src_csr_unsh_reg <= apply & head_csr_unsh;
      nmi_taken_reg    <= seal & seal_nmi;
    end
  end

  // The address is read only with the source pulse.
  wire unsh_clk;

  ksl_clock_gate u_unsh_gate (
      .clk_i(clk),
      .en_i (apply & head_csr_unsh),
      .clk_o(unsh_clk)
  );

  always @(posedge unsh_clk) begin
    src_csr_unsh_addr_reg <= head_csr_addr;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire [3:0] flop_ue = {mstatus_ue, mtvec_ue, count_ue, 1'b0};

  assign commit_mem_count_o  = mem_count_reg;
  assign nmi_taken_o         = nmi_taken_reg;
  assign rq_high_o           = commit_enable_i & (rq_count_next >= RQ_MARK[RQ_CNT_W-1:0]);
  assign rq_sealed_o         = drain_valid;
  assign pc_code_o           = pc_code_reg;
  assign mstatus_o           = mstatus_bits;
  assign flop_ce_o           = {mstatus_ce, mtvec_ce, count_ce, 1'b0};
  assign flop_ue_o           = flop_ue & ~ue_seen_reg;
  assign src_wq_ovf_o        = src_wq_ovf_reg;
  assign src_csr_unsh_o      = src_csr_unsh_reg;
  assign src_csr_unsh_info_o = {{(`KSL_INFO_W - `KSL_CSR_ADDR_W) {1'b0}}, src_csr_unsh_addr_reg};
  assign commit_pc_o         = pc_code_reg[DATA_W-1:0];
  assign commit_count_o      = count_code_reg[DATA_W-1:0];

endmodule
