// =============================================================================
// ksl_system_observe.h : system model state in the scoreboard's form
// =============================================================================
#ifndef KSL_SYSTEM_OBSERVE_H
#define KSL_SYSTEM_OBSERVE_H

#include "../tb/ksl_system.h"
#include "ksl_scoreboard.h"

#include <cstdint>
#include <vector>

namespace ksl_model {

// Data-port handshakes from from_cycle up to until_cycle. Responses are left
// out where only the requests are compared.
inline std::vector<ObservedAccess> observed_traffic(const SystemModel& system, uint64_t from_cycle,
                                                    uint64_t until_cycle = UINT64_MAX, bool responses = true) {
    std::vector<ObservedAccess> traffic;
    for (const SystemAccess& access : system.data_log) {
        if (access.cycle < from_cycle || access.cycle >= until_cycle) continue;
        ObservedAccess seen;
        seen.cycle = access.cycle;
        seen.write = access.write;
        seen.addr = access.addr;
        seen.size = access.size;
        seen.strobe = access.strb;
        seen.data = access.data;
        if (responses) {
            seen.resp = access.resp;
            seen.resp_seen = access.resp_seen;
        }
        traffic.push_back(seen);
    }
    return traffic;
}

// Traffic from from_cycle and the memory image at the end of the run
inline Observation observe_system(const SystemModel& system, uint64_t from_cycle) {
    Observation observation;
    observation.traffic = observed_traffic(system, from_cycle);
    observation.memory.write_bytes(ksl::RAM_BASE, system.ram.data(), system.ram.size());
    observation.memory_low = ksl::RAM_BASE;
    observation.memory_high = ksl::RAM_BASE + static_cast<uint32_t>(system.ram.size());
    return observation;
}

} // namespace ksl_model

#endif
