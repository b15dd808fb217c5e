// =============================================================================
// ksl_bench.h : model-checked runs on the top-level harness
// =============================================================================
#ifndef KSL_BENCH_H
#define KSL_BENCH_H

#include "../tb/ksl_harness.h"
#include "ksl_output_compare.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"

#include <cstdint>
#include <string>
#include <vector>

namespace ksl_model {

// -----------------------------------------------------------------------------
// Program and its fault-free prediction
// -----------------------------------------------------------------------------
struct ProgramModel {
    std::string name;
    ElfImage    elf;
    Trace       trace;
    Config      config;
    Prediction  prediction;

    bool load(const std::string& directory, const std::string& program, const Config& model_config,
              const std::vector<DeviceErrorRule>& rules, std::string& error);
};

// Model configuration for the registers a harness run sets after reset
Config model_config(const HarnessConfig& harness);

// Error rules of the testbench's system model
std::vector<DeviceErrorRule> harness_error_rules(const SystemConfig& system);

// -----------------------------------------------------------------------------
// Divergence episodes
// -----------------------------------------------------------------------------
// Core 0 at t against core 1 at t+2. An episode starts at the first
// difference and ends once core 1 has been reset, because the subsystem treats
// everything up to that point as one fault.
class EpisodeTracker {
public:
    struct Episode {
        uint64_t cycle;
        int      field;
    };

    void sample(KslHarness& harness);
    void restart(uint64_t from_cycle);
    const std::vector<Episode>& episodes() const { return episodes_; }

private:
    std::vector<CoreOutputs> leading_;
    std::vector<Episode>     episodes_;
    bool                     open_ = false;
    uint64_t                 resets_at_open_ = 0;
    uint64_t                 start_cycle_ = 0;
};

// Cycles from each divergence (core 1 presenting the difference) to the first
// mismatch event at or after it; -1 when no event followed
std::vector<int> detection_latencies(const EpisodeTracker& tracker, const KslHarness& harness);

// -----------------------------------------------------------------------------
// Observation and verdict
// -----------------------------------------------------------------------------
// Reads the collector over APB (the design keeps running meanwhile) and
// gathers the traffic from from_cycle on.
Observation observe(KslHarness& harness, uint64_t from_cycle);

// Failures reported by the stand-ins, the system model and the assertions.
// Call it while the harness is the newest one built, whose context the
// assertions report to.
std::vector<std::string> harness_failures(KslHarness& harness);
extern const char* const kAssertionFailure;

std::string hex32(uint32_t value);

} // namespace ksl_model

#endif
