// ============================================================================
// ksl_triple_tests.cc : directed top-level tests of the triple build
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <stdexcept>

#include "Vksl_triple_top.h"
#include "ksl_triple_harness.h"
#include "ksl_triple_traffic.h"
#include "verilated.h"

namespace {

using namespace ksl_triple;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
HarnessConfig base_config(const std::string& dir, const std::string& program, uint32_t seed) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = program;
  config.seed = seed;
  return config;
}

uint32_t symbol(KslTripleHarness& harness, const char* name) {
  if (!harness.trace().has_symbol(name)) throw std::runtime_error(std::string("symbol missing: ") + name);
  return harness.trace().symbol(name);
}

uint32_t pc_after(KslTripleHarness& harness, const char* name, int records) {
  int index = harness.trace().find_pc(symbol(harness, name));
  if (index < 0 || index + records < 0 || index + records >= static_cast<int>(harness.trace().entries.size()))
    throw std::runtime_error(std::string("label not executed: ") + name);
  return harness.trace().entries[index + records].pc;
}

Upset upset_at(int core, UpsetTarget target, int bit, uint32_t pc, int occurrence = 0) {
  Upset upset;
  upset.core = core;
  upset.target = target;
  upset.bit = bit;
  upset.at_pc = pc;
  upset.occurrence = occurrence;
  return upset;
}

uint32_t read_register(KslTripleHarness& harness, uint16_t address, TestResult& result) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value))
    result.failures.push_back("APB read of register " + std::to_string(address) + " answered PSLVERR or timed out");
  return value;
}

LatencyRule slow_range(uint32_t low, uint32_t high, int read, int write) {
  LatencyRule rule;
  rule.range = {low, high};
  rule.read_min = rule.read_max = read;
  rule.write_min = rule.write_max = write;
  return rule;
}

const AddressRange DEVICE_RANGE{ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE};

// Run-wide worst cases, printed by the runner
struct Measures {
  int restore = -1;
  int report = -1;
};

void print_measure(const std::string& name, const char* what, int cycles) {
  std::printf("MEASURE %s %s %d cycles\n", name.c_str(), what, cycles);
}

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
using Prepare = std::function<void(KslTripleHarness&)>;
using Verify = std::function<void(KslTripleHarness&, TestResult&)>;

struct Scenario {
  Scenario(std::string name, HarnessConfig settings) : label(std::move(name)), config(std::move(settings)) {}

  std::string label;
  HarnessConfig config;
  Prepare prepare;
  Verify verify;
  bool complete = true;        // the program must end with Spike's memory and traffic
  int restores = -1;           // RB_STATUS count expected by the specification, -1 when free
  int disagreements = -1;      // source 16 and 20 pulses, -1 when free
  int first_copy = -1;         // copy named by the first source 16, -1 when free
  bool injected = false;       // the difference is made inside the design (INJ_CMP), not by a stand-in
};

// Source 16 reports the first disagreement of a restore; its information word and its latency are checked
// against the testbench's own vote of the stand-ins' outputs.
void check_reports(KslTripleHarness& harness, const Scenario& scenario, TestResult& part) {
  const auto& frames = harness.frames();
  auto reports = harness.sources(SRC_DISAGREE);
  auto in_restore = harness.sources(SRC_RESTORE_DISAGREE);
  if (scenario.disagreements >= 0) {
    int count = static_cast<int>(reports.size() + in_restore.size());
    part.expect(count == scenario.disagreements, "sources 16 and 20 pulsed " + std::to_string(count) +
                                                     " times, expected " + std::to_string(scenario.disagreements));
  }
  if (reports.empty() || scenario.injected) return;
  // The report names the first frame of its episode, the first difference among the stand-ins
  const ProbeEvent& first = reports.front();
  if (frames.empty() || frames.front().cycle > first.cycle) {
    part.failures.push_back("source 16 raised in cycle " + std::to_string(first.cycle) +
                            " with no difference among the stand-ins before it");
    return;
  }
  const VoteFrame* frame = &frames.front();
  int latency = static_cast<int>(first.cycle - frame->cycle);
  print_measure(part.name, "disagreement_report_latency", latency);
  part.expect(latency <= DETECTION_LIMIT, "source 16 raised " + std::to_string(latency) +
                                              " cycles after the trailing core presented the difference (limit " +
                                              std::to_string(DETECTION_LIMIT) + ")");
  uint32_t want = static_cast<uint32_t>(frame->field) | (static_cast<uint32_t>(frame->copy) << 8);
  part.expect((first.info & 0x3FFu) == want, "source 16 information " + hex(first.info) + ", the stand-ins differ in " +
                                                 field_name(frame->field) + " of copy " + std::to_string(frame->copy) +
                                                 " (" + hex(want) + ")");
  if (scenario.first_copy >= 0)
    part.expect(frame->copy == scenario.first_copy, "the upset showed in copy " + std::to_string(frame->copy) +
                                                        ", the test aims at copy " + std::to_string(scenario.first_copy));
}

void run_scenario(const std::string& dir, TestResult& result, Scenario scenario) {
  scenario.config.program_dir = dir;
  KslTripleHarness harness(scenario.config);
  TestResult part;
  part.name = result.name + (scenario.label.empty() ? "" : "/" + scenario.label);
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  harness.reset();
  if (scenario.prepare) scenario.prepare(harness);
  uint64_t cycles = harness.run();
  harness.check_run(part, scenario.complete);

  if (scenario.restores >= 0) {
    uint32_t status = read_register(harness, ksl_reg::RB_STATUS, part);
    part.expect(static_cast<int>(status & 0xFFFF) == scenario.restores,
                "RB_STATUS counts " + std::to_string(status & 0xFFFF) + " restores, expected " +
                    std::to_string(scenario.restores));
  }
  if (scenario.complete) {
    int finished = 0;
    for (const auto& restore : harness.restores()) {
      if (!restore.resume) {
        part.failures.push_back("restore from cycle " + std::to_string(restore.halt_request) + " never resumed");
        continue;
      }
      finished++;
    }
    for (int index = 0; index < COPIES; index++)
      part.expect(static_cast<int>(harness.core(index).rewinds().size()) == finished,
                  "core " + std::to_string(index) + " resumed at a restored pc " +
                      std::to_string(harness.core(index).rewinds().size()) + " times for " + std::to_string(finished) +
                      " restores");
    if (harness.fail_safe_seen()) {
      uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
      uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.failures.push_back("fail-safe entered (FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", SRC_INT " +
                              hex(sticky) + ")");
    }
  }
  check_reports(harness, scenario, part);

  // Restore time: first difference among the stand-ins after the previous resume, to core 0's resume
  uint64_t previous = 0;
  for (const auto& restore : harness.restores()) {
    if (!restore.resume) break;
    const VoteFrame* start = nullptr;
    for (const auto& frame : harness.frames())
      if (frame.cycle > previous && frame.cycle <= restore.halt_request) {
        start = &frame;
        break;
      }
    if (start) print_measure(part.name, "restore_time", static_cast<int>(restore.resume - start->cycle));
    previous = restore.resume;
  }
  if (scenario.verify) scenario.verify(harness, part);
  if (std::getenv("KSL_TRIPLE_DETAIL")) {
    for (size_t index = 0; index < harness.frames().size() && index < 24; index++) {
      const VoteFrame& frame = harness.frames()[index];
      std::printf("DETAIL frame %llu field %s copy %d%s\n", static_cast<unsigned long long>(frame.cycle),
                  field_name(frame.field), frame.copy, frame.no_majority ? " no majority" : "");
    }
    for (const auto& event : harness.probe())
      if (event.kind == ProbeKind::Source)
        std::printf("DETAIL source %u info %s in cycle %llu\n", event.value, hex(event.info).c_str(),
                    static_cast<unsigned long long>(event.cycle));
    for (const auto& restore : harness.restores())
      std::printf("DETAIL restore halt request %llu, %d core resets, resume %llu\n",
                  static_cast<unsigned long long>(restore.halt_request), restore.core_resets,
                  static_cast<unsigned long long>(restore.resume));
  }

  std::printf("NOTE %s: %llu cycles, %llu records, %zu frames with a difference, %zu restores, %llu writes released\n",
              part.name.c_str(), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(harness.core(0).retired()), harness.frames().size(),
              harness.restores().size(), static_cast<unsigned long long>(harness.voted_writes_released()));
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Fault-free runs
// ----------------------------------------------------------------------------
void triple_smoke(const std::string& dir, TestResult& result) {
  for (const char* program : {"arith", "ldst", "device", "trap", "irq", "smc"}) {
    Scenario scenario{program, base_config(dir, program, 1)};
    scenario.restores = 0;
    scenario.disagreements = 0;
    scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
      part.expect(harness.frames().empty(), "the stand-ins differed without a fault");
      part.expect(harness.restores().empty(), "a restore ran without a fault");
      for (int source : {SRC_ESCALATION, SRC_NO_MAJORITY, SRC_RESTORE_TMO})
        part.expect(harness.sources(source).empty(), "source " + std::to_string(source) + " raised without a fault");
      part.expect(read_register(harness, ksl_reg::BUILD, part) == BUILD_VALUE, "BUILD does not read 0x0000_0132");
      part.expect(read_register(harness, VOTE_STATUS, part) == 0, "VOTE_STATUS is not 0 without a disagreement");
      part.expect(read_register(harness, ksl_reg::MM_STATUS, part) == 0, "MM_STATUS is not 0 in the triple build");
      uint32_t occupancy = read_register(harness, ksl_reg::OCC_STATUS, part);
      part.expect((occupancy & 0x10F00u) == 0, "OCC_STATUS bits [11:8] or 16 set in the triple build: " + hex(occupancy));
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// One upset in each copy
// ----------------------------------------------------------------------------
void upset_in_copy(const std::string& dir, TestResult& result, int copy) {
  const struct {
    const char* label;
    const char* program;
    const char* at;
    int records;
    UpsetTarget target;
    int bit;
  } cases[] = {
      {"rd_data", "arith", "straight_line", 8, UpsetTarget::RETIRE_RD_DATA, 3},
      {"store_address", "ldst", "ld_st_order", 2, UpsetTarget::DATA_AWADDR, 5},
      {"device_store", "device", "doorbell", 3, UpsetTarget::DATA_WDATA, 9},
  };
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, item.program, 20 + copy)};
    scenario.restores = 1;
    scenario.disagreements = 1;
    scenario.first_copy = copy;
    auto at = item.at;
    int records = item.records;
    UpsetTarget target = item.target;
    int bit = item.bit;
    scenario.prepare = [=](KslTripleHarness& harness) {
      harness.arm_upset(upset_at(copy, target, bit, pc_after(harness, at, records)));
    };
    scenario.verify = [copy](KslTripleHarness& harness, TestResult& part) {
      part.expect(harness.core(copy).upset_presented() != 0, "the upset never reached an output");
      uint32_t vote = read_register(harness, VOTE_STATUS, part);
      part.expect(((vote >> 8) & 3u) == static_cast<uint32_t>(copy) && (vote >> 16) == 1,
                  "VOTE_STATUS " + hex(vote) + " does not hold copy " + std::to_string(copy) + " and a count of 1");
      uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
      part.expect(source == (0x80000000u | SRC_DISAGREE), "FF_SOURCE " + hex(source) + ", expected source 16");
      for (const auto& restore : harness.restores())
        part.expect(restore.core_resets == 1, "restore with " + std::to_string(restore.core_resets) + " core resets");
    };
    run_scenario(dir, result, scenario);
  }
}

void triple_upset_copy0(const std::string& dir, TestResult& result) { upset_in_copy(dir, result, 0); }
void triple_upset_copy1(const std::string& dir, TestResult& result) { upset_in_copy(dir, result, 1); }
void triple_upset_copy2(const std::string& dir, TestResult& result) { upset_in_copy(dir, result, 2); }

// ----------------------------------------------------------------------------
// Upsets in the last instructions of a program
// ----------------------------------------------------------------------------
// The restore starts after every copy has passed the HTIF write and spins in the final jump to itself, so the
// cores take the halt in that loop.
void triple_upset_at_program_end(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    const char* program;
    int loops;
    UpsetTarget target;
    int bit;
  } cases[] = {
      {"rd_data_arith", "arith", 4, UpsetTarget::RETIRE_RD_DATA, 9},
      {"trap_arith", "arith", 5, UpsetTarget::RETIRE_TRAP, 0},
      {"pc_ldst", "ldst", 4, UpsetTarget::PC, 3},
      {"pc_device", "device", 5, UpsetTarget::PC, 15},
  };
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, item.program, 50)};
    scenario.restores = 1;
    scenario.disagreements = 1;
    scenario.first_copy = 0;
    int loops = item.loops;
    UpsetTarget target = item.target;
    int bit = item.bit;
    scenario.prepare = [=](KslTripleHarness& harness) {
      harness.arm_upset(upset_at(0, target, bit, pc_after(harness, "test_end", 4), loops));
    };
    run_scenario(dir, result, scenario);
  }
}

// A pc upset stalls copy 0, which then misses stores and loads that the other two make. It is handed their
// posted write responses and read data, which it drops, and the restore replaces its state.
void triple_upset_stray_response(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    int records;
    int bit;
  } cases[] = {{"write", 22, 3}, {"two_writes", 27, 2}, {"write_and_read", 9, 4}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "ldst", 60)};
    scenario.restores = 1;
    scenario.disagreements = 1;
    scenario.first_copy = 0;
    int records = item.records;
    int bit = item.bit;
    scenario.prepare = [=](KslTripleHarness& harness) {
      harness.arm_upset(upset_at(0, UpsetTarget::PC, bit, pc_after(harness, "test_main", records)));
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Corner cases of the requirements
// ----------------------------------------------------------------------------
void triple_upset_at_irq_entry(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    int copy;
    UpsetTarget target;
    int bit;
  } cases[] = {{"cause_copy0", 0, UpsetTarget::RETIRE_CAUSE, 0},
               {"pc_copy1", 1, UpsetTarget::RETIRE_PC, 4},
               {"cause_copy2", 2, UpsetTarget::RETIRE_CAUSE, 1}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "irq", 30 + item.copy)};
    scenario.restores = 1;
    scenario.disagreements = 1;
    scenario.first_copy = item.copy;
    int copy = item.copy;
    UpsetTarget target = item.target;
    int bit = item.bit;
    scenario.prepare = [=](KslTripleHarness& harness) {
      // The interrupt entry record carries the pc of irq_return; it is that pc's first record
      harness.arm_upset(upset_at(copy, target, bit, symbol(harness, "irq_return"), 0));
    };
    scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
      part.expect(harness.core(0).irq_entries_taken() > 0, "no interrupt entry was taken");
    };
    run_scenario(dir, result, scenario);
  }
}

void triple_late_device_read(const std::string& dir, TestResult& result) {
  for (int copy : {0, 1, 2}) {
    Scenario scenario{"copy" + std::to_string(copy), base_config(dir, "device", 14)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 32, 2)};
    scenario.restores = 1;
    scenario.first_copy = copy;
    scenario.prepare = [copy](KslTripleHarness& harness) {
      // One copy's RREADY differs while the device read is out
      Upset upset = upset_at(copy, UpsetTarget::DATA_RREADY, 0, symbol(harness, "late_read"), 0);
      upset.delay = 14;
      harness.arm_upset(upset);
    };
    scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
      if (harness.frames().empty()) {
        part.failures.push_back("the RREADY upset never made the copies differ");
        return;
      }
      uint64_t first = harness.frames().front().cycle;
      bool late = false;
      for (const auto& access : harness.system().data_log)
        if (!access.write && DEVICE_RANGE.contains(access.addr) && access.cycle < first && access.resp_seen &&
            access.resp_cycle > first)
          late = true;
      part.expect(late, "no device read was answered after the disagreement, so the case was not exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

// A halt acknowledge that one copy drops for a cycle while the restore stream runs is a disagreement during the
// restore (source 20). The restore restarts from the reset step and counts as another one, and source 20 takes its
// own reaction, fail-safe after reset.
void triple_disagree_during_restore(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    int copy;
    bool react;
  } cases[] = {{"copy0_no_reaction", 0, false}, {"copy2_no_reaction", 2, false}, {"copy1_fail_safe", 1, true}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "arith", 40 + item.copy)};
    int copy = item.copy;
    bool react = item.react;
    if (!react) {
      // Source 20 set to no reaction; every other nibble keeps its reset value
      scenario.config.setup_writes.push_back({REACT_INT2, 0x00055153u & ~(7u << 16)});
      scenario.restores = 2;
    } else {
      scenario.complete = false;
    }
    struct Plan {
      int settled = 0;
      uint64_t dropped = 0;
    };
    auto plan = std::make_shared<Plan>();
    scenario.prepare = [copy, plan](KslTripleHarness& harness) {
      harness.arm_upset(upset_at(copy == 1 ? 0 : 1, UpsetTarget::RETIRE_RD_DATA, 2, pc_after(harness, "straight_line", 6)));
      harness.expect_halt_ack_drop(copy);
      harness.on_cycle = [plan](KslTripleHarness& h) {
        bool waiting = h.restores().size() == 1 && !h.restores()[0].resume && h.restores()[0].core_resets == 1;
        bool halted = h.core(0).halted() && h.core(1).halted() && h.core(2).halted();
        plan->settled = waiting && halted ? plan->settled + 1 : 0;
      };
      harness.drive_override = [copy, plan](KslTripleHarness& h, int index, CoreOutputs& out) {
        if (index != copy || plan->dropped || plan->settled < 4) return;
        out.halt_ack = false;
        plan->dropped = h.cycle();
      };
    };
    scenario.verify = [copy, react, plan](KslTripleHarness& harness, TestResult& part) {
      part.expect(plan->dropped != 0, "the restore never reached the point where the halt acknowledge is dropped");
      auto reports = harness.sources(SRC_RESTORE_DISAGREE);
      part.expect(reports.size() == 1, "source 20 pulsed " + std::to_string(reports.size()) + " times, expected 1");
      if (!reports.empty()) {
        uint32_t want = FIELD_HALT_ACK | (static_cast<uint32_t>(copy) << 8);
        part.expect((reports[0].info & 0x3FFu) == want,
                    "source 20 information " + hex(reports[0].info) + ", expected " + hex(want));
        uint64_t frame = plan->dropped + static_cast<uint64_t>(COPIES - 1 - copy);
        part.expect(reports[0].cycle >= frame && reports[0].cycle <= frame + DETECTION_LIMIT,
                    "source 20 raised in cycle " + std::to_string(reports[0].cycle) + ", the frame of the drop is " +
                        std::to_string(frame));
      }
      uint32_t vote = read_register(harness, VOTE_STATUS, part);
      part.expect((vote & 0x3FFu) == (FIELD_HALT_ACK | (static_cast<uint32_t>(copy) << 8)) && (vote >> 16) >= 2,
                  "VOTE_STATUS " + hex(vote) + " after a disagreement and one during the restore");
      if (react) {
        part.expect(harness.fail_safe_seen(), "fail-safe not taken after source 20 with its reset reaction");
        uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
        part.expect((sticky & (1u << SRC_RESTORE_DISAGREE)) != 0, "SRC_INT bit 20 clear: " + hex(sticky));
        return;
      }
      part.expect(harness.restores().size() == 1 && harness.restores()[0].core_resets == 2,
                  "the restore did not restart from the core reset step");
    };
    run_scenario(dir, result, scenario);
  }
}

// Copies 0 and 1 change different bits of one record's rd_data, so the field has three values. With
// CTRL at its reset value the field starts a restore, which returns all three copies to the last
// committed instruction, and source 17 still takes its fail-safe reaction, so the run is not
// checked against Spike's end state.
void triple_no_majority(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 50)};
  scenario.complete = false;
  scenario.prepare = [](KslTripleHarness& harness) {
    uint32_t pc = pc_after(harness, "straight_line", 8);
    harness.arm_upset(upset_at(0, UpsetTarget::RETIRE_RD_DATA, 0, pc));
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 1, pc));
  };
  scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
    const VoteFrame* frame = nullptr;
    for (const auto& candidate : harness.frames())
      if (candidate.no_majority) {
        frame = &candidate;
        break;
      }
    if (!frame) {
      part.failures.push_back("the stand-ins never presented three different values");
      return;
    }
    auto reports = harness.sources(SRC_NO_MAJORITY);
    part.expect(!reports.empty(), "source 17 never raised");
    if (!reports.empty()) {
      part.expect((reports[0].info & 0x3Fu) == static_cast<uint32_t>(frame->no_majority_field),
                  "source 17 information " + hex(reports[0].info) + ", the field without a majority is " +
                      std::to_string(frame->no_majority_field));
      int latency = static_cast<int>(reports[0].cycle - frame->cycle);
      print_measure(part.name, "no_majority_report_latency", latency);
      part.expect(reports[0].cycle >= frame->cycle && latency <= DETECTION_LIMIT,
                  "source 17 raised " + std::to_string(latency) + " cycles after the frame");
    }
    part.expect(harness.fail_safe_seen(), "fail-safe not taken after source 17");
    uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
    part.expect(source == (0x80000000u | SRC_NO_MAJORITY), "FF_SOURCE " + hex(source) + ", expected source 17");
    uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
    part.expect((status & 2u) != 0, "FAULT_STATUS does not show fail-safe: " + hex(status));
    part.expect(harness.restores().size() == 1, std::to_string(harness.restores().size()) +
                                                    " restores after a field without a majority, expected one");
  };
  run_scenario(dir, result, scenario);
}

// ----------------------------------------------------------------------------
// Restore failures
// ----------------------------------------------------------------------------
constexpr uint16_t INJ_ECC = 0x068, ECC_STATUS = 0x07C;
constexpr uint64_t DRAIN_TMO = 0x100, HALT_TMO = 0x40;
constexpr uint32_t CAUSE_WINDOW = 1, CAUSE_RESTORE_UE = 2, CAUSE_DRAIN = 3, CAUSE_RESTORE_TMO = 5;
constexpr uint32_t FF_VALID = 1u << 31;

// First-fault capture that the rules give for a test: source, information word and multiple-fault flag
struct FirstFault {
  uint32_t source;
  uint32_t info;
  bool multiple;
};

// The first fault of a restore started by a disagreement is that disagreement, named by the testbench's own vote
FirstFault first_disagreement(KslTripleHarness& harness) {
  if (harness.frames().empty()) return {SRC_DISAGREE, 0xFFFFFFFFu, true};
  const VoteFrame& frame = harness.frames().front();
  return {SRC_DISAGREE, static_cast<uint32_t>(frame.field) | (static_cast<uint32_t>(frame.copy) << 8), true};
}

// Escalation leaves fail-safe and the cores held in reset and halted, with no resume after it. The resumes are
// counted on the traffic stand-ins when a bench drives the ports.
void check_escalation(KslTripleHarness& harness, TestResult& part, uint32_t cause, uint32_t count, int resumed,
                      const FirstFault& first, const TripleTraffic* traffic = nullptr) {
  auto escalations = harness.sources(SRC_ESCALATION);
  part.expect(escalations.size() == 1, "source 1 pulsed " + std::to_string(escalations.size()) + " times, expected 1");
  uint32_t want = (count << 16) | cause;
  if (!escalations.empty())
    part.expect(escalations[0].info == want, "source 1 information " + hex(escalations[0].info) + ", expected cause " +
                                                 std::to_string(cause) + " with a restore count of " +
                                                 std::to_string(count) + " (" + hex(want) + ")");
  part.expect(harness.fail_safe_seen(), "fail-safe not taken after the escalation");

  // cores' state
  int finished = 0;
  for (const auto& restore : harness.restores()) finished += restore.resume != 0;
  part.expect(!harness.restores().empty() && harness.restores().back().resume == 0 && finished == resumed,
              std::to_string(finished) + " restores resumed, expected " + std::to_string(resumed) +
                  " and none after the escalation");
  for (int index = 0; index < COPIES; index++) {
    int seen = traffic ? static_cast<int>(traffic->cores[index]->resumes())
                       : static_cast<int>(harness.core(index).rewinds().size());
    part.expect(seen == resumed, "core " + std::to_string(index) + " resumed " + std::to_string(seen) +
                                     " times, expected " + std::to_string(resumed));
  }
  part.expect(!harness.dut_core_reset_released(), "the cores are not held in reset after the escalation");
  Vksl_triple_top* top = harness.dut();
  part.expect(top->c0_halt_req_o && top->c1_halt_req_o && top->c2_halt_req_o,
              "the cores' halt requests are not all high after the escalation");

  // status and first fault
  uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
  uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
  uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
  uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
  uint32_t restores = read_register(harness, ksl_reg::RB_STATUS, part) & 0xFFFFu;
  part.expect((sticky & (1u << SRC_ESCALATION)) != 0, "SRC_INT bit 1 clear: " + hex(sticky));
  part.expect(restores == count, "RB_STATUS counts " + std::to_string(restores) + " restores, expected " +
                                     std::to_string(count));
  uint32_t flags = 2u | (first.multiple ? 1u : 0u);
  part.expect(source == (FF_VALID | first.source) && info == first.info && (status & 3u) == flags,
              "FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", FAULT_STATUS " + hex(status) +
                  ", expected source " + std::to_string(first.source) + " with information " + hex(first.info) +
                  " and FAULT_STATUS[1:0] " + std::to_string(flags));
}

// Three disagreements, each in another copy, each armed once the previous restore resumed
void triple_three_restores(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 60)};
  scenario.complete = false;
  struct Plan {
    int armed = 1;
  };
  auto plan = std::make_shared<Plan>();
  scenario.prepare = [plan](KslTripleHarness& harness) {
    harness.arm_upset(upset_at(0, UpsetTarget::RETIRE_RD_DATA, 1, pc_after(harness, "straight_line", 2)));
    harness.on_cycle = [plan](KslTripleHarness& h) {
      int resumed = 0;
      for (const auto& restore : h.restores())
        if (restore.resume && h.cycle() > restore.resume + 20) resumed++;
      if (resumed == plan->armed && plan->armed < 3) {
        Upset upset;
        upset.core = plan->armed;
        upset.target = UpsetTarget::RETIRE_RD_DATA;
        upset.bit = 4 + plan->armed;
        upset.cycle = h.cycle();
        h.arm_upset(upset);
        plan->armed++;
      }
    };
  };
  scenario.verify = [plan](KslTripleHarness& harness, TestResult& part) {
    part.expect(plan->armed == 3, "only " + std::to_string(plan->armed) + " upsets were armed");
    auto reports = harness.sources(SRC_DISAGREE);
    part.expect(reports.size() >= 3, "source 16 pulsed " + std::to_string(reports.size()) + " times, expected 3 upsets");
    check_escalation(harness, part, CAUSE_WINDOW, 3, 2, first_disagreement(harness));
  };
  run_scenario(dir, result, scenario);
}

// A core that drops its halt acknowledge in the restore ends in fail-safe through the restore time-out
void triple_restore_timeout(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 70)};
  scenario.complete = false;
  scenario.prepare = [](KslTripleHarness& harness) {
    for (int index = 0; index < COPIES; index++) {
      harness.core(index).drop_halt_ack_after = 12;
      harness.expect_halt_ack_drop(index);
    }
    harness.arm_upset(upset_at(2, UpsetTarget::RETIRE_RD_DATA, 6, pc_after(harness, "straight_line", 4)));
  };
  scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
    auto timeouts = harness.sources(SRC_RESTORE_TMO);
    part.expect(timeouts.size() == 1, "source 19 pulsed " + std::to_string(timeouts.size()) + " times, expected 1");
    check_escalation(harness, part, CAUSE_RESTORE_TMO, 1, 0, first_disagreement(harness));
    part.expect(harness.restores().size() == 1, std::to_string(harness.restores().size()) + " restores, expected 1");
    if (!timeouts.empty() && !harness.restores().empty()) {
      // RESTORE_TMO is 256 cycles after reset, counted from the restore step, which follows the halt request
      uint64_t start = harness.restores()[0].halt_request;
      part.expect(timeouts[0].cycle > start + 256, "source 19 raised " + std::to_string(timeouts[0].cycle - start) +
                                                       " cycles after the halt request, before the time-out could run");
    }
  };
  run_scenario(dir, result, scenario);
}

void triple_inj_cmp(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 80)};
  scenario.restores = 1;
  scenario.disagreements = 1;
  scenario.injected = true;
  scenario.prepare = [](KslTripleHarness& harness) {
    harness.unlock();
    harness.apb_write_at_retire(pc_after(harness, "straight_line", 8), 0, INJ_CMP, 0x80000000u | 38u);
  };
  scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
    auto reports = harness.sources(SRC_DISAGREE);
    part.expect(!reports.empty() && (reports[0].info & 0x3FFu) == (38u | (1u << 8)),
                "INJ_CMP of field 38 did not raise source 16 for copy 1");
  };
  run_scenario(dir, result, scenario);
}

// A device read answered after more than DRAIN_TMO cycles keeps its load uncommitted, so the quiesce point is
// never reached: source 10 and escalation cause 3.
void triple_drain_timeout(const std::string& dir, TestResult& result) {
  constexpr int kDeviceRead = 600;
  Scenario scenario{"", base_config(dir, "device", 14)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, kDeviceRead, 2)};
  scenario.complete = false;
  struct Plan {
    bool reset_last = true;
    std::vector<int> owed;
  };
  auto plan = std::make_shared<Plan>();
  scenario.prepare = [plan](KslTripleHarness& harness) {
    Upset upset = upset_at(1, UpsetTarget::DATA_RREADY, 0, symbol(harness, "late_read"), 0);
    upset.delay = 14;
    harness.arm_upset(upset);
    harness.on_inputs = [plan](KslTripleHarness& h, const CoreInputs* in) {
      if (!in[0].rst_n && plan->reset_last && !h.restores().empty()) plan->owed.push_back(h.system().outstanding());
      plan->reset_last = in[0].rst_n;
    };
  };
  scenario.verify = [plan](KslTripleHarness& harness, TestResult& part) {
    // The escalation holds the cores in reset while the device read is still owed
    part.expect(plan->owed.size() == 1 && plan->owed[0] > 0,
                "the cores did not enter reset exactly once, with the device read outstanding");
    auto reports = harness.sources(SRC_DISAGREE);
    part.expect(reports.size() == 1, "source 16 pulsed " + std::to_string(reports.size()) + " times, expected 1");
    auto timeouts = harness.sources(SRC_DRAIN_TMO);
    part.expect(timeouts.size() == 1, "source 10 pulsed " + std::to_string(timeouts.size()) + " times, expected 1");
    part.expect(harness.sources(SRC_HALT_TMO).empty() && harness.sources(SRC_RESTORE_TMO).empty(),
                "a halt or restore time-out instead of the drain time-out");
    if (!timeouts.empty() && !harness.restores().empty()) {
      uint64_t start = harness.restores()[0].halt_request;
      part.notes.push_back("source 10 " + std::to_string(timeouts[0].cycle - start) + " cycles after the halt request");
      part.expect(timeouts[0].info == 0, "source 10 information " + hex(timeouts[0].info) + ", expected 0");
      part.expect(timeouts[0].cycle + 1 >= start + DRAIN_TMO,
                  "source 10 raised " + std::to_string(timeouts[0].cycle - start) +
                      " cycles after the halt request, under DRAIN_TMO");
      bool owed = false;
      for (const auto& access : harness.system().data_log)
        if (!access.write && DEVICE_RANGE.contains(access.addr) && access.cycle < start &&
            (!access.resp_seen || access.resp_cycle > timeouts[0].cycle))
          owed = true;
      part.expect(owed, "no device read was outstanding at the time-out, so the case was not exercised");
    }
    check_escalation(harness, part, CAUSE_DRAIN, 1, 0, first_disagreement(harness));
    part.expect(harness.restores().size() == 1, std::to_string(harness.restores().size()) + " restores, expected 1");
  };
  run_scenario(dir, result, scenario);
}

// Copy 2 holds its halt acknowledge low after the restore's core reset until source 11 fires. The restore
// restarts from the reset step, counts as a second one and then resumes; source 11 takes its interrupt.
void triple_halt_timeout(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 72)};
  scenario.restores = 2;
  scenario.disagreements = 1;
  struct Plan {
    bool reset_last = true;
    std::vector<uint64_t> reset_ends;
    uint64_t released = 0;
  };
  auto plan = std::make_shared<Plan>();
  scenario.prepare = [plan](KslTripleHarness& harness) {
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 3, pc_after(harness, "straight_line", 6)));
    harness.on_inputs = [plan](KslTripleHarness& h, const CoreInputs* in) {
      if (in[0].rst_n && !plan->reset_last && !h.restores().empty()) plan->reset_ends.push_back(h.cycle());
      plan->reset_last = in[0].rst_n;
    };
    harness.drive_override = [plan](KslTripleHarness& h, int index, CoreOutputs& out) {
      if (index != 2 || plan->reset_ends.empty() || plan->released) return;
      if (!h.sources(SRC_HALT_TMO).empty()) {
        plan->released = h.cycle();
        return;
      }
      out.halt_ack = false;
    };
  };
  scenario.verify = [plan](KslTripleHarness& harness, TestResult& part) {
    auto timeouts = harness.sources(SRC_HALT_TMO);
    part.expect(timeouts.size() == 1, "source 11 pulsed " + std::to_string(timeouts.size()) + " times, expected 1");
    part.expect(plan->reset_ends.size() == 2, "core 0 left a restore's reset " + std::to_string(plan->reset_ends.size()) +
                                                  " times, expected 2 (restart from the reset step)");
    if (!timeouts.empty() && !plan->reset_ends.empty()) {
      uint64_t end = plan->reset_ends[0];
      part.notes.push_back("source 11 " + std::to_string(timeouts[0].cycle - end) + " cycles after core 0 left reset");
      part.expect(timeouts[0].cycle >= end + HALT_TMO, "source 11 raised " + std::to_string(timeouts[0].cycle - end) +
                                                           " cycles after the reset step, under HALT_TMO");
      part.expect(timeouts[0].info == 0, "source 11 information " + hex(timeouts[0].info) + ", expected 0");
    }
    part.expect(harness.sources(SRC_ESCALATION).empty(), "a halt time-out escalated");
    part.expect(harness.sources(SRC_RESTORE_DISAGREE).empty(), "source 20 raised before all halt acknowledges");
    part.expect(harness.restores().size() == 1 && harness.restores()[0].core_resets == 2,
                "the restore did not restart from the core reset step");
    uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
    part.expect((sticky & (1u << SRC_HALT_TMO)) != 0, "SRC_INT bit 11 clear: " + hex(sticky));
    part.expect(harness.irq_fault(), "source 11 took no interrupt (irq_fault_o low)");
    uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
    part.expect(source == (0x80000000u | SRC_DISAGREE), "FF_SOURCE " + hex(source) + ", expected source 16");
    uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
    part.expect((status & 1u) != 0, "FAULT_STATUS does not show multiple faults: " + hex(status));
  };
  run_scenario(dir, result, scenario);
}

// INJ_ECC makes the shadow word of x31, which the program never writes, uncorrectable, and SW_CMD then asks for
// a restore, whose read-out meets the word: source 4 with origin 1 and escalation cause 2.
void triple_restore_ecc(const std::string& dir, TestResult& result) {
  constexpr uint32_t kWord = 31;
  Scenario scenario{"", base_config(dir, "arith", 74)};
  scenario.complete = false;
  scenario.prepare = [](KslTripleHarness& harness) {
    uint32_t pc = pc_after(harness, "straight_line", 6);
    harness.apb_write_at_retire(pc, 0, ksl_reg::KEY, ksl_reg::KEY_FIRST);
    harness.apb_write_at_retire(pc, 0, ksl_reg::KEY, ksl_reg::KEY_SECOND);
    harness.apb_write_at_retire(pc, 0, INJ_ECC, 0xC0000000u | (17u << 16) | (3u << 8) | kWord);
    harness.apb_write_at_retire(pc, 0, SW_CMD, 1u);
  };
  scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
    part.expect(harness.frames().empty(), "the stand-ins differed without an upset");
    part.expect(harness.sources(SRC_DISAGREE).empty(), "source 16 raised without a difference");
    bool from_restore = false;
    for (const auto& event : harness.sources(SRC_ECC_UE))
      if (event.info == (kWord | (1u << 6))) from_restore = true;
    part.expect(from_restore, "source 4 never reported word 31 with origin 1 (restore)");
    uint32_t ecc = read_register(harness, ECC_STATUS, part);
    part.expect((ecc >> 16) >= 1, "ECC_STATUS counts no uncorrectable word: " + hex(ecc));
    // The injection's own check read reports the word first, with origin 2
    check_escalation(harness, part, CAUSE_RESTORE_UE, 1, 0, {SRC_ECC_UE, kWord | (2u << 6), true});
    part.expect(harness.restores().size() == 1, std::to_string(harness.restores().size()) + " restores, expected 1");
  };
  run_scenario(dir, result, scenario);
}

// A software restore in which copy 2 never raises its halt acknowledge after the core reset. Each halt time-out
// restarts the restore from the reset step and counts, so the second restart is the third restore inside
// RB_WINDOW and escalates with cause 1 before a third reset step ends. With source 11 disabled the escalation is
// the first fault.
void triple_window_restarts(const std::string& dir, TestResult& result) {
  constexpr uint16_t kReactInt1 = 0x104;
  constexpr uint32_t kReactInt1Reset = 0x11141551u;
  constexpr uint64_t kRequest = 600;
  const struct {
    const char* label;
    bool disabled;
  } cases[] = {{"halt_timeout_interrupt", false}, {"halt_timeout_disabled", true}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "arith", 82)};
    scenario.complete = false;
    scenario.disagreements = 0;
    bool disabled = item.disabled;
    if (disabled) scenario.config.setup_writes.push_back({kReactInt1, kReactInt1Reset & ~(7u << (4 * 3))});
    struct Plan {
      bool reset_last = true;
      std::vector<uint64_t> reset_ends;
    };
    auto plan = std::make_shared<Plan>();
    scenario.prepare = [plan](KslTripleHarness& harness) {
      harness.on_cycle = [](KslTripleHarness& h) {
        if (h.cycle() == kRequest) h.queue_write(SW_CMD, 1);
      };
      harness.on_inputs = [plan](KslTripleHarness& h, const CoreInputs* in) {
        if (in[0].rst_n && !plan->reset_last && !h.restores().empty()) plan->reset_ends.push_back(h.cycle());
        plan->reset_last = in[0].rst_n;
      };
      harness.drive_override = [plan](KslTripleHarness&, int index, CoreOutputs& out) {
        if (index == 2 && !plan->reset_ends.empty()) out.halt_ack = false;
      };
    };
    scenario.verify = [plan, disabled](KslTripleHarness& harness, TestResult& part) {
      auto timeouts = harness.sources(SRC_HALT_TMO);
      part.expect(timeouts.size() == 2, "source 11 pulsed " + std::to_string(timeouts.size()) + " times, expected 2");
      part.expect(plan->reset_ends.size() == 2, "core 0 left a restore's reset " +
                                                    std::to_string(plan->reset_ends.size()) + " times, expected 2");
      for (size_t index = 0; index < timeouts.size() && index < plan->reset_ends.size(); index++) {
        uint64_t end = plan->reset_ends[index];
        part.expect(timeouts[index].cycle >= end + HALT_TMO && timeouts[index].info == 0,
                    "halt time-out " + std::to_string(index) + " in cycle " + std::to_string(timeouts[index].cycle) +
                        " with information " + hex(timeouts[index].info) + ", the reset step ended in " +
                        std::to_string(end));
      }
      for (int source : {SRC_DRAIN_TMO, SRC_RESTORE_TMO, SRC_RESTORE_DISAGREE})
        part.expect(harness.sources(source).empty(), "source " + std::to_string(source) + " raised");
      auto escalations = harness.sources(SRC_ESCALATION);
      if (!escalations.empty() && timeouts.size() == 2)
        part.expect(escalations[0].cycle >= timeouts[1].cycle, "the escalation came before the second halt time-out");
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect((sticky & (1u << SRC_HALT_TMO)) != 0, "SRC_INT bit 11 clear: " + hex(sticky));
      part.expect(harness.irq_fault() == !disabled, std::string("irq_fault_o is ") +
                                                        (harness.irq_fault() ? "high" : "low") + " with source 11 " +
                                                        (disabled ? "disabled" : "on its interrupt"));
      FirstFault first = disabled ? FirstFault{SRC_ESCALATION, (3u << 16) | CAUSE_WINDOW, false}
                                  : FirstFault{SRC_HALT_TMO, 0, true};
      check_escalation(harness, part, CAUSE_WINDOW, 3, 0, first);
    };
    run_scenario(dir, result, scenario);
  }
}

// Software restores against RB_WINDOW, which runs from the start of the restore two before. With a window of
// 2,000 cycles a restore 2,600 cycles after the one two before passes and the next, 1,700 cycles after its
// second predecessor, escalates. With the reset window the third of three restores 400 cycles apart escalates,
// and a window of 1 never escalates.
void triple_window_spacing(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint32_t window;   // 0 keeps the reset value
    std::vector<uint64_t> requests;
    int escalate_at;   // count of the escalating restore, 0 for none
  } cases[] = {{"window_2000", 2000, {600, 1900, 3200, 3600}, 4},
               {"reset_window", 0, {600, 1000, 1400}, 3},
               {"window_1", 1, {600, 1000, 1400, 1800}, 0}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "arith", 84)};
    scenario.config.drain_cycles = 4000;
    if (item.window) scenario.config.setup_writes.push_back({ksl_reg::RB_WINDOW, item.window});
    scenario.disagreements = 0;
    int count = static_cast<int>(item.requests.size());
    int escalate_at = item.escalate_at;
    scenario.complete = escalate_at == 0;
    scenario.restores = count;
    std::vector<uint64_t> requests = item.requests;
    scenario.prepare = [requests](KslTripleHarness& harness) {
      harness.on_cycle = [requests](KslTripleHarness& h) {
        if (std::find(requests.begin(), requests.end(), h.cycle()) != requests.end()) h.queue_write(SW_CMD, 1);
      };
    };
    scenario.verify = [count, escalate_at, requests](KslTripleHarness& harness, TestResult& part) {
      part.expect(static_cast<int>(harness.restores().size()) == count,
                  std::to_string(harness.restores().size()) + " restores seen, " + std::to_string(count) + " requested");
      for (size_t index = 0; index + 1 < harness.restores().size() && index + 1 < requests.size(); index++)
        part.expect(harness.restores()[index].resume && harness.restores()[index].resume < requests[index + 1],
                    "restore " + std::to_string(index) + " had not resumed by the next request");
      if (!escalate_at) {
        part.expect(harness.sources(SRC_ESCALATION).empty(), "source 1 raised with a window of 1");
        return;
      }
      check_escalation(harness, part, CAUSE_WINDOW, static_cast<uint32_t>(escalate_at), escalate_at - 1,
                       {SRC_ESCALATION, (static_cast<uint32_t>(escalate_at) << 16) | CAUSE_WINDOW, false});
    };
    run_scenario(dir, result, scenario);
  }
}

// Software restores that reach DRAIN_TMO in the other two ways than an uncommitted load. The drain time-out and
// the escalation come in one cycle, and the escalation is the first fault.

// The traffic stand-ins make one store to a range whose writes are answered after 600 cycles, and loads alone
// after it. The restore is requested once the write is released, so the quiesce point is reached with the write
// owed, the drain step waits for it, and every ready toward core 0 stays low from the freeze.
void drain_write_owed(const std::string& dir, TestResult& result) {
  constexpr uint32_t kData = ksl::RAM_BASE + 0xC000u, kSlow = ksl::RAM_BASE + 0xE000u;
  constexpr int kWriteLatency = 600;
  constexpr uint64_t kFrozenBefore = 64;
  TestResult part;
  part.name = result.name + "/write_owed";
  HarnessConfig config = parked_system(dir, 88);
  config.system.read_min = config.system.read_max = 2;
  config.system.write_min = config.system.write_max = 2;
  config.system.latency_rules = {slow_range(kSlow, kSlow + 0x100u, 2, kWriteLatency)};
  config.watchdog = 6000;
  KslTripleHarness harness(config);
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  std::vector<MemoryOp> ops;
  for (uint32_t word = 0; word < 8; word++) ops.push_back({false, kData + 4u * word, 0, -1});
  ops.push_back({true, kSlow, 0x5EED0001u, -1});
  for (uint32_t word = 0; word < 80; word++) ops.push_back({false, kData + 4u * (word % 32), 0, -1});
  auto bench = std::make_shared<TripleTraffic>();
  attach_traffic(harness, bench, ops, 40);
  struct Plan {
    uint64_t requested = 0;
    uint64_t last_ready = 0;
    bool reset_last = true;
    std::vector<int> owed;
  };
  auto plan = std::make_shared<Plan>();
  bench->also_watch = [plan](KslTripleHarness& h, const CoreInputs* in) {
    if (in[0].arready || in[0].awready || in[0].wready || in[0].iarready) plan->last_ready = h.cycle();
    if (!in[0].rst_n && plan->reset_last && !h.restores().empty()) plan->owed.push_back(h.system().outstanding());
    plan->reset_last = in[0].rst_n;
  };
  harness.on_cycle = [plan](KslTripleHarness& h) {
    if (plan->requested) return;
    for (const auto& access : h.system().data_log)
      if (access.write && access.addr == kSlow) {
        plan->requested = h.cycle();
        h.queue_write(SW_CMD, 1);
        break;
      }
  };
  harness.reset();
  while (!harness.fail_safe_seen() && harness.cycle() < config.watchdog) harness.step();
  harness.step(200);
  harness.check_run(part, false);
  for (int index = 0; index < COPIES; index++)
    for (const auto& text : bench->contract[index].errors()) part.failures.push_back("core contract: " + text);
  for (const auto& text : bench->reset_takes) part.failures.push_back(text);

  part.expect(plan->requested != 0, "the slow write never reached the system");
  auto timeouts = harness.sources(SRC_DRAIN_TMO);
  auto escalations = harness.sources(SRC_ESCALATION);
  part.expect(timeouts.size() == 1, "source 10 pulsed " + std::to_string(timeouts.size()) + " times, expected 1");
  for (int source : {SRC_HALT_TMO, SRC_RESTORE_TMO, SRC_DISAGREE})
    part.expect(harness.sources(source).empty(), "source " + std::to_string(source) + " raised");
  part.expect(plan->owed.size() == 1 && plan->owed[0] > 0,
              "the cores did not enter reset exactly once, with the write still owed");
  if (!timeouts.empty() && !harness.restores().empty()) {
    uint64_t start = harness.restores()[0].halt_request;
    uint64_t cycle = timeouts[0].cycle;
    std::printf("NOTE %s: restore requested in %llu, halt request in %llu, last ready toward core 0 in %llu, "
                "source 10 in %llu\n",
                part.name.c_str(), static_cast<unsigned long long>(plan->requested),
                static_cast<unsigned long long>(start), static_cast<unsigned long long>(plan->last_ready),
                static_cast<unsigned long long>(cycle));
    part.expect(timeouts[0].info == 0, "source 10 information " + hex(timeouts[0].info) + ", expected 0");
    part.expect(cycle + 1 >= start + DRAIN_TMO, "source 10 raised " + std::to_string(cycle - start) +
                                                    " cycles after the halt request, under DRAIN_TMO");
    part.expect(!escalations.empty() && escalations[0].cycle == cycle,
                "the escalation did not come in the cycle of the drain time-out");
    bool owed = false;
    for (const auto& access : harness.system().data_log)
      if (access.write && access.addr == kSlow && (!access.resp_seen || access.resp_cycle > cycle)) owed = true;
    part.expect(owed, "the slow write was answered before the time-out, so the drain step was not exercised");
    part.expect(plan->last_ready + kFrozenBefore < cycle,
                "a ready toward core 0 was high in cycle " + std::to_string(plan->last_ready) + ", under " +
                    std::to_string(kFrozenBefore) + " cycles before the time-out, so the quiesce point was not reached");
  }
  check_escalation(harness, part, CAUSE_DRAIN, 1, 0, {SRC_ESCALATION, (1u << 16) | CAUSE_DRAIN, true});
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// Copies 0 and 1 never raise their halt acknowledge, so the voted acknowledge stays low and the quiesce point is
// never reached
void drain_no_halt_ack(const std::string& dir, TestResult& result) {
  constexpr uint64_t kDrainRequest = 300;
  Scenario scenario{"no_halt_ack", base_config(dir, "arith", 86)};
  scenario.complete = false;
  scenario.disagreements = 0;
  struct Plan {
    bool reset_last = true;
    std::vector<int> owed;
  };
  auto plan = std::make_shared<Plan>();
  scenario.prepare = [plan](KslTripleHarness& harness) {
    harness.on_cycle = [](KslTripleHarness& h) {
      if (h.cycle() == kDrainRequest) h.queue_write(SW_CMD, 1);
    };
    harness.on_inputs = [plan](KslTripleHarness& h, const CoreInputs* in) {
      if (!in[0].rst_n && plan->reset_last && !h.restores().empty()) plan->owed.push_back(h.system().outstanding());
      plan->reset_last = in[0].rst_n;
    };
    harness.drive_override = [](KslTripleHarness& h, int index, CoreOutputs& out) {
      if (index < 2 && !h.restores().empty()) out.halt_ack = false;
    };
  };
  scenario.verify = [plan](KslTripleHarness& harness, TestResult& part) {
    auto timeouts = harness.sources(SRC_DRAIN_TMO);
    auto escalations = harness.sources(SRC_ESCALATION);
    part.expect(timeouts.size() == 1, "source 10 pulsed " + std::to_string(timeouts.size()) + " times, expected 1");
    for (int source : {SRC_HALT_TMO, SRC_RESTORE_TMO, SRC_DISAGREE})
      part.expect(harness.sources(source).empty(), "source " + std::to_string(source) + " raised");
    part.expect(plan->owed.size() == 1, "the cores entered reset " + std::to_string(plan->owed.size()) +
                                            " times, expected once at the escalation");
    if (!timeouts.empty() && !harness.restores().empty()) {
      uint64_t start = harness.restores()[0].halt_request;
      uint64_t cycle = timeouts[0].cycle;
      part.notes.push_back("source 10 " + std::to_string(cycle - start) + " cycles after the halt request");
      part.expect(timeouts[0].info == 0, "source 10 information " + hex(timeouts[0].info) + ", expected 0");
      part.expect(cycle + 1 >= start + DRAIN_TMO, "source 10 raised " + std::to_string(cycle - start) +
                                                      " cycles after the halt request, under DRAIN_TMO");
      part.expect(!escalations.empty() && escalations[0].cycle == cycle,
                  "the escalation did not come in the cycle of the drain time-out");
    }
    check_escalation(harness, part, CAUSE_DRAIN, 1, 0, {SRC_ESCALATION, (1u << 16) | CAUSE_DRAIN, true});
  };
  run_scenario(dir, result, scenario);
}

void triple_drain_step_timeout(const std::string& dir, TestResult& result) {
  drain_write_owed(dir, result);
  drain_no_halt_ack(dir, result);
}

// ----------------------------------------------------------------------------
// Posted write responses at an escalation
// ----------------------------------------------------------------------------
// A restore that escalates at its start resets the cores without the freeze and drain of a restore that
// resumes. The traffic stand-ins make a long stream of stores, each with AW and W presented together, and the
// cycle of the escalating request is searched, one run per cycle, until a store taken by core 0 in t puts its
// posted response (T+1, so t+3) in the first cycle of core 0's reset. No response valid may be shown to a
// core in any cycle in which its own reset is low.
constexpr uint32_t POSTED_BASE = ksl::RAM_BASE + 0xC000u;
constexpr int POSTED_STORES = 4000;
constexpr int POSTED_TRIES = 32;
constexpr uint64_t POSTED_SETTLE = 200;

struct PostedBench : TripleTraffic {
  uint64_t last_request = 0;                // cycle in which the escalating request is queued
  uint64_t release = 0;                     // first cycle with rst_n high
  std::vector<uint64_t> together;           // cycles in which core 0 had a store's AW and W taken together
  std::vector<uint64_t> sw_cmd_access;      // access phases of SW_CMD writes
  uint64_t reset_start[COPIES] = {};        // first cycle of each copy's reset from the escalating request
  uint64_t halt_ack = 0;                    // first cycle of core 0's halt acknowledge from that request
  bool reset_last[COPIES] = {true, true, true};
  uint64_t reset_from[COPIES] = {};
  std::vector<std::string> in_reset;        // response valids toward a core in its reset
};

std::shared_ptr<PostedBench> attach_posted(KslTripleHarness& harness, uint64_t last_request) {
  std::vector<MemoryOp> ops;
  for (int index = 0; index < POSTED_STORES; index++)
    ops.push_back({true, POSTED_BASE + 4u * static_cast<uint32_t>(index % 64), 0x7E000000u + static_cast<uint32_t>(index), -1});
  auto bench = std::make_shared<PostedBench>();
  bench->last_request = last_request;
  attach_traffic(harness, bench, ops, 40);
  PostedBench* self = bench.get();
  bench->also_watch = [self](KslTripleHarness& h, const CoreInputs* in) {
    Vksl_triple_top* top = h.dut();
    if (!top->rst_n) return;
    uint64_t cycle = h.cycle();
    if (!self->release) self->release = cycle;
    const CoreOutputs& out = self->driven[0];
    if (in[0].rst_n && out.awvalid && out.wvalid && in[0].awready && in[0].wready) self->together.push_back(cycle);
    if (top->s_apb_psel && top->s_apb_penable && top->s_apb_pwrite && top->s_apb_paddr == SW_CMD)
      self->sw_cmd_access.push_back(cycle);
    if (cycle > self->last_request && out.halt_ack && !self->halt_ack) self->halt_ack = cycle;
    for (int copy = 0; copy < COPIES; copy++) {
      const CoreInputs& seen = in[copy];
      if (!seen.rst_n && self->reset_last[copy]) self->reset_from[copy] = cycle;
      self->reset_last[copy] = seen.rst_n;
      if (seen.rst_n) continue;
      if (cycle > self->last_request && !self->reset_start[copy]) self->reset_start[copy] = cycle;
      if (!(seen.irvalid || seen.rvalid || seen.bvalid) || self->in_reset.size() >= 8) continue;
      std::string shown;
      if (seen.irvalid) shown += " instruction RVALID (RID " + std::to_string(seen.irid) + ")";
      if (seen.rvalid) shown += " data RVALID (RID " + std::to_string(seen.rid) + ")";
      if (seen.bvalid) shown += " BVALID (BID " + std::to_string(seen.bid) + ")";
      self->in_reset.push_back("core " + std::to_string(copy) + " was shown" + shown + " in cycle " +
                               std::to_string(cycle) + ", cycle " + std::to_string(cycle - self->reset_from[copy]) +
                               " of its reset from " + std::to_string(self->reset_from[copy]) +
                               ", expected every response valid low");
    }
  };
  return bench;
}

struct PostedCase {
  std::vector<uint64_t> resumed;   // software restores that run and resume
  uint64_t first_try;              // earliest cycle of the escalating request
  std::vector<std::pair<uint16_t, uint32_t>> setup;
  uint32_t cause;
  uint32_t count;                  // restore count of the escalation
  FirstFault first;
};

void posted_escalation(const std::string& dir, TestResult& result, const PostedCase& item) {
  const int posted = PortLatencies().posted_write;
  std::unique_ptr<KslTripleHarness> harness;
  std::shared_ptr<PostedBench> bench;
  uint64_t store = 0;
  int tries = 0;
  for (uint64_t request = item.first_try; tries < POSTED_TRIES; request++, tries++) {
    HarnessConfig config = parked_system(dir, 92);
    config.system.read_min = config.system.read_max = 2;
    config.system.write_min = config.system.write_max = 2;
    config.setup_writes = item.setup;
    config.watchdog = request + 4000;
    harness = std::make_unique<KslTripleHarness>(config);
    if (!harness->loaded()) {
      result.failures.push_back("program not loaded: " + harness->load_error());
      return;
    }
    bench = attach_posted(*harness, request);
    std::vector<uint64_t> requests = item.resumed;
    requests.push_back(request);
    harness->on_cycle = [requests](KslTripleHarness& h) {
      if (std::find(requests.begin(), requests.end(), h.cycle()) != requests.end()) h.queue_write(SW_CMD, 1);
    };
    harness->reset();
    while (!harness->fail_safe_seen() && harness->cycle() < config.watchdog) harness->step();
    harness->step(POSTED_SETTLE);
    uint64_t start = bench->reset_start[0];
    auto hit = std::find_if(bench->together.begin(), bench->together.end(),
                            [start, posted](uint64_t taken) { return taken + static_cast<uint64_t>(posted) == start; });
    if (start && hit != bench->together.end()) {
      store = *hit;
      break;
    }
  }
  if (!store) {
    result.failures.push_back("no request from cycle " + std::to_string(item.first_try) + " to " +
                              std::to_string(item.first_try + POSTED_TRIES - 1) + " put a store's AW and W " +
                              "handshake " + std::to_string(posted) + " cycles before the first cycle of core 0's " +
                              "reset, so the case was not reached");
    return;
  }

  // timing reached
  TestResult part;
  uint64_t release = bench->release;
  uint64_t start = bench->reset_start[0];
  std::string access = bench->sw_cmd_access.empty() ? "none" : std::to_string(bench->sw_cmd_access.back());
  part.notes.push_back("rst_n high from cycle " + std::to_string(release) + ", request queued in " +
                       std::to_string(bench->last_request) + " after " + std::to_string(tries) +
                       " earlier tries, SW_CMD access phase in " + access + ", store AW and W taken in " +
                       std::to_string(store) + ", c0_rst_n_o low from " + std::to_string(start));
  for (int copy = 1; copy < COPIES; copy++)
    part.expect(bench->reset_start[copy] == start + static_cast<uint64_t>(copy),
                "core " + std::to_string(copy) + " entered its reset in cycle " + std::to_string(bench->reset_start[copy]) +
                    ", core 0 in " + std::to_string(start) + ", expected " + std::to_string(copy) + " cycles later");
  part.expect(bench->sw_cmd_access.size() == item.resumed.size() + 1,
              std::to_string(bench->sw_cmd_access.size()) + " SW_CMD writes reached the APB port, expected " +
                  std::to_string(item.resumed.size() + 1));
  part.expect(!bench->halt_ack || bench->halt_ack >= start,
              "core 0 raised its halt acknowledge in cycle " + std::to_string(bench->halt_ack) +
                  ", before its reset in " + std::to_string(start) + ", so the escalation did not come at the start");

  // posted latency of the stores answered before the reset
  const auto& timing = bench->cores[0]->timing();
  for (size_t index = 0; index < timing.size(); index++) {
    if (!timing[index].taken || !timing[index].answered) continue;
    if (timing[index].answered == timing[index].taken + static_cast<uint64_t>(posted)) continue;
    part.failures.push_back("store " + std::to_string(index) + " taken in cycle " + std::to_string(timing[index].taken) +
                            " was answered in " + std::to_string(timing[index].answered) + ", expected " +
                            std::to_string(posted) + " cycles later");
    break;
  }

  // responses in reset
  for (const auto& text : bench->in_reset) part.failures.push_back(text + " (store taken in " + std::to_string(store) + ")");

  // harness and stand-ins; the escalation resets each copy with its last stores unanswered
  harness->check_run(part, false);
  for (int index = 0; index < COPIES; index++) {
    std::string owed = "reset in cycle " + std::to_string(bench->reset_start[index]) +
                       " with accesses not retired or not answered";
    for (const auto& text : bench->cores[index]->errors())
      if (text != owed) part.failures.push_back("core " + std::to_string(index) + ": " + text);
    for (const auto& text : bench->contract[index].errors()) part.failures.push_back("core contract: " + text);
  }
  for (const auto& text : bench->reset_takes) part.failures.push_back(text);
  part.expect(harness->frames().empty(), "the traffic stand-ins differed");
  part.expect(harness->sources(SRC_DISAGREE).empty(), "source 16 raised without a difference");

  // restores and escalation
  const auto& restores = harness->restores();
  part.expect(restores.size() == item.resumed.size() + 1, std::to_string(restores.size()) + " restores seen, " +
                                                               std::to_string(item.resumed.size() + 1) + " requested");
  for (size_t index = 0; index < item.resumed.size() && index < restores.size(); index++) {
    uint64_t next = index + 1 < item.resumed.size() ? item.resumed[index + 1] : bench->last_request;
    part.expect(restores[index].resume && restores[index].resume < next,
                "restore " + std::to_string(index) + " had not resumed by the next request in cycle " + std::to_string(next));
  }
  if (item.cause == CAUSE_DRAIN) {
    auto timeouts = harness->sources(SRC_DRAIN_TMO);
    auto escalations = harness->sources(SRC_ESCALATION);
    part.expect(timeouts.size() == 1 && timeouts[0].info == 0,
                "source 10 pulsed " + std::to_string(timeouts.size()) + " times, expected once with information 0");
    part.expect(!timeouts.empty() && !escalations.empty() && escalations[0].cycle == timeouts[0].cycle,
                "the escalation did not come in the cycle of the drain time-out");
  }
  for (int source : {SRC_HALT_TMO, SRC_RESTORE_TMO, SRC_RESTORE_DISAGREE})
    part.expect(harness->sources(source).empty(), "source " + std::to_string(source) + " raised");
  check_escalation(*harness, part, item.cause, item.count, static_cast<int>(item.resumed.size()), item.first, bench.get());
  part.expect(harness->fail_safe() == 0, "fail_safe_o is " + std::to_string(harness->fail_safe()) +
                                             " after the escalation, expected 00 until rst_n");

  for (const auto& note : part.notes) result.notes.push_back(note);
  for (const auto& failure : part.failures) result.failures.push_back(failure);
}

// Two software restores that resume, then a third within RB_WINDOW (reset value), which escalates with cause 1
void triple_escalate_posted_response(const std::string& dir, TestResult& result) {
  PostedCase item{{300, 700}, 1100, {}, CAUSE_WINDOW, 3, {SRC_ESCALATION, (3u << 16) | CAUSE_WINDOW, false}};
  posted_escalation(dir, result, item);
}

// DRAIN_TMO 0: a single software restore escalates with cause 3 before its quiesce point
void triple_drain_tmo_posted_response(const std::string& dir, TestResult& result) {
  PostedCase item{{}, 400, {{ksl_reg::DRAIN_TMO, 0}}, CAUSE_DRAIN, 1, {SRC_ESCALATION, (1u << 16) | CAUSE_DRAIN, true}};
  posted_escalation(dir, result, item);
}

// Writes to memory are answered after 80 cycles, to reach the restore's core reset while a released write is
// still owed a response. The resume waits for the drain and the program ends with Spike's memory and traffic.
void triple_core_reset_mid_traffic(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    int copy;
    int records;
  } cases[] = {{"copy0", 0, 3}, {"copy2", 2, 5}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "ldst", 76 + item.copy)};
    scenario.config.system.write_min = scenario.config.system.write_max = 80;
    scenario.restores = 1;
    scenario.disagreements = 1;
    scenario.first_copy = item.copy;
    struct Plan {
      bool reset_last = true;
      std::vector<int> owed;
    };
    auto plan = std::make_shared<Plan>();
    int copy = item.copy;
    int records = item.records;
    scenario.prepare = [=](KslTripleHarness& harness) {
      harness.arm_upset(upset_at(copy, UpsetTarget::RETIRE_RD_DATA, 7, pc_after(harness, "ld_st_order", records)));
      harness.on_inputs = [plan](KslTripleHarness& h, const CoreInputs* in) {
        if (!in[0].rst_n && plan->reset_last && !h.restores().empty()) plan->owed.push_back(h.system().outstanding());
        plan->reset_last = in[0].rst_n;
      };
    };
    scenario.verify = [plan](KslTripleHarness& harness, TestResult& part) {
      part.expect(plan->owed.size() == 1, "core 0 entered a restore's reset " + std::to_string(plan->owed.size()) +
                                              " times, expected 1");
      if (plan->owed.empty()) return;
      part.notes.push_back(std::to_string(plan->owed[0]) + " system transactions owed at the core reset");
      part.expect(plan->owed[0] > 0, "no system transaction was outstanding at the core reset, so the case was not "
                                     "exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Self-test waits
// ----------------------------------------------------------------------------
// A voter channel that is never idle and an ECC port that never takes the request, each forced from
// dv/faults/triple with the cores parked: every waiting check is skipped after 1,024 cycles and reported as not
// run, with its copy, and the round still completes.
void triple_selftest_wait_bound(const std::string& dir, TestResult& result) {
  constexpr uint32_t kNotRun = 1u << 14;
  constexpr uint64_t kWaitBound = 1024;
  constexpr uint32_t kPeriod = 0x800;
  constexpr uint16_t kSelftestConfig = 0x024;
  std::vector<uint32_t> fetch;
  for (uint32_t field = 0; field <= 9; field++)
    for (uint32_t copy = 0; copy < COPIES; copy++) fetch.push_back(kNotRun | (copy << 12) | 0x100u | field);
  const struct {
    const char* label;
    const char* plusarg;
    std::vector<uint32_t> words;
  } cases[] = {{"instr_busy", "+ksl_fault_st_instr_busy", fetch},
               {"ecc_busy", "+ksl_fault_st_ecc_busy", {kNotRun | 0x200u | 62u, kNotRun | 0x300u | 62u}}};
  for (const auto& item : cases) {
    std::string label = result.name + "/" + item.label;
    HarnessConfig config = base_config(dir, "arith", 90);
    config.park_cores = true;
    config.plusargs = {item.plusarg};
    KslTripleHarness harness(config);
    if (!harness.loaded()) {
      result.failures.push_back(label + ": program not loaded: " + harness.load_error());
      return;
    }
    harness.reset();
    harness.unlock();
    harness.apb_write(ksl_reg::CTRL, 0x7);
    harness.apb_write(kSelftestConfig, kPeriod);
    uint64_t limit = harness.cycle() + kPeriod + 3000 + item.words.size() * (kWaitBound + 10);
    uint32_t status = 0;
    while ((status & 0xFFFFu) == 0 && harness.cycle() < limit) {
      harness.step(50);
      status = read_register(harness, ST_STATUS, result);
    }
    result.expect((status & 0xFFFFu) == 1, label + ": the round did not complete");

    auto reports = harness.sources(14);
    result.expect(reports.size() == item.words.size(), label + ": source 14 raised " + std::to_string(reports.size()) +
                                                           " times, expected " + std::to_string(item.words.size()));
    for (size_t index = 0; index < reports.size() && index < item.words.size(); index++) {
      result.expect(reports[index].info == item.words[index], label + ": report " + std::to_string(index) +
                                                                  " carries " + hex(reports[index].info) +
                                                                  ", expected " + hex(item.words[index]));
      if (index > 0)
        result.expect(reports[index].cycle - reports[index - 1].cycle >= kWaitBound,
                      label + ": report " + std::to_string(index) + " came under the bound after the previous one");
    }
    uint32_t last = item.words.back();
    result.expect(((status >> 16) & 0xFFF) == (last & 0xFFF) && ((status >> 28) & 1u) == 1u,
                  label + ": ST_STATUS reads " + hex(status));
    result.expect(harness.irq_fault(), label + ": source 14 took no interrupt");
    result.expect(!harness.fail_safe_seen() && harness.restores().empty(), label + ": a reaction other than the interrupt");
    result.expect(!harness.assertion_failed(), label + ": design assertion failed");
  }
}

// ----------------------------------------------------------------------------
// Reset of the whole block
// ----------------------------------------------------------------------------
void triple_rst_mid_traffic(const std::string& dir, TestResult& result) {
  for (uint64_t at : {400u, 777u}) {
    Scenario scenario{"at" + std::to_string(at), base_config(dir, "ldst", 26)};
    scenario.config.system.read_min = 8;
    scenario.config.system.read_max = 32;
    scenario.config.system.write_max = 32;
    scenario.restores = 0;
    scenario.prepare = [at](KslTripleHarness& harness) { harness.schedule_reset(at, 3); };
    scenario.verify = [](KslTripleHarness& harness, TestResult& part) {
      const auto& reads = harness.captured_reads();
      part.expect(harness.reset_release_cycle() != 0, "the rst_n pulse was not applied");
      part.expect(!reads.empty() && reads[0].setup_cycle == harness.reset_release_cycle() && !reads[0].slverr &&
                      reads[0].data == ksl_reg::ID_VALUE,
                  "APB read of ID in the first cycle after reset failed");
      for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
      for (int index = 0; index < COPIES; index++)
        part.expect(harness.resets_seen(index) == 0, "core " + std::to_string(index) + " reset by a restore");
    };
    run_scenario(dir, result, scenario);
  }
}

void triple_rst_first_cycle(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint64_t at;
    bool traffic;
  } cases[] = {{"alone", 40, false}, {"mid_traffic", 700, true}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "ldst", 45)};
    scenario.config.system.read_min = 4;
    scenario.config.system.read_max = 32;
    scenario.config.system.write_max = 32;
    scenario.config.park_cores = !item.traffic;
    scenario.config.watchdog = item.at + 1500;
    scenario.complete = false;

    constexpr uint32_t PROBE_ADDRESS = ksl::RAM_BASE + 0x40;
    constexpr uint8_t DATA_ID = 1, FETCH_ID = 2, FETCH_BEATS = 4;
    struct Probe {
      bool data_pending[3] = {true, true, true}, fetch_pending[3] = {true, true, true};
      uint64_t data_accepted[3] = {0, 0, 0}, fetch_accepted[3] = {0, 0, 0};
      std::vector<ResponseBeat> data[3], fetch[3];
    };
    auto probe = std::make_shared<Probe>();
    uint64_t at = item.at;
    scenario.prepare = [probe, at](KslTripleHarness& harness) {
      harness.schedule_reset(at, 3);
      // Core k leaves reset k cycles after core 0 and presents both reads from its first cycle
      auto start = [](KslTripleHarness& h, int core) {
        uint64_t release = h.reset_release_cycle();
        return release && h.cycle() >= release + static_cast<uint64_t>(core);
      };
      harness.drive_override = [probe, start](KslTripleHarness& h, int core, CoreOutputs& out) {
        if (!h.reset_release_cycle()) return;
        h.park_cores(true);
        out = CoreOutputs();
        out.rready = out.irready = out.bready = true;
        if (!start(h, core)) return;
        if (probe->data_pending[core]) present_read(out, DATA_ID, PROBE_ADDRESS);
        if (probe->fetch_pending[core]) present_fetch(out, FETCH_ID, ksl::RESET_PC, FETCH_BEATS);
      };
      harness.on_inputs = [probe, start](KslTripleHarness& h, const CoreInputs* in) {
        for (int core = 0; core < COPIES; core++) {
          if (!start(h, core)) continue;
          if (probe->data_pending[core] && in[core].arready) {
            probe->data_pending[core] = false;
            probe->data_accepted[core] = h.cycle();
          }
          if (probe->fetch_pending[core] && in[core].iarready) {
            probe->fetch_pending[core] = false;
            probe->fetch_accepted[core] = h.cycle();
          }
          if (in[core].rvalid)
            probe->data[core].push_back({h.cycle(), in[core].rid, in[core].rresp, in[core].rdata, in[core].rlast});
          if (in[core].irvalid)
            probe->fetch[core].push_back({h.cycle(), in[core].irid, in[core].irresp, in[core].irdata, in[core].irlast});
        }
      };
    };
    scenario.verify = [probe](KslTripleHarness& harness, TestResult& part) {
      uint64_t release = harness.reset_release_cycle();
      part.expect(release != 0, "the rst_n pulse was not applied");
      const auto& reads = harness.captured_reads();
      part.expect(!reads.empty() && reads[0].setup_cycle == release && !reads[0].slverr &&
                      reads[0].data == ksl_reg::ID_VALUE,
                  "APB read of ID did not start and complete from the first cycle after rst_n");
      uint32_t data_word = ksl::read_image_word(harness.trace().image, PROBE_ADDRESS);
      for (int core = 0; core < COPIES; core++) {
        std::string name = "core " + std::to_string(core) + " ";
        uint64_t first = release + static_cast<uint64_t>(core);
        std::printf("NOTE %s: %sdata AR presented in cycle %llu, accepted in %llu; fetch AR accepted in %llu\n",
                    part.name.c_str(), name.c_str(), static_cast<unsigned long long>(first),
                    static_cast<unsigned long long>(probe->data_accepted[core]),
                    static_cast<unsigned long long>(probe->fetch_accepted[core]));
        part.expect(probe->data_accepted[core] >= first, name + "data read presented from its first cycle never accepted");
        part.expect(probe->fetch_accepted[core] >= first, name + "fetch presented from its first cycle never accepted");
        expect_read_answer(part, name, probe->data[core], DATA_ID, data_word);
        expect_fetch_answer(part, name, probe->fetch[core], FETCH_ID, FETCH_BEATS, harness.trace().image);
      }
      // Copy k sees every response k cycles after core 0
      for (int core = 1; core < COPIES; core++) {
        for (size_t index = 0; index < probe->data[core].size() && index < probe->data[0].size(); index++)
          part.expect(probe->data[core][index].cycle == probe->data[0][index].cycle + static_cast<uint64_t>(core),
                      "core " + std::to_string(core) + "'s read answer is not " + std::to_string(core) +
                          " cycles after core 0's");
        for (size_t index = 0; index < probe->fetch[core].size() && index < probe->fetch[0].size(); index++)
          part.expect(probe->fetch[core][index].cycle == probe->fetch[0][index].cycle + static_cast<uint64_t>(core),
                      "core " + std::to_string(core) + "'s fetch beat is not " + std::to_string(core) +
                          " cycles after core 0's");
      }
      for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Runner
// ----------------------------------------------------------------------------
void scan_measurement(const char* line, Measures& worst) {
  char test[256];
  int cycles = 0;
  if (std::sscanf(line, "MEASURE %255s restore_time %d cycles", test, &cycles) == 2)
    worst.restore = std::max(worst.restore, cycles);
  if (std::sscanf(line, "MEASURE %255s disagreement_report_latency %d cycles", test, &cycles) == 2)
    worst.report = std::max(worst.report, cycles);
}

bool run_isolated(const TripleTestCase& test, const std::string& program_dir, int wall_seconds, Measures& worst) {
  std::fflush(stdout);
  int pipe_ends[2];
  if (pipe(pipe_ends) != 0) {
    std::printf("FAIL %s (no pipe)\n", test.name);
    return false;
  }
  pid_t child = fork();
  if (child == 0) {
    close(pipe_ends[0]);
    dup2(pipe_ends[1], STDOUT_FILENO);
    close(pipe_ends[1]);
    alarm(static_cast<unsigned>(wall_seconds));
    TestResult result;
    result.name = test.name;
    try {
      test.body(program_dir, result);
    } catch (const std::exception& caught) {
      result.failures.push_back(std::string("exception: ") + caught.what());
    }
    for (const auto& text : ResponseMonitor::run_violations()) result.failures.push_back("response channel: " + text);
    for (const auto& note : result.notes) std::printf("NOTE %s: %s\n", test.name, note.c_str());
    for (const auto& failure : result.failures) std::printf("  %s: %s\n", test.name, failure.c_str());
    std::printf("%s %s\n", result.pass() ? "PASS" : "FAIL", test.name);
    std::fflush(stdout);
    _exit(result.pass() ? 0 : 1);
  }
  close(pipe_ends[1]);
  FILE* output = fdopen(pipe_ends[0], "r");
  char line[4096];
  while (output && std::fgets(line, sizeof line, output)) {
    std::fputs(line, stdout);
    scan_measurement(line, worst);
  }
  if (output) std::fclose(output);
  int status = 0;
  if (child < 0 || waitpid(child, &status, 0) < 0) {
    std::printf("FAIL %s (not started)\n", test.name);
    return false;
  }
  if (WIFSIGNALED(status)) {
    std::printf("FAIL %s (ended by signal %d)\n", test.name, WTERMSIG(status));
    return false;
  }
  return WIFEXITED(status) && WEXITSTATUS(status) == 0;
}

}  // namespace

const std::vector<TripleTestCase>& triple_tests() {
  static std::vector<TripleTestCase> tests = {
      {"triple_smoke", triple_smoke},
      {"triple_upset_copy0", triple_upset_copy0},
      {"triple_upset_copy1", triple_upset_copy1},
      {"triple_upset_copy2", triple_upset_copy2},
      {"triple_upset_at_irq_entry", triple_upset_at_irq_entry},
      {"triple_upset_at_program_end", triple_upset_at_program_end},
      {"triple_upset_stray_response", triple_upset_stray_response},
      {"triple_late_device_read", triple_late_device_read},
      {"triple_disagree_during_restore", triple_disagree_during_restore},
      {"triple_no_majority", triple_no_majority},
      {"triple_three_restores", triple_three_restores},
      {"triple_restore_timeout", triple_restore_timeout},
      {"triple_drain_timeout", triple_drain_timeout},
      {"triple_halt_timeout", triple_halt_timeout},
      {"triple_restore_ecc", triple_restore_ecc},
      {"triple_window_restarts", triple_window_restarts},
      {"triple_window_spacing", triple_window_spacing},
      {"triple_drain_step_timeout", triple_drain_step_timeout},
      {"triple_escalate_posted_response", triple_escalate_posted_response},
      {"triple_drain_tmo_posted_response", triple_drain_tmo_posted_response},
      {"triple_core_reset_mid_traffic", triple_core_reset_mid_traffic},
      {"triple_inj_cmp", triple_inj_cmp},
      {"triple_selftest_wait_bound", triple_selftest_wait_bound},
      {"triple_rst_mid_traffic", triple_rst_mid_traffic},
      {"triple_rst_first_cycle", triple_rst_first_cycle},
  };
  static bool joined = false;
  if (!joined) {
    tests.insert(tests.end(), triple_port_tests().begin(), triple_port_tests().end());
    tests.insert(tests.end(), triple_error_tests().begin(), triple_error_tests().end());
    tests.insert(tests.end(), triple_config_tests().begin(), triple_config_tests().end());
    tests.insert(tests.end(), triple_majority_tests().begin(), triple_majority_tests().end());
    tests.insert(tests.end(), triple_escalate_tests().begin(), triple_escalate_tests().end());
    tests.insert(tests.end(), triple_resume_tests().begin(), triple_resume_tests().end());
    joined = true;
  }
  return tests;
}

int main(int argc, char** argv) {
  std::string program_dir = "progs";
  std::string list_file;
  std::vector<std::string> names;
  int wall_seconds = 600;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("--progs=", 0) == 0) program_dir = arg.substr(8);
    else if (arg.rfind("--list=", 0) == 0) list_file = arg.substr(7);
    else if (arg.rfind("--wall=", 0) == 0) wall_seconds = std::atoi(arg.c_str() + 7);
    else if (arg == "--names") {
      for (const auto& test : triple_tests()) std::printf("%s\n", test.name);
      return 0;
    } else if (arg.rfind("+verilator+seed+", 0) == 0) {
      KslTripleHarness::set_run_seed(static_cast<uint32_t>(std::strtoul(arg.c_str() + 16, nullptr, 10)));
    } else if (arg[0] != '+') {
      names.push_back(arg);
    }
  }
  Verilated::commandArgs(argc, argv);

  if (!list_file.empty()) {
    std::ifstream file(list_file);
    if (!file) {
      std::printf("FAIL test list %s cannot be read\n0 passed, 1 failed\n", list_file.c_str());
      return 1;
    }
    std::string line;
    while (std::getline(file, line)) {
      size_t hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      line.erase(0, line.find_first_not_of(" \t"));
      line.erase(line.find_last_not_of(" \t\r") + 1);
      if (!line.empty()) names.push_back(line);
    }
  }
  if (names.empty())
    for (const auto& test : triple_tests()) names.push_back(test.name);

  int passed = 0, failed = 0;
  Measures worst;
  for (const auto& name : names) {
    const TripleTestCase* found = nullptr;
    for (const auto& test : triple_tests())
      if (name == test.name) found = &test;
    if (!found) {
      std::printf("FAIL %s (no such test)\n", name.c_str());
      failed++;
      continue;
    }
    if (run_isolated(*found, program_dir, wall_seconds, worst)) passed++;
    else failed++;
  }
  if (worst.restore >= 0) std::printf("MEASURE triple restore time worst: %d cycles\n", worst.restore);
  if (worst.report >= 0) std::printf("MEASURE triple disagreement report latency worst: %d cycles\n", worst.report);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
