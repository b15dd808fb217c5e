// =============================================================================
// ksl_shadow.v : shadow state of the committed architectural state
// =============================================================================

`include "ksl_defs.vh"

module ksl_shadow #(
    parameter [31:0] NMI_VECTOR   = 32'h0000_0100,
    parameter [31:0] RESET_VECTOR = 32'h0000_0000
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // checked retire stream, lead cycle t seen in t+3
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
    output wire                        wq_high_o,
    // fan-out
    output wire                        nmi_taken_o,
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
    output wire                        src_wq_ovf_o,
    output wire                        src_csr_unsh_o,
    output wire [     `KSL_INFO_W-1:0] src_csr_unsh_info_o,
    // status
    output wire [     `KSL_ADDR_W-1:0] commit_pc_o,
    output wire [                31:0] commit_count_o,
    output wire [                15:0] ce_count_o,
    output wire [                15:0] ue_count_o
);

  // ---------------------------------------------------------------------------
  // Commit to store
  // ---------------------------------------------------------------------------
  wire                        hw_valid;
  wire                        hw_ready;
  wire [`KSL_SRAM_ADDR_W-1:0] hw_word;
  wire [     `KSL_DATA_W-1:0] hw_data;
  wire [ `KSL_ECC_CODE_W-1:0] hw_code;
  wire                        rq_high;
  wire                        rq_sealed;
  wire [ `KSL_ECC_CODE_W-1:0] pc_code;
  wire [                 3:0] mstatus;
  wire [                 3:0] flop_ce;
  wire [                 3:0] flop_ue;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  ksl_shadow_commit #(
      .NMI_VECTOR  (NMI_VECTOR),
      .RESET_VECTOR(RESET_VECTOR)
  ) u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_i              (rec_i),
      .rec_valid_i        (rec_valid_i),
      .rec_checked_i      (rec_checked_i),
      .rec_pc_eq_i        (rec_pc_eq_i),
      .diff_any_i         (diff_any_i),
      .mm_valid_i         (mm_valid_i),
      .freeze_i           (freeze_i),
      .commit_enable_i    (commit_enable_i),
      .next_seq_i         (next_seq_i),
      .load_err_vec_i     (load_err_vec_i),
      .replay_active_i    (replay_active_i),
      .replay_seq_i       (replay_seq_i),
      .store_checked_o    (store_checked_o),
      .commit_mem_count_o (commit_mem_count_o),
      .nmi_taken_o        (nmi_taken_o),
      .hw_valid_o         (hw_valid),
      .hw_ready_i         (hw_ready),
      .hw_word_o          (hw_word),
      .hw_data_o          (hw_data),
      .hw_code_i          (hw_code),
      .rq_high_o          (rq_high),
      .rq_sealed_o        (rq_sealed),
      .pc_code_o          (pc_code),
      .mstatus_o          (mstatus),
      .flop_ce_o          (flop_ce),
      .flop_ue_o          (flop_ue),
      .src_wq_ovf_o       (src_wq_ovf_o),
      .src_csr_unsh_o     (src_csr_unsh_o),
      .src_csr_unsh_info_o(src_csr_unsh_info_o),
      .commit_pc_o        (commit_pc_o),
      .commit_count_o     (commit_count_o)
  );

  // ---------------------------------------------------------------------------
  // SRAM port, scrub and restore
  // ---------------------------------------------------------------------------
  ksl_shadow_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .hw_valid_i    (hw_valid),
      .hw_ready_o    (hw_ready),
      .hw_word_i     (hw_word),
      .hw_data_i     (hw_data),
      .hw_code_o     (hw_code),
      .rq_high_i     (rq_high),
      .rq_sealed_i   (rq_sealed),
      .wq_high_o     (wq_high_o),
      .pc_code_i     (pc_code),
      .mstatus_i     (mstatus),
      .flop_ce_i     (flop_ce),
      .flop_ue_i     (flop_ue),
      .rs_start_i    (rs_start_i),
      .rs_valid_o    (rs_valid_o),
      .rs_kind_o     (rs_kind_o),
      .rs_addr_o     (rs_addr_o),
      .rs_data_o     (rs_data_o),
      .rs_last_o     (rs_last_o),
      .rs_ue_o       (rs_ue_o),
      .scrub_en_i    (scrub_en_i),
      .scrub_rate_i  (scrub_rate_i),
      .inj_valid_i   (inj_valid_i),
      .inj_word_i    (inj_word_i),
      .inj_flip_i    (inj_flip_i),
      .st_ecc_valid_i(st_ecc_valid_i),
      .st_ecc_ready_o(st_ecc_ready_o),
      .st_ecc_flip_i (st_ecc_flip_i),
      .st_ecc_done_o (st_ecc_done_o),
      .st_ecc_data_o (st_ecc_data_o),
      .st_ecc_ce_o   (st_ecc_ce_o),
      .st_ecc_ue_o   (st_ecc_ue_o),
      .src_ce_o      (src_ce_o),
      .src_ue_o      (src_ue_o),
      .src_ecc_info_o(src_ecc_info_o),
      .ce_count_o    (ce_count_o),
      .ue_count_o    (ue_count_o)
  );

endmodule
