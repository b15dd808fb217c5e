// =============================================================================
// ksl_triple_bench.h : model-checked runs on the triple-build harness
// =============================================================================
#ifndef KSL_TRIPLE_BENCH_H
#define KSL_TRIPLE_BENCH_H

#include "../tb/ksl_triple_harness.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"

#include <cstdint>
#include <string>
#include <vector>

namespace ksl_triple_model {

// -----------------------------------------------------------------------------
// Program and its fault-free prediction
// -----------------------------------------------------------------------------
struct TripleProgram {
    std::string            name;
    ksl_model::ElfImage    elf;
    ksl_model::Trace       trace;
    ksl_model::Config      config;
    ksl_model::Prediction  prediction;

    bool load(const std::string& directory, const std::string& program, const HarnessConfig& harness,
              std::string& error);
};

// -----------------------------------------------------------------------------
// Collector prediction of the triple build
// -----------------------------------------------------------------------------
// Derived from the testbench's own vote of the stand-ins' outputs: a frame in
// which one copy differs is a disagreement (source 16) and starts one restore,
// a field with three values has no majority (source 17, fail-safe).
struct TripleExpect {
    bool     disagreement = false;
    bool     no_majority = false;
    int      first_source = -1;       // -1: no first fault
    uint32_t first_info = 0;
    uint32_t src_int = 0;             // SRC_INT exactly
    int      restores = 0;
    bool     fail_safe = false;
    uint32_t vote_status = 0;
    bool     program_completes = true;
};

TripleExpect predict_single_episode(const std::vector<VoteFrame>& frames);

struct TripleReadback {
    bool     valid = false;
    uint32_t rb_status = 0;
    uint32_t ff_source = 0;
    uint32_t ff_info = 0;
    uint32_t fault_status = 0;
    uint32_t src_int = 0;
    uint32_t vote_status = 0;
};

TripleReadback read_collector(KslTripleHarness& harness);
std::vector<std::string> check_collector(const TripleExpect& expect, const TripleReadback& seen);

// -----------------------------------------------------------------------------
// Architectural checks
// -----------------------------------------------------------------------------
ksl_model::Observation observe(KslTripleHarness& harness);

// Traffic and memory against the model, and every port rule of the harness
std::vector<std::string> check_against_model(KslTripleHarness& harness, const TripleProgram& program,
                                             bool complete);

// Failures of the stand-ins, the system model and the design's assertions
std::vector<std::string> harness_failures(KslTripleHarness& harness);

std::string hex32(uint32_t value);

} // namespace ksl_triple_model

#endif
