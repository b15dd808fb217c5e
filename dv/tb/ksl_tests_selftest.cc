// ============================================================================
// ksl_tests_selftest.cc : top-level latent-fault self-test tests
// ============================================================================
#include <cstdio>
#include <string>

#include "Vksl_dual_top.h"
#include "ksl_alarm_bench.h"

namespace {

constexpr uint32_t CTRL_SELFTEST = 0x7;   // rollback, scrub and self-test enabled
constexpr uint32_t ROUND_PERIOD = 0x800;
constexpr unsigned ROUND_CYCLES = 2400;   // one round with margin, from 97 + 2E + 128 (L + 1)

struct Failures {
  std::vector<ProbeEvent> events;
};

Failures source14() {
  Failures found;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Source && event.value == 14) found.events.push_back(event);
  return found;
}

void expect_clean(AlarmBench& bench, TestResult& result, const std::string& label) {
  Failures failures = source14();
  for (const ProbeEvent& event : failures.events)
    result.failures.push_back(label + ": source 14 in cycle " + std::to_string(event.cycle) + " with " +
                              hex(event.info));
  uint32_t sticky = bench.read(ksl_reg::SRC_INT, result);
  result.expect((sticky & (1u << 14)) == 0, label + ": SRC_INT reads " + hex(sticky));
}

unsigned rounds(AlarmBench& bench, TestResult& result) { return bench.read(ksl_alarm::ST_STATUS, result) & 0xFFFF; }

// A latent fault applied by its plusarg must raise source 14 with this word in the first round.
void expect_found(const std::string& dir, TestResult& result, const std::string& plusarg, uint32_t word,
                  const std::string& label) {
  AlarmBench bench(dir, "arith", true, {plusarg});
  if (!bench.start(result, CTRL_SELFTEST)) return;
  bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, ROUND_PERIOD);

  // run to the end of the first round
  unsigned done = 0;
  uint64_t limit = bench.harness.cycle() + ROUND_PERIOD + ROUND_CYCLES;
  while (done == 0 && bench.harness.cycle() < limit) {
    bench.harness.step(20);
    done = rounds(bench, result);
  }
  uint64_t end = bench.harness.cycle();
  result.expect(done == 1, label + ": no round completed in " + std::to_string(ROUND_PERIOD + ROUND_CYCLES) +
                               " cycles");
  unsigned matching = 0, other = 0;
  for (const ProbeEvent& event : source14().events) {
    if (event.cycle > end) continue;
    if (event.info == word) matching++;
    else other++;
  }
  result.expect(matching == 1, label + ": source 14 with " + hex(word) + " raised " + std::to_string(matching) +
                                   " times in the first round, expected once");
  result.expect(other == 0, label + ": " + std::to_string(other) + " other source 14 reports");
  uint32_t status = bench.read(ksl_alarm::ST_STATUS, result);
  result.expect(((status >> 16) & 0xFFF) == (word & 0xFFF), label + ": ST_STATUS reads " + hex(status));
  result.expect(bench.harness.irq_fault(), label + ": source 14 took no interrupt");
  result.expect(bench.count(ProbeKind::Nmi) == 0 && bench.count(ProbeKind::Rollback) == 0 &&
                    !bench.harness.fail_safe_seen(),
                label + ": a reaction other than the interrupt");
  bench.finish(result);
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Fault-free rounds with idle cores and with a running program: no source 14, no reaction.
void top_selftest_clean(const std::string& dir, TestResult& result) {
  AlarmBench idle(dir, "arith", true);
  if (!idle.start(result, CTRL_SELFTEST)) return;
  idle.harness.apb_write(ksl_alarm::SELFTEST_CFG, ROUND_PERIOD);
  idle.harness.step(3 * ROUND_PERIOD);
  unsigned done = rounds(idle, result);
  std::printf("NOTE top_selftest_clean: %u rounds in %u idle cycles\n", done, 3 * ROUND_PERIOD);
  result.expect(done >= 2, "idle: " + std::to_string(done) + " rounds completed");
  result.expect(idle.count(ProbeKind::Loopback) >= 128 * done, "idle: " +
                                                                   std::to_string(idle.count(ProbeKind::Loopback)) +
                                                                   " loopbacks for " + std::to_string(done) + " rounds");
  expect_clean(idle, result, "idle");
  idle.expect_no_reaction_pulses(result);
  result.expect(!idle.harness.irq_fault(), "idle: irq_fault_o high");
  idle.finish(result);

  for (const char* program : {"arith", "ldst", "device"}) {
    AlarmBench busy(dir, program, false);
    if (!busy.start(result, CTRL_SELFTEST)) return;
    busy.harness.apb_write(ksl_alarm::SELFTEST_CFG, 0x100);
    busy.harness.run();
    std::string label = std::string("running ") + program;
    expect_clean(busy, result, label);
    result.expect(busy.harness.mismatches().empty(), label + ": mismatch events");
    result.expect(busy.harness.rollbacks().empty(), label + ": rollbacks");
    result.expect(!busy.harness.irq_fault(), label + ": irq_fault_o high");
    std::printf("NOTE top_selftest_clean: %s, %u rounds completed while it ran\n", program, rounds(busy, result));
    busy.finish(result, true);
  }
}

// A software rollback in mid-run with rounds running: the round pauses and resumes without failure.
void top_selftest_rollback(const std::string& dir, TestResult& result) {
  for (const char* program : {"arith", "device"}) {
    AlarmBench bench(dir, program, false);
    if (!bench.start(result, CTRL_SELFTEST)) return;
    bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, 0x100);
    bench.harness.step(700);
    bench.harness.apb_write(ksl_reg::SW_CMD, 1);
    bench.harness.run();
    std::string label = std::string("rollback in ") + program;
    expect_clean(bench, result, label);
    result.expect(bench.harness.rollbacks().size() == 1,
                  label + ": " + std::to_string(bench.harness.rollbacks().size()) + " rollbacks, expected 1");
    std::printf("NOTE top_selftest_rollback: %s, %u rounds completed\n", program, rounds(bench, result));
    bench.finish(result, true);
  }
}

// Alarms raised at a leaf just as its loopback is requested, and a leaf held high
// for a whole round: every alarm and every loopback arrives, no check fails.
void top_selftest_alarm_and_loopback(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result, CTRL_SELFTEST)) return;
  bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, ROUND_PERIOD);
  const unsigned held = 50;
  bench.set_pin(held, true);

  // the loopback of leaf k-1 arriving means the request of leaf k is near
  size_t seen = bench.harness_events();
  struct Rise {
    unsigned leaf;
    uint64_t up, down;
  };
  std::vector<Rise> rises;
  bench.harness.on_cycle = [&](KslHarness& harness) {
    for (; seen < probe_events().size(); seen++) {
      const ProbeEvent& event = probe_events()[seen];
      unsigned next = event.value + 1;
      if (event.kind != ProbeKind::Loopback || next >= 128 || next == held) continue;
      bool first = true;
      for (const Rise& rise : rises) first = first && rise.leaf != next;
      if (first) rises.push_back({next, harness.cycle() + next % 4, harness.cycle() + next % 4 + 5});
    }
    for (const Rise& rise : rises) {
      if (harness.cycle() == rise.up) bench.set_pin(rise.leaf, true);
      if (harness.cycle() == rise.down) bench.set_pin(rise.leaf, false);
    }
  };
  bench.harness.step(2 * ROUND_PERIOD + 400);
  bench.harness.on_cycle = nullptr;

  expect_clean(bench, result, "alarms at loopback time");
  result.expect(rises.size() >= 120, "alarms raised at loopback time: " + std::to_string(rises.size()));
  for (const Rise& rise : rises) {
    unsigned alarms = bench.count_alarm(rise.leaf, 0, 0);
    if (alarms != 1)
      result.failures.push_back("leaf " + std::to_string(rise.leaf) + ": " + std::to_string(alarms) +
                                " alarms for one rising edge at loopback time");
  }
  result.expect(bench.count_alarm(held, 0, 0) == 1, "held leaf raised " +
                                                        std::to_string(bench.count_alarm(held, 0, 0)) + " alarms");
  unsigned done = rounds(bench, result);
  unsigned held_loopbacks = 0;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Loopback && event.value == held) held_loopbacks++;
  result.expect(done >= 1 && held_loopbacks >= done, "held leaf: " + std::to_string(held_loopbacks) +
                                                          " loopbacks in " + std::to_string(done) + " rounds");
  bench.finish(result);
}

// Latent faults from dv/faults, each found in the first round with its information word.
void top_selftest_cmp_stuck(const std::string& dir, TestResult& result) {
  // the fault is active: INJ_CMP of the field raises no mismatch while it is applied
  for (bool applied : {false, true}) {
    std::vector<std::string> plusargs;
    if (applied) plusargs.push_back("+ksl_fault_cmp_field=37");
    AlarmBench bench(dir, "arith", true, plusargs);
    if (!bench.start(result)) return;
    bench.harness.apb_write(ksl_reg::INJ_CMP, 0x80000000u | 37);
    bench.harness.step(20);
    size_t events = bench.harness.mismatches().size();
    std::printf("NOTE top_selftest_cmp_stuck: INJ_CMP of field 37 %s the fault: %zu mismatch events\n",
                applied ? "with" : "without", events);
    result.expect(applied ? events == 0 : events == 1,
                  std::string("INJ_CMP of field 37 ") + (applied ? "with" : "without") + " the fault gave " +
                      std::to_string(events) + " mismatch events");
  }

  for (unsigned field : {0u, 23u, 37u, 44u})
    expect_found(dir, result, "+ksl_fault_cmp_field=" + std::to_string(field), 0x100u | field,
                 "comparator field " + std::to_string(field));
}

void top_selftest_ecc_nocorrect(const std::string& dir, TestResult& result) {
  expect_found(dir, result, "+ksl_fault_ecc_nocorrect", 0x200u | 62u, "ECC decoder without correction");
}

// A leaf whose loopback is cut fails its check; its real alarm still arrives.
void top_selftest_lb_cut(const std::string& dir, TestResult& result) {
  const unsigned leaf = 93;
  expect_found(dir, result, "+ksl_fault_lb_leaf=" + std::to_string(leaf), 0x400u | leaf, "loopback of leaf 93 cut");

  AlarmBench bench(dir, "arith", true, {"+ksl_fault_lb_leaf=" + std::to_string(leaf)});
  if (!bench.start(result)) return;
  uint64_t rise = bench.pulse(leaf, 3);
  bench.harness.step(30);
  bench.expect_alarm(result, leaf, rise, 0);
  bench.finish(result);
}

// A channel that is never idle and an ECC port that never takes the request, each forced from dv/faults: every
// waiting check is skipped after 1,024 cycles, reported as not run (bit 14), and the round still completes.
constexpr uint32_t NOT_RUN = 1u << 14;
constexpr unsigned WAIT_BOUND = 1024;

void expect_not_run(const std::string& dir, TestResult& result, const std::string& plusarg,
                    const std::vector<uint32_t>& words, const std::string& label) {
  AlarmBench bench(dir, "arith", true, {plusarg});
  if (!bench.start(result, CTRL_SELFTEST)) return;
  bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, ROUND_PERIOD);
  unsigned done = 0;
  uint64_t limit = bench.harness.cycle() + ROUND_PERIOD + ROUND_CYCLES + words.size() * (WAIT_BOUND + 10);
  while (done == 0 && bench.harness.cycle() < limit) {
    bench.harness.step(20);
    done = rounds(bench, result);
  }
  result.expect(done == 1, label + ": the round did not complete");

  std::vector<ProbeEvent> reports = source14().events;
  result.expect(reports.size() == words.size(), label + ": source 14 raised " + std::to_string(reports.size()) +
                                                    " times, expected " + std::to_string(words.size()));
  for (size_t index = 0; index < reports.size() && index < words.size(); index++) {
    result.expect(reports[index].info == words[index], label + ": report " + std::to_string(index) + " carries " +
                                                           hex(reports[index].info) + ", expected " + hex(words[index]));
    if (index > 0)
      result.expect(reports[index].cycle - reports[index - 1].cycle >= WAIT_BOUND,
                    label + ": report " + std::to_string(index) + " came " +
                        std::to_string(reports[index].cycle - reports[index - 1].cycle) +
                        " cycles after the previous one, under the bound");
  }
  uint32_t status = bench.read(ksl_alarm::ST_STATUS, result);
  uint32_t last = words.empty() ? 0 : words.back();
  result.expect(((status >> 16) & 0xFFF) == (last & 0xFFF) && ((status >> 28) & 1u) == 1u,
                label + ": ST_STATUS reads " + hex(status));
  result.expect(bench.harness.irq_fault(), label + ": source 14 took no interrupt");
  result.expect(bench.count(ProbeKind::Nmi) == 0 && bench.count(ProbeKind::Rollback) == 0 &&
                    !bench.harness.fail_safe_seen(),
                label + ": a reaction other than the interrupt");
  bench.finish(result);
}

void top_selftest_wait_bound(const std::string& dir, TestResult& result) {
  std::vector<uint32_t> fetch;
  for (uint32_t field = 0; field <= 9; field++) fetch.push_back(NOT_RUN | 0x100u | field);
  expect_not_run(dir, result, "+ksl_fault_st_instr_busy", fetch, "instruction channel never idle");
  expect_not_run(dir, result, "+ksl_fault_st_ecc_busy", {NOT_RUN | 0x200u | 62u, NOT_RUN | 0x300u | 62u},
                 "ECC port never free");
}

// Core 1's retire pc differs from core 0's in one frame only, the frame of field
// 35's comparator injection, with rollback enabled and arith running. A first
// run with that field's lowest-bit compare stuck at equal finds the frame: its
// check fails and source 14 follows two cycles after the injection cycle. In
// the flipped bit (bit 0) the real difference cancels the injection, so no
// event comes and source 14 is raised in the cycle the event would have taken.
// In bit 1 the difference is an ordinary event in that cycle and rolls back,
// and the check passes. The round completes and arith ends with Spike's memory
// and traffic in both runs.
void top_selftest_r9_meet(const std::string& dir, TestResult& result) {
  const unsigned field = 35;
  const uint8_t code = 0x51;
  const uint32_t word = 0x100u | field;
  const uint32_t period = 0x100;
  const uint64_t search = 3000;

  // injection cycle of field 35
  uint64_t injection = 0;
  {
    AlarmBench bench(dir, "arith", false, {"+ksl_fault_cmp_field=" + std::to_string(field)});
    if (!bench.start(result, CTRL_SELFTEST)) return;
    bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, period);
    while (bench.harness.cycle() < search && !injection) {
      bench.harness.step(1);
      for (const ProbeEvent& event : source14().events)
        if (event.info == word) injection = event.cycle - 2;
    }
    if (!injection) {
      result.failures.push_back("first run: no failed check of field 35 in " + std::to_string(search) +
                                " cycles with its compare stuck, so the injection frame is unknown");
      return;
    }
    std::printf("NOTE top_selftest_r9_meet: field 35 injected in cycle %llu\n",
                static_cast<unsigned long long>(injection));
  }

  for (uint32_t bit : {0u, 1u}) {
    std::string label = "bit " + std::to_string(bit) + ": ";
    AlarmBench bench(dir, "arith", false);
    bool lead_idle = false, trail_idle = false;
    bench.harness.drive_override = [&](KslHarness& harness, int core, CoreOutputs& out) {
      if (core == 1 && harness.cycle() == injection) out.retire_pc ^= 1u << bit;
    };
    bench.harness.on_inputs = [&](KslHarness& harness, const CoreInputs*) {
      if (harness.cycle() == injection - 2) lead_idle = !harness.driven(0).retire_valid;
      if (harness.cycle() == injection) trail_idle = !harness.driven(1).retire_valid;
    };
    if (!bench.start(result, CTRL_SELFTEST)) return;
    bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, period);
    bench.harness.run();
    for (int guard = 0; guard < 2 * static_cast<int>(ROUND_CYCLES) && rounds(bench, result) == 0; guard += 20)
      bench.harness.step(20);
    bench.harness.drive_override = nullptr;
    bench.harness.on_inputs = nullptr;
    result.expect(lead_idle && trail_idle, label + "retire valid high in the injection frame (core 0 " +
                                               (lead_idle ? "low" : "high") + ", core 1 " +
                                               (trail_idle ? "low" : "high") + ")");

    const auto& events = bench.harness.mismatches();
    std::vector<ProbeEvent> failures = source14().events;
    std::printf("NOTE top_selftest_r9_meet: bit %u, %zu events, %zu source 14, %zu rollbacks\n", bit, events.size(),
                failures.size(), bench.harness.rollbacks().size());
    if (bit == 0) {
      result.expect(events.empty(), label + std::to_string(events.size()) + " mismatch events, first in cycle " +
                                        (events.empty() ? std::string("none") : std::to_string(events[0].cycle)));
      result.expect(failures.size() == 1 && failures[0].info == word && failures[0].cycle == injection + 2,
                    label + "source 14 raised " + std::to_string(failures.size()) + " times" +
                        (failures.empty() ? std::string()
                                          : ", first in cycle " + std::to_string(failures[0].cycle) + " with " +
                                                hex(failures[0].info)) +
                        ", expected once in cycle " + std::to_string(injection + 2) + " with " + hex(word));
      result.expect(bench.harness.rollbacks().empty(), label + "rollback without a mismatch event");
      uint32_t status = bench.read(ksl_alarm::ST_STATUS, result);
      result.expect(((status >> 16) & 0x1FFF) == word, label + "ST_STATUS reads " + hex(status));
      result.expect(bench.harness.irq_fault(), label + "source 14 took no interrupt");
    } else {
      result.expect(events.size() == 1 && events[0].cycle == injection + 2 && events[0].code == code,
                    label + std::to_string(events.size()) + " mismatch events" +
                        (events.empty() ? std::string()
                                        : ", first in cycle " + std::to_string(events[0].cycle) + " with code " +
                                              hex(events[0].code)) +
                        ", expected one in cycle " + std::to_string(injection + 2) + " with code " + hex(code));
      result.expect(failures.empty(), label + "source 14 raised " + std::to_string(failures.size()) + " times");
      result.expect(bench.harness.rollbacks().size() == 1,
                    label + std::to_string(bench.harness.rollbacks().size()) + " rollbacks, expected 1");
    }
    result.expect(!bench.harness.fail_safe_seen(), label + "fail-safe taken");
    result.expect(rounds(bench, result) >= 1, label + "no round completed");
    bench.finish(result, true);
  }
}

}  // namespace

const std::vector<TestCase>& selftest_tests() {
  static const std::vector<TestCase> tests = {
      {"top_selftest_clean", top_selftest_clean},
      {"top_selftest_rollback", top_selftest_rollback},
      {"top_selftest_alarm_and_loopback", top_selftest_alarm_and_loopback},
      {"top_selftest_cmp_stuck", top_selftest_cmp_stuck},
      {"top_selftest_ecc_nocorrect", top_selftest_ecc_nocorrect},
      {"top_selftest_lb_cut", top_selftest_lb_cut},
      {"top_selftest_r9_meet", top_selftest_r9_meet},
      {"top_selftest_wait_bound", top_selftest_wait_bound},
  };
  return tests;
}
