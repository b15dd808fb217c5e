// ============================================================================
// ksl_triple_traffic.h : traffic stand-ins on the triple harness
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ksl_traffic_core.h"
#include "ksl_triple_harness.h"

// ----------------------------------------------------------------------------
// Three traffic stand-ins in place of the parked Spike stand-ins
// ----------------------------------------------------------------------------
struct TripleTraffic {
  std::vector<MemoryOp> ops;
  std::vector<uint32_t> values;
  std::unique_ptr<TrafficCore> cores[ksl_triple::COPIES];
  ContractMonitor contract[ksl_triple::COPIES] = {ContractMonitor(0), ContractMonitor(1), ContractMonitor(2)};
  CoreOutputs driven[ksl_triple::COPIES];
  std::vector<std::string> reset_takes;

  // Test hooks: after the stand-in's outputs, per copy before its clock with the inputs that it sees, and once
  // per cycle after every copy
  std::function<void(KslTripleHarness&, int, CoreOutputs&)> also_drive;
  std::function<void(KslTripleHarness&, int, const CoreOutputs&, const CoreInputs&)> watch_copy;
  std::function<void(KslTripleHarness&, const CoreInputs*)> also_watch;

  bool finished() const;
};

// A parked harness on the ldst image whose system answers in order with every ready and valid high
HarnessConfig parked_system(const std::string& dir, uint32_t seed);

// The bench, or a test's own bench built on it, takes over the harness's core ports
void attach_traffic(KslTripleHarness& harness, const std::shared_ptr<TripleTraffic>& bench, std::vector<MemoryOp> ops,
                    int start_delay, bool traps = false);

// Checks of every traffic run: the harness's own, the stand-ins' predictions, the contract, no request taken in
// a core reset, no difference among the copies and no fail-safe
void check_traffic_run(KslTripleHarness& harness, TripleTraffic& bench, TestResult& part);

// The last store to each word of program RAM is in memory
void check_last_stores(KslTripleHarness& harness, const TripleTraffic& bench, TestResult& part);

// A data read and a fetch as the reset tests present them
void present_read(CoreOutputs& out, uint8_t id, uint32_t address);
void present_fetch(CoreOutputs& out, uint8_t id, uint32_t address, int beats);
