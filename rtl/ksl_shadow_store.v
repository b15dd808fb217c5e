// =============================================================================
// ksl_shadow_store.v : shadow SRAM port, scrub and restore
// =============================================================================

`include "ksl_defs.vh"

module ksl_shadow_store (
    input  wire                        clk,
    input  wire                        rst_n,
    // head write from the record queue
    input  wire                        hw_valid_i,
    output wire                        hw_ready_o,
    input  wire [`KSL_SRAM_ADDR_W-1:0] hw_word_i,
    input  wire [     `KSL_DATA_W-1:0] hw_data_i,
    output wire [ `KSL_ECC_CODE_W-1:0] hw_code_o,
    input  wire                        rq_high_i,
    input  wire                        rq_sealed_i,
    output wire                        wq_high_o,
    // protected register values and errors
    input  wire [ `KSL_ECC_CODE_W-1:0] pc_code_i,
    input  wire [                 3:0] mstatus_i,
    input  wire [                 3:0] flop_ce_i,
    input  wire [                 3:0] flop_ue_i,
    // restore stream
    input  wire                        rs_start_i,
    output wire                        rs_valid_o,
    output wire [                 1:0] rs_kind_o,
    output wire [ `KSL_CSR_ADDR_W-1:0] rs_addr_o,
    output wire [     `KSL_DATA_W-1:0] rs_data_o,
    output wire                        rs_last_o,
    output wire                        rs_ue_o,
    // configuration
    input  wire                        scrub_en_i,
    input  wire [                15:0] scrub_rate_i,
    input  wire                        inj_valid_i,
    input  wire [`KSL_SRAM_ADDR_W-1:0] inj_word_i,
    input  wire [ `KSL_ECC_CODE_W-1:0] inj_flip_i,
    // self-test ECC check
    input  wire                        st_ecc_valid_i,
    output wire                        st_ecc_ready_o,
    input  wire [ `KSL_ECC_CODE_W-1:0] st_ecc_flip_i,
    output wire                        st_ecc_done_o,
    output wire [     `KSL_DATA_W-1:0] st_ecc_data_o,
    output wire                        st_ecc_ce_o,
    output wire                        st_ecc_ue_o,
    // collector sources
    output wire                        src_ce_o,
    output wire                        src_ue_o,
    output wire [     `KSL_INFO_W-1:0] src_ecc_info_o,
    // status
    output wire [                15:0] ce_count_o,
    output wire [                15:0] ue_count_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = `KSL_SRAM_ADDR_W;
  localparam integer RAM_W = `KSL_SRAM_DATA_W;
  localparam integer CODE_W = `KSL_ECC_CODE_W;
  localparam integer DATA_W = `KSL_DATA_W;

  localparam [WORD_W-1:0] WORD_FIRST_GPR = 6'd1;
  localparam [WORD_W-1:0] WORD_MSTATUS = `KSL_SRAM_CSR_BASE;
  localparam [WORD_W-1:0] WORD_LAST_CSR = `KSL_SRAM_CSR_BASE + `KSL_CSR_N - 1;
  localparam [WORD_W-1:0] WORD_LAST_INIT = 6'd63;
  localparam [WORD_W-1:0] WORD_LAST_SCRUB = `KSL_SRAM_TEST_WORD0 - 6'd1;
  localparam [WORD_W-1:0] WORD_SELFTEST = `KSL_SRAM_TEST_WORD0;


  // Read sources
  localparam [2:0] RD_NONE = 3'd0;
  localparam [2:0] RD_SCRUB = 3'd1;
  localparam [2:0] RD_RESTORE = 3'd2;
  localparam [2:0] RD_CHECK = 3'd3;
  localparam [2:0] RD_PC = 3'd4;
  localparam [2:0] RD_INJ = 3'd5;
  localparam [2:0] RD_SELFTEST = 3'd6;

  // Scrub states
  localparam [2:0] SC_IDLE = 3'd0;
  localparam [2:0] SC_REQ = 3'd1;
  localparam [2:0] SC_READ = 3'd2;
  localparam [2:0] SC_EVAL = 3'd3;
  localparam [2:0] SC_WB = 3'd4;

  // Injection states
  localparam [1:0] INJ_IDLE = 2'd0;
  localparam [1:0] INJ_PEND = 2'd1;
  localparam [1:0] INJ_WRITE = 2'd2;
  localparam [1:0] INJ_CHECK = 2'd3;

  // Restore states
  localparam [1:0] RS_IDLE = 2'd0;
  localparam [1:0] RS_DRAIN = 2'd1;
  localparam [1:0] RS_READ = 2'd2;
  localparam [1:0] RS_PC = 2'd3;

  // Error origin in src_ecc_info_o[7:6]
  localparam [1:0] ORIGIN_SCRUB = 2'd0;
  localparam [1:0] ORIGIN_RESTORE = 2'd1;
  localparam [1:0] ORIGIN_CHECK = 2'd2;
  localparam [1:0] ORIGIN_FLOP = 2'd3;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg                    init_reg;
  reg  [     WORD_W-1:0] init_ptr_reg;

  reg                    wq_high_reg;

  reg  [            2:0] scrub_state_reg;
  reg  [           15:0] scrub_timer_reg;
  reg  [     WORD_W-1:0] scrub_ptr_reg;
  reg                    scrub_cancel_reg;

  reg  [            1:0] inj_state_reg;
  reg  [     WORD_W-1:0] inj_word_reg;
  reg  [     CODE_W-1:0] inj_flip_reg;

  reg                    st_read_reg;

  reg  [            1:0] rs_state_reg;
  reg  [     WORD_W-1:0] rs_ptr_reg;

  reg  [            2:0] rd_src_reg;
  reg  [     WORD_W-1:0] rd_word_reg;

  reg                    dec_valid_reg;
  reg  [            2:0] dec_src_reg;
  reg  [     WORD_W-1:0] dec_word_reg;
  reg  [     CODE_W-1:0] dec_raw_reg;
  wire [     CODE_W-1:0] dec_code;

  reg  [            3:0] flop_ce_pend_reg;
  reg  [            3:0] flop_ue_pend_reg;
  reg                    src_ce_reg;
  reg                    src_ue_reg;
  reg  [`KSL_INFO_W-1:0] src_info_reg;
  reg  [           15:0] ce_count_reg;
  reg  [           15:0] ue_count_reg;

  // ---------------------------------------------------------------------------
  // SRAM
  // ---------------------------------------------------------------------------
  reg                    ram_en;
  reg                    ram_we;
  reg  [     WORD_W-1:0] ram_addr;
  reg  [      RAM_W-1:0] ram_wdata;
  wire [      RAM_W-1:0] ram_rdata;

  ksl_ram_sp u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i({RAM_W{1'b1}}),
      .rdata_o(ram_rdata)
  );

  // Bits above the codeword are written as zero and never read.
  wire [RAM_W-CODE_W-1:0] unused_rdata = ram_rdata[RAM_W-1:CODE_W];

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Order: reset fill, injection write and check read, self-test read,
  // restore read, head write, scrub write-back, injection read, scrub read,
  // self-test write. The injection write follows its read at once, and the
  // self-test read its write, so nothing can reach the word in between.
  wire head_idle = ~hw_valid_i;
  wire rs_busy = (rs_state_reg != RS_IDLE);
  wire scrub_in_flight = (scrub_state_reg == SC_READ) | (scrub_state_reg == SC_EVAL) |
                         (scrub_state_reg == SC_WB);

  wire use_init = init_reg;
  wire use_inj_wr = ~use_init & (inj_state_reg == INJ_WRITE);
  wire use_check = ~use_init & (inj_state_reg == INJ_CHECK);
  wire use_st_rd = ~use_init & st_read_reg;
  wire use_rs = ~use_init & ~use_inj_wr & ~use_check & ~use_st_rd & (rs_state_reg == RS_READ);
  wire top_busy = use_init | use_inj_wr | use_check | use_st_rd | use_rs;
  wire use_head = ~top_busy & ~head_idle;
  wire use_scrub_wb = ~top_busy & head_idle & (scrub_state_reg == SC_WB) & ~scrub_cancel_reg;
  wire use_inj_rd = ~top_busy & head_idle & ~use_scrub_wb & ~rs_busy & (inj_state_reg == INJ_PEND);
  wire use_scrub_rd = ~top_busy & head_idle & ~use_scrub_wb & ~rs_busy &
                      (inj_state_reg != INJ_PEND) & (scrub_state_reg == SC_REQ) & scrub_en_i;
  wire use_rs_pc = (rs_state_reg == RS_PC);

  // The self-test write waits for an idle injection and a finished scrub,
  // because its read reuses the decode registers that a scrub holds.
  wire st_ready = rst_n & ~top_busy & head_idle & ~rs_busy & (inj_state_reg == INJ_IDLE) &
                  ~scrub_in_flight & ~((scrub_state_reg == SC_REQ) & scrub_en_i);
  wire use_st_wr = st_ready & st_ecc_valid_i;

  // Head codeword
  wire [CODE_W-1:0] head_code;

  ksl_secded_enc u_head_enc (
      .data_i(hw_data_i),
      .code_o(head_code)
  );

  // The self-test word is a constant, so its encoder folds away
  wire [CODE_W-1:0] st_code;

  ksl_secded_enc u_st_enc (
      .data_i(`KSL_ST_ECC_PATTERN),
      .code_o(st_code)
  );

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = scrub_ptr_reg;
    ram_wdata = {RAM_W{1'b0}};

    if (use_init) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_ptr_reg;
    end else if (use_inj_wr) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = inj_word_reg;
      ram_wdata = ram_rdata ^ {{(RAM_W - CODE_W) {1'b0}}, inj_flip_reg};
    end else if (use_check) begin
      ram_en   = 1'b1;
      ram_addr = inj_word_reg;
    end else if (use_st_rd) begin
      ram_en   = 1'b1;
      ram_addr = WORD_SELFTEST;
    end else if (use_rs) begin
      ram_en   = 1'b1;
      ram_addr = rs_ptr_reg;
    end else if (use_head) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = hw_word_i;
      ram_wdata = {{(RAM_W - CODE_W) {1'b0}}, head_code};
    end else if (use_scrub_wb) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = scrub_ptr_reg;
      ram_wdata = {{(RAM_W - CODE_W) {1'b0}}, dec_code};
    end else if (use_inj_rd) begin
      ram_en   = 1'b1;
      ram_addr = inj_word_reg;
    end else if (use_scrub_rd) begin
      ram_en   = 1'b1;
      ram_addr = scrub_ptr_reg;
    end else if (use_st_wr) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = WORD_SELFTEST;
      ram_wdata = {{(RAM_W - CODE_W) {1'b0}}, st_code ^ st_ecc_flip_i};
    end
  end

  wire ram_write = ram_en & ram_we;
  wire ram_read = ram_en & ~ram_we;

  reg [2:0] rd_src_next;

  always @(*) begin
    if (use_check) begin
      rd_src_next = RD_CHECK;
    end else if (use_st_rd) begin
      rd_src_next = RD_SELFTEST;
    end else if (use_rs) begin
      rd_src_next = RD_RESTORE;
    end else if (use_inj_rd) begin
      rd_src_next = RD_INJ;
    end else if (use_scrub_rd) begin
      rd_src_next = RD_SCRUB;
    end else if (use_rs_pc) begin
      rd_src_next = RD_PC;
    end else begin
      rd_src_next = RD_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Read register and decode
  // ---------------------------------------------------------------------------
  // The macro's read data is registered before the decoder, because its
  // clock-to-output delay leaves too little of the cycle for the syndrome and
  // the correction. The pc flop takes the read slot of the restore.
  wire rd_is_pc = (rd_src_reg == RD_PC);
  wire rd_decoded = (rd_src_reg == RD_SCRUB) | (rd_src_reg == RD_RESTORE) |
                    (rd_src_reg == RD_CHECK) | (rd_src_reg == RD_SELFTEST) | rd_is_pc;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_src_reg    <= RD_NONE;
      dec_valid_reg <= 1'b0;
      dec_src_reg   <= RD_NONE;
    end else begin
      rd_src_reg    <= rd_src_next;
      dec_valid_reg <= rd_decoded;
      dec_src_reg   <= rd_src_reg;
    end
  end

  always @(posedge clk) begin
    rd_word_reg <= ram_addr;
  end

  wire dec_clk;

  ksl_clock_gate u_dec_gate (
      .clk_i(clk),
      .en_i (rd_decoded),
      .clk_o(dec_clk)
  );

  always @(posedge dec_clk) begin
    dec_word_reg <= rd_word_reg;
    dec_raw_reg  <= rd_is_pc ? pc_code_i : ram_rdata[CODE_W-1:0];
  end

  // The corrected data is taken from the corrected codeword.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] dec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              dec_ce_found;
  wire              dec_ue_found;

  ksl_secded_dec u_ram_dec (
      .code_i(dec_raw_reg),
      .data_o(dec_data),
      .code_o(dec_code),
      .ce_o  (dec_ce_found),
      .ue_o  (dec_ue_found)
  );

  wire              dec_ce = dec_valid_reg & dec_ce_found;
  wire              dec_ue = dec_valid_reg & dec_ue_found;

  // ---------------------------------------------------------------------------
  // Restore item
  // ---------------------------------------------------------------------------
  // Kind, CSR address and the mstatus bits are derived from the registered
  // word. The machine-mode mstatus bits live in flops, so they replace the
  // stored ones on the way out. The flops cannot change during a restore,
  // because nothing commits then.
  wire              dec_is_pc = (dec_src_reg == RD_PC);
  wire              dec_is_mstatus = (dec_src_reg == RD_RESTORE) & (dec_word_reg == WORD_MSTATUS);
  reg  [DATA_W-1:0] dec_value;

  always @(*) begin
    dec_value = dec_code[DATA_W-1:0];
    if (dec_is_mstatus) begin
      dec_value[`KSL_MSTATUS_MIE]                        = mstatus_i[0];
      dec_value[`KSL_MSTATUS_MPIE]                       = mstatus_i[1];
      dec_value[`KSL_MSTATUS_MPP_HI:`KSL_MSTATUS_MPP_LO] = mstatus_i[3:2];
    end
  end

  reg [                1:0] rd_kind;
  reg [`KSL_CSR_ADDR_W-1:0] rd_addr;

  always @(*) begin
    rd_kind = `KSL_RS_CSR;
    case (dec_word_reg - `KSL_SRAM_CSR_BASE)
      6'd0:    rd_addr = `KSL_CSR_MSTATUS;
      6'd1:    rd_addr = `KSL_CSR_MIE;
      6'd2:    rd_addr = `KSL_CSR_MTVEC;
      6'd3:    rd_addr = `KSL_CSR_MSCRATCH;
      6'd4:    rd_addr = `KSL_CSR_MEPC;
      6'd5:    rd_addr = `KSL_CSR_MCAUSE;
      6'd6:    rd_addr = `KSL_CSR_MTVAL;
      6'd7:    rd_addr = `KSL_CSR_MIRQEN0;
      6'd8:    rd_addr = `KSL_CSR_MIRQEN1;
      default: rd_addr = {{(`KSL_CSR_ADDR_W - WORD_W) {1'b0}}, dec_word_reg};
    endcase
    if (dec_is_pc) begin
      rd_kind = `KSL_RS_PC;
      rd_addr = {`KSL_CSR_ADDR_W{1'b0}};
    end else if (dec_word_reg < `KSL_SRAM_CSR_BASE) begin
      rd_kind = `KSL_RS_GPR;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset fill
  // ---------------------------------------------------------------------------
  // Every word is written with the zero codeword after reset, so that scrub
  // and restore never meet the power-up contents of the macro.
  always @(posedge clk) begin
    if (!rst_n) begin
      init_reg     <= 1'b1;
      init_ptr_reg <= {WORD_W{1'b0}};
    end else if (init_reg) begin
      init_ptr_reg <= init_ptr_reg + 1'b1;
      if (init_ptr_reg == WORD_LAST_INIT) begin
        init_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watermark
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      wq_high_reg <= 1'b1;
    end else begin
      wq_high_reg <= rq_high_i | init_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  wire scrub_due = (scrub_timer_reg + 16'd1 >= scrub_rate_i);
  wire scrub_hit_write = ram_write & (ram_addr == scrub_ptr_reg) & ~use_scrub_wb;
  wire [WORD_W-1:0] scrub_ptr_next = (scrub_ptr_reg == WORD_LAST_SCRUB) ? {WORD_W{1'b0}} :
                                     scrub_ptr_reg + 1'b1;
  // Any later read reuses the decode registers that hold the corrected word.
  wire scrub_lose_data = scrub_in_flight & (ram_read | use_rs_pc);
  wire scrub_cancel = scrub_cancel_reg | scrub_hit_write;

  // The timer runs through a scrub, so reads are spaced by the rate
  // whenever a scrub takes fewer cycles than that. It holds only when due
  // while a scrub is under way.
  wire scrub_timer_load = ~rst_n | ~scrub_en_i | ~scrub_due | (scrub_state_reg == SC_IDLE);
  wire scrub_timer_clk;

  ksl_clock_gate u_scrub_timer_gate (
      .clk_i(clk),
      .en_i (scrub_timer_load),
      .clk_o(scrub_timer_clk)
  );

  always @(posedge scrub_timer_clk) begin
    if (!rst_n || !scrub_en_i || scrub_due) begin
      scrub_timer_reg <= 16'd0;
    end else begin
      scrub_timer_reg <= scrub_timer_reg + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_state_reg  <= SC_IDLE;
      scrub_ptr_reg    <= {WORD_W{1'b0}};
      scrub_cancel_reg <= 1'b0;
    end else begin
      if (scrub_in_flight & (scrub_hit_write | scrub_lose_data)) begin
        scrub_cancel_reg <= 1'b1;
      end

      case (scrub_state_reg)
        SC_IDLE: begin
          if (scrub_en_i && scrub_due) begin
            scrub_state_reg <= SC_REQ;
          end
        end
        SC_REQ: begin
          if (!scrub_en_i) begin
            scrub_state_reg <= SC_IDLE;
          end else if (use_scrub_rd) begin
            scrub_state_reg  <= SC_READ;
            scrub_cancel_reg <= 1'b0;
          end
        end
        SC_READ: begin
          scrub_state_reg <= SC_EVAL;
        end
        // The pointer moves on once the word is done, so it names the word
        // under scrub until then.
        SC_EVAL: begin
          if (dec_ce & ~dec_ue & ~scrub_cancel & ~scrub_lose_data) begin
            scrub_state_reg <= SC_WB;
          end else begin
            scrub_state_reg <= SC_IDLE;
            scrub_ptr_reg   <= scrub_ptr_next;
          end
        end
        SC_WB: begin
          if (use_scrub_wb | scrub_cancel | scrub_lose_data) begin
            scrub_state_reg <= SC_IDLE;
            scrub_ptr_reg   <= scrub_ptr_next;
          end
        end
        default: begin
          scrub_state_reg <= SC_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  wire inj_clk;

  ksl_clock_gate u_inj_gate (
      .clk_i(clk),
      .en_i ((inj_state_reg == INJ_IDLE) && inj_valid_i),
      .clk_o(inj_clk)
  );

  always @(posedge inj_clk) begin
    inj_word_reg <= inj_word_i;
    inj_flip_reg <= inj_flip_i;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_state_reg <= INJ_IDLE;
    end else begin
      case (inj_state_reg)
        INJ_IDLE: begin
          if (inj_valid_i) begin
            inj_state_reg <= INJ_PEND;
          end
        end
        INJ_PEND: begin
          if (use_inj_rd) begin
            inj_state_reg <= INJ_WRITE;
          end
        end
        INJ_WRITE: begin
          if (use_inj_wr) begin
            inj_state_reg <= INJ_CHECK;
          end
        end
        default: begin
          if (use_check) begin
            inj_state_reg <= INJ_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Self-test check
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      st_read_reg <= 1'b0;
    end else begin
      st_read_reg <= use_st_wr;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore read-out
  // ---------------------------------------------------------------------------
  // Sealed records still in the record queue are written first, so the
  // read-out sees the last sealed record.
  wire rs_can_start = ~rq_sealed_i & ~init_reg &
                      ((inj_state_reg == INJ_IDLE) | (inj_state_reg == INJ_PEND));

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_state_reg <= RS_IDLE;
      rs_ptr_reg   <= WORD_FIRST_GPR;
    end else if (rs_start_i) begin
      rs_state_reg <= RS_DRAIN;
      rs_ptr_reg   <= WORD_FIRST_GPR;
    end else begin
      case (rs_state_reg)
        RS_DRAIN: begin
          if (rs_can_start) begin
            rs_state_reg <= RS_READ;
          end
        end
        RS_READ: begin
          if (use_rs) begin
            rs_ptr_reg <= rs_ptr_reg + 1'b1;
            if (rs_ptr_reg == WORD_LAST_CSR) begin
              rs_state_reg <= RS_PC;
            end
          end
        end
        RS_PC: begin
          rs_state_reg <= RS_IDLE;
        end
        default: begin
          rs_state_reg <= RS_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  // One report per cycle. A word read from the macro goes first; errors in
  // the protected registers wait in pending bits. Self-test reads are never
  // reported or counted.
  wire dec_selftest = (dec_src_reg == RD_SELFTEST);
  wire dec_event = dec_valid_reg & ~dec_selftest & (dec_ce | dec_ue);

  reg [1:0] dec_origin;

  always @(*) begin
    case (dec_src_reg)
      RD_RESTORE: dec_origin = ORIGIN_RESTORE;
      RD_CHECK:   dec_origin = ORIGIN_CHECK;
      RD_PC:      dec_origin = ORIGIN_FLOP;
      default:    dec_origin = ORIGIN_SCRUB;
    endcase
  end

  // The pc is flop word 0.
  wire [WORD_W-1:0] dec_word = (dec_src_reg == RD_PC) ? {WORD_W{1'b0}} : dec_word_reg;

  reg [3:0] flop_ue_pick;
  reg [3:0] flop_ce_pick;
  reg [1:0] flop_index;

  always @(*) begin
    flop_ue_pick = flop_ue_pend_reg & ~(flop_ue_pend_reg - 4'd1);
    flop_ce_pick = flop_ce_pend_reg & ~(flop_ce_pend_reg - 4'd1);
    if (flop_ue_pend_reg != 4'd0) begin
      flop_index = {flop_ue_pick[3] | flop_ue_pick[2], flop_ue_pick[3] | flop_ue_pick[1]};
    end else begin
      flop_index = {flop_ce_pick[3] | flop_ce_pick[2], flop_ce_pick[3] | flop_ce_pick[1]};
    end
  end

  wire report_ue_flop = ~dec_event & (flop_ue_pend_reg != 4'd0);
  wire report_ce_flop = ~dec_event & ~report_ue_flop & (flop_ce_pend_reg != 4'd0);
  wire report_ce = (dec_event & dec_ce) | report_ce_flop;
  wire report_ue = (dec_event & dec_ue) | report_ue_flop;

  wire [`KSL_INFO_W-1:0] report_info = dec_event ?
      {{(`KSL_INFO_W - 8) {1'b0}}, dec_origin, dec_word} :
      {{(`KSL_INFO_W - 8) {1'b0}}, ORIGIN_FLOP, 4'd0, flop_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      flop_ce_pend_reg <= 4'd0;
      flop_ue_pend_reg <= 4'd0;
      src_ce_reg       <= 1'b0;
      src_ue_reg       <= 1'b0;
    end else begin
      flop_ue_pend_reg <= (flop_ue_pend_reg & ~({4{report_ue_flop}} & flop_ue_pick)) | flop_ue_i;
      flop_ce_pend_reg <= (flop_ce_pend_reg & ~({4{report_ce_flop}} & flop_ce_pick)) | flop_ce_i;
      src_ce_reg       <= report_ce;
      src_ue_reg       <= report_ue;
    end
  end

  // Saturating counters, each behind its own clock gate
  wire ce_count_load = ~rst_n | (report_ce & (ce_count_reg != 16'hFFFF));
  wire ue_count_load = ~rst_n | (report_ue & (ue_count_reg != 16'hFFFF));
  wire ce_count_clk;
  wire ue_count_clk;

  ksl_clock_gate u_ce_count_gate (
      .clk_i(clk),
      .en_i (ce_count_load),
      .clk_o(ce_count_clk)
  );

  ksl_clock_gate u_ue_count_gate (
      .clk_i(clk),
      .en_i (ue_count_load),
      .clk_o(ue_count_clk)
  );

  always @(posedge ce_count_clk) begin
    if (!rst_n) begin
      ce_count_reg <= 16'd0;
    end else begin
      ce_count_reg <= ce_count_reg + 16'd1;
    end
  end

  always @(posedge ue_count_clk) begin
    if (!rst_n) begin
      ue_count_reg <= 16'd0;
    end else begin
      ue_count_reg <= ue_count_reg + 16'd1;
    end
  end

  // Information word, read only with the source pulses
  always @(posedge clk) begin
    src_info_reg <= report_info;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire rs_item = dec_valid_reg & ((dec_src_reg == RD_RESTORE) | (dec_src_reg == RD_PC));

  assign hw_ready_o     = use_head;
  assign hw_code_o      = head_code;
  assign wq_high_o      = wq_high_reg;
  assign rs_valid_o     = rs_item;
  assign rs_kind_o      = rd_kind;
  assign rs_addr_o      = rd_addr;
  assign rs_data_o      = dec_value;
  assign rs_last_o      = rs_item & (dec_src_reg == RD_PC);
  assign rs_ue_o        = rs_item & dec_ue;
  assign st_ecc_ready_o = st_ready;
  assign st_ecc_done_o  = dec_valid_reg & dec_selftest;
  assign st_ecc_data_o  = dec_code[DATA_W-1:0];
  assign st_ecc_ce_o    = dec_ce;
  assign st_ecc_ue_o    = dec_ue;
  assign src_ce_o       = src_ce_reg;
  assign src_ue_o       = src_ue_reg;
  assign src_ecc_info_o = src_info_reg;
  assign ce_count_o     = ce_count_reg;
  assign ue_count_o     = ue_count_reg;

endmodule
