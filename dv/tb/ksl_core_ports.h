// =============================================================================
// ksl_core_ports.h : stand-in to core-side port binding
// =============================================================================
#pragma once

// The same binding serves every core of either top, selected by its number.
#define KSL_DRIVE_CORE(N, top, o)                        \
  do {                                                   \
    top->s_c##N##_instr_arvalid = (o).iarvalid;          \
    top->s_c##N##_instr_arid = (o).iarid;                \
    top->s_c##N##_instr_araddr = (o).iaraddr;            \
    top->s_c##N##_instr_arlen = (o).iarlen;              \
    top->s_c##N##_instr_arsize = (o).iarsize;            \
    top->s_c##N##_instr_arburst = (o).iarburst;          \
    top->s_c##N##_instr_arlock = (o).iarlock;            \
    top->s_c##N##_instr_arcache = (o).iarcache;          \
    top->s_c##N##_instr_arprot = (o).iarprot;            \
    top->s_c##N##_instr_rready = (o).irready;            \
    top->s_c##N##_data_awvalid = (o).awvalid;            \
    top->s_c##N##_data_awid = (o).awid;                  \
    top->s_c##N##_data_awaddr = (o).awaddr;              \
    top->s_c##N##_data_awlen = (o).awlen;                \
    top->s_c##N##_data_awsize = (o).awsize;              \
    top->s_c##N##_data_awburst = (o).awburst;            \
    top->s_c##N##_data_awlock = (o).awlock;              \
    top->s_c##N##_data_awcache = (o).awcache;            \
    top->s_c##N##_data_awprot = (o).awprot;              \
    top->s_c##N##_data_wvalid = (o).wvalid;              \
    top->s_c##N##_data_wdata = (o).wdata;                \
    top->s_c##N##_data_wstrb = (o).wstrb;                \
    top->s_c##N##_data_wlast = (o).wlast;                \
    top->s_c##N##_data_bready = (o).bready;              \
    top->s_c##N##_data_arvalid = (o).arvalid;            \
    top->s_c##N##_data_arid = (o).arid;                  \
    top->s_c##N##_data_araddr = (o).araddr;              \
    top->s_c##N##_data_arlen = (o).arlen;                \
    top->s_c##N##_data_arsize = (o).arsize;              \
    top->s_c##N##_data_arburst = (o).arburst;            \
    top->s_c##N##_data_arlock = (o).arlock;              \
    top->s_c##N##_data_arcache = (o).arcache;            \
    top->s_c##N##_data_arprot = (o).arprot;              \
    top->s_c##N##_data_rready = (o).rready;              \
    top->c##N##_retire_valid_i = (o).retire_valid;       \
    top->c##N##_retire_pc_i = (o).retire_pc;             \
    top->c##N##_retire_insn_i = (o).retire_insn;         \
    top->c##N##_retire_rd_addr_i = (o).retire_rd_addr;   \
    top->c##N##_retire_rd_data_i = (o).retire_rd_data;   \
    top->c##N##_retire_csr_we_i = (o).retire_csr_we;     \
    top->c##N##_retire_csr_addr_i = (o).retire_csr_addr; \
    top->c##N##_retire_csr_data_i = (o).retire_csr_data; \
    top->c##N##_retire_trap_i = (o).retire_trap;         \
    top->c##N##_retire_cause_i = (o).retire_cause;       \
    top->c##N##_halt_ack_i = (o).halt_ack;               \
  } while (0)

#define KSL_SAMPLE_CORE(N, top, i)                            \
  do {                                                        \
    (i).iarready = top->s_c##N##_instr_arready;               \
    (i).irvalid = top->s_c##N##_instr_rvalid;                 \
    (i).irid = top->s_c##N##_instr_rid;                       \
    (i).irdata = top->s_c##N##_instr_rdata;                   \
    (i).irresp = top->s_c##N##_instr_rresp;                   \
    (i).irlast = top->s_c##N##_instr_rlast;                   \
    (i).awready = top->s_c##N##_data_awready;                 \
    (i).wready = top->s_c##N##_data_wready;                   \
    (i).bvalid = top->s_c##N##_data_bvalid;                   \
    (i).bid = top->s_c##N##_data_bid;                         \
    (i).bresp = top->s_c##N##_data_bresp;                     \
    (i).arready = top->s_c##N##_data_arready;                 \
    (i).rvalid = top->s_c##N##_data_rvalid;                   \
    (i).rid = top->s_c##N##_data_rid;                         \
    (i).rdata = top->s_c##N##_data_rdata;                     \
    (i).rresp = top->s_c##N##_data_rresp;                     \
    (i).rlast = top->s_c##N##_data_rlast;                     \
    (i).irq = top->c##N##_irq_o;                              \
    (i).nmi = top->c##N##_nmi_o;                              \
    (i).rst_n = top->c##N##_rst_n_o;                          \
    (i).halt_req = top->c##N##_halt_req_o;                    \
    (i).restore_reg_we = top->c##N##_restore_reg_we_o;        \
    (i).restore_reg_addr = top->c##N##_restore_reg_addr_o;    \
    (i).restore_reg_data = top->c##N##_restore_reg_data_o;    \
    (i).restore_csr_we = top->c##N##_restore_csr_we_o;        \
    (i).restore_csr_addr = top->c##N##_restore_csr_addr_o;    \
    (i).restore_csr_data = top->c##N##_restore_csr_data_o;    \
    (i).restore_pc_we = top->c##N##_restore_pc_we_o;          \
    (i).restore_pc = top->c##N##_restore_pc_o;                \
    (i).resume = top->c##N##_resume_o;                        \
  } while (0)
