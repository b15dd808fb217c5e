// =============================================================================
// ksl_triple_top.v : triple build with two-of-three voting
// =============================================================================
`include "ksl_defs.vh"

module ksl_triple_top #(
    parameter [31:0] NMI_VECTOR   = 32'h0000_0100,
    parameter [31:0] RESET_VECTOR = 32'h0000_0000
) (
    input wire clk,
    input wire rst_n,

    // -------------------------------------------------------------------------
    // Core 0
    // -------------------------------------------------------------------------
    input  wire                    s_c0_instr_arvalid,
    output wire                    s_c0_instr_arready,
    input  wire [   `KSL_ID_W-1:0] s_c0_instr_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c0_instr_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c0_instr_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c0_instr_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c0_instr_arburst,
    input  wire                    s_c0_instr_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c0_instr_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c0_instr_arprot,
    output wire                    s_c0_instr_rvalid,
    input  wire                    s_c0_instr_rready,
    output wire [   `KSL_ID_W-1:0] s_c0_instr_rid,
    output wire [ `KSL_DATA_W-1:0] s_c0_instr_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c0_instr_rresp,
    output wire                    s_c0_instr_rlast,

    input  wire                    s_c0_data_awvalid,
    output wire                    s_c0_data_awready,
    input  wire [   `KSL_ID_W-1:0] s_c0_data_awid,
    input  wire [ `KSL_ADDR_W-1:0] s_c0_data_awaddr,
    input  wire [  `KSL_LEN_W-1:0] s_c0_data_awlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c0_data_awsize,
    input  wire [`KSL_BURST_W-1:0] s_c0_data_awburst,
    input  wire                    s_c0_data_awlock,
    input  wire [`KSL_CACHE_W-1:0] s_c0_data_awcache,
    input  wire [ `KSL_PROT_W-1:0] s_c0_data_awprot,
    input  wire                    s_c0_data_wvalid,
    output wire                    s_c0_data_wready,
    input  wire [ `KSL_DATA_W-1:0] s_c0_data_wdata,
    input  wire [ `KSL_STRB_W-1:0] s_c0_data_wstrb,
    input  wire                    s_c0_data_wlast,
    output wire                    s_c0_data_bvalid,
    input  wire                    s_c0_data_bready,
    output wire [   `KSL_ID_W-1:0] s_c0_data_bid,
    output wire [ `KSL_RESP_W-1:0] s_c0_data_bresp,
    input  wire                    s_c0_data_arvalid,
    output wire                    s_c0_data_arready,
    input  wire [   `KSL_ID_W-1:0] s_c0_data_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c0_data_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c0_data_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c0_data_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c0_data_arburst,
    input  wire                    s_c0_data_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c0_data_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c0_data_arprot,
    output wire                    s_c0_data_rvalid,
    input  wire                    s_c0_data_rready,
    output wire [   `KSL_ID_W-1:0] s_c0_data_rid,
    output wire [ `KSL_DATA_W-1:0] s_c0_data_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c0_data_rresp,
    output wire                    s_c0_data_rlast,

    input wire                       c0_retire_valid_i,
    input wire [    `KSL_ADDR_W-1:0] c0_retire_pc_i,
    input wire [               31:0] c0_retire_insn_i,
    input wire [`KSL_REG_ADDR_W-1:0] c0_retire_rd_addr_i,
    input wire [    `KSL_DATA_W-1:0] c0_retire_rd_data_i,
    input wire                       c0_retire_csr_we_i,
    input wire [`KSL_CSR_ADDR_W-1:0] c0_retire_csr_addr_i,
    input wire [    `KSL_DATA_W-1:0] c0_retire_csr_data_i,
    input wire                       c0_retire_trap_i,
    input wire [   `KSL_CAUSE_W-1:0] c0_retire_cause_i,

    output wire [     `KSL_IRQ_N-1:0] c0_irq_o,
    output wire                       c0_nmi_o,
    output wire                       c0_rst_n_o,
    output wire                       c0_halt_req_o,
    input  wire                       c0_halt_ack_i,
    output wire                       c0_restore_reg_we_o,
    output wire [`KSL_REG_ADDR_W-1:0] c0_restore_reg_addr_o,
    output wire [    `KSL_DATA_W-1:0] c0_restore_reg_data_o,
    output wire                       c0_restore_csr_we_o,
    output wire [`KSL_CSR_ADDR_W-1:0] c0_restore_csr_addr_o,
    output wire [    `KSL_DATA_W-1:0] c0_restore_csr_data_o,
    output wire                       c0_restore_pc_we_o,
    output wire [    `KSL_ADDR_W-1:0] c0_restore_pc_o,
    output wire                       c0_resume_o,

    // -------------------------------------------------------------------------
    // Core 1
    // -------------------------------------------------------------------------
    input  wire                    s_c1_instr_arvalid,
    output wire                    s_c1_instr_arready,
    input  wire [   `KSL_ID_W-1:0] s_c1_instr_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c1_instr_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c1_instr_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c1_instr_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c1_instr_arburst,
    input  wire                    s_c1_instr_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c1_instr_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c1_instr_arprot,
    output wire                    s_c1_instr_rvalid,
    input  wire                    s_c1_instr_rready,
    output wire [   `KSL_ID_W-1:0] s_c1_instr_rid,
    output wire [ `KSL_DATA_W-1:0] s_c1_instr_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c1_instr_rresp,
    output wire                    s_c1_instr_rlast,

    input  wire                    s_c1_data_awvalid,
    output wire                    s_c1_data_awready,
    input  wire [   `KSL_ID_W-1:0] s_c1_data_awid,
    input  wire [ `KSL_ADDR_W-1:0] s_c1_data_awaddr,
    input  wire [  `KSL_LEN_W-1:0] s_c1_data_awlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c1_data_awsize,
    input  wire [`KSL_BURST_W-1:0] s_c1_data_awburst,
    input  wire                    s_c1_data_awlock,
    input  wire [`KSL_CACHE_W-1:0] s_c1_data_awcache,
    input  wire [ `KSL_PROT_W-1:0] s_c1_data_awprot,
    input  wire                    s_c1_data_wvalid,
    output wire                    s_c1_data_wready,
    input  wire [ `KSL_DATA_W-1:0] s_c1_data_wdata,
    input  wire [ `KSL_STRB_W-1:0] s_c1_data_wstrb,
    input  wire                    s_c1_data_wlast,
    output wire                    s_c1_data_bvalid,
    input  wire                    s_c1_data_bready,
    output wire [   `KSL_ID_W-1:0] s_c1_data_bid,
    output wire [ `KSL_RESP_W-1:0] s_c1_data_bresp,
    input  wire                    s_c1_data_arvalid,
    output wire                    s_c1_data_arready,
    input  wire [   `KSL_ID_W-1:0] s_c1_data_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c1_data_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c1_data_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c1_data_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c1_data_arburst,
    input  wire                    s_c1_data_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c1_data_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c1_data_arprot,
    output wire                    s_c1_data_rvalid,
    input  wire                    s_c1_data_rready,
    output wire [   `KSL_ID_W-1:0] s_c1_data_rid,
    output wire [ `KSL_DATA_W-1:0] s_c1_data_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c1_data_rresp,
    output wire                    s_c1_data_rlast,

    input wire                       c1_retire_valid_i,
    input wire [    `KSL_ADDR_W-1:0] c1_retire_pc_i,
    input wire [               31:0] c1_retire_insn_i,
    input wire [`KSL_REG_ADDR_W-1:0] c1_retire_rd_addr_i,
    input wire [    `KSL_DATA_W-1:0] c1_retire_rd_data_i,
    input wire                       c1_retire_csr_we_i,
    input wire [`KSL_CSR_ADDR_W-1:0] c1_retire_csr_addr_i,
    input wire [    `KSL_DATA_W-1:0] c1_retire_csr_data_i,
    input wire                       c1_retire_trap_i,
    input wire [   `KSL_CAUSE_W-1:0] c1_retire_cause_i,

    output wire [     `KSL_IRQ_N-1:0] c1_irq_o,
    output wire                       c1_nmi_o,
    output wire                       c1_rst_n_o,
    output wire                       c1_halt_req_o,
    input  wire                       c1_halt_ack_i,
    output wire                       c1_restore_reg_we_o,
    output wire [`KSL_REG_ADDR_W-1:0] c1_restore_reg_addr_o,
    output wire [    `KSL_DATA_W-1:0] c1_restore_reg_data_o,
    output wire                       c1_restore_csr_we_o,
    output wire [`KSL_CSR_ADDR_W-1:0] c1_restore_csr_addr_o,
    output wire [    `KSL_DATA_W-1:0] c1_restore_csr_data_o,
    output wire                       c1_restore_pc_we_o,
    output wire [    `KSL_ADDR_W-1:0] c1_restore_pc_o,
    output wire                       c1_resume_o,

    // -------------------------------------------------------------------------
    // Core 2
    // -------------------------------------------------------------------------
    input  wire                    s_c2_instr_arvalid,
    output wire                    s_c2_instr_arready,
    input  wire [   `KSL_ID_W-1:0] s_c2_instr_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c2_instr_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c2_instr_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c2_instr_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c2_instr_arburst,
    input  wire                    s_c2_instr_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c2_instr_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c2_instr_arprot,
    output wire                    s_c2_instr_rvalid,
    input  wire                    s_c2_instr_rready,
    output wire [   `KSL_ID_W-1:0] s_c2_instr_rid,
    output wire [ `KSL_DATA_W-1:0] s_c2_instr_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c2_instr_rresp,
    output wire                    s_c2_instr_rlast,

    input  wire                    s_c2_data_awvalid,
    output wire                    s_c2_data_awready,
    input  wire [   `KSL_ID_W-1:0] s_c2_data_awid,
    input  wire [ `KSL_ADDR_W-1:0] s_c2_data_awaddr,
    input  wire [  `KSL_LEN_W-1:0] s_c2_data_awlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c2_data_awsize,
    input  wire [`KSL_BURST_W-1:0] s_c2_data_awburst,
    input  wire                    s_c2_data_awlock,
    input  wire [`KSL_CACHE_W-1:0] s_c2_data_awcache,
    input  wire [ `KSL_PROT_W-1:0] s_c2_data_awprot,
    input  wire                    s_c2_data_wvalid,
    output wire                    s_c2_data_wready,
    input  wire [ `KSL_DATA_W-1:0] s_c2_data_wdata,
    input  wire [ `KSL_STRB_W-1:0] s_c2_data_wstrb,
    input  wire                    s_c2_data_wlast,
    output wire                    s_c2_data_bvalid,
    input  wire                    s_c2_data_bready,
    output wire [   `KSL_ID_W-1:0] s_c2_data_bid,
    output wire [ `KSL_RESP_W-1:0] s_c2_data_bresp,
    input  wire                    s_c2_data_arvalid,
    output wire                    s_c2_data_arready,
    input  wire [   `KSL_ID_W-1:0] s_c2_data_arid,
    input  wire [ `KSL_ADDR_W-1:0] s_c2_data_araddr,
    input  wire [  `KSL_LEN_W-1:0] s_c2_data_arlen,
    input  wire [ `KSL_SIZE_W-1:0] s_c2_data_arsize,
    input  wire [`KSL_BURST_W-1:0] s_c2_data_arburst,
    input  wire                    s_c2_data_arlock,
    input  wire [`KSL_CACHE_W-1:0] s_c2_data_arcache,
    input  wire [ `KSL_PROT_W-1:0] s_c2_data_arprot,
    output wire                    s_c2_data_rvalid,
    input  wire                    s_c2_data_rready,
    output wire [   `KSL_ID_W-1:0] s_c2_data_rid,
    output wire [ `KSL_DATA_W-1:0] s_c2_data_rdata,
    output wire [ `KSL_RESP_W-1:0] s_c2_data_rresp,
    output wire                    s_c2_data_rlast,

    input wire                       c2_retire_valid_i,
    input wire [    `KSL_ADDR_W-1:0] c2_retire_pc_i,
    input wire [               31:0] c2_retire_insn_i,
    input wire [`KSL_REG_ADDR_W-1:0] c2_retire_rd_addr_i,
    input wire [    `KSL_DATA_W-1:0] c2_retire_rd_data_i,
    input wire                       c2_retire_csr_we_i,
    input wire [`KSL_CSR_ADDR_W-1:0] c2_retire_csr_addr_i,
    input wire [    `KSL_DATA_W-1:0] c2_retire_csr_data_i,
    input wire                       c2_retire_trap_i,
    input wire [   `KSL_CAUSE_W-1:0] c2_retire_cause_i,

    output wire [     `KSL_IRQ_N-1:0] c2_irq_o,
    output wire                       c2_nmi_o,
    output wire                       c2_rst_n_o,
    output wire                       c2_halt_req_o,
    input  wire                       c2_halt_ack_i,
    output wire                       c2_restore_reg_we_o,
    output wire [`KSL_REG_ADDR_W-1:0] c2_restore_reg_addr_o,
    output wire [    `KSL_DATA_W-1:0] c2_restore_reg_data_o,
    output wire                       c2_restore_csr_we_o,
    output wire [`KSL_CSR_ADDR_W-1:0] c2_restore_csr_addr_o,
    output wire [    `KSL_DATA_W-1:0] c2_restore_csr_data_o,
    output wire                       c2_restore_pc_we_o,
    output wire [    `KSL_ADDR_W-1:0] c2_restore_pc_o,
    output wire                       c2_resume_o,

    // -------------------------------------------------------------------------
    // System instruction port
    // -------------------------------------------------------------------------
    output wire                    m_instr_arvalid,
    input  wire                    m_instr_arready,
    output wire [   `KSL_ID_W-1:0] m_instr_arid,
    output wire [ `KSL_ADDR_W-1:0] m_instr_araddr,
    output wire [  `KSL_LEN_W-1:0] m_instr_arlen,
    output wire [ `KSL_SIZE_W-1:0] m_instr_arsize,
    output wire [`KSL_BURST_W-1:0] m_instr_arburst,
    output wire                    m_instr_arlock,
    output wire [`KSL_CACHE_W-1:0] m_instr_arcache,
    output wire [ `KSL_PROT_W-1:0] m_instr_arprot,
    input  wire                    m_instr_rvalid,
    output wire                    m_instr_rready,
    input  wire [   `KSL_ID_W-1:0] m_instr_rid,
    input  wire [ `KSL_DATA_W-1:0] m_instr_rdata,
    input  wire [ `KSL_RESP_W-1:0] m_instr_rresp,
    input  wire                    m_instr_rlast,

    // -------------------------------------------------------------------------
    // System data port
    // -------------------------------------------------------------------------
    output wire                    m_data_awvalid,
    input  wire                    m_data_awready,
    output wire [   `KSL_ID_W-1:0] m_data_awid,
    output wire [ `KSL_ADDR_W-1:0] m_data_awaddr,
    output wire [  `KSL_LEN_W-1:0] m_data_awlen,
    output wire [ `KSL_SIZE_W-1:0] m_data_awsize,
    output wire [`KSL_BURST_W-1:0] m_data_awburst,
    output wire                    m_data_awlock,
    output wire [`KSL_CACHE_W-1:0] m_data_awcache,
    output wire [ `KSL_PROT_W-1:0] m_data_awprot,
    output wire                    m_data_wvalid,
    input  wire                    m_data_wready,
    output wire [ `KSL_DATA_W-1:0] m_data_wdata,
    output wire [ `KSL_STRB_W-1:0] m_data_wstrb,
    output wire                    m_data_wlast,
    input  wire                    m_data_bvalid,
    output wire                    m_data_bready,
    input  wire [   `KSL_ID_W-1:0] m_data_bid,
    input  wire [ `KSL_RESP_W-1:0] m_data_bresp,
    output wire                    m_data_arvalid,
    input  wire                    m_data_arready,
    output wire [   `KSL_ID_W-1:0] m_data_arid,
    output wire [ `KSL_ADDR_W-1:0] m_data_araddr,
    output wire [  `KSL_LEN_W-1:0] m_data_arlen,
    output wire [ `KSL_SIZE_W-1:0] m_data_arsize,
    output wire [`KSL_BURST_W-1:0] m_data_arburst,
    output wire                    m_data_arlock,
    output wire [`KSL_CACHE_W-1:0] m_data_arcache,
    output wire [ `KSL_PROT_W-1:0] m_data_arprot,
    input  wire                    m_data_rvalid,
    output wire                    m_data_rready,
    input  wire [   `KSL_ID_W-1:0] m_data_rid,
    input  wire [ `KSL_DATA_W-1:0] m_data_rdata,
    input  wire [ `KSL_RESP_W-1:0] m_data_rresp,
    input  wire                    m_data_rlast,

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`KSL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // -------------------------------------------------------------------------
    // Interrupts, alarms and safety outputs
    // -------------------------------------------------------------------------
    input  wire [  `KSL_IRQ_N-1:0] irq_i,
    input  wire                    nmi_i,
    input  wire [`KSL_ALARM_N-1:0] alarm_i,
    output wire [             1:0] fail_safe_o,
    output wire                    irq_fault_o,
    output wire                    reset_req_o
);

  // ===========================================================================
  // Observation points
  // ===========================================================================
  wire                                  restore_busy  /*verilator public_flat_rd*/;
  wire                                  vote_dis  /*verilator public_flat_rd*/;
  wire [               `KSL_INFO_W-1:0] vote_dis_info  /*verilator public_flat_rd*/;

  // ===========================================================================
  // Internal nets
  // ===========================================================================
  // core bundles
  wire [                 `KSL_CO_W-1:0] core0_out;
  wire [                 `KSL_CO_W-1:0] core1_out;
  wire [                 `KSL_CO_W-1:0] core2_out;
  wire [                 `KSL_CI_W-1:0] lead_in;
  wire [               3*`KSL_CI_W-1:0] copies_in;
  wire [                 `KSL_CI_W-1:0] core0_in;
  wire [                 `KSL_CI_W-1:0] core1_in;
  wire [                 `KSL_CI_W-1:0] core2_in;
  wire                                  lead_rst_n;
  wire                                  fan_nmi_pending;

  // voter
  wire [                 `KSL_CO_W-1:0] vote;
  wire                                  vote_instr_bad;
  wire                                  vote_data_ar_bad;
  wire                                  vote_data_wr_bad;
  wire [                `KSL_REC_W-1:0] vote_rec;
  wire                                  vote_rec_valid;
  wire                                  vote_rec_checked;
  wire                                  vote_rec_pc_eq;
  wire                                  vote_halt_ack;
  wire                                  vote_nomaj;
  wire [               `KSL_INFO_W-1:0] vote_nomaj_info;
  wire                                  vote_restore_dis;
  wire [               `KSL_INFO_W-1:0] vote_restore_dis_info;
  wire                                  vote_st_hit;
  wire [            `KSL_ST_IDLE_W-1:0] vote_st_idle;
  wire [                          31:0] vote_status;

  // input queues toward the gate
  wire                                  skid_instr_arready;
  wire                                  skid_data_awready;
  wire                                  skid_data_wready;
  wire                                  skid_data_arready;
  wire                                  skid_data_empty;
  wire [                           3:0] skid_data_count;
  wire [                `KSL_SEQ_W-1:0] queued_next_seq;
  wire                                  skid_hold;
  wire                                  skid_data_bvalid;
  wire [                 `KSL_ID_W-1:0] skid_data_bid;
  wire [               `KSL_RESP_W-1:0] skid_data_bresp;
  wire                                  q_instr_arvalid;
  wire                                  q_instr_arready;
  wire [                 `KSL_ID_W-1:0] q_instr_arid;
  wire [               `KSL_ADDR_W-1:0] q_instr_araddr;
  wire [                `KSL_LEN_W-1:0] q_instr_arlen;
  wire [               `KSL_SIZE_W-1:0] q_instr_arsize;
  wire [              `KSL_BURST_W-1:0] q_instr_arburst;
  wire                                  q_instr_arlock;
  wire [              `KSL_CACHE_W-1:0] q_instr_arcache;
  wire [               `KSL_PROT_W-1:0] q_instr_arprot;
  wire                                  q_data_awvalid;
  wire                                  q_data_awready;
  wire [                 `KSL_ID_W-1:0] q_data_awid;
  wire [               `KSL_ADDR_W-1:0] q_data_awaddr;
  wire [                `KSL_LEN_W-1:0] q_data_awlen;
  wire [               `KSL_SIZE_W-1:0] q_data_awsize;
  wire [              `KSL_BURST_W-1:0] q_data_awburst;
  wire                                  q_data_awlock;
  wire [              `KSL_CACHE_W-1:0] q_data_awcache;
  wire [               `KSL_PROT_W-1:0] q_data_awprot;
  wire                                  q_data_wvalid;
  wire                                  q_data_wready;
  wire [               `KSL_DATA_W-1:0] q_data_wdata;
  wire [               `KSL_STRB_W-1:0] q_data_wstrb;
  wire                                  q_data_wlast;
  wire                                  q_data_arvalid;
  wire                                  q_data_arready;
  wire [                 `KSL_ID_W-1:0] q_data_arid;
  wire [               `KSL_ADDR_W-1:0] q_data_araddr;
  wire [                `KSL_LEN_W-1:0] q_data_arlen;
  wire [               `KSL_SIZE_W-1:0] q_data_arsize;
  wire [              `KSL_BURST_W-1:0] q_data_arburst;
  wire                                  q_data_arlock;
  wire [              `KSL_CACHE_W-1:0] q_data_arcache;
  wire [               `KSL_PROT_W-1:0] q_data_arprot;

  // gate toward core 0
  wire                                  gate_instr_rvalid;
  wire [                 `KSL_ID_W-1:0] gate_instr_rid;
  wire [               `KSL_DATA_W-1:0] gate_instr_rdata;
  wire [               `KSL_RESP_W-1:0] gate_instr_rresp;
  wire                                  gate_instr_rlast;
  wire                                  gate_data_bvalid;
  wire [                 `KSL_ID_W-1:0] gate_data_bid;
  wire [               `KSL_RESP_W-1:0] gate_data_bresp;
  wire                                  gate_data_rvalid;
  wire [                 `KSL_ID_W-1:0] gate_data_rid;
  wire [               `KSL_DATA_W-1:0] gate_data_rdata;
  wire [               `KSL_RESP_W-1:0] gate_data_rresp;
  wire                                  gate_data_rlast;

  // gate to neighbours
  wire                                  gate_drain_done;
  wire [                `KSL_SEQ_W-1:0] gate_next_seq;
  wire [            `KSL_ERR_VEC_W-1:0] gate_load_err_vec;
  wire                                  gate_src_wr_buserr;
  wire [               `KSL_ADDR_W-1:0] gate_src_wr_buserr_info;
  wire                                  gate_src_protocol;
  wire [               `KSL_ADDR_W-1:0] gate_src_protocol_info;
  wire [                           2:0] gate_hold_occ;
  wire                                  gate_log_push;
  wire [                `KSL_SEQ_W-1:0] gate_log_seq;
  wire [               `KSL_KIND_W-1:0] gate_log_kind;
  wire [               `KSL_ADDR_W-1:0] gate_log_addr;
  wire [               `KSL_SIZE_W-1:0] gate_log_size;
  wire [               `KSL_STRB_W-1:0] gate_log_strb;
  wire [               `KSL_DATA_W-1:0] gate_log_data;
  wire [                 `KSL_ID_W-1:0] gate_log_id;
  wire                                  gate_log_resp_valid;
  wire [            `KSL_LOG_PTR_W-1:0] gate_log_resp_idx;
  wire [               `KSL_DATA_W-1:0] gate_log_resp_data;
  wire [               `KSL_RESP_W-1:0] gate_log_resp_resp;
  wire                                  gate_rq_valid;
  wire [                `KSL_SEQ_W-1:0] gate_rq_seq;
  wire [               `KSL_KIND_W-1:0] gate_rq_kind;
  wire [               `KSL_ADDR_W-1:0] gate_rq_addr;
  wire [               `KSL_SIZE_W-1:0] gate_rq_size;
  wire [               `KSL_STRB_W-1:0] gate_rq_strb;
  wire [               `KSL_DATA_W-1:0] gate_rq_data;
  wire                                  gate_rq_take;

  // restore controller
  wire                                  rst_freeze;
  wire                                  rst_core_flush;
  wire                                  rst_commit_enable;
  wire                                  rst_resume;
  wire                                  rst_held;
  wire                                  rst_start;
  wire                                  rst_core_rst;
  wire                                  rst_halt_req;
  wire                                  rst_reg_we;
  wire [           `KSL_REG_ADDR_W-1:0] rst_reg_addr;
  wire [               `KSL_DATA_W-1:0] rst_reg_data;
  wire                                  rst_csr_we;
  wire [           `KSL_CSR_ADDR_W-1:0] rst_csr_addr;
  wire [               `KSL_DATA_W-1:0] rst_csr_data;
  wire                                  rst_pc_we;
  wire [               `KSL_ADDR_W-1:0] rst_pc;
  wire                                  rst_rs_start;
  wire                                  rst_escalate;
  wire [               `KSL_INFO_W-1:0] rst_escalate_info;
  wire                                  rst_drain_tmo;
  wire                                  rst_halt_tmo;
  wire                                  rst_restore_tmo;
  wire [                          15:0] rst_count;
  wire [                          15:0] rst_last_dur;

  // shadow state
  wire                                  sh_store_checked;
  wire [                `KSL_SEQ_W-1:0] sh_commit_mem_count;
  wire                                  sh_wq_high;
  wire                                  sh_nmi_taken;
  wire                                  sh_rs_valid;
  wire [                           1:0] sh_rs_kind;
  wire [           `KSL_CSR_ADDR_W-1:0] sh_rs_addr;
  wire [               `KSL_DATA_W-1:0] sh_rs_data;
  wire                                  sh_rs_last;
  wire                                  sh_rs_ue;
  wire                                  sh_src_ce;
  wire                                  sh_src_ue;
  wire [               `KSL_INFO_W-1:0] sh_src_ecc_info;
  wire                                  sh_src_wq_ovf;
  wire                                  sh_src_csr_unsh;
  wire [               `KSL_INFO_W-1:0] sh_src_csr_unsh_info;
  wire [               `KSL_ADDR_W-1:0] sh_commit_pc;
  wire [                          31:0] sh_commit_count;
  wire [                          15:0] sh_ce_count;
  wire [                          15:0] sh_ue_count;

  // self-test
  wire                                  st_busy;
  wire                                  st_inj_valid;
  wire [          `KSL_FIELD_IDX_W-1:0] st_inj_field;
  wire [                           1:0] st_inj_copy;
  wire                                  st_ecc_valid;
  wire                                  st_ecc_ready;
  wire [           `KSL_ECC_CODE_W-1:0] st_ecc_flip;
  wire                                  st_ecc_done;
  wire [               `KSL_DATA_W-1:0] st_ecc_data;
  wire                                  st_ecc_ce;
  wire                                  st_ecc_ue;
  wire                                  st_lb_valid;
  wire [            `KSL_ALM_SRC_W-1:0] st_lb_leaf;
  wire                                  st_src_fail;
  wire [               `KSL_INFO_W-1:0] st_src_fail_info;
  wire [                          31:0] st_status;

  // alarm network
  wire                                  alm_valid;
  wire [            `KSL_ALM_SRC_W-1:0] alm_src;
  wire [           `KSL_ALM_KIND_W-1:0] alm_kind;
  wire                                  alm_src_dead;
  wire [               `KSL_INFO_W-1:0] alm_src_dead_info;
  wire                                  alm_src_parity;
  wire [               `KSL_INFO_W-1:0] alm_src_parity_info;

  // configuration
  wire [                          31:0] cfg_ctrl;
  wire [                          31:0] cfg_rb_window;
  wire [                          15:0] cfg_drain_tmo;
  wire [                          15:0] cfg_halt_tmo;
  wire [                          15:0] cfg_scrub_rate;
  wire [                          15:0] cfg_selftest_period;
  wire [                          15:0] cfg_restore_tmo;
  wire [                          15:0] cfg_hb_period;
  wire [                          31:0] cfg_wdg_open;
  wire [                          31:0] cfg_wdg_close;
  wire [             `KSL_WIN_N*32-1:0] cfg_win_base;
  wire [             `KSL_WIN_N*32-1:0] cfg_win_mask;
  wire [   `KSL_SRC_N*`KSL_REACT_W-1:0] cfg_react;
  wire                                  cfg_src_integ;
  wire [               `KSL_INFO_W-1:0] cfg_src_integ_info;
  wire                                  cfg_sw_restore;
  wire                                  cfg_mm_clear;
  wire                                  cfg_sw_alarm;
  wire                                  cfg_wdg_service;
  wire                                  cfg_wdg_bad;
  wire                                  cfg_ff_clear;
  wire                                  cfg_reset_req_clear;
  wire [            `KSL_SRC_INT_N-1:0] cfg_w1c_int;
  wire [              `KSL_ALARM_N-1:0] cfg_w1c_ext;
  wire                                  cfg_inj_cmp_valid;
  wire [          `KSL_FIELD_IDX_W-1:0] cfg_inj_cmp_field;
  wire                                  cfg_inj_ecc_valid;
  wire [          `KSL_SRAM_ADDR_W-1:0] cfg_inj_ecc_word;
  wire [           `KSL_ECC_CODE_W-1:0] cfg_inj_ecc_flip;
  wire                                  cfg_inj_alarm_valid;
  wire [            `KSL_ALM_SRC_W-1:0] cfg_inj_alarm_leaf;

  // fault collector
  wire [            `KSL_SRC_INT_N-1:0] src_int;
  wire [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] src_info;
  wire                                  src_nomaj;
  wire [               `KSL_INFO_W-1:0] src_nomaj_info;
  wire                                  fc_alarm_ack;
  wire                                  fc_loopback_valid;
  wire [            `KSL_ALM_SRC_W-1:0] fc_loopback_src;
  wire                                  fc_nmi_req;
  wire                                  fc_restore_req;
  wire                                  fc_fail_safe_active;
  wire                                  fc_ff_valid;
  wire [                `KSL_SRC_W-1:0] fc_ff_src;
  wire [               `KSL_INFO_W-1:0] fc_ff_info;
  wire                                  fc_multi;
  wire [            `KSL_SRC_INT_N-1:0] fc_sticky_int;
  wire [              `KSL_ALARM_N-1:0] fc_sticky_ext;

  // ===========================================================================
  // Core output bundles
  // ===========================================================================
  assign core0_out = {
    c0_halt_ack_i,
    c0_retire_cause_i,
    c0_retire_trap_i,
    c0_retire_csr_data_i,
    c0_retire_csr_addr_i,
    c0_retire_csr_we_i,
    c0_retire_rd_data_i,
    c0_retire_rd_addr_i,
    c0_retire_insn_i,
    c0_retire_pc_i,
    c0_retire_valid_i,
    s_c0_data_rready,
    s_c0_data_arprot,
    s_c0_data_arcache,
    s_c0_data_arlock,
    s_c0_data_arburst,
    s_c0_data_arsize,
    s_c0_data_arlen,
    s_c0_data_araddr,
    s_c0_data_arid,
    s_c0_data_arvalid,
    s_c0_data_bready,
    s_c0_data_wlast,
    s_c0_data_wstrb,
    s_c0_data_wdata,
    s_c0_data_wvalid,
    s_c0_data_awprot,
    s_c0_data_awcache,
    s_c0_data_awlock,
    s_c0_data_awburst,
    s_c0_data_awsize,
    s_c0_data_awlen,
    s_c0_data_awaddr,
    s_c0_data_awid,
    s_c0_data_awvalid,
    s_c0_instr_rready,
    s_c0_instr_arprot,
    s_c0_instr_arcache,
    s_c0_instr_arlock,
    s_c0_instr_arburst,
    s_c0_instr_arsize,
    s_c0_instr_arlen,
    s_c0_instr_araddr,
    s_c0_instr_arid,
    s_c0_instr_arvalid
  };

  assign core1_out = {
    c1_halt_ack_i,
    c1_retire_cause_i,
    c1_retire_trap_i,
    c1_retire_csr_data_i,
    c1_retire_csr_addr_i,
    c1_retire_csr_we_i,
    c1_retire_rd_data_i,
    c1_retire_rd_addr_i,
    c1_retire_insn_i,
    c1_retire_pc_i,
    c1_retire_valid_i,
    s_c1_data_rready,
    s_c1_data_arprot,
    s_c1_data_arcache,
    s_c1_data_arlock,
    s_c1_data_arburst,
    s_c1_data_arsize,
    s_c1_data_arlen,
    s_c1_data_araddr,
    s_c1_data_arid,
    s_c1_data_arvalid,
    s_c1_data_bready,
    s_c1_data_wlast,
    s_c1_data_wstrb,
    s_c1_data_wdata,
    s_c1_data_wvalid,
    s_c1_data_awprot,
    s_c1_data_awcache,
    s_c1_data_awlock,
    s_c1_data_awburst,
    s_c1_data_awsize,
    s_c1_data_awlen,
    s_c1_data_awaddr,
    s_c1_data_awid,
    s_c1_data_awvalid,
    s_c1_instr_rready,
    s_c1_instr_arprot,
    s_c1_instr_arcache,
    s_c1_instr_arlock,
    s_c1_instr_arburst,
    s_c1_instr_arsize,
    s_c1_instr_arlen,
    s_c1_instr_araddr,
    s_c1_instr_arid,
    s_c1_instr_arvalid
  };

  assign core2_out = {
    c2_halt_ack_i,
    c2_retire_cause_i,
    c2_retire_trap_i,
    c2_retire_csr_data_i,
    c2_retire_csr_addr_i,
    c2_retire_csr_we_i,
    c2_retire_rd_data_i,
    c2_retire_rd_addr_i,
    c2_retire_insn_i,
    c2_retire_pc_i,
    c2_retire_valid_i,
    s_c2_data_rready,
    s_c2_data_arprot,
    s_c2_data_arcache,
    s_c2_data_arlock,
    s_c2_data_arburst,
    s_c2_data_arsize,
    s_c2_data_arlen,
    s_c2_data_araddr,
    s_c2_data_arid,
    s_c2_data_arvalid,
    s_c2_data_bready,
    s_c2_data_wlast,
    s_c2_data_wstrb,
    s_c2_data_wdata,
    s_c2_data_wvalid,
    s_c2_data_awprot,
    s_c2_data_awcache,
    s_c2_data_awlock,
    s_c2_data_awburst,
    s_c2_data_awsize,
    s_c2_data_awlen,
    s_c2_data_awaddr,
    s_c2_data_awid,
    s_c2_data_awvalid,
    s_c2_instr_rready,
    s_c2_instr_arprot,
    s_c2_instr_arcache,
    s_c2_instr_arlock,
    s_c2_instr_arburst,
    s_c2_instr_arsize,
    s_c2_instr_arlen,
    s_c2_instr_araddr,
    s_c2_instr_arid,
    s_c2_instr_arvalid
  };

  // ===========================================================================
  // Core input bundle, leading copy
  // ===========================================================================
  // IRQ and NMI fields are filled in by the fan-out. The request readies and
  // the write response come from the input queues, the read data from the gate.
  // The cores leave reset one cycle after rst_n rises, from a register, so
  // that no core reset output follows the reset pin in the same cycle.
  reg core_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_run_reg <= 1'b0;
    end else begin
      core_run_reg <= 1'b1;
    end
  end

  assign lead_rst_n = core_run_reg & ~rst_core_rst;

  // Response valids are masked with the core reset. An escalation from idle
  // or from the quiesce step resets the cores in the cycle of the freeze, so
  // a beat or posted response loaded at the edge before would otherwise
  // still be shown in the first cycle of the reset.
  wire lead_instr_rvalid;
  wire lead_data_bvalid;
  wire lead_data_rvalid;

  assign lead_instr_rvalid = gate_instr_rvalid & lead_rst_n;
  assign lead_data_bvalid = skid_data_bvalid & lead_rst_n;
  assign lead_data_rvalid = gate_data_rvalid & lead_rst_n;

  assign lead_in = {
    lead_rst_n,
    1'b0,
    {`KSL_IRQ_N{1'b0}},
    rst_resume,
    rst_pc,
    rst_pc_we,
    rst_csr_data,
    rst_csr_addr,
    rst_csr_we,
    rst_reg_data,
    rst_reg_addr,
    rst_reg_we,
    rst_halt_req,
    gate_data_rlast,
    gate_data_rresp,
    gate_data_rdata,
    gate_data_rid,
    lead_data_rvalid,
    skid_data_arready,
    skid_data_bresp,
    skid_data_bid,
    lead_data_bvalid,
    skid_data_wready,
    skid_data_awready,
    gate_instr_rlast,
    gate_instr_rresp,
    gate_instr_rdata,
    gate_instr_rid,
    lead_instr_rvalid,
    skid_instr_arready
  };

  // ===========================================================================
  // Input fan-out and skew
  // ===========================================================================
  ksl_fanout #(
      .COPIES(3),
      .STEP  (1)
  ) u_fanout (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lead_i              (lead_in),
      .irq_i               (irq_i),
      .nmi_i               (nmi_i),
      .nmi_react_i         (fc_nmi_req),
      .nmi_taken_i         (sh_nmi_taken),
      .irq_mask_i          (1'b0),
      .split_i             (1'b0),
      .split_resp_i        ({(`KSL_CI_D_RLAST + 1) {1'b0}}),
      .split_retire_valid_i(1'b0),
      .split_retire_trap_i (1'b0),
      .split_retire_cause_i({`KSL_CAUSE_W{1'b0}}),
      .copy_o              (copies_in),
      .nmi_pending_o       (fan_nmi_pending)
  );

  assign core0_in              = copies_in[`KSL_CI_W-1:0];
  assign core1_in              = copies_in[2*`KSL_CI_W-1:`KSL_CI_W];
  assign core2_in              = copies_in[3*`KSL_CI_W-1:2*`KSL_CI_W];

  // ===========================================================================
  // Core input unpacking
  // ===========================================================================
  assign s_c0_instr_arready    = core0_in[`KSL_CI_I_ARREADY];
  assign s_c0_instr_rvalid     = core0_in[`KSL_CI_I_RVALID];
  assign s_c0_instr_rid        = core0_in[`KSL_CI_I_RID+:`KSL_ID_W];
  assign s_c0_instr_rdata      = core0_in[`KSL_CI_I_RDATA+:`KSL_DATA_W];
  assign s_c0_instr_rresp      = core0_in[`KSL_CI_I_RRESP+:`KSL_RESP_W];
  assign s_c0_instr_rlast      = core0_in[`KSL_CI_I_RLAST];
  assign s_c0_data_awready     = core0_in[`KSL_CI_D_AWREADY];
  assign s_c0_data_wready      = core0_in[`KSL_CI_D_WREADY];
  assign s_c0_data_bvalid      = core0_in[`KSL_CI_D_BVALID];
  assign s_c0_data_bid         = core0_in[`KSL_CI_D_BID+:`KSL_ID_W];
  assign s_c0_data_bresp       = core0_in[`KSL_CI_D_BRESP+:`KSL_RESP_W];
  assign s_c0_data_arready     = core0_in[`KSL_CI_D_ARREADY];
  assign s_c0_data_rvalid      = core0_in[`KSL_CI_D_RVALID];
  assign s_c0_data_rid         = core0_in[`KSL_CI_D_RID+:`KSL_ID_W];
  assign s_c0_data_rdata       = core0_in[`KSL_CI_D_RDATA+:`KSL_DATA_W];
  assign s_c0_data_rresp       = core0_in[`KSL_CI_D_RRESP+:`KSL_RESP_W];
  assign s_c0_data_rlast       = core0_in[`KSL_CI_D_RLAST];
  assign c0_halt_req_o         = core0_in[`KSL_CI_HALT_REQ];
  assign c0_restore_reg_we_o   = core0_in[`KSL_CI_REG_WE];
  assign c0_restore_reg_addr_o = core0_in[`KSL_CI_REG_ADDR+:`KSL_REG_ADDR_W];
  assign c0_restore_reg_data_o = core0_in[`KSL_CI_REG_DATA+:`KSL_DATA_W];
  assign c0_restore_csr_we_o   = core0_in[`KSL_CI_CSR_WE];
  assign c0_restore_csr_addr_o = core0_in[`KSL_CI_CSR_ADDR+:`KSL_CSR_ADDR_W];
  assign c0_restore_csr_data_o = core0_in[`KSL_CI_CSR_DATA+:`KSL_DATA_W];
  assign c0_restore_pc_we_o    = core0_in[`KSL_CI_PC_WE];
  assign c0_restore_pc_o       = core0_in[`KSL_CI_PC+:`KSL_ADDR_W];
  assign c0_resume_o           = core0_in[`KSL_CI_RESUME];
  assign c0_irq_o              = core0_in[`KSL_CI_IRQ+:`KSL_IRQ_N];
  assign c0_nmi_o              = core0_in[`KSL_CI_NMI];
  assign c0_rst_n_o            = core0_in[`KSL_CI_RST_N];

  assign s_c1_instr_arready    = core1_in[`KSL_CI_I_ARREADY];
  assign s_c1_instr_rvalid     = core1_in[`KSL_CI_I_RVALID];
  assign s_c1_instr_rid        = core1_in[`KSL_CI_I_RID+:`KSL_ID_W];
  assign s_c1_instr_rdata      = core1_in[`KSL_CI_I_RDATA+:`KSL_DATA_W];
  assign s_c1_instr_rresp      = core1_in[`KSL_CI_I_RRESP+:`KSL_RESP_W];
  assign s_c1_instr_rlast      = core1_in[`KSL_CI_I_RLAST];
  assign s_c1_data_awready     = core1_in[`KSL_CI_D_AWREADY];
  assign s_c1_data_wready      = core1_in[`KSL_CI_D_WREADY];
  assign s_c1_data_bvalid      = core1_in[`KSL_CI_D_BVALID];
  assign s_c1_data_bid         = core1_in[`KSL_CI_D_BID+:`KSL_ID_W];
  assign s_c1_data_bresp       = core1_in[`KSL_CI_D_BRESP+:`KSL_RESP_W];
  assign s_c1_data_arready     = core1_in[`KSL_CI_D_ARREADY];
  assign s_c1_data_rvalid      = core1_in[`KSL_CI_D_RVALID];
  assign s_c1_data_rid         = core1_in[`KSL_CI_D_RID+:`KSL_ID_W];
  assign s_c1_data_rdata       = core1_in[`KSL_CI_D_RDATA+:`KSL_DATA_W];
  assign s_c1_data_rresp       = core1_in[`KSL_CI_D_RRESP+:`KSL_RESP_W];
  assign s_c1_data_rlast       = core1_in[`KSL_CI_D_RLAST];
  assign c1_halt_req_o         = core1_in[`KSL_CI_HALT_REQ];
  assign c1_restore_reg_we_o   = core1_in[`KSL_CI_REG_WE];
  assign c1_restore_reg_addr_o = core1_in[`KSL_CI_REG_ADDR+:`KSL_REG_ADDR_W];
  assign c1_restore_reg_data_o = core1_in[`KSL_CI_REG_DATA+:`KSL_DATA_W];
  assign c1_restore_csr_we_o   = core1_in[`KSL_CI_CSR_WE];
  assign c1_restore_csr_addr_o = core1_in[`KSL_CI_CSR_ADDR+:`KSL_CSR_ADDR_W];
  assign c1_restore_csr_data_o = core1_in[`KSL_CI_CSR_DATA+:`KSL_DATA_W];
  assign c1_restore_pc_we_o    = core1_in[`KSL_CI_PC_WE];
  assign c1_restore_pc_o       = core1_in[`KSL_CI_PC+:`KSL_ADDR_W];
  assign c1_resume_o           = core1_in[`KSL_CI_RESUME];
  assign c1_irq_o              = core1_in[`KSL_CI_IRQ+:`KSL_IRQ_N];
  assign c1_nmi_o              = core1_in[`KSL_CI_NMI];
  assign c1_rst_n_o            = core1_in[`KSL_CI_RST_N];

  assign s_c2_instr_arready    = core2_in[`KSL_CI_I_ARREADY];
  assign s_c2_instr_rvalid     = core2_in[`KSL_CI_I_RVALID];
  assign s_c2_instr_rid        = core2_in[`KSL_CI_I_RID+:`KSL_ID_W];
  assign s_c2_instr_rdata      = core2_in[`KSL_CI_I_RDATA+:`KSL_DATA_W];
  assign s_c2_instr_rresp      = core2_in[`KSL_CI_I_RRESP+:`KSL_RESP_W];
  assign s_c2_instr_rlast      = core2_in[`KSL_CI_I_RLAST];
  assign s_c2_data_awready     = core2_in[`KSL_CI_D_AWREADY];
  assign s_c2_data_wready      = core2_in[`KSL_CI_D_WREADY];
  assign s_c2_data_bvalid      = core2_in[`KSL_CI_D_BVALID];
  assign s_c2_data_bid         = core2_in[`KSL_CI_D_BID+:`KSL_ID_W];
  assign s_c2_data_bresp       = core2_in[`KSL_CI_D_BRESP+:`KSL_RESP_W];
  assign s_c2_data_arready     = core2_in[`KSL_CI_D_ARREADY];
  assign s_c2_data_rvalid      = core2_in[`KSL_CI_D_RVALID];
  assign s_c2_data_rid         = core2_in[`KSL_CI_D_RID+:`KSL_ID_W];
  assign s_c2_data_rdata       = core2_in[`KSL_CI_D_RDATA+:`KSL_DATA_W];
  assign s_c2_data_rresp       = core2_in[`KSL_CI_D_RRESP+:`KSL_RESP_W];
  assign s_c2_data_rlast       = core2_in[`KSL_CI_D_RLAST];
  assign c2_halt_req_o         = core2_in[`KSL_CI_HALT_REQ];
  assign c2_restore_reg_we_o   = core2_in[`KSL_CI_REG_WE];
  assign c2_restore_reg_addr_o = core2_in[`KSL_CI_REG_ADDR+:`KSL_REG_ADDR_W];
  assign c2_restore_reg_data_o = core2_in[`KSL_CI_REG_DATA+:`KSL_DATA_W];
  assign c2_restore_csr_we_o   = core2_in[`KSL_CI_CSR_WE];
  assign c2_restore_csr_addr_o = core2_in[`KSL_CI_CSR_ADDR+:`KSL_CSR_ADDR_W];
  assign c2_restore_csr_data_o = core2_in[`KSL_CI_CSR_DATA+:`KSL_DATA_W];
  assign c2_restore_pc_we_o    = core2_in[`KSL_CI_PC_WE];
  assign c2_restore_pc_o       = core2_in[`KSL_CI_PC+:`KSL_ADDR_W];
  assign c2_resume_o           = core2_in[`KSL_CI_RESUME];
  assign c2_irq_o              = core2_in[`KSL_CI_IRQ+:`KSL_IRQ_N];
  assign c2_nmi_o              = core2_in[`KSL_CI_NMI];
  assign c2_rst_n_o            = core2_in[`KSL_CI_RST_N];

  // ===========================================================================
  // Voter
  // ===========================================================================
  ksl_voter u_voter (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .copy0_i               (core0_out),
      .copy1_i               (core1_out),
      .copy2_i               (core2_out),
      .core_rst_n_i          (lead_rst_n),
      .restore_busy_i        (restore_busy),
      .restore_held_i        (rst_held),
      .restore_start_i       (rst_start),
      .sw_inj_valid_i        (cfg_inj_cmp_valid),
      .sw_inj_field_i        (cfg_inj_cmp_field),
      .st_inj_valid_i        (st_inj_valid),
      .st_inj_field_i        (st_inj_field),
      .st_inj_copy_i         (st_inj_copy),
      .st_hit_o              (vote_st_hit),
      .st_idle_o             (vote_st_idle),
      .vote_o                (vote),
      .instr_bad_o           (vote_instr_bad),
      .data_ar_bad_o         (vote_data_ar_bad),
      .data_wr_bad_o         (vote_data_wr_bad),
      .rec_o                 (vote_rec),
      .rec_valid_o           (vote_rec_valid),
      .rec_checked_o         (vote_rec_checked),
      .rec_pc_eq_o           (vote_rec_pc_eq),
      .halt_ack_o            (vote_halt_ack),
      .src_dis_o             (vote_dis),
      .src_dis_info_o        (vote_dis_info),
      .src_nomaj_o           (vote_nomaj),
      .src_nomaj_info_o      (vote_nomaj_info),
      .src_restore_dis_o     (vote_restore_dis),
      .src_restore_dis_info_o(vote_restore_dis_info),
      .vote_status_o         (vote_status)
  );

  // ===========================================================================
  // Input queues in front of the gate
  // ===========================================================================
  // The readies look at no valid, so they are withdrawn once the voted halt
  // acknowledge of a restore is high. The queue then settles two cycles
  // later, and the quiesce point cannot be held off by readies that nothing
  // will take. The voted acknowledge lags core 0 by three cycles at resume,
  // so it holds nothing once the restore is over, and core 0 finds its
  // readies high in the cycle of its resume.
  assign skid_hold = rst_freeze | (vote_halt_ack & restore_busy);

  ksl_gate_skid u_skid (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush_i             (rst_core_flush),
      .hold_i              (skid_hold),
      .lead_instr_arready_o(skid_instr_arready),
      .lead_data_awready_o (skid_data_awready),
      .lead_data_wready_o  (skid_data_wready),
      .lead_data_arready_o (skid_data_arready),
      .lead_data_bvalid_o  (skid_data_bvalid),
      .lead_data_bid_o     (skid_data_bid),
      .lead_data_bresp_o   (skid_data_bresp),
      .vote_i              (vote),
      .vote_instr_bad_i    (vote_instr_bad),
      .vote_data_ar_bad_i  (vote_data_ar_bad),
      .vote_data_wr_bad_i  (vote_data_wr_bad),
      .g_instr_arvalid     (q_instr_arvalid),
      .g_instr_arready     (q_instr_arready),
      .g_instr_arid        (q_instr_arid),
      .g_instr_araddr      (q_instr_araddr),
      .g_instr_arlen       (q_instr_arlen),
      .g_instr_arsize      (q_instr_arsize),
      .g_instr_arburst     (q_instr_arburst),
      .g_instr_arlock      (q_instr_arlock),
      .g_instr_arcache     (q_instr_arcache),
      .g_instr_arprot      (q_instr_arprot),
      .g_data_awvalid      (q_data_awvalid),
      .g_data_awready      (q_data_awready),
      .g_data_awid         (q_data_awid),
      .g_data_awaddr       (q_data_awaddr),
      .g_data_awlen        (q_data_awlen),
      .g_data_awsize       (q_data_awsize),
      .g_data_awburst      (q_data_awburst),
      .g_data_awlock       (q_data_awlock),
      .g_data_awcache      (q_data_awcache),
      .g_data_awprot       (q_data_awprot),
      .g_data_wvalid       (q_data_wvalid),
      .g_data_wready       (q_data_wready),
      .g_data_wdata        (q_data_wdata),
      .g_data_wstrb        (q_data_wstrb),
      .g_data_wlast        (q_data_wlast),
      .g_data_arvalid      (q_data_arvalid),
      .g_data_arready      (q_data_arready),
      .g_data_arid         (q_data_arid),
      .g_data_araddr       (q_data_araddr),
      .g_data_arlen        (q_data_arlen),
      .g_data_arsize       (q_data_arsize),
      .g_data_arburst      (q_data_arburst),
      .g_data_arlock       (q_data_arlock),
      .g_data_arcache      (q_data_arcache),
      .g_data_arprot       (q_data_arprot),
      .data_empty_o        (skid_data_empty),
      .data_count_o        (skid_data_count)
  );

  // ===========================================================================
  // Commit gate
  // ===========================================================================
  // Every request reaches the gate voted, so the compare condition of each
  // release rule is met in the cycle it is read. There is no I/O log: a
  // restore resumes after the last released access, so nothing is logged or
  // replayed and the log port is held ready and empty. The cores keep RREADY
  // and BREADY high from reset, so the response readies are tied high and a
  // copy-0 fault on them is only reported. The gate's own write response is
  // dropped, because the input queue posts it.
  ksl_commit_gate #(
      .VOTED(1)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_instr_arvalid     (q_instr_arvalid),
      .s_instr_arready     (q_instr_arready),
      .s_instr_arid        (q_instr_arid),
      .s_instr_araddr      (q_instr_araddr),
      .s_instr_arlen       (q_instr_arlen),
      .s_instr_arsize      (q_instr_arsize),
      .s_instr_arburst     (q_instr_arburst),
      .s_instr_arlock      (q_instr_arlock),
      .s_instr_arcache     (q_instr_arcache),
      .s_instr_arprot      (q_instr_arprot),
      .s_instr_rvalid      (gate_instr_rvalid),
      .s_instr_rready      (1'b1),
      .s_instr_rid         (gate_instr_rid),
      .s_instr_rdata       (gate_instr_rdata),
      .s_instr_rresp       (gate_instr_rresp),
      .s_instr_rlast       (gate_instr_rlast),
      .s_data_awvalid      (q_data_awvalid),
      .s_data_awready      (q_data_awready),
      .s_data_awid         (q_data_awid),
      .s_data_awaddr       (q_data_awaddr),
      .s_data_awlen        (q_data_awlen),
      .s_data_awsize       (q_data_awsize),
      .s_data_awburst      (q_data_awburst),
      .s_data_awlock       (q_data_awlock),
      .s_data_awcache      (q_data_awcache),
      .s_data_awprot       (q_data_awprot),
      .s_data_wvalid       (q_data_wvalid),
      .s_data_wready       (q_data_wready),
      .s_data_wdata        (q_data_wdata),
      .s_data_wstrb        (q_data_wstrb),
      .s_data_wlast        (q_data_wlast),
      .s_data_bvalid       (gate_data_bvalid),
      .s_data_bready       (1'b1),
      .s_data_bid          (gate_data_bid),
      .s_data_bresp        (gate_data_bresp),
      .s_data_arvalid      (q_data_arvalid),
      .s_data_arready      (q_data_arready),
      .s_data_arid         (q_data_arid),
      .s_data_araddr       (q_data_araddr),
      .s_data_arlen        (q_data_arlen),
      .s_data_arsize       (q_data_arsize),
      .s_data_arburst      (q_data_arburst),
      .s_data_arlock       (q_data_arlock),
      .s_data_arcache      (q_data_arcache),
      .s_data_arprot       (q_data_arprot),
      .s_data_rvalid       (gate_data_rvalid),
      .s_data_rready       (1'b1),
      .s_data_rid          (gate_data_rid),
      .s_data_rdata        (gate_data_rdata),
      .s_data_rresp        (gate_data_rresp),
      .s_data_rlast        (gate_data_rlast),
      .m_instr_arvalid     (m_instr_arvalid),
      .m_instr_arready     (m_instr_arready),
      .m_instr_arid        (m_instr_arid),
      .m_instr_araddr      (m_instr_araddr),
      .m_instr_arlen       (m_instr_arlen),
      .m_instr_arsize      (m_instr_arsize),
      .m_instr_arburst     (m_instr_arburst),
      .m_instr_arlock      (m_instr_arlock),
      .m_instr_arcache     (m_instr_arcache),
      .m_instr_arprot      (m_instr_arprot),
      .m_instr_rvalid      (m_instr_rvalid),
      .m_instr_rready      (m_instr_rready),
      .m_instr_rid         (m_instr_rid),
      .m_instr_rdata       (m_instr_rdata),
      .m_instr_rresp       (m_instr_rresp),
      .m_instr_rlast       (m_instr_rlast),
      .m_data_awvalid      (m_data_awvalid),
      .m_data_awready      (m_data_awready),
      .m_data_awid         (m_data_awid),
      .m_data_awaddr       (m_data_awaddr),
      .m_data_awlen        (m_data_awlen),
      .m_data_awsize       (m_data_awsize),
      .m_data_awburst      (m_data_awburst),
      .m_data_awlock       (m_data_awlock),
      .m_data_awcache      (m_data_awcache),
      .m_data_awprot       (m_data_awprot),
      .m_data_wvalid       (m_data_wvalid),
      .m_data_wready       (m_data_wready),
      .m_data_wdata        (m_data_wdata),
      .m_data_wstrb        (m_data_wstrb),
      .m_data_wlast        (m_data_wlast),
      .m_data_bvalid       (m_data_bvalid),
      .m_data_bready       (m_data_bready),
      .m_data_bid          (m_data_bid),
      .m_data_bresp        (m_data_bresp),
      .m_data_arvalid      (m_data_arvalid),
      .m_data_arready      (m_data_arready),
      .m_data_arid         (m_data_arid),
      .m_data_araddr       (m_data_araddr),
      .m_data_arlen        (m_data_arlen),
      .m_data_arsize       (m_data_arsize),
      .m_data_arburst      (m_data_arburst),
      .m_data_arlock       (m_data_arlock),
      .m_data_arcache      (m_data_arcache),
      .m_data_arprot       (m_data_arprot),
      .m_data_rvalid       (m_data_rvalid),
      .m_data_rready       (m_data_rready),
      .m_data_rid          (m_data_rid),
      .m_data_rdata        (m_data_rdata),
      .m_data_rresp        (m_data_rresp),
      .m_data_rlast        (m_data_rlast),
      .win_base_i          (cfg_win_base),
      .win_mask_i          (cfg_win_mask),
      .cmp_eq_instr_ar_i   (1'b1),
      .cmp_eq_data_aw_i    (1'b1),
      .cmp_eq_data_w_i     (1'b1),
      .cmp_eq_data_ar_i    (1'b1),
      .store_checked_i     (sh_store_checked),
      .mm_valid_i          (1'b0),
      .freeze_i            (rst_freeze),
      .core_flush_i        (rst_core_flush),
      .resume_i            (rst_resume),
      .drain_done_o        (gate_drain_done),
      .commit_mem_count_i  (sh_commit_mem_count),
      .next_seq_o          (gate_next_seq),
      .load_err_vec_o      (gate_load_err_vec),
      .wq_high_i           (sh_wq_high),
      .log_push_o          (gate_log_push),
      .log_ready_i         (1'b1),
      .log_push_idx_i      ({`KSL_LOG_PTR_W{1'b0}}),
      .log_seq_o           (gate_log_seq),
      .log_kind_o          (gate_log_kind),
      .log_addr_o          (gate_log_addr),
      .log_size_o          (gate_log_size),
      .log_strb_o          (gate_log_strb),
      .log_data_o          (gate_log_data),
      .log_id_o            (gate_log_id),
      .log_resp_valid_o    (gate_log_resp_valid),
      .log_resp_idx_o      (gate_log_resp_idx),
      .log_resp_data_o     (gate_log_resp_data),
      .log_resp_resp_o     (gate_log_resp_resp),
      .replay_active_i     (1'b0),
      .replay_seq_i        ({`KSL_SEQ_W{1'b0}}),
      .rq_valid_o          (gate_rq_valid),
      .rq_seq_o            (gate_rq_seq),
      .rq_kind_o           (gate_rq_kind),
      .rq_addr_o           (gate_rq_addr),
      .rq_size_o           (gate_rq_size),
      .rq_strb_o           (gate_rq_strb),
      .rq_data_o           (gate_rq_data),
      .rq_hit_i            (1'b0),
      .rq_match_i          (1'b0),
      .rq_done_i           (1'b0),
      .rq_rdata_i          ({`KSL_DATA_W{1'b0}}),
      .rq_rresp_i          ({`KSL_RESP_W{1'b0}}),
      .rq_take_o           (gate_rq_take),
      .src_wr_buserr_o     (gate_src_wr_buserr),
      .src_wr_buserr_info_o(gate_src_wr_buserr_info),
      .src_protocol_o      (gate_src_protocol),
      .src_protocol_info_o (gate_src_protocol_info),
      .hold_occ_o          (gate_hold_occ)
  );

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  // The voted, checked retire stream commits. A record without a majority is
  // not checked, which stops the commit, and the differences that the vote
  // masks never do.
  // A store that core 0 has handed to the data input queue is counted as
  // taken. Every queued entry enters the gate in order before the quiesce
  // point, and waiting for the gate instead lets a core that retires from its
  // fetch buffer overrun the record queue behind a queued store.
  assign queued_next_seq = gate_next_seq + {{(`KSL_SEQ_W - 4) {1'b0}}, skid_data_count};

  ksl_shadow #(
      .NMI_VECTOR  (NMI_VECTOR),
      .RESET_VECTOR(RESET_VECTOR)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_i              (vote_rec),
      .rec_valid_i        (vote_rec_valid),
      .rec_checked_i      (vote_rec_checked),
      .rec_pc_eq_i        (vote_rec_pc_eq),
      .diff_any_i         (1'b0),
      .mm_valid_i         (1'b0),
      .freeze_i           (rst_freeze),
      .commit_enable_i    (rst_commit_enable),
      .next_seq_i         (queued_next_seq),
      .load_err_vec_i     (gate_load_err_vec),
      .replay_active_i    (1'b0),
      .replay_seq_i       ({`KSL_SEQ_W{1'b0}}),
      .store_checked_o    (sh_store_checked),
      .commit_mem_count_o (sh_commit_mem_count),
      .wq_high_o          (sh_wq_high),
      .nmi_taken_o        (sh_nmi_taken),
      .rs_start_i         (rst_rs_start),
      .rs_valid_o         (sh_rs_valid),
      .rs_kind_o          (sh_rs_kind),
      .rs_addr_o          (sh_rs_addr),
      .rs_data_o          (sh_rs_data),
      .rs_last_o          (sh_rs_last),
      .rs_ue_o            (sh_rs_ue),
      .scrub_en_i         (cfg_ctrl[1]),
      .scrub_rate_i       (cfg_scrub_rate),
      .inj_valid_i        (cfg_inj_ecc_valid),
      .inj_word_i         (cfg_inj_ecc_word),
      .inj_flip_i         (cfg_inj_ecc_flip),
      .st_ecc_valid_i     (st_ecc_valid),
      .st_ecc_ready_o     (st_ecc_ready),
      .st_ecc_flip_i      (st_ecc_flip),
      .st_ecc_done_o      (st_ecc_done),
      .st_ecc_data_o      (st_ecc_data),
      .st_ecc_ce_o        (st_ecc_ce),
      .st_ecc_ue_o        (st_ecc_ue),
      .src_ce_o           (sh_src_ce),
      .src_ue_o           (sh_src_ue),
      .src_ecc_info_o     (sh_src_ecc_info),
      .src_wq_ovf_o       (sh_src_wq_ovf),
      .src_csr_unsh_o     (sh_src_csr_unsh),
      .src_csr_unsh_info_o(sh_src_csr_unsh_info),
      .commit_pc_o        (sh_commit_pc),
      .commit_count_o     (sh_commit_count),
      .ce_count_o         (sh_ce_count),
      .ue_count_o         (sh_ue_count)
  );

  // ===========================================================================
  // Restore controller
  // ===========================================================================
  ksl_voter_restore u_restore (
      .clk                (clk),
      .rst_n              (rst_n),
      .dis_i              (vote_dis),
      .nomaj_i            (vote_nomaj),
      .restore_dis_i      (vote_restore_dis),
      .react_restore_i    (fc_restore_req),
      .sw_restore_i       (cfg_sw_restore),
      .rb_enable_i        (cfg_ctrl[0]),
      .rb_window_i        (cfg_rb_window),
      .drain_tmo_i        (cfg_drain_tmo),
      .halt_tmo_i         (cfg_halt_tmo),
      .restore_tmo_i      (cfg_restore_tmo),
      .vote_halt_ack_i    (vote_halt_ack),
      .skid_empty_i       (skid_data_empty),
      .next_seq_i         (gate_next_seq),
      .commit_mem_count_i (sh_commit_mem_count),
      .drain_done_i       (gate_drain_done),
      .halt_ack0_i        (c0_halt_ack_i),
      .halt_ack1_i        (c1_halt_ack_i),
      .halt_ack2_i        (c2_halt_ack_i),
      .rs_ue_i            (sh_rs_ue),
      .rs_start_o         (rst_rs_start),
      .rs_valid_i         (sh_rs_valid),
      .rs_kind_i          (sh_rs_kind),
      .rs_addr_i          (sh_rs_addr),
      .rs_data_i          (sh_rs_data),
      .rs_last_i          (sh_rs_last),
      .freeze_o           (rst_freeze),
      .core_flush_o       (rst_core_flush),
      .commit_enable_o    (rst_commit_enable),
      .resume_o           (rst_resume),
      .busy_o             (restore_busy),
      .start_o            (rst_start),
      .held_o             (rst_held),
      .core_rst_o         (rst_core_rst),
      .halt_req_o         (rst_halt_req),
      .reg_we_o           (rst_reg_we),
      .reg_addr_o         (rst_reg_addr),
      .reg_data_o         (rst_reg_data),
      .csr_we_o           (rst_csr_we),
      .csr_addr_o         (rst_csr_addr),
      .csr_data_o         (rst_csr_data),
      .pc_we_o            (rst_pc_we),
      .pc_o               (rst_pc),
      .src_escalate_o     (rst_escalate),
      .src_escalate_info_o(rst_escalate_info),
      .src_drain_tmo_o    (rst_drain_tmo),
      .src_halt_tmo_o     (rst_halt_tmo),
      .src_restore_tmo_o  (rst_restore_tmo),
      .rb_count_o         (rst_count),
      .rb_last_dur_o      (rst_last_dur)
  );

  // ===========================================================================
  // Latent-fault self-test
  // ===========================================================================
  assign st_busy = restore_busy;

  ksl_selftest #(
      .COPIES(3)
  ) u_selftest (
      .clk             (clk),
      .rst_n           (rst_n),
      .split_i         (1'b0),
      .enable_i        (cfg_ctrl[2]),
      .period_i        (cfg_selftest_period),
      .busy_i          (st_busy),
      .st_inj_valid_o  (st_inj_valid),
      .st_inj_field_o  (st_inj_field),
      .st_inj_copy_o   (st_inj_copy),
      .st_idle_i       (vote_st_idle),
      .st_hit_i        (vote_st_hit),
      .st_ecc_valid_o  (st_ecc_valid),
      .st_ecc_ready_i  (st_ecc_ready),
      .st_ecc_flip_o   (st_ecc_flip),
      .st_ecc_done_i   (st_ecc_done),
      .st_ecc_data_i   (st_ecc_data),
      .st_ecc_ce_i     (st_ecc_ce),
      .st_ecc_ue_i     (st_ecc_ue),
      .lb_valid_o      (st_lb_valid),
      .lb_leaf_o       (st_lb_leaf),
      .loopback_valid_i(fc_loopback_valid),
      .loopback_src_i  (fc_loopback_src),
      .src_fail_o      (st_src_fail),
      .src_fail_info_o (st_src_fail_info),
      .status_o        (st_status)
  );

  // ===========================================================================
  // Alarm network
  // ===========================================================================
  ksl_alarm_tree u_alarm_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .alarm_i          (alarm_i),
      .inj_valid_i      (cfg_inj_alarm_valid),
      .inj_leaf_i       (cfg_inj_alarm_leaf),
      .lb_valid_i       (st_lb_valid),
      .lb_leaf_i        (st_lb_leaf),
      .hb_period_i      (cfg_hb_period),
      .alarm_valid_o    (alm_valid),
      .alarm_ack_i      (fc_alarm_ack),
      .alarm_src_o      (alm_src),
      .alarm_kind_o     (alm_kind),
      .src_dead_o       (alm_src_dead),
      .src_dead_info_o  (alm_src_dead_info),
      .src_parity_o     (alm_src_parity),
      .src_parity_info_o(alm_src_parity_info)
  );

  // ===========================================================================
  // Fault sources
  // ===========================================================================
  assign src_nomaj = vote_nomaj;
  assign src_nomaj_info = vote_nomaj_info;

  // Sources 0, 2 and 10 belong to the compare, the I/O log and the drain of
  // the dual build. The watchdog is raised inside the collector.
  assign src_int = {
    11'd0,
    vote_restore_dis,
    rst_restore_tmo,
    alm_src_parity,
    src_nomaj,
    vote_dis,
    cfg_sw_alarm,
    st_src_fail,
    alm_src_dead,
    1'b0,
    rst_halt_tmo,
    rst_drain_tmo,
    cfg_src_integ,
    gate_src_protocol,
    gate_src_wr_buserr,
    sh_src_csr_unsh,
    sh_src_wq_ovf,
    sh_src_ue,
    sh_src_ce,
    1'b0,
    rst_escalate,
    1'b0
  };

  assign src_info = {
    {(`KSL_SRC_INT_N - 21) * `KSL_INFO_W{1'b0}},
    vote_restore_dis_info,
    {`KSL_INFO_W{1'b0}},
    alm_src_parity_info,
    src_nomaj_info,
    vote_dis_info,
    {`KSL_INFO_W{1'b0}},
    st_src_fail_info,
    alm_src_dead_info,
    {3 * `KSL_INFO_W{1'b0}},
    cfg_src_integ_info,
    gate_src_protocol_info,
    gate_src_wr_buserr_info,
    sh_src_csr_unsh_info,
    {`KSL_INFO_W{1'b0}},
    sh_src_ecc_info,
    sh_src_ecc_info,
    {`KSL_INFO_W{1'b0}},
    rst_escalate_info,
    {`KSL_INFO_W{1'b0}}
  };

  // ===========================================================================
  // Fault collector
  // ===========================================================================
  // Source 21 belongs to the split-lock configuration
  localparam [`KSL_SRC_INT_N-1:0] SOURCE_BIT = {{(`KSL_SRC_INT_N - 1) {1'b0}}, 1'b1};

  ksl_fault_collector #(
      .RAISED(~(SOURCE_BIT << `KSL_SRC_MODE))
  ) u_collector (
      .clk               (clk),
      .rst_n             (rst_n),
      .split_i           (1'b0),
      .src_int_i         (src_int),
      .src_info_i        (src_info),
      .alarm_valid_i     (alm_valid),
      .alarm_ack_o       (fc_alarm_ack),
      .alarm_src_i       (alm_src),
      .alarm_kind_i      (alm_kind),
      .loopback_valid_o  (fc_loopback_valid),
      .loopback_src_o    (fc_loopback_src),
      .react_i           (cfg_react),
      .wdg_en_i          (cfg_ctrl[3]),
      .wdg_open_i        (cfg_wdg_open),
      .wdg_close_i       (cfg_wdg_close),
      .wdg_service_i     (cfg_wdg_service),
      .wdg_bad_i         (cfg_wdg_bad),
      .ff_clear_i        (cfg_ff_clear),
      .reset_req_clear_i (cfg_reset_req_clear),
      .w1c_int_i         (cfg_w1c_int),
      .w1c_ext_i         (cfg_w1c_ext),
      .irq_fault_o       (irq_fault_o),
      .nmi_req_o         (fc_nmi_req),
      .rollback_req_o    (fc_restore_req),
      .reset_req_o       (reset_req_o),
      .fail_safe_o       (fail_safe_o),
      .fail_safe_active_o(fc_fail_safe_active),
      .ff_valid_o        (fc_ff_valid),
      .ff_src_o          (fc_ff_src),
      .ff_info_o         (fc_ff_info),
      .multi_o           (fc_multi),
      .sticky_int_o      (fc_sticky_int),
      .sticky_ext_o      (fc_sticky_ext)
  );

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // MM_STATUS reads 0 and the log fields of OCC_STATUS read 0, because the
  // triple build has no compare unit and no I/O log.
  ksl_config #(
      .BUILD_VALUE(`KSL_BUILD_TRIPLE),
      .SPLIT_LOCK (0)
  ) u_config (
      .clk                 (clk),
      .rst_n               (rst_n),
      .split_i             (1'b0),
      .mode_diff_i         (1'b0),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .ctrl_o              (cfg_ctrl),
      .rb_window_o         (cfg_rb_window),
      .drain_tmo_o         (cfg_drain_tmo),
      .halt_tmo_o          (cfg_halt_tmo),
      .scrub_rate_o        (cfg_scrub_rate),
      .selftest_period_o   (cfg_selftest_period),
      .restore_tmo_o       (cfg_restore_tmo),
      .hb_period_o         (cfg_hb_period),
      .wdg_open_o          (cfg_wdg_open),
      .wdg_close_o         (cfg_wdg_close),
      .win_base_o          (cfg_win_base),
      .win_mask_o          (cfg_win_mask),
      .react_o             (cfg_react),
      .src_cfg_integ_o     (cfg_src_integ),
      .src_cfg_integ_info_o(cfg_src_integ_info),
      .sw_rollback_o       (cfg_sw_restore),
      .mm_clear_o          (cfg_mm_clear),
      .sw_alarm_o          (cfg_sw_alarm),
      .wdg_service_o       (cfg_wdg_service),
      .wdg_bad_o           (cfg_wdg_bad),
      .ff_clear_o          (cfg_ff_clear),
      .reset_req_clear_o   (cfg_reset_req_clear),
      .w1c_int_o           (cfg_w1c_int),
      .w1c_ext_o           (cfg_w1c_ext),
      .inj_cmp_valid_o     (cfg_inj_cmp_valid),
      .inj_cmp_field_o     (cfg_inj_cmp_field),
      .inj_ecc_valid_o     (cfg_inj_ecc_valid),
      .inj_ecc_word_o      (cfg_inj_ecc_word),
      .inj_ecc_flip_o      (cfg_inj_ecc_flip),
      .inj_alarm_valid_o   (cfg_inj_alarm_valid),
      .inj_alarm_leaf_o    (cfg_inj_alarm_leaf),
      .mm_first_code_i     ({`KSL_MM_CODE_W{1'b0}}),
      .mm_count_i          (16'd0),
      .rb_count_i          (rst_count),
      .rb_last_dur_i       (rst_last_dur),
      .hold_occ_i          (gate_hold_occ),
      .log_occ_i           ({(`KSL_LOG_IDX_W + 1) {1'b0}}),
      .replay_active_i     (1'b0),
      .rb_busy_i           (restore_busy),
      .ce_count_i          (sh_ce_count),
      .ue_count_i          (sh_ue_count),
      .ff_valid_i          (fc_ff_valid),
      .ff_src_i            (fc_ff_src),
      .ff_info_i           (fc_ff_info),
      .multi_i             (fc_multi),
      .fail_safe_i         (fc_fail_safe_active),
      .reset_req_i         (reset_req_o),
      .sticky_int_i        (fc_sticky_int),
      .sticky_ext_i        (fc_sticky_ext),
      .st_status_i         (st_status),
      .vote_status_i       (vote_status)
  );

  // Outputs of shared units that the triple build leaves unread
  wire unused_triple = &{1'b0, cfg_ctrl[31:4], fan_nmi_pending, cfg_mm_clear, gate_data_bvalid,
      gate_data_bid, gate_data_bresp, gate_log_push, gate_log_seq,
      gate_log_kind, gate_log_addr, gate_log_size, gate_log_strb, gate_log_data, gate_log_id,
      gate_log_resp_valid, gate_log_resp_idx, gate_log_resp_data, gate_log_resp_resp,
      gate_rq_valid, gate_rq_seq, gate_rq_kind, gate_rq_addr, gate_rq_size, gate_rq_strb,
      gate_rq_data, gate_rq_take, sh_commit_pc, sh_commit_count};

endmodule
