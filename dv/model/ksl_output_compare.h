// =============================================================================
// ksl_output_compare.h : testbench compare of the two stand-ins' outputs
// =============================================================================
#ifndef KSL_OUTPUT_COMPARE_H
#define KSL_OUTPUT_COMPARE_H

#include "../tb/ksl_core.h"

#include <cstdint>

namespace ksl_model {

// Lowest differing field index (0..44) of two output bundles, or -1
inline int first_differing_field(const CoreOutputs& a, const CoreOutputs& b) {
    const uint64_t left[] = {
        a.iarvalid, a.iarid, a.iaraddr, a.iarlen, a.iarsize, a.iarburst, a.iarlock, a.iarcache, a.iarprot, a.irready,
        a.awvalid, a.awid, a.awaddr, a.awlen, a.awsize, a.awburst, a.awlock, a.awcache, a.awprot,
        a.wvalid, a.wdata, a.wstrb, a.wlast, a.bready,
        a.arvalid, a.arid, a.araddr, a.arlen, a.arsize, a.arburst, a.arlock, a.arcache, a.arprot, a.rready,
        a.retire_valid, a.retire_pc, a.retire_insn, a.retire_rd_addr, a.retire_rd_data, a.retire_csr_we,
        a.retire_csr_addr, a.retire_csr_data, a.retire_trap, a.retire_cause,
        a.halt_ack};
    const uint64_t right[] = {
        b.iarvalid, b.iarid, b.iaraddr, b.iarlen, b.iarsize, b.iarburst, b.iarlock, b.iarcache, b.iarprot, b.irready,
        b.awvalid, b.awid, b.awaddr, b.awlen, b.awsize, b.awburst, b.awlock, b.awcache, b.awprot,
        b.wvalid, b.wdata, b.wstrb, b.wlast, b.bready,
        b.arvalid, b.arid, b.araddr, b.arlen, b.arsize, b.arburst, b.arlock, b.arcache, b.arprot, b.rready,
        b.retire_valid, b.retire_pc, b.retire_insn, b.retire_rd_addr, b.retire_rd_data, b.retire_csr_we,
        b.retire_csr_addr, b.retire_csr_data, b.retire_trap, b.retire_cause,
        b.halt_ack};
    static_assert(sizeof(left) / sizeof(left[0]) == 45, "compare field count");
    for (int field = 0; field < 45; field++)
        if (left[field] != right[field]) return field;
    return -1;
}

} // namespace ksl_model

#endif
