// ============================================================================
// ksl_probe.h : events seen at the fault collector ports
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

enum class ProbeKind { Alarm = 0, Source = 1, Loopback = 2, Nmi = 3, Rollback = 4, Release = 5 };

// cycle is the harness cycle whose closing edge saw the event
struct ProbeEvent {
  uint64_t  cycle;
  ProbeKind kind;
  uint32_t  value;   // alarm: {kind, source}; source: its number; loopback: leaf
  uint32_t  info;    // source: information word
};

std::vector<ProbeEvent>& probe_events();
