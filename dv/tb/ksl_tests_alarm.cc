// ============================================================================
// ksl_tests_alarm.cc : top-level alarm network tests
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <string>

#include "Vksl_dual_top.h"
#include "ksl_alarm_bench.h"

namespace {

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Every leaf once: its own source number, sticky bit, first fault and reaction.
void top_alarm_each_leaf(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  for (unsigned leaf = 0; leaf < 128; leaf++) {
    uint64_t rise = bench.pulse(leaf, 4);
    bench.harness.step(24);
    bench.expect_alarm(result, leaf, rise, 0);
    uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 4 * (leaf / 32), result);
    uint32_t expected = (leaf % 32 == 31) ? 0xFFFFFFFFu : ((2u << (leaf % 32)) - 1);
    if (sticky != expected)
      result.failures.push_back("SRC_EXT" + std::to_string(leaf / 32) + " after leaf " + std::to_string(leaf) +
                                " reads " + hex(sticky) + ", expected " + hex(expected));
    result.expect(bench.harness.irq_fault(), "irq_fault_o low after alarm " + std::to_string(leaf));
  }
  uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
  result.expect(source == 0x80000020u, "FF_SOURCE reads " + hex(source) + ", expected 0x80000020 (source 32)");
  uint32_t status = bench.read(ksl_reg::FAULT_STATUS, result);
  result.expect(status == 1u, "FAULT_STATUS reads " + hex(status) + ", expected multiple faults only");
  bench.expect_no_reaction_pulses(result);
  result.expect(bench.count_alarms() == 128, std::to_string(bench.count_alarms()) + " alarm packets accepted");
  bench.finish(result);
}

// Each reaction kind once from an external alarm, the rollback with running cores.
void top_alarm_reactions(const std::string& dir, TestResult& result) {
  struct Case {
    unsigned reaction;
    const char* name;
  };
  const Case cases[] = {{0, "disabled"}, {1, "interrupt"}, {2, "NMI"}, {4, "reset request"}, {5, "fail-safe"}};
  for (const Case& item : cases) {
    AlarmBench bench(dir, "arith", true);
    if (!bench.start(result)) return;
    unsigned leaf = 40 + item.reaction * 13;
    bench.set_reaction(leaf, item.reaction, result);
    uint64_t rise = bench.pulse(leaf, 3);
    bench.harness.step(40);
    bench.expect_alarm(result, leaf, rise, 0);
    std::string label = std::string("reaction ") + item.name + ": ";
    result.expect(bench.harness.irq_fault() == (item.reaction == 1), label + "irq_fault_o");
    result.expect(bench.count(ProbeKind::Nmi) == (item.reaction == 2 ? 1u : 0u), label + "NMI request pulses");
    result.expect(bench.count(ProbeKind::Rollback) == 0, label + "rollback request pulses");
    result.expect(bench.harness.reset_request() == (item.reaction == 4), label + "reset_req_o");
    result.expect(bench.harness.fail_safe_seen() == (item.reaction == 5), label + "fail-safe taken");
    if (item.reaction == 5) result.expect(bench.harness.fail_safe() == 0, label + "fail_safe_o not 00");
    uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 4 * (leaf / 32), result);
    result.expect(sticky == (1u << (leaf % 32)), label + "sticky bit of source " + std::to_string(32 + leaf));
    uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
    uint32_t captured = item.reaction == 0 ? 0 : 0x80000000u | (32 + leaf);
    result.expect(source == captured, label + "FF_SOURCE reads " + hex(source) + ", expected " + hex(captured));
    bench.finish(result);
  }

  // rollback: the cores run a program, an alarm in mid-run rolls them back
  AlarmBench bench(dir, "arith", false);
  if (!bench.start(result)) return;
  unsigned leaf = 77;
  bench.set_reaction(leaf, 3, result);
  bench.harness.step(300);
  uint64_t rise = bench.pulse(leaf, 3);
  bench.harness.run();
  bench.expect_alarm(result, leaf, rise, 0);
  bench.finish(result, true);
  result.expect(bench.count(ProbeKind::Rollback) == 1, "rollback reaction: rollback request pulses " +
                                                           std::to_string(bench.count(ProbeKind::Rollback)));
  result.expect(bench.harness.rollbacks().size() == 1, "rollback reaction: rollbacks " +
                                                           std::to_string(bench.harness.rollbacks().size()));
  result.expect(!bench.harness.fail_safe_seen(), "rollback reaction: fail-safe taken");
}

// Reaction code 0: the packet is accepted and sets the sticky bit, with no
// reaction and no first-fault capture.
void top_alarm_disabled(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  const uint32_t enabled[4] = {0xFFFF0000u, 0x0000FFFFu, 0xAAAAAAAAu, 0x55555555u};
  auto is_enabled = [&](unsigned leaf) { return ((enabled[leaf / 32] >> (leaf % 32)) & 1u) != 0; };
  for (unsigned word = 0; word < 16; word++) {
    uint32_t codes = 0;
    for (unsigned leaf = 8 * word; leaf < 8 * word + 8; leaf++)
      if (is_enabled(leaf)) codes |= 1u << (4 * (leaf % 8));
    if (!bench.harness.apb_write(ksl_alarm::REACT_EXT0 + 4 * word, codes))
      result.failures.push_back("REACT_EXT write answered PSLVERR");
  }
  unsigned first_enabled = 128;
  for (unsigned leaf = 0; leaf < 128; leaf += 3) {
    uint64_t rise = bench.pulse(leaf, 3);
    bench.harness.step(20);
    bench.expect_alarm(result, leaf, rise, 0);
    if (is_enabled(leaf) && first_enabled == 128) first_enabled = leaf;
  }
  for (unsigned word = 0; word < 4; word++) {
    uint32_t expected = 0;
    for (unsigned leaf = 32 * word; leaf < 32 * word + 32; leaf++)
      if (leaf % 3 == 0) expected |= 1u << (leaf % 32);
    uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 4 * word, result);
    result.expect(sticky == expected, "SRC_EXT" + std::to_string(word) + " reads " + hex(sticky) + ", expected " +
                                          hex(expected));
  }
  uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
  result.expect(source == (0x80000000u | (32 + first_enabled)),
                "FF_SOURCE reads " + hex(source) + ", expected the first enabled leaf " + std::to_string(first_enabled));
  bench.finish(result);

  // every alarm disabled: sticky bits only
  AlarmBench quiet(dir, "arith", true);
  if (!quiet.start(result)) return;
  for (unsigned word = 0; word < 16; word++) quiet.harness.apb_write(ksl_alarm::REACT_EXT0 + 4 * word, 0);
  uint32_t all[4] = {~0u, ~0u, ~0u, ~0u};
  quiet.harness.set_alarm_pins(all);
  quiet.harness.step(300);
  uint32_t status = quiet.read(ksl_reg::FF_SOURCE, result);
  result.expect(status == 0, "FF_SOURCE with every alarm disabled reads " + hex(status));
  status = quiet.read(ksl_reg::FAULT_STATUS, result);
  result.expect(status == 0, "FAULT_STATUS with every alarm disabled reads " + hex(status));
  result.expect(!quiet.harness.irq_fault(), "irq_fault_o with every alarm disabled");
  quiet.expect_no_reaction_pulses(result);
  for (unsigned word = 0; word < 4; word++) {
    uint32_t sticky = quiet.read(ksl_alarm::SRC_EXT0 + 4 * word, result);
    result.expect(sticky == 0xFFFFFFFFu, "SRC_EXT" + std::to_string(word) + " with every alarm disabled reads " +
                                             hex(sticky));
  }
  result.expect(quiet.count_alarms() == 128, "disabled alarms accepted " + std::to_string(quiet.count_alarms()) +
                                                 " of 128");
  quiet.finish(result);
}

// INJ_ALARM: a real alarm at the leaf, no reaction while disabled, refused while locked.
void top_alarm_inject(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  bench.set_reaction(90, 4, result);
  const unsigned leaves[] = {0, 31, 64, 90, 127};
  for (unsigned leaf : leaves) {
    size_t before = bench.harness_events();
    bench.harness.apb_write(ksl_alarm::INJ_ALARM, 0x80000000u | leaf);
    bench.harness.step(30);
    bench.expect_alarm_after(result, leaf, before);
  }
  result.expect(bench.harness.reset_request(), "INJ_ALARM of leaf 90 took no reset request");
  uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 8, result);
  result.expect(sticky == 0x04000001u, "SRC_EXT2 after injections reads " + hex(sticky));

  // go bit clear: nothing
  size_t before = bench.harness_events();
  bench.harness.apb_write(ksl_alarm::INJ_ALARM, 5);
  bench.harness.step(30);
  result.expect(bench.count_alarms(before) == 0, "INJ_ALARM without bit 31 sent an alarm");

  // disabled leaf, with every sticky bit and the first fault cleared
  bench.set_reaction(0, 0, result);
  for (unsigned word = 0; word < 4; word++) bench.harness.apb_write(ksl_alarm::SRC_EXT0 + 4 * word, 0xFFFFFFFFu);
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 3);
  before = bench.harness_events();
  bench.harness.apb_write(ksl_alarm::INJ_ALARM, 0x80000000u);
  bench.harness.step(30);
  bench.expect_alarm_after(result, 0, before);
  sticky = bench.read(ksl_alarm::SRC_EXT0, result);
  result.expect(sticky == 1u, "disabled injected alarm left SRC_EXT0 at " + hex(sticky) + ", expected 0x00000001");
  uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
  result.expect(!(source >> 31), "disabled injected alarm captured FF_SOURCE " + hex(source));
  result.expect(!bench.harness.irq_fault() && !bench.harness.reset_request(), "disabled injected alarm took a reaction");

  // locked: PSLVERR and no alarm
  bench.harness.apb_write(ksl_reg::KEY, 0);
  before = bench.harness_events();
  bool accepted = bench.harness.apb_write(ksl_alarm::INJ_ALARM, 0x80000000u | 12);
  bench.harness.step(30);
  result.expect(!accepted, "locked INJ_ALARM write not answered with PSLVERR");
  result.expect(bench.count_alarms(before) == 0, "locked INJ_ALARM sent an alarm");
  bench.finish(result);
}

// All 128 pins in one cycle, at several phases of the heartbeat period.
void top_alarm_all_latency(const std::string& dir, TestResult& result) {
  int worst = -1;
  // phases 6 to 8 start the burst in the loopback part of a self-test round
  for (unsigned phase = 0; phase < 9; phase++) {
    AlarmBench bench(dir, "arith", true);
    if (!bench.start(result, phase >= 6 ? 0x7 : 0)) return;
    if (phase >= 3) bench.harness.apb_write(ksl_alarm::HB_PERIOD, 256);
    if (phase >= 6) bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, 0x100);
    bench.harness.step(phase >= 6 ? 500 + 211 * (phase - 6) : 100 + 97 * phase);
    size_t from = bench.harness_events();
    int latency = bench.all_pins_latency(result);
    bench.harness.step(400);
    for (size_t index = from; index < probe_events().size(); index++)
      if (probe_events()[index].kind == ProbeKind::Source && probe_events()[index].value == 14)
        result.failures.push_back("phase " + std::to_string(phase) + ": source 14 with " +
                                  hex(probe_events()[index].info) + " after the burst");
    bench.finish(result);
    worst = std::max(worst, latency);
    std::printf("NOTE top_alarm_all_latency: phase %u, last alarm in cycle %d, %u heartbeats and %u loopbacks "
                "in the burst\n",
                phase, latency, bench.last_burst_heartbeats, bench.last_burst_loopbacks);
  }
  std::printf("MEASURE top_alarm_all_latency all-alarms latency: %d cycles (target 160, heartbeats and loopbacks "
              "in flight, collector acknowledge never stalled)\n",
              worst);
  result.expect(worst >= 0 && worst <= 160, "all-alarms latency " + std::to_string(worst) + " cycles, limit 160");
}

// Pins across a reset, toggling in it, and rising in the first cycle after it.
void top_alarm_reset(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;

  // leaf 3 rises before the reset and stays high, leaf 20 is in flight when
  // rst_n falls, leaf 9 toggles only while rst_n is low
  uint64_t at = bench.harness.cycle() + 50;
  bench.harness.schedule_reset(at, 6);
  bench.harness.step(40);
  bench.set_pin(3, true);
  bench.harness.step(6);
  bench.set_pin(20, true);
  bench.harness.step(at - bench.harness.cycle());
  for (unsigned n = 0; n < 6; n++) {
    bench.set_pin(9, n % 2 == 0);
    bench.harness.step(1);
  }
  bench.set_pin(9, false);
  bench.set_pin(20, false);
  bench.harness.step(1);
  uint64_t release = bench.harness.reset_release_cycle();
  result.expect(release == at + 6, "reset released in cycle " + std::to_string(release));
  size_t from_release = bench.first_event_at_or_after(release);
  bench.harness.step(60);
  bench.expect_alarm_after(result, 3, from_release, release + ksl_alarm::LEAF_LATENCY);
  result.expect(bench.count_alarm(9, from_release) == 0, "leaf 9 toggled only inside reset and raised an alarm");
  result.expect(bench.count_alarm(20, from_release) == 0, "leaf 20 in flight at reset was delivered after it");
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Alarm && event.cycle >= at && event.cycle < release)
      result.failures.push_back("alarm accepted in cycle " + std::to_string(event.cycle) + " while rst_n was low");
  bench.set_pin(3, false);
  bench.harness.step(10);

  // a pin rising in the first cycle after a reset
  at = bench.harness.cycle() + 20;
  bench.harness.schedule_reset(at, 4);
  bench.harness.step(at + 4 - bench.harness.cycle());
  bench.set_pin(66, true);
  uint64_t rise = bench.harness.cycle();
  bench.harness.step(40);
  result.expect(rise == bench.harness.reset_release_cycle(), "pin not raised in the first cycle after reset");
  bench.expect_alarm(result, 66, rise, 0);
  uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 8, result);
  result.expect(sticky == 0x4u, "SRC_EXT2 after the second reset reads " + hex(sticky));
  sticky = bench.read(ksl_alarm::SRC_EXT0, result);
  result.expect(sticky == 0, "SRC_EXT0 after the second reset reads " + hex(sticky) + " (cleared by reset)");
  bench.finish(result);
}

// A level-1 router held dead by the test-only fault: source 13 names its subtree once.
void top_alarm_dead_link(const std::string& dir, TestResult& result) {
  const unsigned subtree = 19;
  const unsigned period = 1024;
  AlarmBench bench(dir, "arith", true, {"+ksl_dead_link=" + std::to_string(subtree)});
  if (!bench.start(result)) return;
  uint64_t release = bench.release_cycle();
  bench.harness.step(6 * period);
  std::vector<ProbeEvent> dead;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Source && event.value == 13) dead.push_back(event);
  result.expect(dead.size() == 1, "source 13 pulsed " + std::to_string(dead.size()) + " times, expected once");
  if (!dead.empty()) {
    result.expect(dead[0].info == subtree, "source 13 names subtree " + std::to_string(dead[0].info));
    uint64_t after = dead[0].cycle - release;
    std::printf("NOTE top_alarm_dead_link: source 13 in cycle %llu after reset (bound %u to %u)\n",
                static_cast<unsigned long long>(after), 2 * period + 1, 4 * period + 3);
    result.expect(after >= 2 * period + 1 && after <= 4 * period + 3,
                  "source 13 came " + std::to_string(after) + " cycles after reset");
  }
  uint32_t sticky = bench.read(ksl_reg::SRC_INT, result);
  result.expect(sticky == (1u << 13), "SRC_INT reads " + hex(sticky) + ", expected source 13 only");
  bench.finish(result);
}

// One packet from root input 0 with source bit 0 inverted by the test-only
// fault: source 18 with the received packet, and no alarm of either source.
void top_alarm_parity(const std::string& dir, TestResult& result) {
  const unsigned leaf = 37;        // root input 0 carries leaves 0 to 63
  const uint64_t armed_at = 350;   // past the heartbeat slots of subtrees 0 to 15
  AlarmBench bench(dir, "arith", true, {"+ksl_alarm_parity=" + std::to_string(armed_at)});
  if (!bench.start(result)) return;
  bench.harness.step(armed_at + 100 - bench.harness.cycle());

  unsigned parity = __builtin_popcount(leaf) & 1u;
  uint32_t received = (parity << 9 | leaf) ^ 1u;
  size_t from = bench.harness_events();
  bench.pulse(leaf, 3);
  bench.harness.step(40);
  unsigned reports = 0;
  for (size_t index = from; index < probe_events().size(); index++) {
    const ProbeEvent& event = probe_events()[index];
    if (event.kind != ProbeKind::Source || event.value != 18) continue;
    reports++;
    result.expect(event.info == received, "source 18 with " + hex(event.info) + ", expected the received packet " +
                                              hex(received));
  }
  result.expect(reports == 1, "source 18 raised " + std::to_string(reports) + " times, expected once");
  result.expect(bench.count_alarms(from) == 0, std::to_string(bench.count_alarms(from)) +
                                                   " alarm packets accepted for the corrupted packet");
  uint32_t sticky = bench.read(ksl_reg::SRC_INT, result);
  result.expect(sticky == (1u << 18), "SRC_INT reads " + hex(sticky) + ", expected source 18 only");
  for (unsigned word = 0; word < 4; word++) {
    uint32_t external = bench.read(ksl_alarm::SRC_EXT0 + 4 * word, result);
    result.expect(external == 0, "SRC_EXT" + std::to_string(word) + " reads " + hex(external) +
                                     " after the corrupted packet");
  }
  uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
  uint32_t info = bench.read(ksl_reg::FF_INFO, result);
  uint32_t status = bench.read(ksl_reg::FAULT_STATUS, result);
  result.expect(source == 0x80000012u, "FF_SOURCE reads " + hex(source) + ", expected 0x80000012");
  result.expect(info == received, "FF_INFO reads " + hex(info) + ", expected " + hex(received));
  result.expect(status == 0, "FAULT_STATUS reads " + hex(status));
  result.expect(bench.harness.irq_fault(), "source 18 took no interrupt");
  bench.expect_no_reaction_pulses(result);

  // the fault corrupts one transfer only
  uint64_t rise = bench.pulse(leaf, 3);
  bench.harness.step(40);
  bench.expect_alarm(result, leaf, rise, 0);
  sticky = bench.read(ksl_alarm::SRC_EXT0 + 4, result);
  result.expect(sticky == 1u << (leaf - 32), "SRC_EXT1 after the second pulse reads " + hex(sticky));
  bench.finish(result);
}

// ----------------------------------------------------------------------------
// Loopback through the synchronizer, latent faults and the level report
// ----------------------------------------------------------------------------
constexpr uint32_t kCtrlSelftest = 0x7;
constexpr unsigned kLoopbackCheck = 4;

unsigned selftest_rounds(AlarmBench& bench, TestResult& result) {
  return bench.read(ksl_alarm::ST_STATUS, result) & 0xFFFF;
}

// One self-test round with a latent fault applied by its plusarg: source 14
// names the leaf's loopback check once, and no other check fails.
void expect_loopback_found(const std::string& dir, TestResult& result, const std::string& plusarg, unsigned leaf,
                           const std::string& label) {
  AlarmBench bench(dir, "arith", true, {plusarg});
  if (!bench.start(result, kCtrlSelftest)) return;
  bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, 0x800);
  uint64_t limit = bench.harness.cycle() + 0x800 + 2400;
  unsigned done = 0;
  while (done == 0 && bench.harness.cycle() < limit) {
    bench.harness.step(20);
    done = selftest_rounds(bench, result);
  }
  result.expect(done == 1, label + ": no round completed");
  uint32_t word = kLoopbackCheck << 8 | leaf;
  unsigned matching = 0, other = 0;
  for (const ProbeEvent& event : probe_events()) {
    if (event.kind != ProbeKind::Source || event.value != 14) continue;
    if (event.info == word) matching++;
    else other++;
  }
  result.expect(matching == 1, label + ": source 14 with " + hex(word) + " raised " + std::to_string(matching) +
                                   " times in the first round, expected once");
  result.expect(other == 0, label + ": " + std::to_string(other) + " other source 14 reports");
  result.expect(bench.count_alarms() == 0, label + ": " + std::to_string(bench.count_alarms()) +
                                               " alarm packets with every pin low");
  bench.finish(result);
}

// Synchronizer output of one leaf stuck at 0: found by its loopback.
void top_alarm_lb_sync_stuck(const std::string& dir, TestResult& result) {
  for (unsigned leaf : {5u, 70u})
    expect_loopback_found(dir, result, "+ksl_fault_sync_leaf=" + std::to_string(leaf), leaf,
                          "synchronizer of leaf " + std::to_string(leaf) + " stuck low");
}

// Alarm pending bit of one leaf stuck at 0: found by its loopback.
void top_alarm_lb_pend_stuck(const std::string& dir, TestResult& result) {
  for (unsigned leaf : {6u, 127u})
    expect_loopback_found(dir, result, "+ksl_fault_pend_leaf=" + std::to_string(leaf), leaf,
                          "pending bit of leaf " + std::to_string(leaf) + " stuck low");
}

// A pin edge in each cycle around its leaf's loopback request: one alarm,
// the loopback still arrives, and no check fails.
void top_alarm_lb_rise_each_cycle(const std::string& dir, TestResult& result) {
  const unsigned leaf = 3;
  for (unsigned offset = 0; offset <= 12; offset++) {
    std::string label = "pin rising " + std::to_string(offset) + " cycles after the request";
    AlarmBench bench(dir, "arith", true,
                     {"+ksl_lb_rise_leaf=" + std::to_string(leaf), "+ksl_lb_rise_offset=" + std::to_string(offset)});
    if (!bench.start(result, kCtrlSelftest)) return;
    bench.harness.apb_write(ksl_alarm::SELFTEST_CFG, 0x100);
    unsigned loopbacks = 0;
    uint64_t limit = bench.harness.cycle() + 2000;
    while (loopbacks == 0 && bench.harness.cycle() < limit) {
      bench.harness.step(1);
      loopbacks = 0;
      for (const ProbeEvent& event : probe_events())
        if (event.kind == ProbeKind::Loopback && event.value == leaf) loopbacks++;
    }
    bench.harness.step(200);
    result.expect(loopbacks == 1, label + ": loopback of leaf 3 not seen");
    unsigned alarms = bench.count_alarm(leaf, 0, 0);
    result.expect(alarms == 1, label + ": " + std::to_string(alarms) + " alarm packets, expected 1");
    for (const ProbeEvent& event : probe_events())
      if (event.kind == ProbeKind::Source && event.value == 14 && (event.info & 0xFF) <= leaf + 1)
        result.failures.push_back(label + ": source 14 with " + hex(event.info));
    uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0, result);
    result.expect(sticky == 1u << leaf, label + ": SRC_EXT0 reads " + hex(sticky));
    bench.finish(result);
  }
}

// An alarm packet dropped in flight while its pin stays high: the root
// removes it for its parity (the test-only fault of top_alarm_parity), and
// the level report of the subtree raises the source within four heartbeat
// periods.
void top_alarm_level_report_drop(const std::string& dir, TestResult& result) {
  const unsigned leaf = 41;        // root input 0 carries leaves 0 to 63
  const uint64_t armed_at = 350;   // past the heartbeat slots of subtrees 0 to 15
  const unsigned period = 1024;    // HB_PERIOD after reset
  AlarmBench bench(dir, "arith", true, {"+ksl_alarm_parity=" + std::to_string(armed_at)});
  if (!bench.start(result)) return;
  bench.harness.step(armed_at + 100 - bench.harness.cycle());
  size_t from = bench.harness_events();
  bench.set_pin(leaf, true);
  uint64_t rise = bench.harness.cycle();
  bench.harness.step(5 * period);

  unsigned dropped = 0;
  for (size_t index = from; index < probe_events().size(); index++) {
    const ProbeEvent& event = probe_events()[index];
    if (event.kind == ProbeKind::Source && event.value == 18 && (event.info & 0x7F) == (leaf ^ 1u)) dropped++;
  }
  result.expect(dropped == 1, "source 18 for the dropped packet raised " + std::to_string(dropped) + " times");
  unsigned alarms = bench.count_alarm(leaf, from, 0);
  result.expect(alarms == 0, std::to_string(alarms) + " alarm packets of the dropped leaf reached the collector");
  const ProbeEvent* report = nullptr;
  for (size_t index = from; index < probe_events().size(); index++) {
    const ProbeEvent& event = probe_events()[index];
    if (event.kind == ProbeKind::Alarm && event.value == (3u << 7 | leaf)) {
      report = &event;
      break;
    }
  }
  result.expect(report != nullptr, "no level report of leaf 41");
  if (report) {
    uint64_t after = report->cycle - rise;
    std::printf("NOTE top_alarm_level_report_drop: first level report %llu cycles after the pin rose\n",
                static_cast<unsigned long long>(after));
    result.expect(after <= 4 * period + 20, "level report came " + std::to_string(after) + " cycles after the rise");
  }
  uint32_t sticky = bench.read(ksl_alarm::SRC_EXT0 + 4, result);
  result.expect(sticky == 1u << (leaf - 32), "SRC_EXT1 reads " + hex(sticky) + ", expected source 73 only");
  uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
  result.expect(source == 0x80000012u, "FF_SOURCE reads " + hex(source) + ", expected source 18 first");
  bench.set_pin(leaf, false);
  bench.finish(result);
}

// Level reports of one subtree with two pins held high: each heartbeat
// names the first high leaf at or after the subtree's pointer, which steps
// by one leaf with every heartbeat of the subtree, counted from reset.
void top_alarm_level_report_rotation(const std::string& dir, TestResult& result) {
  const unsigned subtree = 10;
  const unsigned high[2] = {41, 43};
  const unsigned period = 256;
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  bench.harness.apb_write(ksl_alarm::HB_PERIOD, period);
  bench.harness.step(3 * period);
  size_t from = bench.harness_events();
  bench.set_pin(high[0], true);
  bench.set_pin(high[1], true);
  bench.harness.step(12 * period);

  // heartbeats of the subtree, in order, from reset on
  std::vector<const ProbeEvent*> beats;
  for (const ProbeEvent& event : probe_events()) {
    if (event.kind != ProbeKind::Alarm) continue;
    unsigned kind = event.value >> 7, source = event.value & 0x7F;
    if (kind >= 2 && source / 4 == subtree) beats.push_back(&event);
  }
  unsigned pointer = 0, reports = 0;
  for (const ProbeEvent* event : beats) {
    unsigned kind = event->value >> 7, source = event->value & 0x7F;
    bool after = event >= &probe_events()[from];
    unsigned levels = after ? (1u << (high[0] % 4) | 1u << (high[1] % 4)) : 0;
    unsigned named = 0;
    for (unsigned step = 0; step < 4 && levels; step++)
      if ((levels >> ((pointer + step) % 4)) & 1) {
        named = (pointer + step) % 4;
        break;
      }
    unsigned expected = levels ? (3u << 7 | (4 * subtree + named)) : (2u << 7 | 4 * subtree);
    if (after) reports++;
    result.expect(event->value == expected, "heartbeat in cycle " + std::to_string(event->cycle) + " is " +
                                                hex(event->value) + ", expected " + hex(expected) + " (kind " +
                                                std::to_string(kind) + ", source " + std::to_string(source) + ")");
    pointer = (pointer + 1) % 4;
  }
  std::printf("NOTE top_alarm_level_report_rotation: %zu heartbeats of subtree 10, %u with both pins high\n",
              beats.size(), reports);
  result.expect(reports >= 8, std::to_string(reports) + " heartbeats of subtree 10 with the pins high");
  bench.set_pin(high[0], false);
  bench.set_pin(high[1], false);
  bench.finish(result);
}

// Design review R20: level reports after a code change and after a sticky
// clear, repeated external alarms, and internal sources that act every time.
void top_alarm_level_report(const std::string& dir, TestResult& result) {
  const int period = 256;
  const unsigned held = 45;        // subtree 11, pin held high throughout
  const unsigned repeated = 90;    // subtree 22, pulsed three times
  const uint32_t held_source = 32 + held, repeated_source = 32 + repeated;
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  bench.harness.apb_write(ksl_alarm::HB_PERIOD, period);
  bench.set_reaction(held, 0, result);
  // FF_SOURCE with the valid bit clear reads as 0, whatever bits 7 to 0 keep
  auto ff_source = [&]() {
    uint32_t value = bench.read(ksl_reg::FF_SOURCE, result);
    return value >> 31 ? value : 0;
  };
  auto multiple = [&]() { return bench.read(ksl_reg::FAULT_STATUS, result) & 1u; };
  auto held_sticky = [&]() { return (bench.read(ksl_alarm::SRC_EXT0 + 4, result) >> (held - 32)) & 1u; };

  // disabled source, pin raised and held
  uint64_t rise = bench.harness.cycle();
  bench.set_pin(held, true);
  bench.harness.step(40);
  bench.expect_alarm(result, held, rise, 0);
  result.expect(held_sticky() == 1, "disabled source " + std::to_string(held_source) + " set no sticky bit");
  result.expect(ff_source() == 0, "disabled source captured as first fault");
  result.expect(!bench.harness.irq_fault(), "disabled source raised irq_fault_o");
  bench.harness.step(4 * period);
  unsigned reports = bench.count_alarm(held, bench.first_event_at_or_after(rise), ksl_alarm::KIND_LEVEL);
  result.expect(reports >= 1, "no level report of leaf " + std::to_string(held) + " within four heartbeat periods");
  result.expect(ff_source() == 0 && multiple() == 0, "level report of a disabled source took a first fault");

  // code set to interrupt: the reaction within four heartbeat periods
  bench.set_reaction(held, 1, result);
  int raised = bench.wait_until([&]() { return bench.harness.irq_fault(); }, 4 * period);
  std::printf("NOTE top_alarm_level_report: interrupt %d cycles after the code write\n", raised);
  result.expect(raised >= 0, "irq_fault_o not raised within four heartbeat periods of enabling source " +
                                 std::to_string(held_source) + " with its pin high");
  std::printf("NOTE top_alarm_level_report: FF_SOURCE %s after the enable\n", hex(ff_source()).c_str());

  // sticky bit cleared while the pin stays high: raised again and captured
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 3);
  bench.harness.apb_write(ksl_alarm::SRC_EXT0 + 4, 1u << (held - 32));
  bench.harness.step(2);
  result.expect(!bench.harness.irq_fault(), "irq_fault_o still high after the sticky bit was cleared");
  raised = bench.wait_until([&]() { return bench.harness.irq_fault(); }, 4 * period);
  std::printf("NOTE top_alarm_level_report: sticky bit raised again %d cycles after the clear\n", raised);
  result.expect(raised >= 0, "sticky bit cleared with the pin high not raised again within four heartbeat periods");
  bench.harness.step(4);
  result.expect(held_sticky() == 1, "SRC_EXT1 bit " + std::to_string(held - 32) + " not set again");
  uint32_t source = ff_source();
  result.expect(source == (0x80000000u | held_source), "FF_SOURCE after the raise reads " + hex(source) +
                                                            ", expected " + hex(0x80000000u | held_source));
  uint32_t info = bench.read(ksl_reg::FF_INFO, result);
  result.expect(info == 0, "FF_INFO of an external source reads " + hex(info));
  result.expect(multiple() == 0, "multiple-fault flag set by the raise");

  // level reports of a source whose sticky bit is set change nothing
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 1);
  size_t from = bench.harness_events();
  bench.harness.step(4 * period);
  result.expect(bench.count_alarm(held, from, ksl_alarm::KIND_LEVEL) >= 1,
                "no level report of leaf " + std::to_string(held) + " while its sticky bit was set");
  result.expect(ff_source() == 0 && multiple() == 0, "level report with the sticky bit set took a first fault");

  // repeated alarm with its sticky bit set: no capture, no flag, no reaction
  bench.set_reaction(repeated, 4, result);
  from = bench.harness_events();
  bench.pulse(repeated, 3);
  bench.harness.step(40);
  result.expect(bench.harness.reset_request(), "first alarm of leaf " + std::to_string(repeated) + " took no reset request");
  result.expect(ff_source() == (0x80000000u | repeated_source), "first alarm of leaf " + std::to_string(repeated) +
                                                                     " not captured");
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 2);
  for (int again = 0; again < 2; again++) {
    bench.pulse(repeated, 3);
    bench.harness.step(40);
    std::string label = "repeat " + std::to_string(again + 1) + " with the sticky bit set: ";
    result.expect(!bench.harness.reset_request(), label + "reset request raised");
    result.expect(multiple() == 0, label + "multiple-fault flag set");
    uint32_t expected = again == 0 ? 0x80000000u | repeated_source : 0;
    result.expect(ff_source() == expected, label + "FF_SOURCE reads " + hex(ff_source()) + ", expected " + hex(expected));
    bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 1);
  }
  result.expect(bench.count_alarm(repeated, from) == 3, std::to_string(bench.count_alarm(repeated, from)) +
                                                           " alarm packets of leaf " + std::to_string(repeated) +
                                                           ", expected 3");

  // internal source: acts every time, disabled leaves only its sticky bit
  bench.set_reaction(15, 4, result, true);
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 3);
  for (int fire = 0; fire < 2; fire++) {
    bench.harness.apb_write(ksl_alarm::SW_CMD, 4);
    bench.harness.step(4);
    std::string label = "software alarm " + std::to_string(fire + 1) + ": ";
    result.expect(bench.harness.reset_request(), label + "no reset request");
    result.expect(ff_source() == 0x8000000Fu, label + "FF_SOURCE reads " + hex(ff_source()));
    result.expect(multiple() == static_cast<uint32_t>(fire), label + "multiple-fault flag " + std::to_string(multiple()));
    bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 2);
  }
  bench.set_reaction(15, 0, result, true);
  bench.harness.apb_write(ksl_reg::FAULT_CLEAR, 3);
  bench.harness.apb_write(ksl_reg::SRC_INT, 1u << 15);
  bench.harness.apb_write(ksl_alarm::SW_CMD, 4);
  bench.harness.step(4);
  uint32_t internal = bench.read(ksl_reg::SRC_INT, result);
  result.expect(internal == (1u << 15), "disabled software alarm: SRC_INT reads " + hex(internal));
  result.expect(ff_source() == 0 && multiple() == 0 && !bench.harness.reset_request(),
                "disabled software alarm took a first fault or a reaction");
  unsigned fired = 0;
  for (const ProbeEvent& event : probe_events()) fired += event.kind == ProbeKind::Source && event.value == 15;
  result.expect(fired == 3, "source 15 fired " + std::to_string(fired) + " times, expected 3");
  bench.set_pin(held, false);
  bench.finish(result);
}

// Register map after the removal of the alarm enables: unmapped offsets,
// reserved reaction nibbles and the P2 indices of INJ_CFG.
void top_regmap_alarm(const std::string& dir, TestResult& result) {
  AlarmBench bench(dir, "arith", true);
  if (!bench.start(result)) return;
  KslHarness& harness = bench.harness;

  // former ALARM_EN0 to ALARM_EN3
  uint32_t before = bench.read(ksl_alarm::REACT_EXT0, result);
  for (unsigned word = 0; word < 4; word++) {
    uint16_t address = ksl_alarm::REMOVED_ENABLE0 + 4 * word;
    std::string name = hex(address);
    result.expect(!harness.apb_write(address, 0xFFFFFFFFu), "write of " + name + " not answered with PSLVERR");
    uint32_t value = 0xDEADBEEFu;
    result.expect(!harness.apb_read(address, value), "read of " + name + " not answered with PSLVERR");
    result.expect(value == 0, "read of " + name + " returned " + hex(value));
  }
  result.expect(bench.read(ksl_alarm::REACT_EXT0, result) == before, "REACT_EXT0 changed by writes to unmapped offsets");

  // reserved nibbles and bit 3 of every nibble
  const struct {
    uint16_t address;
    uint32_t stored;
  } reactions[] = {{ksl_reg::REACT_INT0 + 12, 0}, {ksl_reg::REACT_INT0 + 8, 0x00077777u},
                   {ksl_alarm::REACT_EXT0 + 60, 0x77777777u}};
  for (const auto& item : reactions) {
    uint32_t reset_value = bench.read(item.address, result);
    result.expect(harness.apb_write(item.address, 0xFFFFFFFFu), "write of ones to " + hex(item.address) + " refused");
    uint32_t value = bench.read(item.address, result);
    result.expect(value == item.stored, hex(item.address) + " reads " + hex(value) + " after a write of ones, expected " +
                                            hex(item.stored));
    harness.apb_write(item.address, reset_value);
  }
  uint32_t sticky = bench.read(ksl_reg::SRC_INT, result);
  result.expect(sticky == 0, "reaction writes raised sources (SRC_INT " + hex(sticky) + ")");

  // INJ_CFG by P2 index: integrity source with the index, nothing from 38 on
  bench.set_reaction(9, 1, result, true);
  const struct {
    unsigned index;
    uint16_t address;
    uint32_t value;
  } targets[] = {{36, ksl_alarm::RESTORE_TMO, 0x100}, {37, ksl_alarm::HB_PERIOD, 0x400}};
  for (const auto& target : targets) {
    size_t from = bench.harness_events();
    harness.apb_write(ksl_alarm::INJ_CFG, 0x80000000u | (2u << 8) | target.index);
    harness.step(10);
    std::string label = "INJ_CFG index " + std::to_string(target.index) + ": ";
    const ProbeEvent* first = nullptr;
    for (size_t index = from; index < probe_events().size() && !first; index++)
      if (probe_events()[index].kind == ProbeKind::Source && probe_events()[index].value == 9) first = &probe_events()[index];
    result.expect(first && first->info == target.index,
                  label + (first ? "source 9 with information " + hex(first->info) : std::string("no source 9")));
    uint32_t source = bench.read(ksl_reg::FF_SOURCE, result);
    uint32_t info = bench.read(ksl_reg::FF_INFO, result);
    result.expect(source == 0x80000009u && info == target.index,
                  label + "FF_SOURCE " + hex(source) + " FF_INFO " + hex(info));

    // the write restores both copies
    harness.apb_write(target.address, target.value);
    harness.step(4);
    harness.apb_write(ksl_reg::FAULT_CLEAR, 3);
    harness.apb_write(ksl_reg::SRC_INT, 0xFFFFFFFFu);
    harness.step(10);
    result.expect(bench.read(ksl_reg::SRC_INT, result) == 0, label + "source 9 still firing after the register write");
  }
  for (unsigned index : {38u, 40u, 41u, 63u}) {
    size_t from = bench.harness_events();
    harness.apb_write(ksl_alarm::INJ_CFG, 0x80000000u | (2u << 8) | index);
    harness.step(20);
    unsigned fired = 0;
    for (size_t event = from; event < probe_events().size(); event++)
      fired += probe_events()[event].kind == ProbeKind::Source && probe_events()[event].value == 9;
    result.expect(fired == 0, "INJ_CFG index " + std::to_string(index) + " raised source 9");
  }
  result.expect(bench.read(ksl_reg::SRC_INT, result) == 0 && !(bench.read(ksl_reg::FF_SOURCE, result) >> 31),
                "INJ_CFG at an index of 38 or more left a fault");
  result.expect(bench.read(ksl_alarm::RESTORE_TMO, result) == 0x100 && bench.read(ksl_alarm::HB_PERIOD, result) == 0x400,
                "RESTORE_TMO or HB_PERIOD changed");
  bench.finish(result);
}

}  // namespace

const std::vector<TestCase>& alarm_tests() {
  static const std::vector<TestCase> tests = {
      {"top_alarm_each_leaf", top_alarm_each_leaf},
      {"top_alarm_reactions", top_alarm_reactions},
      {"top_alarm_disabled", top_alarm_disabled},
      {"top_alarm_inject", top_alarm_inject},
      {"top_alarm_all_latency", top_alarm_all_latency},
      {"top_alarm_reset", top_alarm_reset},
      {"top_alarm_dead_link", top_alarm_dead_link},
      {"top_alarm_parity", top_alarm_parity},
      {"top_alarm_lb_sync_stuck", top_alarm_lb_sync_stuck},
      {"top_alarm_lb_pend_stuck", top_alarm_lb_pend_stuck},
      {"top_alarm_lb_rise_each_cycle", top_alarm_lb_rise_each_cycle},
      {"top_alarm_level_report_drop", top_alarm_level_report_drop},
      {"top_alarm_level_report_rotation", top_alarm_level_report_rotation},
      {"top_alarm_level_report", top_alarm_level_report},
      {"top_regmap_alarm", top_regmap_alarm},
  };
  return tests;
}
