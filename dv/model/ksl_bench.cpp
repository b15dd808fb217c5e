// =============================================================================
// ksl_bench.cpp : model-checked runs on the top-level harness
// =============================================================================
#include "ksl_bench.h"
#include "ksl_system_observe.h"

#include "verilated.h"

#include <cstdio>

namespace ksl_model {

const char* const kAssertionFailure = "assertion failed (see the %Error line above)";

std::string hex32(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
}

// -----------------------------------------------------------------------------
// Program
// -----------------------------------------------------------------------------
bool ProgramModel::load(const std::string& directory, const std::string& program, const Config& model_config,
                        const std::vector<DeviceErrorRule>& rules, std::string& error) {
    name = program;
    config = model_config;
    if (!load_elf(directory + "/" + program + ".elf", elf, error)) return false;
    if (!parse_spike_log(directory + "/" + program + ".log", elf.entry, trace, error)) return false;
    RefModel model(config);
    model.set_initial_memory(elf.memory);
    for (const DeviceErrorRule& rule : rules) model.add_error_rule(rule);
    if (!model.predict(trace, prediction, error)) return false;
    model.predict_collector({}, prediction);
    return true;
}

Config model_config(const HarnessConfig& harness) {
    Config config;
    if (harness.set_window) {
        config.windows[0].base = ksl::RAM_BASE;
        config.windows[0].mask = ~(ksl::RAM_SIZE - 1u);
        config.windows[0].enable = true;
    }
    for (const auto& write : harness.setup_writes) {
        uint16_t address = write.first;
        uint32_t value = write.second;
        if (address == kRegCtrl) config.ctrl = value;
        else if (address == kRegRbWindow) config.rb_window = value;
        else if (address == kRegDrainTmo) config.drain_timeout = value;
        else if (address == kRegHaltTmo) config.halt_timeout = value;
        else if (address >= kRegWinBase0 && address < kRegWinBase0 + 8 * kWindowCount) {
            Window& window = config.windows[(address - kRegWinBase0) / 8];
            if ((address & 4u) == 0) {
                window.base = value & 0xFFFFF000u;
                window.enable = value & 1u;
            } else {
                window.mask = value & 0xFFFFF000u;
            }
        } else if (address >= kRegReactInt0 && address < kRegReactInt0 + 16) {
            config.react_int[(address - kRegReactInt0) / 4] = value & 0x77777777u;
        }
    }
    config.nmi_vector = ksl::NMI_VECTOR;
    return config;
}

std::vector<DeviceErrorRule> harness_error_rules(const SystemConfig& system) {
    std::vector<DeviceErrorRule> rules;
    DeviceErrorRule device;
    device.low = ksl_dev::BASE + ksl_dev::ERROR_FIRST;
    device.high = ksl_dev::BASE + ksl_dev::SIZE;
    device.read = true;
    device.write = true;
    rules.push_back(device);
    for (const AddressRange& range : system.error_ranges) {
        DeviceErrorRule rule;
        rule.low = range.low;
        rule.high = range.high;
        rule.read = true;
        rule.write = true;
        rule.write_applies = false;
        rules.push_back(rule);
    }
    return rules;
}

// -----------------------------------------------------------------------------
// Episodes
// -----------------------------------------------------------------------------
void EpisodeTracker::restart(uint64_t from_cycle) {
    leading_.clear();
    open_ = false;
    start_cycle_ = from_cycle;
}

void EpisodeTracker::sample(KslHarness& harness) {
    uint64_t cycle = harness.cycle();
    if (cycle < start_cycle_) return;
    leading_.push_back(harness.core(0).outputs());
    if (leading_.size() > 3) leading_.erase(leading_.begin());
    if (leading_.size() < 3) return;
    if (open_ && harness.resets_seen(1) > resets_at_open_) open_ = false;
    if (open_) return;
    int field = first_differing_field(leading_.front(), harness.core(1).outputs());
    if (field < 0) return;
    episodes_.push_back({cycle, field});
    open_ = true;
    resets_at_open_ = harness.resets_seen(1);
}

std::vector<int> detection_latencies(const EpisodeTracker& tracker, const KslHarness& harness) {
    std::vector<int> latencies;
    for (const EpisodeTracker::Episode& episode : tracker.episodes()) {
        int latency = -1;
        for (const MismatchEvent& event : harness.mismatches())
            if (event.cycle >= episode.cycle) {
                latency = static_cast<int>(event.cycle - episode.cycle);
                break;
            }
        latencies.push_back(latency);
    }
    return latencies;
}

// -----------------------------------------------------------------------------
// Observation
// -----------------------------------------------------------------------------
Observation observe(KslHarness& harness, uint64_t from_cycle) {
    Observation observation = observe_system(harness.system(), from_cycle);

    const std::vector<uint8_t>& history = harness.fail_safe_history();
    size_t keep = std::min<size_t>(history.size(), 16);
    observation.fail_safe.assign(history.end() - static_cast<long>(keep), history.end());
    observation.irq_fault = harness.irq_fault();
    observation.reset_request = harness.reset_request();
    observation.timing_bounded = harness.config().system.read_max <= 32 && harness.config().system.write_max <= 32;

    CollectorReadback& registers = observation.registers;
    bool ok = true;
    ok &= harness.apb_read(kRegMmStatus, registers.mm_status);
    ok &= harness.apb_read(kRegRbStatus, registers.rb_status);
    ok &= harness.apb_read(kRegOccStatus, registers.occ_status);
    ok &= harness.apb_read(kRegFfSource, registers.ff_source);
    ok &= harness.apb_read(kRegFfInfo, registers.ff_info);
    ok &= harness.apb_read(kRegFaultStatus, registers.fault_status);
    ok &= harness.apb_read(kRegSrcInt, registers.src_int);
    registers.valid = ok;
    return observation;
}

std::vector<std::string> harness_failures(KslHarness& harness) {
    std::vector<std::string> failures;
    for (int index = 0; index < 2; index++) {
        for (const auto& text : harness.core(index).fatal()) failures.push_back("core " + std::to_string(index) + ": " + text);
        for (const auto& error : harness.core(index).errors())
            failures.push_back("core " + std::to_string(index) + ": " + error.text);
    }
    for (const auto& text : harness.system().errors) failures.push_back("system port: " + text);
    for (const auto& fetch : harness.system().fetch_outside)
        failures.push_back("fetch left normal memory at " + hex32(fetch.address));
    if (harness.hung()) failures.push_back("cycle watchdog expired");
    for (int index = 0; index < 2; index++)
        for (const auto& text : harness.contract(index).errors()) failures.push_back("core contract: " + text);
    for (const auto& text : harness.responses().violations()) failures.push_back("response channel: " + text);
#ifdef KSL_SPLIT_LOCK
    for (const auto& text : harness.m1_idle_errors()) failures.push_back(text);
    for (const auto& text : harness.system1().errors) failures.push_back("m1 port: " + text);
#endif

    // The harness keeps simulating after an assertion, so its error flag is read here
    if (Verilated::threadContextp()->gotError()) failures.push_back(kAssertionFailure);
    return failures;
}

} // namespace ksl_model
