// =============================================================================
// ksl_dual_top.v : dual build with compare and rollback
// =============================================================================
`include "ksl_defs.vh"

module ksl_dual_top #(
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

`ifdef KSL_SPLIT_LOCK
    // -------------------------------------------------------------------------
    // Split-lock configuration: mode strap, core 1's system ports
    // -------------------------------------------------------------------------
    input wire split_lock_i,

    output wire                    m1_instr_arvalid,
    input  wire                    m1_instr_arready,
    output wire [   `KSL_ID_W-1:0] m1_instr_arid,
    output wire [ `KSL_ADDR_W-1:0] m1_instr_araddr,
    output wire [  `KSL_LEN_W-1:0] m1_instr_arlen,
    output wire [ `KSL_SIZE_W-1:0] m1_instr_arsize,
    output wire [`KSL_BURST_W-1:0] m1_instr_arburst,
    output wire                    m1_instr_arlock,
    output wire [`KSL_CACHE_W-1:0] m1_instr_arcache,
    output wire [ `KSL_PROT_W-1:0] m1_instr_arprot,
    input  wire                    m1_instr_rvalid,
    output wire                    m1_instr_rready,
    input  wire [   `KSL_ID_W-1:0] m1_instr_rid,
    input  wire [ `KSL_DATA_W-1:0] m1_instr_rdata,
    input  wire [ `KSL_RESP_W-1:0] m1_instr_rresp,
    input  wire                    m1_instr_rlast,

    output wire                    m1_data_awvalid,
    input  wire                    m1_data_awready,
    output wire [   `KSL_ID_W-1:0] m1_data_awid,
    output wire [ `KSL_ADDR_W-1:0] m1_data_awaddr,
    output wire [  `KSL_LEN_W-1:0] m1_data_awlen,
    output wire [ `KSL_SIZE_W-1:0] m1_data_awsize,
    output wire [`KSL_BURST_W-1:0] m1_data_awburst,
    output wire                    m1_data_awlock,
    output wire [`KSL_CACHE_W-1:0] m1_data_awcache,
    output wire [ `KSL_PROT_W-1:0] m1_data_awprot,
    output wire                    m1_data_wvalid,
    input  wire                    m1_data_wready,
    output wire [ `KSL_DATA_W-1:0] m1_data_wdata,
    output wire [ `KSL_STRB_W-1:0] m1_data_wstrb,
    output wire                    m1_data_wlast,
    input  wire                    m1_data_bvalid,
    output wire                    m1_data_bready,
    input  wire [   `KSL_ID_W-1:0] m1_data_bid,
    input  wire [ `KSL_RESP_W-1:0] m1_data_bresp,
    output wire                    m1_data_arvalid,
    input  wire                    m1_data_arready,
    output wire [   `KSL_ID_W-1:0] m1_data_arid,
    output wire [ `KSL_ADDR_W-1:0] m1_data_araddr,
    output wire [  `KSL_LEN_W-1:0] m1_data_arlen,
    output wire [ `KSL_SIZE_W-1:0] m1_data_arsize,
    output wire [`KSL_BURST_W-1:0] m1_data_arburst,
    output wire                    m1_data_arlock,
    output wire [`KSL_CACHE_W-1:0] m1_data_arcache,
    output wire [ `KSL_PROT_W-1:0] m1_data_arprot,
    input  wire                    m1_data_rvalid,
    output wire                    m1_data_rready,
    input  wire [   `KSL_ID_W-1:0] m1_data_rid,
    input  wire [ `KSL_DATA_W-1:0] m1_data_rdata,
    input  wire [ `KSL_RESP_W-1:0] m1_data_rresp,
    input  wire                    m1_data_rlast,
`endif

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
  wire                                  mismatch_valid  /*verilator public_flat_rd*/;
  wire [            `KSL_MM_CODE_W-1:0] mismatch_code  /*verilator public_flat_rd*/;
  wire                                  rollback_busy  /*verilator public_flat_rd*/;

  // ===========================================================================
  // Split-lock configuration
  // ===========================================================================
`ifdef KSL_SPLIT_LOCK
  localparam integer SPLIT_LOCK = 1;
`else
  localparam integer SPLIT_LOCK = 0;

  // The configuration's port names stay declared and tied to 0, so that lint
  // and elaboration read g_split below in both forms. Nothing reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    split_lock_i = 1'b0;
  wire                    m1_instr_arvalid = 1'b0;
  wire                    m1_instr_arready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_instr_arid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_ADDR_W-1:0] m1_instr_araddr = {`KSL_ADDR_W{1'b0}};
  wire [  `KSL_LEN_W-1:0] m1_instr_arlen = {`KSL_LEN_W{1'b0}};
  wire [ `KSL_SIZE_W-1:0] m1_instr_arsize = {`KSL_SIZE_W{1'b0}};
  wire [`KSL_BURST_W-1:0] m1_instr_arburst = {`KSL_BURST_W{1'b0}};
  wire                    m1_instr_arlock = 1'b0;
  wire [`KSL_CACHE_W-1:0] m1_instr_arcache = {`KSL_CACHE_W{1'b0}};
  wire [ `KSL_PROT_W-1:0] m1_instr_arprot = {`KSL_PROT_W{1'b0}};
  wire                    m1_instr_rvalid = 1'b0;
  wire                    m1_instr_rready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_instr_rid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_DATA_W-1:0] m1_instr_rdata = {`KSL_DATA_W{1'b0}};
  wire [ `KSL_RESP_W-1:0] m1_instr_rresp = {`KSL_RESP_W{1'b0}};
  wire                    m1_instr_rlast = 1'b0;
  wire                    m1_data_awvalid = 1'b0;
  wire                    m1_data_awready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_data_awid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_ADDR_W-1:0] m1_data_awaddr = {`KSL_ADDR_W{1'b0}};
  wire [  `KSL_LEN_W-1:0] m1_data_awlen = {`KSL_LEN_W{1'b0}};
  wire [ `KSL_SIZE_W-1:0] m1_data_awsize = {`KSL_SIZE_W{1'b0}};
  wire [`KSL_BURST_W-1:0] m1_data_awburst = {`KSL_BURST_W{1'b0}};
  wire                    m1_data_awlock = 1'b0;
  wire [`KSL_CACHE_W-1:0] m1_data_awcache = {`KSL_CACHE_W{1'b0}};
  wire [ `KSL_PROT_W-1:0] m1_data_awprot = {`KSL_PROT_W{1'b0}};
  wire                    m1_data_wvalid = 1'b0;
  wire                    m1_data_wready = 1'b0;
  wire [ `KSL_DATA_W-1:0] m1_data_wdata = {`KSL_DATA_W{1'b0}};
  wire [ `KSL_STRB_W-1:0] m1_data_wstrb = {`KSL_STRB_W{1'b0}};
  wire                    m1_data_wlast = 1'b0;
  wire                    m1_data_bvalid = 1'b0;
  wire                    m1_data_bready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_data_bid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_RESP_W-1:0] m1_data_bresp = {`KSL_RESP_W{1'b0}};
  wire                    m1_data_arvalid = 1'b0;
  wire                    m1_data_arready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_data_arid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_ADDR_W-1:0] m1_data_araddr = {`KSL_ADDR_W{1'b0}};
  wire [  `KSL_LEN_W-1:0] m1_data_arlen = {`KSL_LEN_W{1'b0}};
  wire [ `KSL_SIZE_W-1:0] m1_data_arsize = {`KSL_SIZE_W{1'b0}};
  wire [`KSL_BURST_W-1:0] m1_data_arburst = {`KSL_BURST_W{1'b0}};
  wire                    m1_data_arlock = 1'b0;
  wire [`KSL_CACHE_W-1:0] m1_data_arcache = {`KSL_CACHE_W{1'b0}};
  wire [ `KSL_PROT_W-1:0] m1_data_arprot = {`KSL_PROT_W{1'b0}};
  wire                    m1_data_rvalid = 1'b0;
  wire                    m1_data_rready = 1'b0;
  wire [   `KSL_ID_W-1:0] m1_data_rid = {`KSL_ID_W{1'b0}};
  wire [ `KSL_DATA_W-1:0] m1_data_rdata = {`KSL_DATA_W{1'b0}};
  wire [ `KSL_RESP_W-1:0] m1_data_rresp = {`KSL_RESP_W{1'b0}};
  wire                    m1_data_rlast = 1'b0;
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // ===========================================================================
  // Internal nets
  // ===========================================================================
  // core bundles
  wire [                 `KSL_CO_W-1:0] core0_out;
  wire [                 `KSL_CO_W-1:0] core1_out;
  wire [                 `KSL_CI_W-1:0] lead_in;
  wire [               2*`KSL_CI_W-1:0] copies_in;
  wire [                 `KSL_CI_W-1:0] core0_in;
  wire [                 `KSL_CI_W-1:0] core1_in;
  wire                                  fan_nmi_pending;

  // split-lock mode
  wire                                  mode_split;
  wire                                  mode_src;
  wire [               `KSL_INFO_W-1:0] mode_src_info;
  wire [             `KSL_CI_D_RLAST:0] split_resp;

  // gate toward core 0
  wire                                  gate_instr_arready;
  wire                                  gate_instr_rvalid;
  wire [                 `KSL_ID_W-1:0] gate_instr_rid;
  wire [               `KSL_DATA_W-1:0] gate_instr_rdata;
  wire [               `KSL_RESP_W-1:0] gate_instr_rresp;
  wire                                  gate_instr_rlast;
  wire                                  gate_data_awready;
  wire                                  gate_data_wready;
  wire                                  gate_data_bvalid;
  wire [                 `KSL_ID_W-1:0] gate_data_bid;
  wire [               `KSL_RESP_W-1:0] gate_data_bresp;
  wire                                  gate_data_arready;
  wire                                  gate_data_rvalid;
  wire [                 `KSL_ID_W-1:0] gate_data_rid;
  wire [               `KSL_DATA_W-1:0] gate_data_rdata;
  wire [               `KSL_RESP_W-1:0] gate_data_rresp;
  wire                                  gate_data_rlast;

  // compare
  wire                                  cmp_eq_instr_ar;
  wire                                  cmp_eq_data_aw;
  wire                                  cmp_eq_data_w;
  wire                                  cmp_eq_data_ar;
  wire                                  cmp_diff_any;
  wire [                `KSL_REC_W-1:0] cmp_rec;
  wire                                  cmp_rec_valid;
  wire                                  cmp_rec_checked;
  wire                                  cmp_rec_pc_eq;
  wire                                  cmp_mm_multi;
  wire                                  cmp_st_hit;
  wire [             `KSL_ST_IDLE_W-1:0] cmp_st_idle;
  wire [            `KSL_MM_CODE_W-1:0] cmp_first_code;
  wire [                          15:0] cmp_event_count;

  // sequencer
  wire                                  seq_freeze;
  wire                                  seq_core_flush;
  wire                                  seq_cmp_flush;
  wire                                  seq_commit_enable;
  wire                                  seq_resume;
  wire                                  seq_core_rst;
  wire                                  seq_halt_req;
  wire                                  seq_reg_we;
  wire [           `KSL_REG_ADDR_W-1:0] seq_reg_addr;
  wire [               `KSL_DATA_W-1:0] seq_reg_data;
  wire                                  seq_csr_we;
  wire [           `KSL_CSR_ADDR_W-1:0] seq_csr_addr;
  wire [               `KSL_DATA_W-1:0] seq_csr_data;
  wire                                  seq_pc_we;
  wire [               `KSL_ADDR_W-1:0] seq_pc;
  wire                                  seq_rs_start;
  wire                                  seq_escalate;
  wire [               `KSL_INFO_W-1:0] seq_escalate_info;
  wire                                  seq_drain_tmo;
  wire                                  seq_halt_tmo;
  wire                                  seq_restore_tmo;
  wire [                          15:0] seq_rb_count;
  wire [                          15:0] seq_rb_last_dur;

  // gate to neighbours
  wire                                  gate_drain_done;
  wire [                `KSL_SEQ_W-1:0] gate_next_seq;
  wire [            `KSL_ERR_VEC_W-1:0] gate_load_err_vec;
  wire                                  gate_src_wr_buserr;
  wire [               `KSL_ADDR_W-1:0] gate_src_wr_buserr_info;
  wire                                  gate_src_protocol;
  wire [               `KSL_ADDR_W-1:0] gate_src_protocol_info;
  wire [                           2:0] gate_hold_occ;

  // I/O log
  wire                                  log_push;
  wire                                  log_ready;
  wire [            `KSL_LOG_PTR_W-1:0] log_push_idx;
  wire [                `KSL_SEQ_W-1:0] log_seq;
  wire [               `KSL_KIND_W-1:0] log_kind;
  wire [               `KSL_ADDR_W-1:0] log_addr;
  wire [               `KSL_SIZE_W-1:0] log_size;
  wire [               `KSL_STRB_W-1:0] log_strb;
  wire [               `KSL_DATA_W-1:0] log_data;
  wire [                 `KSL_ID_W-1:0] log_id;
  wire                                  log_resp_valid;
  wire [            `KSL_LOG_PTR_W-1:0] log_resp_idx;
  wire [               `KSL_DATA_W-1:0] log_resp_data;
  wire [               `KSL_RESP_W-1:0] log_resp_resp;
  wire                                  log_replay_active;
  wire                                  log_irq_mask;
  wire [                `KSL_SEQ_W-1:0] log_replay_seq;
  wire                                  rq_valid;
  wire [                `KSL_SEQ_W-1:0] rq_seq;
  wire [               `KSL_KIND_W-1:0] rq_kind;
  wire [               `KSL_ADDR_W-1:0] rq_addr;
  wire [               `KSL_SIZE_W-1:0] rq_size;
  wire [               `KSL_STRB_W-1:0] rq_strb;
  wire [               `KSL_DATA_W-1:0] rq_data;
  wire                                  rq_hit;
  wire                                  rq_match;
  wire                                  rq_done;
  wire [               `KSL_DATA_W-1:0] rq_rdata;
  wire [               `KSL_RESP_W-1:0] rq_rresp;
  wire                                  rq_take;
  wire                                  log_departure;
  wire [               `KSL_INFO_W-1:0] log_departure_info;
  wire [              `KSL_LOG_IDX_W:0] log_occupancy;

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

  // self-test ECC check
  wire                                  st_ecc_valid;
  wire                                  st_ecc_ready;
  wire [           `KSL_ECC_CODE_W-1:0] st_ecc_flip;
  wire                                  st_ecc_done;
  wire [               `KSL_DATA_W-1:0] st_ecc_data;
  wire                                  st_ecc_ce;
  wire                                  st_ecc_ue;

  // self-test
  wire                                  st_busy;
  wire                                  st_inj_valid;
  wire [          `KSL_FIELD_IDX_W-1:0] st_inj_field;
  wire [                           1:0] st_inj_copy;
  wire                                  st_lb_valid;
  wire [            `KSL_ALM_SRC_W-1:0] st_lb_leaf;
  wire                                  st_src_fail;
  wire [               `KSL_INFO_W-1:0] st_src_fail_info;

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
  wire                                  cfg_sw_rollback;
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
  wire [                          31:0] st_status;
  wire [                          31:0] vote_status;

  // no voter in the dual build
  assign vote_status = 32'd0;

  // alarm network
  wire                                  alm_valid;
  wire [            `KSL_ALM_SRC_W-1:0] alm_src;
  wire [           `KSL_ALM_KIND_W-1:0] alm_kind;
  wire                                  alm_src_dead;
  wire [               `KSL_INFO_W-1:0] alm_src_dead_info;
  wire                                  alm_src_parity;
  wire [               `KSL_INFO_W-1:0] alm_src_parity_info;

  // fault collector
  wire [            `KSL_SRC_INT_N-1:0] src_int;
  wire [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] src_info;
  wire                                  fc_alarm_ack;
  wire                                  fc_loopback_valid;
  wire [                           6:0] fc_loopback_src;
  wire                                  fc_nmi_req;
  wire                                  fc_rollback_req;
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

  // ===========================================================================
  // Core input bundle, leading copy
  // ===========================================================================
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

  // IRQ and NMI fields are filled in by the fan-out
  assign lead_in = {
    core_run_reg & ~seq_core_rst,
    1'b0,
    {`KSL_IRQ_N{1'b0}},
    seq_resume,
    seq_pc,
    seq_pc_we,
    seq_csr_data,
    seq_csr_addr,
    seq_csr_we,
    seq_reg_data,
    seq_reg_addr,
    seq_reg_we,
    seq_halt_req,
    gate_data_rlast,
    gate_data_rresp,
    gate_data_rdata,
    gate_data_rid,
    gate_data_rvalid,
    gate_data_arready,
    gate_data_bresp,
    gate_data_bid,
    gate_data_bvalid,
    gate_data_wready,
    gate_data_awready,
    gate_instr_rlast,
    gate_instr_rresp,
    gate_instr_rdata,
    gate_instr_rid,
    gate_instr_rvalid,
    gate_instr_arready
  };

  // ===========================================================================
  // Split-lock mode and core 1's split port
  // ===========================================================================
  generate
    if (SPLIT_LOCK != 0) begin : g_split
      // split port toward core 1
      wire                   port_instr_arready;
      wire                   port_instr_rvalid;
      wire [  `KSL_ID_W-1:0] port_instr_rid;
      wire [`KSL_DATA_W-1:0] port_instr_rdata;
      wire [`KSL_RESP_W-1:0] port_instr_rresp;
      wire                   port_instr_rlast;
      wire                   port_data_awready;
      wire                   port_data_wready;
      wire                   port_data_bvalid;
      wire [  `KSL_ID_W-1:0] port_data_bid;
      wire [`KSL_RESP_W-1:0] port_data_bresp;
      wire                   port_data_arready;
      wire                   port_data_rvalid;
      wire [  `KSL_ID_W-1:0] port_data_rid;
      wire [`KSL_DATA_W-1:0] port_data_rdata;
      wire [`KSL_RESP_W-1:0] port_data_rresp;
      wire                   port_data_rlast;

      ksl_split_mode u_split_mode (
          .clk            (clk),
          .rst_n          (rst_n),
          .split_lock_i   (split_lock_i),
          .split_o        (mode_split),
          .src_mode_o     (mode_src),
          .src_mode_info_o(mode_src_info)
      );

      ksl_split_port u_split_port (
          .clk            (clk),
          .rst_n          (rst_n),
          .split_i        (mode_split),
          .s_instr_arvalid(s_c1_instr_arvalid),
          .s_instr_arready(port_instr_arready),
          .s_instr_arid   (s_c1_instr_arid),
          .s_instr_araddr (s_c1_instr_araddr),
          .s_instr_arlen  (s_c1_instr_arlen),
          .s_instr_arsize (s_c1_instr_arsize),
          .s_instr_arburst(s_c1_instr_arburst),
          .s_instr_arlock (s_c1_instr_arlock),
          .s_instr_arcache(s_c1_instr_arcache),
          .s_instr_arprot (s_c1_instr_arprot),
          .s_instr_rvalid (port_instr_rvalid),
          .s_instr_rready (s_c1_instr_rready),
          .s_instr_rid    (port_instr_rid),
          .s_instr_rdata  (port_instr_rdata),
          .s_instr_rresp  (port_instr_rresp),
          .s_instr_rlast  (port_instr_rlast),
          .s_data_awvalid (s_c1_data_awvalid),
          .s_data_awready (port_data_awready),
          .s_data_awid    (s_c1_data_awid),
          .s_data_awaddr  (s_c1_data_awaddr),
          .s_data_awlen   (s_c1_data_awlen),
          .s_data_awsize  (s_c1_data_awsize),
          .s_data_awburst (s_c1_data_awburst),
          .s_data_awlock  (s_c1_data_awlock),
          .s_data_awcache (s_c1_data_awcache),
          .s_data_awprot  (s_c1_data_awprot),
          .s_data_wvalid  (s_c1_data_wvalid),
          .s_data_wready  (port_data_wready),
          .s_data_wdata   (s_c1_data_wdata),
          .s_data_wstrb   (s_c1_data_wstrb),
          .s_data_wlast   (s_c1_data_wlast),
          .s_data_bvalid  (port_data_bvalid),
          .s_data_bready  (s_c1_data_bready),
          .s_data_bid     (port_data_bid),
          .s_data_bresp   (port_data_bresp),
          .s_data_arvalid (s_c1_data_arvalid),
          .s_data_arready (port_data_arready),
          .s_data_arid    (s_c1_data_arid),
          .s_data_araddr  (s_c1_data_araddr),
          .s_data_arlen   (s_c1_data_arlen),
          .s_data_arsize  (s_c1_data_arsize),
          .s_data_arburst (s_c1_data_arburst),
          .s_data_arlock  (s_c1_data_arlock),
          .s_data_arcache (s_c1_data_arcache),
          .s_data_arprot  (s_c1_data_arprot),
          .s_data_rvalid  (port_data_rvalid),
          .s_data_rready  (s_c1_data_rready),
          .s_data_rid     (port_data_rid),
          .s_data_rdata   (port_data_rdata),
          .s_data_rresp   (port_data_rresp),
          .s_data_rlast   (port_data_rlast),
          .m_instr_arvalid(m1_instr_arvalid),
          .m_instr_arready(m1_instr_arready),
          .m_instr_arid   (m1_instr_arid),
          .m_instr_araddr (m1_instr_araddr),
          .m_instr_arlen  (m1_instr_arlen),
          .m_instr_arsize (m1_instr_arsize),
          .m_instr_arburst(m1_instr_arburst),
          .m_instr_arlock (m1_instr_arlock),
          .m_instr_arcache(m1_instr_arcache),
          .m_instr_arprot (m1_instr_arprot),
          .m_instr_rvalid (m1_instr_rvalid),
          .m_instr_rready (m1_instr_rready),
          .m_instr_rid    (m1_instr_rid),
          .m_instr_rdata  (m1_instr_rdata),
          .m_instr_rresp  (m1_instr_rresp),
          .m_instr_rlast  (m1_instr_rlast),
          .m_data_awvalid (m1_data_awvalid),
          .m_data_awready (m1_data_awready),
          .m_data_awid    (m1_data_awid),
          .m_data_awaddr  (m1_data_awaddr),
          .m_data_awlen   (m1_data_awlen),
          .m_data_awsize  (m1_data_awsize),
          .m_data_awburst (m1_data_awburst),
          .m_data_awlock  (m1_data_awlock),
          .m_data_awcache (m1_data_awcache),
          .m_data_awprot  (m1_data_awprot),
          .m_data_wvalid  (m1_data_wvalid),
          .m_data_wready  (m1_data_wready),
          .m_data_wdata   (m1_data_wdata),
          .m_data_wstrb   (m1_data_wstrb),
          .m_data_wlast   (m1_data_wlast),
          .m_data_bvalid  (m1_data_bvalid),
          .m_data_bready  (m1_data_bready),
          .m_data_bid     (m1_data_bid),
          .m_data_bresp   (m1_data_bresp),
          .m_data_arvalid (m1_data_arvalid),
          .m_data_arready (m1_data_arready),
          .m_data_arid    (m1_data_arid),
          .m_data_araddr  (m1_data_araddr),
          .m_data_arlen   (m1_data_arlen),
          .m_data_arsize  (m1_data_arsize),
          .m_data_arburst (m1_data_arburst),
          .m_data_arlock  (m1_data_arlock),
          .m_data_arcache (m1_data_arcache),
          .m_data_arprot  (m1_data_arprot),
          .m_data_rvalid  (m1_data_rvalid),
          .m_data_rready  (m1_data_rready),
          .m_data_rid     (m1_data_rid),
          .m_data_rdata   (m1_data_rdata),
          .m_data_rresp   (m1_data_rresp),
          .m_data_rlast   (m1_data_rlast),
          .win_base_i     (cfg_win_base),
          .win_mask_i     (cfg_win_mask)
      );

      // Core 1's response and ready fields, in the order of the input bundle
      assign split_resp = {
        port_data_rlast,
        port_data_rresp,
        port_data_rdata,
        port_data_rid,
        port_data_rvalid,
        port_data_arready,
        port_data_bresp,
        port_data_bid,
        port_data_bvalid,
        port_data_wready,
        port_data_awready,
        port_instr_rlast,
        port_instr_rresp,
        port_instr_rdata,
        port_instr_rid,
        port_instr_rvalid,
        port_instr_arready
      };
    end else begin : g_lock
      assign mode_split    = 1'b0;
      assign mode_src      = 1'b0;
      assign mode_src_info = {`KSL_INFO_W{1'b0}};
      assign split_resp    = {(`KSL_CI_D_RLAST + 1) {1'b0}};
    end
  endgenerate

  // ===========================================================================
  // Input fan-out and skew
  // ===========================================================================
  ksl_fanout #(
      .COPIES(2),
      .STEP  (`KSL_SKEW)
  ) u_fanout (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lead_i              (lead_in),
      .irq_i               (irq_i),
      .nmi_i               (nmi_i),
      .nmi_react_i         (fc_nmi_req),
      .nmi_taken_i         (sh_nmi_taken),
      .irq_mask_i          (log_irq_mask),
      .split_i             (mode_split),
      .split_resp_i        (split_resp),
      .split_retire_valid_i(c1_retire_valid_i),
      .split_retire_trap_i (c1_retire_trap_i),
      .split_retire_cause_i(c1_retire_cause_i),
      .copy_o              (copies_in),
      .nmi_pending_o       (fan_nmi_pending)
  );

  assign core0_in              = copies_in[`KSL_CI_W-1:0];
  assign core1_in              = copies_in[2*`KSL_CI_W-1:`KSL_CI_W];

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

  // ===========================================================================
  // Compare
  // ===========================================================================
  // The self-test injector lands with the latent-fault self-test.
  ksl_compare u_compare (
      .clk           (clk),
      .rst_n         (rst_n),
      .lead_i        (core0_out),
      .trail_i       (core1_out),
      .flush_i       (seq_cmp_flush),
      .split_i       (mode_split),
      .sw_inj_valid_i(cfg_inj_cmp_valid),
      .sw_inj_field_i(cfg_inj_cmp_field),
      .st_inj_valid_i(st_inj_valid),
      .st_inj_field_i(st_inj_field),
      .st_hit_o      (cmp_st_hit),
      .st_idle_o     (cmp_st_idle),
      .eq_instr_ar_o (cmp_eq_instr_ar),
      .eq_data_aw_o  (cmp_eq_data_aw),
      .eq_data_w_o   (cmp_eq_data_w),
      .eq_data_ar_o  (cmp_eq_data_ar),
      .diff_any_o    (cmp_diff_any),
      .rec_o         (cmp_rec),
      .rec_valid_o   (cmp_rec_valid),
      .rec_checked_o (cmp_rec_checked),
      .rec_pc_eq_o   (cmp_rec_pc_eq),
      .mm_valid_o    (mismatch_valid),
      .mm_code_o     (mismatch_code),
      .mm_multi_o    (cmp_mm_multi),
      .clear_i       (cfg_mm_clear),
      .first_code_o  (cmp_first_code),
      .event_count_o (cmp_event_count)
  );

  // ===========================================================================
  // Commit gate
  // ===========================================================================
  ksl_commit_gate u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_instr_arvalid     (s_c0_instr_arvalid),
      .s_instr_arready     (gate_instr_arready),
      .s_instr_arid        (s_c0_instr_arid),
      .s_instr_araddr      (s_c0_instr_araddr),
      .s_instr_arlen       (s_c0_instr_arlen),
      .s_instr_arsize      (s_c0_instr_arsize),
      .s_instr_arburst     (s_c0_instr_arburst),
      .s_instr_arlock      (s_c0_instr_arlock),
      .s_instr_arcache     (s_c0_instr_arcache),
      .s_instr_arprot      (s_c0_instr_arprot),
      .s_instr_rvalid      (gate_instr_rvalid),
      .s_instr_rready      (s_c0_instr_rready),
      .s_instr_rid         (gate_instr_rid),
      .s_instr_rdata       (gate_instr_rdata),
      .s_instr_rresp       (gate_instr_rresp),
      .s_instr_rlast       (gate_instr_rlast),
      .s_data_awvalid      (s_c0_data_awvalid),
      .s_data_awready      (gate_data_awready),
      .s_data_awid         (s_c0_data_awid),
      .s_data_awaddr       (s_c0_data_awaddr),
      .s_data_awlen        (s_c0_data_awlen),
      .s_data_awsize       (s_c0_data_awsize),
      .s_data_awburst      (s_c0_data_awburst),
      .s_data_awlock       (s_c0_data_awlock),
      .s_data_awcache      (s_c0_data_awcache),
      .s_data_awprot       (s_c0_data_awprot),
      .s_data_wvalid       (s_c0_data_wvalid),
      .s_data_wready       (gate_data_wready),
      .s_data_wdata        (s_c0_data_wdata),
      .s_data_wstrb        (s_c0_data_wstrb),
      .s_data_wlast        (s_c0_data_wlast),
      .s_data_bvalid       (gate_data_bvalid),
      .s_data_bready       (s_c0_data_bready),
      .s_data_bid          (gate_data_bid),
      .s_data_bresp        (gate_data_bresp),
      .s_data_arvalid      (s_c0_data_arvalid),
      .s_data_arready      (gate_data_arready),
      .s_data_arid         (s_c0_data_arid),
      .s_data_araddr       (s_c0_data_araddr),
      .s_data_arlen        (s_c0_data_arlen),
      .s_data_arsize       (s_c0_data_arsize),
      .s_data_arburst      (s_c0_data_arburst),
      .s_data_arlock       (s_c0_data_arlock),
      .s_data_arcache      (s_c0_data_arcache),
      .s_data_arprot       (s_c0_data_arprot),
      .s_data_rvalid       (gate_data_rvalid),
      .s_data_rready       (s_c0_data_rready),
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
      .cmp_eq_instr_ar_i   (cmp_eq_instr_ar),
      .cmp_eq_data_aw_i    (cmp_eq_data_aw),
      .cmp_eq_data_w_i     (cmp_eq_data_w),
      .cmp_eq_data_ar_i    (cmp_eq_data_ar),
      .store_checked_i     (sh_store_checked),
      .mm_valid_i          (mismatch_valid),
      .freeze_i            (seq_freeze),
      .core_flush_i        (seq_core_flush),
      .resume_i            (seq_resume),
      .drain_done_o        (gate_drain_done),
      .commit_mem_count_i  (sh_commit_mem_count),
      .next_seq_o          (gate_next_seq),
      .load_err_vec_o      (gate_load_err_vec),
      .wq_high_i           (sh_wq_high),
      .log_push_o          (log_push),
      .log_ready_i         (log_ready),
      .log_push_idx_i      (log_push_idx),
      .log_seq_o           (log_seq),
      .log_kind_o          (log_kind),
      .log_addr_o          (log_addr),
      .log_size_o          (log_size),
      .log_strb_o          (log_strb),
      .log_data_o          (log_data),
      .log_id_o            (log_id),
      .log_resp_valid_o    (log_resp_valid),
      .log_resp_idx_o      (log_resp_idx),
      .log_resp_data_o     (log_resp_data),
      .log_resp_resp_o     (log_resp_resp),
      .replay_active_i     (log_replay_active),
      .replay_seq_i        (log_replay_seq),
      .rq_valid_o          (rq_valid),
      .rq_seq_o            (rq_seq),
      .rq_kind_o           (rq_kind),
      .rq_addr_o           (rq_addr),
      .rq_size_o           (rq_size),
      .rq_strb_o           (rq_strb),
      .rq_data_o           (rq_data),
      .rq_hit_i            (rq_hit),
      .rq_match_i          (rq_match),
      .rq_done_i           (rq_done),
      .rq_rdata_i          (rq_rdata),
      .rq_rresp_i          (rq_rresp),
      .rq_take_o           (rq_take),
      .src_wr_buserr_o     (gate_src_wr_buserr),
      .src_wr_buserr_info_o(gate_src_wr_buserr_info),
      .src_protocol_o      (gate_src_protocol),
      .src_protocol_info_o (gate_src_protocol_info),
      .hold_occ_o          (gate_hold_occ)
  );

  // ===========================================================================
  // I/O log
  // ===========================================================================
  ksl_io_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_i            (log_push),
      .ready_o           (log_ready),
      .push_idx_o        (log_push_idx),
      .seq_i             (log_seq),
      .kind_i            (log_kind),
      .addr_i            (log_addr),
      .size_i            (log_size),
      .strb_i            (log_strb),
      .data_i            (log_data),
      .id_i              (log_id),
      .resp_valid_i      (log_resp_valid),
      .resp_idx_i        (log_resp_idx),
      .resp_data_i       (log_resp_data),
      .resp_resp_i       (log_resp_resp),
      .commit_mem_count_i(sh_commit_mem_count),
      .replay_arm_i      (seq_resume),
      .replay_active_o   (log_replay_active),
      .irq_mask_o        (log_irq_mask),
      .replay_seq_o      (log_replay_seq),
      .rq_valid_i        (rq_valid),
      .rq_seq_i          (rq_seq),
      .rq_kind_i         (rq_kind),
      .rq_addr_i         (rq_addr),
      .rq_size_i         (rq_size),
      .rq_strb_i         (rq_strb),
      .rq_data_i         (rq_data),
      .rq_hit_o          (rq_hit),
      .rq_match_o        (rq_match),
      .rq_done_o         (rq_done),
      .rq_rdata_o        (rq_rdata),
      .rq_rresp_o        (rq_rresp),
      .rq_take_i         (rq_take),
      .departure_o       (log_departure),
      .departure_info_o  (log_departure_info),
      .occupancy_o       (log_occupancy)
  );

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  ksl_shadow #(
      .NMI_VECTOR  (NMI_VECTOR),
      .RESET_VECTOR(RESET_VECTOR)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_i              (cmp_rec),
      .rec_valid_i        (cmp_rec_valid),
      .rec_checked_i      (cmp_rec_checked),
      .rec_pc_eq_i        (cmp_rec_pc_eq),
      .diff_any_i         (cmp_diff_any),
      .mm_valid_i         (mismatch_valid),
      .freeze_i           (seq_freeze),
      .commit_enable_i    (seq_commit_enable),
      .next_seq_i         (gate_next_seq),
      .load_err_vec_i     (gate_load_err_vec),
      .replay_active_i    (log_replay_active),
      .replay_seq_i       (log_replay_seq),
      .store_checked_o    (sh_store_checked),
      .commit_mem_count_o (sh_commit_mem_count),
      .wq_high_o          (sh_wq_high),
      .nmi_taken_o        (sh_nmi_taken),
      .rs_start_i         (seq_rs_start),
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
  // Rollback sequencer
  // ===========================================================================
  ksl_rollback u_rollback (
      .clk                (clk),
      .rst_n              (rst_n),
      .split_i            (mode_split),
      .mm_valid_i         (mismatch_valid),
      .react_rollback_i   (fc_rollback_req),
      .sw_rollback_i      (cfg_sw_rollback),
      .rb_enable_i        (cfg_ctrl[0]),
      .rb_window_i        (cfg_rb_window),
      .drain_tmo_i        (cfg_drain_tmo),
      .halt_tmo_i         (cfg_halt_tmo),
      .restore_tmo_i      (cfg_restore_tmo),
      .halt_ack0_i        (c0_halt_ack_i),
      .halt_ack1_i        (c1_halt_ack_i),
      .drain_done_i       (gate_drain_done),
      .departure_i        (log_departure),
      .rs_ue_i            (sh_rs_ue),
      .rs_start_o         (seq_rs_start),
      .rs_valid_i         (sh_rs_valid),
      .rs_kind_i          (sh_rs_kind),
      .rs_addr_i          (sh_rs_addr),
      .rs_data_i          (sh_rs_data),
      .rs_last_i          (sh_rs_last),
      .freeze_o           (seq_freeze),
      .core_flush_o       (seq_core_flush),
      .cmp_flush_o        (seq_cmp_flush),
      .commit_enable_o    (seq_commit_enable),
      .resume_o           (seq_resume),
      .busy_o             (rollback_busy),
      .core_rst_o         (seq_core_rst),
      .halt_req_o         (seq_halt_req),
      .reg_we_o           (seq_reg_we),
      .reg_addr_o         (seq_reg_addr),
      .reg_data_o         (seq_reg_data),
      .csr_we_o           (seq_csr_we),
      .csr_addr_o         (seq_csr_addr),
      .csr_data_o         (seq_csr_data),
      .pc_we_o            (seq_pc_we),
      .pc_o               (seq_pc),
      .src_escalate_o     (seq_escalate),
      .src_escalate_info_o(seq_escalate_info),
      .src_drain_tmo_o    (seq_drain_tmo),
      .src_halt_tmo_o     (seq_halt_tmo),
      .src_restore_tmo_o  (seq_restore_tmo),
      .rb_count_o         (seq_rb_count),
      .rb_last_dur_o      (seq_rb_last_dur)
  );

  // ===========================================================================
  // Latent-fault self-test
  // ===========================================================================
  assign st_busy = rollback_busy | log_replay_active;

  ksl_selftest #(
      .COPIES(2)
  ) u_selftest (
      .clk             (clk),
      .rst_n           (rst_n),
      .split_i         (mode_split),
      .enable_i        (cfg_ctrl[2]),
      .period_i        (cfg_selftest_period),
      .busy_i          (st_busy),
      .st_inj_valid_o  (st_inj_valid),
      .st_inj_field_o  (st_inj_field),
      .st_inj_copy_o   (st_inj_copy),
      .st_idle_i       (cmp_st_idle),
      .st_hit_i        (cmp_st_hit),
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
  // Fault sources
  // ===========================================================================
  // Watchdog is raised inside the collector. Dead link and the voter sources
  // belong to units that this build does not contain yet.
  assign src_int = {
    10'd0,
    mode_src,
    1'b0,
    seq_restore_tmo,
    alm_src_parity,
    1'b0,
    1'b0,
    cfg_sw_alarm,
    st_src_fail,
    alm_src_dead,
    1'b0,
    seq_halt_tmo,
    seq_drain_tmo,
    cfg_src_integ,
    gate_src_protocol,
    gate_src_wr_buserr,
    sh_src_csr_unsh,
    sh_src_wq_ovf,
    sh_src_ue,
    sh_src_ce,
    log_departure,
    seq_escalate,
    mismatch_valid
  };

  assign src_info = {
    {(`KSL_SRC_INT_N - 22) * `KSL_INFO_W{1'b0}},
    mode_src_info,
    {2 * `KSL_INFO_W{1'b0}},
    alm_src_parity_info,
    {3 * `KSL_INFO_W{1'b0}},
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
    log_departure_info,
    seq_escalate_info,
    {{(`KSL_INFO_W - `KSL_MM_CODE_W) {1'b0}}, mismatch_code}
  };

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
  // Fault collector
  // ===========================================================================
  // Sources 16, 17 and 20 belong to the triple build, source 21 to the
  // split-lock configuration
  localparam [`KSL_SRC_INT_N-1:0] SOURCE_BIT = {{(`KSL_SRC_INT_N - 1) {1'b0}}, 1'b1};
  localparam [`KSL_SRC_INT_N-1:0] OTHER_SOURCES =
      (SOURCE_BIT << `KSL_SRC_VOTE_DIS) | (SOURCE_BIT << `KSL_SRC_VOTE_UE) |
      (SOURCE_BIT << `KSL_SRC_VOTE_RST) |
      ((SPLIT_LOCK != 0) ? {`KSL_SRC_INT_N{1'b0}} : (SOURCE_BIT << `KSL_SRC_MODE));

  ksl_fault_collector #(
      .RAISED(~OTHER_SOURCES)
  ) u_collector (
      .clk               (clk),
      .rst_n             (rst_n),
      .split_i           (mode_split),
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
      .rollback_req_o    (fc_rollback_req),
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
  ksl_config #(
      .BUILD_VALUE(`KSL_BUILD_DUAL),
      .SPLIT_LOCK (SPLIT_LOCK)
  ) u_config (
      .clk                 (clk),
      .rst_n               (rst_n),
      .split_i             (mode_split),
      .mode_diff_i         (mode_src),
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
      .sw_rollback_o       (cfg_sw_rollback),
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
      .mm_first_code_i     (cmp_first_code),
      .mm_count_i          (cmp_event_count),
      .rb_count_i          (seq_rb_count),
      .rb_last_dur_i       (seq_rb_last_dur),
      .hold_occ_i          (gate_hold_occ),
      .log_occ_i           (log_occupancy),
      .replay_active_i     (log_replay_active),
      .rb_busy_i           (rollback_busy),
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

endmodule
