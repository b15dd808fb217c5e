// =============================================================================
// ksl_model_check.h : reference-model check of a dual-build run
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "ksl_harness.h"
#include "ksl_output_compare.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"

namespace ksl_check {

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& result);

// Collector registers and pins into an observation for the model's checks
void read_collector(KslHarness& harness, ksl_model::Observation& observation, TestResult& result);

// Windows as the harness sets them
ksl_model::Config model_config(const HarnessConfig& config);

// Output differences of core 0 at t against core 1 at t+2, one per fault until core 1 has been reset
struct DifferenceTracker {
  std::deque<CoreOutputs> leading;
  bool open = false;
  uint64_t resets_at_open = 0;
  std::vector<ksl_model::FaultEvent> plan;

  void sample(KslHarness& harness);
};

struct ModelRun {
  ksl_model::Config config;
  ksl_model::Prediction prediction;
  std::string error;
};

// Predicts the run from its Spike log with the rollbacks of plan, and checks
// the system traffic and the collector registers against the prediction.
// Returns false when the model could not predict.
bool check_with_model(KslHarness& harness, const std::vector<ksl_model::FaultEvent>& plan, TestResult& part,
                      ModelRun& run);

}  // namespace ksl_check
