// ============================================================================
// ksl_triple_tests_majority.cc : no majority with rollback on and off
// ============================================================================
#include <cstdio>
#include <initializer_list>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_triple_top.h"
#include "ksl_ref_model.h"
#include "ksl_triple_harness.h"

namespace {

using namespace ksl_triple;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr uint32_t CTRL_RESET = 0x3;
constexpr uint32_t CTRL_ROLLBACK_OFF = 0x2;   // scrub on, rollback off
constexpr uint32_t REACT_INT2_RESET = 0x00055153u;
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr uint32_t CAUSE_NO_MAJORITY = 6;
constexpr int UPSET_RECORDS = 8;              // records after straight_line in arith
constexpr uint64_t WATCHDOG = 30000;          // arith ends near cycle 4,400 with one restore

std::string text(uint64_t value) { return std::to_string(value); }

uint32_t with_reaction(uint32_t word, int source, int code) {
  int nibble = source % 8;
  return (word & ~(0xFu << (4 * nibble))) | (static_cast<uint32_t>(code) << (4 * nibble));
}

uint32_t read_register(KslTripleHarness& harness, uint16_t address, TestResult& part) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value)) part.failures.push_back("APB read of " + hex(address) + " answered PSLVERR");
  return value;
}

void merge(TestResult& result, const TestResult& part) {
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// One run of arith with upsets in one record
// ----------------------------------------------------------------------------
struct Run {
  std::string name;
  uint32_t ctrl = CTRL_RESET;
  int code17 = ksl_model::kReactFailSafe;
  std::vector<std::pair<int, int>> upsets;   // copy and rd_data bit, all in the same record
  std::unique_ptr<KslTripleHarness> harness;
  std::vector<uint8_t> fail_safe;            // fail_safe_o by cycle
  TestResult part;
};

bool execute(const std::string& dir, Run& run, uint32_t seed) {
  run.part.name = run.name;
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "arith";
  config.seed = seed;
  config.watchdog = WATCHDOG;
  config.setup_writes = {{ksl_reg::CTRL, run.ctrl},
                         {REACT_INT2, with_reaction(REACT_INT2_RESET, SRC_NO_MAJORITY, run.code17)}};
  run.harness = std::make_unique<KslTripleHarness>(config);
  KslTripleHarness& harness = *run.harness;
  if (!harness.loaded()) {
    run.part.failures.push_back("program not loaded: " + harness.load_error());
    return false;
  }
  Run* self = &run;
  harness.on_inputs = [self](KslTripleHarness& h, const CoreInputs*) {
    if (self->fail_safe.size() <= h.cycle()) self->fail_safe.resize(h.cycle() + 1, 0xFF);
    self->fail_safe[h.cycle()] = h.dut()->fail_safe_o;
  };
  harness.reset();
  const Trace& trace = harness.trace();
  if (!trace.has_symbol("straight_line")) {
    run.part.failures.push_back("symbol straight_line missing");
    return false;
  }
  int index = trace.find_pc(trace.symbol("straight_line"));
  if (index < 0 || index + UPSET_RECORDS >= static_cast<int>(trace.entries.size())) {
    run.part.failures.push_back("straight_line not executed");
    return false;
  }
  uint32_t pc = trace.entries[index + UPSET_RECORDS].pc;
  for (const auto& upset : run.upsets) {
    Upset flip;
    flip.core = upset.first;
    flip.target = UpsetTarget::RETIRE_RD_DATA;
    flip.bit = upset.second;
    flip.at_pc = pc;
    harness.arm_upset(flip);
  }
  harness.run();
  harness.on_inputs = nullptr;
  return true;
}

// First frame of the run in which the stand-ins differed
const VoteFrame* first_frame(Run& run) {
  const auto& frames = run.harness->frames();
  if (frames.empty()) {
    run.part.failures.push_back("the stand-ins never differed");
    return nullptr;
  }
  for (const auto& upset : run.upsets)
    run.part.expect(run.harness->core(upset.first).upset_presented() != 0,
                    "the upset of copy " + text(upset.first) + " never reached an output");
  return &frames.front();
}

// Copies 0 and 1 flip different bits of one record's rd_data. Every frame in which the stand-ins differ must
// have three rd_data values. Returns the first frame, or null with the run's failures merged into result.
const VoteFrame* run_no_majority(const std::string& dir, Run& run, uint32_t seed, TestResult& result) {
  run.upsets = {{0, 0}, {1, 1}};
  if (!execute(dir, run, seed)) {
    merge(result, run.part);
    return nullptr;
  }
  const VoteFrame* frame = first_frame(run);
  if (!frame) {
    merge(result, run.part);
    return nullptr;
  }
  for (const VoteFrame& each : run.harness->frames())
    run.part.expect(each.no_majority && each.field == 38,
                    "frame " + text(each.cycle) + " differs in " + field_name(each.field) + " with copy " +
                        text(each.copy) + ", expected three rd_data values");
  return frame;
}

// Healthy pair up to the cycle before frozen_from, then 00 to the end; frozen_from 0 for a pair that never
// freezes
void expect_pins(Run& run, uint64_t frozen_from) {
  uint64_t first_zero = 0;
  for (uint64_t cycle = 10; cycle < run.fail_safe.size(); cycle++) {
    uint8_t now = run.fail_safe[cycle];
    if (now == 0) {
      if (!first_zero) first_zero = cycle;
      continue;
    }
    if (first_zero) {
      run.part.failures.push_back("fail_safe_o reads " + text(now) + " in cycle " + text(cycle) + " after 00 from " +
                                  text(first_zero));
      return;
    }
    if ((now != 1 && now != 2) || now == run.fail_safe[cycle - 1]) {
      run.part.failures.push_back("fail_safe_o reads " + text(now) + " in cycle " + text(cycle) +
                                  " without alternating");
      return;
    }
  }
  if (!frozen_from) {
    run.part.expect(!first_zero, "fail_safe_o reads 00 from cycle " + text(first_zero) + ", no fail-safe expected");
    return;
  }
  run.part.expect(first_zero == frozen_from,
                  "fail_safe_o first reads 00 in cycle " + (first_zero ? text(first_zero) : std::string("never")) +
                      ", expected " + text(frozen_from) + " to the end of the run (" + text(run.fail_safe.size()) +
                      " cycles)");
}

// Reports of the testbench's own vote, one per frame in T+2: source 16 for a lone copy on the lowest
// differing field, source 17 for a field with three values
struct Report {
  uint64_t cycle;
  uint32_t info;
};

std::vector<Report> vote_reports(Run& run, int source) {
  std::vector<Report> reports;
  for (const VoteFrame& frame : run.harness->frames()) {
    if (source == SRC_NO_MAJORITY && frame.no_majority)
      reports.push_back({frame.cycle + 2, static_cast<uint32_t>(frame.no_majority_field)});
    if (source == SRC_DISAGREE && frame.copy >= 0)
      reports.push_back({frame.cycle + 2, static_cast<uint32_t>(frame.field) | (static_cast<uint32_t>(frame.copy) << 8)});
  }
  return reports;
}

// The source pulses exactly as the reports give, with the information bits of the mask; the pulses go to the
// collector model by cycle
void expect_pulses(Run& run, int source, const std::vector<Report>& reports, uint32_t mask,
                   std::map<uint64_t, std::vector<ksl_model::SourceFire>>& fired) {
  std::vector<ProbeEvent> pulses = run.harness->sources(source);
  std::string want;
  for (const Report& report : reports) want += " " + text(report.cycle) + "/" + hex(report.info);
  std::string seen;
  for (const ProbeEvent& pulse : pulses) seen += " " + text(pulse.cycle) + "/" + hex(pulse.info & mask);
  bool same = pulses.size() == reports.size();
  for (size_t index = 0; same && index < pulses.size(); index++)
    same = pulses[index].cycle == reports[index].cycle && (pulses[index].info & mask) == reports[index].info;
  run.part.expect(same, "source " + text(source) + " pulsed in cycle/information" + (seen.empty() ? " none" : seen) +
                            ", expected" + (want.empty() ? " none" : want));
  for (const ProbeEvent& pulse : pulses) fired[pulse.cycle].push_back({source, pulse.info});
}

void expect_silent(Run& run, std::initializer_list<int> sources) {
  for (int source : sources) {
    auto pulses = run.harness->sources(source);
    run.part.expect(pulses.empty(), "source " + text(source) + " pulsed " + text(pulses.size()) + " times, first in " +
                                        (pulses.empty() ? std::string("none") : text(pulses[0].cycle)));
  }
}

// Collector registers and pins against the reference model fed with the given pulses, cycle by cycle
void check_collector(Run& run, const std::map<uint64_t, std::vector<ksl_model::SourceFire>>& pulses) {
  KslTripleHarness& harness = *run.harness;
  ksl_model::Config config;
  config.ctrl = run.ctrl;
  config.react_int[2] = with_reaction(REACT_INT2_RESET, SRC_NO_MAJORITY, run.code17);
  ksl_model::CollectorModel collector(config);
  for (const auto& cycle : pulses) collector.fire(cycle.second);

  uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, run.part);
  uint32_t info = read_register(harness, ksl_reg::FF_INFO, run.part);
  uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, run.part);
  uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, run.part);
  uint32_t want_source = collector.ff_valid ? SOURCE_VALID | static_cast<uint32_t>(collector.ff_source) : 0u;
  uint32_t want_info = collector.ff_valid ? collector.ff_info : 0u;
  uint32_t want_status = (collector.multiple ? 1u : 0u) | (collector.fail_safe ? 2u : 0u) |
                         (collector.reset_request ? 4u : 0u);
  run.part.expect(source == want_source && info == want_info,
                  "FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", model " + hex(want_source) + " and " +
                      hex(want_info));
  run.part.expect((status & 7u) == want_status, "FAULT_STATUS " + hex(status) + ", model " + hex(want_status));
  run.part.expect(sticky == collector.sticky_word(0), "SRC_INT " + hex(sticky) + ", model " +
                                                          hex(collector.sticky_word(0)));
  run.part.expect(harness.irq_fault() == collector.irq_fault(),
                  std::string("irq_fault_o ") + (harness.irq_fault() ? "high" : "low") + ", model " +
                      (collector.irq_fault() ? "high" : "low"));
  run.part.expect(harness.reset_request() == collector.reset_request, "reset_req_o differs from the model");
  unsigned requests = 0;
  for (const ProbeEvent& event : harness.probe()) requests += event.kind == ProbeKind::Rollback;
  run.part.expect(requests == collector.rollback_requests, "collector restore requests " + text(requests) +
                                                               ", model " + text(collector.rollback_requests));
  run.part.notes.push_back("FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", FAULT_STATUS " + hex(status) +
                           ", SRC_INT " + hex(sticky));
}

// ----------------------------------------------------------------------------
// Rollback enabled
// ----------------------------------------------------------------------------
// Copies 0 and 1 flip different bits of one record's rd_data, so the field has three values. Source 17 follows
// every such frame in T+2. The first starts a restore like the disagreement of a reference run in which copy 0
// alone flips its bit, so c0_halt_req_o rises as many cycles after the frame as in that run, whatever source
// 17's code. With codes 0, 1 and 3 the cores resume and arith ends with Spike's memory and traffic. Code 5 also
// takes fail-safe, so the pair reads 00 from the cycle after the first source 17.
void triple_no_majority_restore(const std::string& dir, TestResult& result) {
  Run reference;
  reference.name = result.name + "/disagreement";
  reference.upsets = {{0, 0}};
  if (!execute(dir, reference, 50)) {
    merge(result, reference.part);
    return;
  }
  int offset = -1;
  const VoteFrame* start = first_frame(reference);
  const auto& restores = reference.harness->restores();
  reference.part.expect(restores.size() == 1, text(restores.size()) + " restores, expected 1");
  if (start && !restores.empty()) {
    offset = static_cast<int>(restores[0].halt_request - start->cycle);
    reference.part.notes.push_back("difference in frame " + text(start->cycle) + ", c0_halt_req_o rose in " +
                                   text(restores[0].halt_request) + ", " + text(offset) + " cycles after it");
  }
  reference.harness->check_run(reference.part, true);
  merge(result, reference.part);
  if (offset < 0) return;

  for (int code : {0, 1, 3, 5}) {
    Run run;
    run.name = result.name + "/code" + text(code);
    run.code17 = code;
    const VoteFrame* frame = run_no_majority(dir, run, 50, result);
    if (!frame) continue;
    KslTripleHarness& harness = *run.harness;
    uint64_t frame_cycle = frame->cycle;

    // source 17 after every frame, and the restore that the first one starts
    std::map<uint64_t, std::vector<ksl_model::SourceFire>> fired;
    expect_pulses(run, SRC_NO_MAJORITY, vote_reports(run, SRC_NO_MAJORITY), 0x3Fu, fired);
    expect_silent(run, {SRC_ESCALATION, SRC_DISAGREE, SRC_RESTORE_DISAGREE, SRC_DRAIN_TMO, SRC_HALT_TMO,
                        SRC_RESTORE_TMO});
    const auto& seen = harness.restores();
    if (seen.empty()) {
      run.part.failures.push_back("no restore: c0_halt_req_o never rose after the frame without a majority in cycle " +
                                  text(frame_cycle) + ", expected in cycle " + text(frame_cycle + offset));
    } else {
      run.part.expect(seen.size() == 1, text(seen.size()) + " restores, expected 1");
      run.part.expect(seen[0].halt_request == frame_cycle + static_cast<uint64_t>(offset),
                      "c0_halt_req_o rose in cycle " + text(seen[0].halt_request) + ", " +
                          text(seen[0].halt_request - frame_cycle) + " cycles after the frame, where a " +
                          "disagreement's restore starts " + text(offset) + " cycles after it");
    }
    uint32_t restores_counted = read_register(harness, ksl_reg::RB_STATUS, run.part) & 0xFFFFu;
    run.part.expect(restores_counted == 1, "RB_STATUS counts " + text(restores_counted) + " restores, expected 1");
    uint32_t vote = read_register(harness, VOTE_STATUS, run.part);
    run.part.expect(vote == 0, "VOTE_STATUS " + hex(vote) + " without a disagreement");

    // collector and pins
    check_collector(run, fired);
    bool fail_safe = code >= ksl_model::kReactFailSafe;
    expect_pins(run, fail_safe ? frame_cycle + 3 : 0);

    // resume and the program's end
    if (!fail_safe) {
      for (const auto& restore : seen)
        run.part.expect(restore.resume != 0, "the restore from cycle " + text(restore.halt_request) + " never resumed");
      for (int copy = 0; copy < COPIES; copy++)
        run.part.expect(harness.core(copy).rewinds().size() == seen.size(),
                        "core " + text(copy) + " resumed at a restored pc " +
                            text(harness.core(copy).rewinds().size()) + " times for " + text(seen.size()) +
                            " restores");
    }
    harness.check_run(run.part, !fail_safe);
    run.part.notes.push_back("frame " + text(frame_cycle) + ", c0_halt_req_o in " +
                             (seen.empty() ? std::string("none") : text(seen[0].halt_request)) + ", resume in " +
                             (seen.empty() ? std::string("none") : text(seen[0].resume)) + ", " +
                             text(harness.cycle()) + " cycles run");
    merge(result, run.part);
  }
}

// ----------------------------------------------------------------------------
// Rollback disabled
// ----------------------------------------------------------------------------
// The same record with CTRL bit 0 clear. The first source 17 finds no restore running, so source 1 is raised
// once with cause 6 and a restore count of 0 whatever source 17's code, and fail_safe_o reads 00 from the cycle
// after it to the end. No restore runs.
void triple_no_majority_rb_off(const std::string& dir, TestResult& result) {
  for (int code : {0, 1, 3}) {
    Run run;
    run.name = result.name + "/code" + text(code);
    run.ctrl = CTRL_ROLLBACK_OFF;
    run.code17 = code;
    const VoteFrame* frame = run_no_majority(dir, run, 52, result);
    if (!frame) continue;
    KslTripleHarness& harness = *run.harness;
    uint64_t frame_cycle = frame->cycle;

    std::map<uint64_t, std::vector<ksl_model::SourceFire>> fired;
    expect_pulses(run, SRC_NO_MAJORITY, vote_reports(run, SRC_NO_MAJORITY), 0x3Fu, fired);
    expect_silent(run, {SRC_DISAGREE, SRC_RESTORE_DISAGREE, SRC_DRAIN_TMO, SRC_HALT_TMO, SRC_RESTORE_TMO});

    // The escalation follows the first source 17, in its cycle or the next
    uint32_t word = ksl_model::escalation_info(CAUSE_NO_MAJORITY, 0);
    uint64_t first = frame_cycle + 2;
    std::vector<ProbeEvent> escalations = harness.sources(SRC_ESCALATION);
    uint64_t escalated = escalations.empty() ? 0 : escalations[0].cycle;
    if (escalations.empty()) {
      run.part.failures.push_back("source 1 never raised after the frame without a majority in cycle " +
                                  text(frame_cycle) + ", expected cause 6 in cycle " + text(first) + " or " +
                                  text(first + 1));
    } else {
      run.part.expect(escalations.size() == 1 && escalated >= first && escalated <= first + 1 &&
                          escalations[0].info == word,
                      "source 1 pulsed " + text(escalations.size()) + " times, first in cycle " + text(escalated) +
                          " with " + hex(escalations[0].info) + ", expected once in " + text(first) + " or " +
                          text(first + 1) + " with " + hex(word));
      for (const ProbeEvent& pulse : escalations) fired[pulse.cycle].push_back({SRC_ESCALATION, pulse.info});
    }
    run.part.expect(harness.restores().empty() || harness.restores()[0].resume == 0,
                    "a restore resumed with CTRL bit 0 clear");
    uint32_t restores_counted = read_register(harness, ksl_reg::RB_STATUS, run.part) & 0xFFFFu;
    run.part.expect(restores_counted == 0, "RB_STATUS counts " + text(restores_counted) + " restores, expected 0");

    check_collector(run, fired);
    expect_pins(run, (escalated ? escalated : first + 1) + 1);
    harness.check_run(run.part, false);
    run.part.notes.push_back("frame " + text(frame_cycle) + ", source 1 in " +
                             (escalated ? text(escalated) : std::string("none")) + ", " + text(harness.cycle()) +
                             " cycles run");
    merge(result, run.part);
  }
}

// One copy flips a bit of the record's rd_data with CTRL bit 0 clear. The vote masks it, and source 16 follows
// every differing frame in T+2 with its field and copy. Its restore reaction is ignored, no restore starts,
// nothing escalates, and arith ends with Spike's memory and traffic.
void triple_disagree_rb_off(const std::string& dir, TestResult& result) {
  Run run;
  run.name = result.name + "/copy1";
  run.ctrl = CTRL_ROLLBACK_OFF;
  run.upsets = {{1, 3}};
  if (!execute(dir, run, 54)) {
    merge(result, run.part);
    return;
  }
  KslTripleHarness& harness = *run.harness;
  if (!first_frame(run)) {
    merge(result, run.part);
    return;
  }
  for (const VoteFrame& each : harness.frames())
    run.part.expect(!each.no_majority && each.field == 38 && each.copy == 1,
                    "frame " + text(each.cycle) + " differs in " + field_name(each.field) + " with copy " +
                        text(each.copy) + ", expected copy 1 alone in rd_data");

  std::map<uint64_t, std::vector<ksl_model::SourceFire>> fired;
  std::vector<Report> reports = vote_reports(run, SRC_DISAGREE);
  expect_pulses(run, SRC_DISAGREE, reports, 0x3FFu, fired);
  expect_silent(run, {SRC_ESCALATION, SRC_NO_MAJORITY, SRC_RESTORE_DISAGREE, SRC_DRAIN_TMO, SRC_HALT_TMO,
                      SRC_RESTORE_TMO});
  run.part.expect(harness.restores().empty(), "c0_halt_req_o rose in cycle " +
                                                  (harness.restores().empty() ? std::string("none")
                                                                              : text(harness.restores()[0].halt_request)) +
                                                  " with CTRL bit 0 clear");
  for (int copy = 0; copy < COPIES; copy++)
    run.part.expect(harness.resets_seen(copy) == 0, "core " + text(copy) + " reset with CTRL bit 0 clear");
  uint32_t restores_counted = read_register(harness, ksl_reg::RB_STATUS, run.part) & 0xFFFFu;
  run.part.expect(restores_counted == 0, "RB_STATUS counts " + text(restores_counted) + " restores, expected 0");
  uint32_t vote = read_register(harness, VOTE_STATUS, run.part);
  uint32_t want = reports.empty() ? 0u : reports.back().info | (static_cast<uint32_t>(reports.size()) << 16);
  run.part.expect(vote == want, "VOTE_STATUS " + hex(vote) + ", expected " + hex(want));

  check_collector(run, fired);
  expect_pins(run, 0);
  harness.check_run(run.part, true);
  run.part.notes.push_back(text(reports.size()) + " frames with copy 1 alone, " + text(harness.cycle()) +
                           " cycles run");
  merge(result, run.part);
}

}  // namespace

const std::vector<TripleTestCase>& triple_majority_tests() {
  static const std::vector<TripleTestCase> tests = {
      {"triple_no_majority_restore", triple_no_majority_restore},
      {"triple_no_majority_rb_off", triple_no_majority_rb_off},
      {"triple_disagree_rb_off", triple_disagree_rb_off},
  };
  return tests;
}
