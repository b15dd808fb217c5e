// ============================================================================
// ksl_alarm_bench.h : alarm pins, collector probe and expectations
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "ksl_harness.h"
#include "ksl_probe.h"

namespace ksl_alarm {
constexpr uint16_t HB_PERIOD = 0x038, INJ_ALARM = 0x03C, SELFTEST_CFG = 0x024;
constexpr uint16_t SRC_EXT0 = 0x0A0, ST_STATUS = 0x0B0, REACT_EXT0 = 0x140, SW_CMD = 0x060, INJ_CFG = 0x06C;
constexpr uint16_t RESTORE_TMO = 0x034;
constexpr uint16_t REMOVED_ENABLE0 = 0x180;   // former ALARM_EN0 to ALARM_EN3, now unmapped
constexpr int LEAF_LATENCY = 5;      // pin sampled high in cycle 0, accepted in cycle 5
constexpr int BURST_BASE = 132;      // all 128 pins: last accepted by cycle 132 + H + L + S
constexpr unsigned KIND_HEARTBEAT = 2;
constexpr unsigned KIND_LEVEL = 3;
}  // namespace ksl_alarm

inline std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class AlarmBench {
 public:
  AlarmBench(const std::string& dir, const char* program, bool park, std::vector<std::string> plusargs = {})
      : harness(make_config(dir, program, park, std::move(plusargs))) {}

  KslHarness harness;
  unsigned last_burst_heartbeats = 0;
  unsigned last_burst_loopbacks = 0;

  // Reset, setup writes, and a check that probe cycles line up with the harness.
  bool start(TestResult& result, uint32_t ctrl = 0) {
    if (!harness.loaded()) {
      result.failures.push_back("program not loaded: " + harness.load_error());
      return false;
    }
    probe_events().clear();
    harness.reset();
    if (ctrl) harness.apb_write(ksl_reg::CTRL, ctrl);
    harness.step(40);
    uint64_t release = release_cycle();
    if (release != 8) {
      result.failures.push_back("probe saw reset released in cycle " + std::to_string(release) + ", expected 8");
      return false;
    }
    return true;
  }

  uint64_t release_cycle() const {
    for (const ProbeEvent& event : probe_events())
      if (event.kind == ProbeKind::Release) return event.cycle;
    return UINT64_MAX;
  }

  void set_pin(unsigned leaf, bool high) {
    if (high) pins_[leaf / 32] |= 1u << (leaf % 32);
    else pins_[leaf / 32] &= ~(1u << (leaf % 32));
    harness.set_alarm_pins(pins_);
  }

  // Pin high from the next cycle for some cycles; returns that cycle (cycle 0 of the latency).
  uint64_t pulse(unsigned leaf, unsigned high_cycles) {
    uint64_t rise = harness.cycle();
    set_pin(leaf, true);
    harness.step(high_cycles);
    set_pin(leaf, false);
    return rise;
  }

  uint32_t read(uint16_t address, TestResult& result) {
    uint32_t value = 0;
    if (!harness.apb_read(address, value)) result.failures.push_back("APB read of " + hex(address) + " answered PSLVERR");
    return value;
  }

  // Reaction code of an external source (leaf) or, with internal set, of source 0 to 20
  void set_reaction(unsigned leaf, unsigned reaction, TestResult& result, bool internal = false) {
    uint16_t address = (internal ? ksl_reg::REACT_INT0 : ksl_alarm::REACT_EXT0) + 4 * (leaf / 8);
    uint32_t value = read(address, result);
    value &= ~(0xFu << (4 * (leaf % 8)));
    value |= reaction << (4 * (leaf % 8));
    if (!harness.apb_write(address, value)) result.failures.push_back("REACT_EXT write answered PSLVERR");
  }

  // Steps until the condition holds, at most limit cycles; returns the cycles taken or -1
  template <typename Condition>
  int wait_until(Condition condition, int limit) {
    for (int cycles = 0; cycles <= limit; cycles++) {
      if (condition()) return cycles;
      harness.step(1);
    }
    return -1;
  }

  size_t harness_events() const { return probe_events().size(); }

  size_t first_event_at_or_after(uint64_t cycle) const {
    size_t index = 0;
    while (index < probe_events().size() && probe_events()[index].cycle < cycle) index++;
    return index;
  }

  unsigned count(ProbeKind kind, size_t from = 0) const {
    unsigned found = 0;
    for (size_t index = from; index < probe_events().size(); index++)
      if (probe_events()[index].kind == kind) found++;
    return found;
  }

  // Alarm packets (kind 0) of any leaf
  unsigned count_alarms(size_t from = 0) const {
    unsigned found = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind == ProbeKind::Alarm && (event.value >> 7) == 0) found++;
    }
    return found;
  }

  // Stand-in, system port and design assertion errors of the run so far
  void finish(TestResult& result, bool complete = false) {
    TestResult run;
    harness.check_run(run, complete);
    for (const auto& failure : run.failures) result.failures.push_back(failure);
  }

  unsigned count_alarm(unsigned leaf, size_t from = 0, unsigned kind = 0) const {
    unsigned found = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind == ProbeKind::Alarm && event.value == (kind << 7 | leaf)) found++;
    }
    return found;
  }

  // Exactly one packet of this leaf and kind since the rise, in cycle 5 when the
  // tree carried nothing else, otherwise delayed by at most the other packets.
  void expect_alarm(TestResult& result, unsigned leaf, uint64_t rise, unsigned kind) {
    std::string name = "leaf " + std::to_string(leaf);
    size_t from = first_event_at_or_after(rise);
    const ProbeEvent* hit = nullptr;
    unsigned hits = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind == ProbeKind::Alarm && event.value == (kind << 7 | leaf)) {
        hits++;
        if (!hit) hit = &event;
      }
    }
    if (hits != 1) {
      result.failures.push_back(name + ": " + std::to_string(hits) + " packets accepted, expected 1");
      return;
    }
    unsigned others = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind == ProbeKind::Alarm && &event != hit && event.cycle <= hit->cycle) others++;
    }
    int latency = static_cast<int>(hit->cycle - rise);
    bool good = others == 0 ? latency == ksl_alarm::LEAF_LATENCY
                            : latency <= ksl_alarm::LEAF_LATENCY + static_cast<int>(others);
    if (!good)
      result.failures.push_back(name + ": accepted in cycle " + std::to_string(latency) + " after the pin rose, " +
                                std::to_string(others) + " other packets ahead, expected cycle " +
                                std::to_string(ksl_alarm::LEAF_LATENCY));
  }

  // Exactly one alarm of this leaf among the events from an index, optionally in a given cycle.
  void expect_alarm_after(TestResult& result, unsigned leaf, size_t from, uint64_t exact = UINT64_MAX) {
    unsigned hits = 0;
    uint64_t cycle = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind == ProbeKind::Alarm && event.value == leaf) {
        hits++;
        cycle = event.cycle;
      }
    }
    std::string name = "leaf " + std::to_string(leaf);
    if (hits != 1) {
      result.failures.push_back(name + ": " + std::to_string(hits) + " alarm packets accepted, expected 1");
      return;
    }
    if (exact != UINT64_MAX && cycle != exact)
      result.failures.push_back(name + ": accepted in cycle " + std::to_string(cycle) + ", expected " +
                                std::to_string(exact));
  }

  void expect_no_reaction_pulses(TestResult& result) {
    result.expect(count(ProbeKind::Nmi) == 0, "NMI request pulsed");
    result.expect(count(ProbeKind::Rollback) == 0, "rollback request pulsed");
    result.expect(!harness.fail_safe_seen(), "fail-safe taken");
    result.expect(!harness.reset_request(), "reset request raised");
  }

  // Every pin rises in one cycle; returns the cycle of the last alarm accepted,
  // counted from the cycle in which the pins were first sampled high.
  int all_pins_latency(TestResult& result) {
    uint64_t rise = harness.cycle();
    size_t from = harness_events();
    uint32_t all[4] = {~0u, ~0u, ~0u, ~0u};
    for (unsigned word = 0; word < 4; word++) pins_[word] = all[word];
    harness.set_alarm_pins(pins_);
    harness.step(260);
    std::set<unsigned> leaves;
    uint64_t last = 0;
    unsigned duplicates = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind != ProbeKind::Alarm || (event.value >> 7) != 0) continue;
      if (!leaves.insert(event.value & 0x7F).second) duplicates++;
      last = std::max(last, event.cycle);
    }
    last_burst_heartbeats = 0;
    last_burst_loopbacks = 0;
    for (size_t index = from; index < probe_events().size(); index++) {
      const ProbeEvent& event = probe_events()[index];
      if (event.kind != ProbeKind::Alarm || event.cycle > last) continue;
      if ((event.value >> 7) == ksl_alarm::KIND_HEARTBEAT) last_burst_heartbeats++;
      if ((event.value >> 7) == 1) last_burst_loopbacks++;
    }
    for (unsigned word = 0; word < 4; word++) pins_[word] = 0;
    harness.set_alarm_pins(pins_);
    result.expect(leaves.size() == 128, "all-alarms burst delivered " + std::to_string(leaves.size()) + " of 128 leaves");
    result.expect(duplicates == 0, "all-alarms burst delivered " + std::to_string(duplicates) + " duplicates");
    if (leaves.size() != 128) return 100000;
    int latency = static_cast<int>(last - rise);
    int bound = ksl_alarm::BURST_BASE + static_cast<int>(last_burst_heartbeats + last_burst_loopbacks);
    result.expect(latency <= bound, "all-alarms burst took " + std::to_string(latency) +
                                        " cycles, above the design bound of " + std::to_string(bound));
    return latency;
  }

 private:
  static HarnessConfig make_config(const std::string& dir, const char* program, bool park,
                                   std::vector<std::string> plusargs) {
    HarnessConfig config;
    config.program_dir = dir;
    config.program = program;
    config.park_cores = park;
    config.plusargs = std::move(plusargs);
    return config;
  }

  uint32_t pins_[4] = {0, 0, 0, 0};
};
