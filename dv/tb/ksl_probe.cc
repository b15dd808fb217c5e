// ============================================================================
// ksl_probe.cc : DPI side of the collector probe
// ============================================================================
#include "ksl_probe.h"

#include "Vksl_dual_top__Dpi.h"

std::vector<ProbeEvent>& probe_events() {
  static std::vector<ProbeEvent> events;
  return events;
}

void ksl_probe_event(long long edge_count, int kind, int value, int info) {
  probe_events().push_back({static_cast<uint64_t>(edge_count), static_cast<ProbeKind>(kind),
                            static_cast<uint32_t>(value), static_cast<uint32_t>(info)});
}
