// =============================================================================
// ksl_triple_bench.cpp : model-checked runs on the triple-build harness
// =============================================================================
#include "ksl_triple_bench.h"
#include "ksl_system_observe.h"

#include <cstdio>

namespace ksl_triple_model {

using namespace ksl_model;

std::string hex32(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
}

// -----------------------------------------------------------------------------
// Program
// -----------------------------------------------------------------------------
bool TripleProgram::load(const std::string& directory, const std::string& program, const HarnessConfig& harness,
                         std::string& error) {
    name = program;
    if (harness.set_window) {
        config.windows[0].base = ksl::RAM_BASE;
        config.windows[0].mask = ~(ksl::RAM_SIZE - 1u);
        config.windows[0].enable = true;
    }
    config.nmi_vector = ksl::NMI_VECTOR;
    if (!load_elf(directory + "/" + program + ".elf", elf, error)) return false;
    if (!parse_spike_log(directory + "/" + program + ".log", elf.entry, trace, error)) return false;
    RefModel model(config);
    model.set_initial_memory(elf.memory);

    // The system model answers the device error range with SLVERR
    DeviceErrorRule device;
    device.low = ksl_dev::BASE + ksl_dev::ERROR_FIRST;
    device.high = ksl_dev::BASE + ksl_dev::SIZE;
    device.read = true;
    device.write = true;
    model.add_error_rule(device);
    for (const AddressRange& range : harness.system.error_ranges) {
        DeviceErrorRule rule;
        rule.low = range.low;
        rule.high = range.high;
        rule.read = true;
        rule.write = true;
        model.add_error_rule(rule);
    }
    return model.predict(trace, prediction, error);
}

// -----------------------------------------------------------------------------
// Collector
// -----------------------------------------------------------------------------
TripleExpect predict_single_episode(const std::vector<VoteFrame>& frames) {
    TripleExpect expect;
    if (frames.empty()) return expect;
    const VoteFrame& first = frames.front();
    if (first.no_majority && first.no_majority_field <= first.field) {
        expect.no_majority = true;
        expect.first_source = ksl_triple::SRC_NO_MAJORITY;
        expect.first_info = static_cast<uint32_t>(first.no_majority_field);
        expect.src_int = 1u << ksl_triple::SRC_NO_MAJORITY;
        expect.fail_safe = true;
        expect.program_completes = false;
        return expect;
    }
    // One report per restore, with the lowest differing field of the first frame and its copy
    expect.disagreement = true;
    expect.first_source = ksl_triple::SRC_DISAGREE;
    expect.first_info = static_cast<uint32_t>(first.field) | (static_cast<uint32_t>(first.copy) << 8);
    expect.src_int = 1u << ksl_triple::SRC_DISAGREE;
    expect.restores = 1;
    expect.vote_status = expect.first_info | (1u << 16);
    return expect;
}

TripleReadback read_collector(KslTripleHarness& harness) {
    TripleReadback seen;
    bool ok = true;
    ok &= harness.apb_read(ksl_reg::RB_STATUS, seen.rb_status);
    ok &= harness.apb_read(ksl_reg::FF_SOURCE, seen.ff_source);
    ok &= harness.apb_read(ksl_reg::FF_INFO, seen.ff_info);
    ok &= harness.apb_read(ksl_reg::FAULT_STATUS, seen.fault_status);
    ok &= harness.apb_read(ksl_reg::SRC_INT, seen.src_int);
    ok &= harness.apb_read(ksl_triple::VOTE_STATUS, seen.vote_status);
    seen.valid = ok;
    return seen;
}

std::vector<std::string> check_collector(const TripleExpect& expect, const TripleReadback& seen) {
    std::vector<std::string> failures;
    if (!seen.valid) {
        failures.push_back("collector registers not readable over APB");
        return failures;
    }
    uint32_t source = expect.first_source < 0 ? 0u : (0x80000000u | static_cast<uint32_t>(expect.first_source));
    if (seen.ff_source != source)
        failures.push_back("FF_SOURCE " + hex32(seen.ff_source) + ", model " + hex32(source));
    else if (expect.first_source >= 0 && (seen.ff_info & 0x3FFu) != expect.first_info)
        failures.push_back("FF_INFO " + hex32(seen.ff_info) + ", model " + hex32(expect.first_info));
    if (seen.src_int != expect.src_int)
        failures.push_back("SRC_INT " + hex32(seen.src_int) + ", model " + hex32(expect.src_int));
    if (!expect.no_majority && (seen.rb_status & 0xFFFFu) != static_cast<uint32_t>(expect.restores))
        failures.push_back("RB_STATUS counts " + std::to_string(seen.rb_status & 0xFFFFu) + " restores, model " +
                           std::to_string(expect.restores));
    if (((seen.fault_status >> 1) & 1u) != (expect.fail_safe ? 1u : 0u))
        failures.push_back("FAULT_STATUS " + hex32(seen.fault_status) + ", model fail-safe " +
                           (expect.fail_safe ? "set" : "clear"));
    if (!expect.no_majority && seen.vote_status != expect.vote_status)
        failures.push_back("VOTE_STATUS " + hex32(seen.vote_status) + ", model " + hex32(expect.vote_status));
    return failures;
}

// -----------------------------------------------------------------------------
// Observation
// -----------------------------------------------------------------------------
Observation observe(KslTripleHarness& harness) {
    return observe_system(harness.system(), 0);
}

std::vector<std::string> check_against_model(KslTripleHarness& harness, const TripleProgram& program,
                                             bool complete) {
    std::vector<std::string> failures;
    Observation observation = observe(harness);
    Prediction prediction = program.prediction;
    prediction.collector.traffic_complete = complete;
    CheckResult traffic = check_traffic(prediction, program.config, observation);
    size_t writes = 0;
    for (const ObservedAccess& access : observation.traffic)
        if (access.write) writes++;
    CheckResult memory = check_memory(prediction, program.elf.memory, observation, writes);
    for (const auto& text : traffic.failures) failures.push_back("traffic: " + text);
    for (const auto& text : memory.failures) failures.push_back("memory: " + text);
    return failures;
}

std::vector<std::string> harness_failures(KslTripleHarness& harness) {
    TestResult result;
    harness.check_run(result, true);
    for (const auto& text : harness.responses().violations()) result.failures.push_back("response channel: " + text);
    return result.failures;
}

} // namespace ksl_triple_model
