// ============================================================================
// ksl_tests.cc : directed top-level tests
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_probe.h"

namespace {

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

using Prepare = std::function<void(KslHarness&)>;
using Verify = std::function<void(KslHarness&, TestResult&)>;

struct Scenario {
  Scenario(std::string name, HarnessConfig settings) : label(std::move(name)), config(std::move(settings)) {}

  std::string label;
  HarnessConfig config;
  Prepare prepare;
  Verify verify;
  bool complete = true;
  int rollbacks = -1;     // expected count from the specification, -1 when free
  int events = -1;        // mismatch events; one per rollback unless set
};

uint32_t symbol(KslHarness& harness, const char* name) {
  if (!harness.trace().has_symbol(name)) throw std::runtime_error(std::string("symbol missing: ") + name);
  return harness.trace().symbol(name);
}

// Pc of the record a number of records after (or before) the first execution of a label
uint32_t pc_after(KslHarness& harness, const char* name, int records) {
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

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& result) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value)) result.failures.push_back("APB read of register " + std::to_string(address) + " answered PSLVERR");
  return value;
}

void run_scenario(const std::string& dir, TestResult& result, Scenario scenario) {
  scenario.config.program_dir = dir;
  KslHarness harness(scenario.config);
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
  harness.check_timing(part);
  harness.report_measurements(part.name);

  if (scenario.rollbacks >= 0) {
    uint32_t status = read_register(harness, ksl_reg::RB_STATUS, part);
    part.expect(static_cast<int>(status & 0xFFFF) == scenario.rollbacks,
                "RB_STATUS counts " + std::to_string(status & 0xFFFF) + " rollbacks, expected " +
                    std::to_string(scenario.rollbacks));
    part.expect(static_cast<int>(harness.rollbacks().size()) >= (scenario.rollbacks ? 1 : 0) &&
                    static_cast<int>(harness.rollbacks().size()) <= scenario.rollbacks,
                "rollback_busy rose " + std::to_string(harness.rollbacks().size()) + " times for " +
                    std::to_string(scenario.rollbacks) + " rollbacks");
    if (scenario.rollbacks > 0) {
      part.expect(!harness.core(0).rewinds().empty(), "core 0 never resumed at a restored pc");
      part.expect(!harness.core(1).rewinds().empty(), "core 1 never resumed at a restored pc");
    }
  }
  int events = scenario.events >= 0 ? scenario.events : scenario.rollbacks;
  if (events >= 0) {
    // One fault is one event: later differences are absorbed until both cores are held
    uint32_t status = read_register(harness, ksl_reg::MM_STATUS, part);
    part.expect(static_cast<int>(status >> 16) == events, "MM_STATUS counts " + std::to_string(status >> 16) +
                                                             " mismatch events, expected " + std::to_string(events));
    part.expect(static_cast<int>(harness.mismatches().size()) == events,
                "mismatch_valid pulsed in " + std::to_string(harness.mismatches().size()) + " cycles, expected " +
                    std::to_string(events));
  }
  if (scenario.complete && harness.fail_safe_seen()) {
    uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
    uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
    uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
    char text[128];
    std::snprintf(text, sizeof text, "fail-safe entered (FF_SOURCE 0x%08x, FF_INFO 0x%08x, SRC_INT 0x%08x)", source,
                  info, sticky);
    part.failures.push_back(text);
  }
  if (scenario.verify) scenario.verify(harness, part);

  std::printf("NOTE %s: %llu cycles, %llu records, %zu mismatch events, %zu rollbacks\n", part.name.c_str(),
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(harness.core(0).retired()),
              harness.mismatches().size(), harness.rollbacks().size());
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

LatencyRule slow_range(uint32_t low, uint32_t high, int read, int write) {
  LatencyRule rule;
  rule.range = {low, high};
  rule.read_min = rule.read_max = read;
  rule.write_min = rule.write_max = write;
  return rule;
}

const AddressRange RAM_RANGE{ksl::RAM_BASE, ksl::RAM_BASE + ksl::RAM_SIZE};
// Stand-ins that keep up to four data requests and four fetch bursts outstanding
void pipeline(CoreConfig& core, int lookahead) {
  core.data_depth = 4;
  core.lookahead = lookahead;
  core.buffer_words = 2 * lookahead;
}

// Entries of the I/O log given by the specification
const int LOG_DEPTH = 5;

void report_occupancy(const std::string& name, const KslHarness& harness) {
  std::printf("OCCUPANCY %s hold buffer %d of 4, I/O log %d of %d, core 0 data requests %d of 4, fetch bursts %d of 4 "
              "(%llu OCC_STATUS reads)\n",
              name.c_str(), harness.max_hold_occupancy(), harness.max_log_occupancy(), LOG_DEPTH,
              harness.core(0).max_data_in_flight(), harness.core(0).max_fetch_in_flight(),
              static_cast<unsigned long long>(harness.occupancy_reads()));
}
const AddressRange DEVICE_RANGE{ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE};

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void top_smoke(const std::string& dir, TestResult& result) {
  for (const char* program : {"arith", "ldst", "device", "trap", "irq", "smc"}) {
    Scenario scenario{program, base_config(dir, program, 1)};
    scenario.rollbacks = 0;
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      part.expect(harness.mismatches().empty(), "mismatch event without a fault");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_r1_doorbell(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {2u, 3u, 4u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "device", seed)};
    scenario.config.system.latency_rules = {slow_range(RAM_RANGE.low, RAM_RANGE.high, 4, 32),
                                            slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 1, 1)};
    scenario.config.core.rotate_data_ids = true;
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.rollbacks = 0;
    auto doorbell_shown = std::make_shared<uint64_t>(0);
    scenario.prepare = [doorbell_shown](KslHarness& harness) {
      harness.on_cycle = [doorbell_shown](KslHarness& h) {
        const CoreOutputs& out = h.core(0).outputs();
        if (!*doorbell_shown && out.awvalid && out.awaddr == ksl_dev::BASE + ksl_dev::DOORBELL)
          *doorbell_shown = h.cycle();
      };
    };
    auto descriptor_done = [](KslHarness& harness) {
      // Response cycle of the last descriptor write before the first doorbell
      uint32_t descriptor = harness.trace().symbol("descriptor");
      uint64_t done = 0;
      for (const auto& access : harness.system().data_log) {
        if (access.write && access.addr == ksl_dev::BASE + ksl_dev::DOORBELL) break;
        if (access.write && access.addr >= descriptor && access.addr < descriptor + 16) done = access.resp_cycle;
      }
      return done;
    };
    scenario.verify = [doorbell_shown, descriptor_done](KslHarness& harness, TestResult& part) {
      // Two writes to one descriptor word with different IDs reach memory in program order
      uint32_t descriptor = harness.trace().symbol("descriptor");
      std::vector<uint32_t> order;
      for (const auto& access : harness.system().data_log)
        if (access.write && access.addr == descriptor) order.push_back(access.data);
      part.expect(order.size() == 3 && order[1] == 0xE0000001u && order[2] == 0xE0000011u,
                  "same-address writes reached memory out of program order");
      int doorbells = 0;
      for (const auto& access : harness.system().device_log)
        if (access.write && access.address == ksl_dev::BASE + ksl_dev::DOORBELL) doorbells++;
      part.expect(doorbells == 2, "doorbell writes seen " + std::to_string(doorbells) + ", expected 2");
      part.expect(*doorbell_shown && *doorbell_shown < descriptor_done(harness),
                  "core 0 presented the doorbell only after the descriptor writes completed; case not exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_r5_mstatus_irq_rollback(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "irq", 5)};
  scenario.rollbacks = 1;
  scenario.prepare = [](KslHarness& harness) {
    // Fault on a register result inside the first interrupt handler
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 3, pc_after(harness, "trap_entry", 2), 0));
  };
  scenario.verify = [](KslHarness& harness, TestResult& part) {
    int interrupts = 0;
    for (int index = 0; index < static_cast<int>(harness.trace().entries.size()); index++)
      if (harness.trace().entries[index].kind == TraceEntry::INTERRUPT) interrupts++;
    part.expect(interrupts == 3, "the Spike run took " + std::to_string(interrupts) + " interrupts, the program makes 3");
  };
  run_scenario(dir, result, scenario);
}

void top_r6_store_commit(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {6u, 7u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "device", seed)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 32, 32)};
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.rollbacks = 1;

    // The last of five device stores waits behind the full hold buffer and retires before the system answers it
    struct Watch {
      int presentations = 0;
      bool presenting = false;
      uint64_t shown = 0, accepted = 0, retired = 0;
    };
    auto watch = std::make_shared<Watch>();
    scenario.prepare = [watch](KslHarness& harness) {
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 0, symbol(harness, "pileup_mismatch")));
      uint32_t store = symbol(harness, "pileup_last_store");
      harness.on_cycle = [watch, store](KslHarness& h) {
        const CoreOutputs& out = h.core(0).outputs();
        bool presenting = out.awvalid && out.awaddr == ksl_dev::BASE + ksl_dev::SCRATCH;
        if (presenting && !watch->presenting && ++watch->presentations == 2) watch->shown = h.cycle();
        if (!presenting && watch->presenting && watch->presentations == 2 && !watch->accepted) watch->accepted = h.cycle();
        watch->presenting = presenting;
        if (!watch->retired && out.retire_valid && out.retire_pc == store) watch->retired = h.cycle();
      };
    };
    scenario.verify = [watch](KslHarness& harness, TestResult& part) {
      uint64_t answered = 0;
      int seen = 0;
      for (const auto& access : harness.system().data_log)
        if (access.write && access.addr == ksl_dev::BASE + ksl_dev::SCRATCH && ++seen == 2) answered = access.resp_cycle;
      part.expect(watch->accepted >= watch->shown + 4,
                  "the last store did not wait for the hold buffer, so the full buffer case was not exercised");
      part.expect(watch->retired && watch->retired < answered,
                  "the last store did not retire before its system write response");
      part.expect(watch->retired >= watch->accepted, "the last store retired before its write was accepted");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_r7_replay_order(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {8u, 9u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "device", seed)};
    scenario.config.system.latency_rules = {slow_range(RAM_RANGE.low, RAM_RANGE.high, 32, 8),
                                            slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 2, 2)};
    scenario.config.core.rotate_data_ids = false;
    scenario.rollbacks = 1;
    scenario.prepare = [](KslHarness& harness) {
      // The device load's own pc differs, so the normal load before it stays uncommitted
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_PC, 2, symbol(harness, "replay_device_load")));
    };
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      int rewound_before = 0;
      uint32_t normal_load = harness.trace().symbol("replay_order");
      for (int position : harness.core(0).rewinds())
        if (harness.trace().entries[position].pc <= normal_load) rewound_before++;
      part.expect(rewound_before > 0, "rollback target was after the normal load, so the replay order was not exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_r8_multicycle(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 10)};
  scenario.rollbacks = 1;
  scenario.prepare = [](KslHarness& harness) {
    // A pc upset makes every later record and fetch differ
    harness.arm_upset(upset_at(1, UpsetTarget::PC, 5, pc_after(harness, "straight_line", 15)));
  };
  run_scenario(dir, result, scenario);
}

void top_r10_rollback_time(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    UpsetTarget target;
    int bit;
    int outstanding;   // legal fetches still owed by memory at detection
  } cases[] = {{"arlen", UpsetTarget::FETCH_ARLEN, 4, 3}, {"arsize", UpsetTarget::FETCH_ARSIZE, 0, 3},
               {"arlen_high", UpsetTarget::FETCH_ARLEN, 7, 3}, {"araddr", UpsetTarget::FETCH_ARADDR, 6, 4}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "arith", 11)};
    scenario.config.core.fetch_shape = CoreConfig::FETCH_INCR16;
    scenario.config.core.lookahead = 400;
    scenario.config.core.buffer_words = 512;
    scenario.config.core.ready_percent = 100;
    scenario.config.system.read_min = scenario.config.system.read_max = 32;
    scenario.config.system.write_min = scenario.config.system.write_max = 32;
    scenario.config.system.ready_percent = 100;
    scenario.config.system.valid_percent = 100;
    scenario.rollbacks = 1;
    UpsetTarget target = item.target;
    int bit = item.bit;
    auto busiest = std::make_shared<int>(0);
    auto armed = std::make_shared<bool>(false);
    scenario.prepare = [target, bit, busiest, armed](KslHarness& harness) {
      // The upset goes into the next fetch once memory owes four bursts
      harness.on_cycle = [target, bit, busiest, armed](KslHarness& h) {
        if (!*armed && h.cycle() > 100 && h.system().fetches_outstanding() == 4) {
          Upset upset;
          upset.core = 0;
          upset.target = target;
          upset.bit = bit;
          upset.cycle = h.cycle();
          h.arm_upset(upset);
          *armed = true;
        }
        if (h.mismatches().size() == 1 && h.mismatches().front().cycle + 1 == h.cycle())
          *busiest = h.system().fetches_outstanding();
      };
    };
    int needed = item.outstanding;
    scenario.verify = [busiest, needed](KslHarness&, TestResult& part) {
      part.expect(*busiest >= needed, "16-beat fetches outstanding on m_instr at the mismatch: " +
                                          std::to_string(*busiest) + ", the case needs " + std::to_string(needed));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_mm_during_restore(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "arith", 12)};
  scenario.rollbacks = 2;
  scenario.prepare = [](KslHarness& harness) {
    // First fault by compare injection, second on core 1's halt record during the restore
    harness.unlock();
    harness.apb_write_at_retire(pc_after(harness, "straight_line", 8), 0, ksl_reg::INJ_CMP, 0x80000000u | 38u);
    Upset halt;
    halt.core = 1;
    halt.target = UpsetTarget::HALT_PC;
    halt.bit = 3;
    halt.cycle = 0;
    harness.arm_upset(halt);
  };
  run_scenario(dir, result, scenario);
}

void top_fault_at_irq_entry(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    UpsetTarget target;
    int bit;
  } cases[] = {{"cause", UpsetTarget::RETIRE_CAUSE, 0}, {"pc", UpsetTarget::RETIRE_PC, 4}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "irq", 13)};
    scenario.rollbacks = 1;
    UpsetTarget target = item.target;
    int bit = item.bit;
    scenario.prepare = [target, bit](KslHarness& harness) {
      // The interrupt entry record carries the pc of irq_return; it is that pc's first record
      harness.arm_upset(upset_at(1, target, bit, symbol(harness, "irq_return"), 0));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_late_device_read(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "device", 14)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 32, 2)};
  scenario.rollbacks = 1;
  scenario.prepare = [](KslHarness& harness) {
    // Core 1's RREADY differs while the device read is out
    Upset upset = upset_at(1, UpsetTarget::DATA_RREADY, 0, symbol(harness, "late_read"), 0);
    upset.delay = 14;
    harness.arm_upset(upset);
  };
  scenario.verify = [](KslHarness& harness, TestResult& part) {
    if (harness.mismatches().empty()) return;
    uint64_t mismatch = harness.mismatches().front().cycle;
    bool late = false;
    for (const auto& access : harness.system().data_log)
      if (!access.write && DEVICE_RANGE.contains(access.addr) && access.cycle < mismatch && access.cycle + 32 > mismatch)
        late = true;
    part.expect(late, "no device read was outstanding at the mismatch, so the late response was not exercised");
  };
  run_scenario(dir, result, scenario);
}

void top_departure(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "device", 15)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 2, 2)};
  scenario.config.watchdog = 6000;
  scenario.complete = false;
  uint32_t departed = ksl_dev::BASE + ksl_dev::DB_SUM;
  scenario.prepare = [](KslHarness& harness) {
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_PC, 2, symbol(harness, "replay_device_load")));
    harness.on_cycle = [](KslHarness& h) {
      // After resume both copies read another register than the logged one
      for (int index = 0; index < 2; index++) {
        CoreStandIn& core = h.core(index);
        if (core.rewinds().size() == 1 && !core.departure.armed && core.departure.at_pc == 0) {
          core.departure.armed = true;
          core.departure.at_pc = h.trace().symbol("replay_device_load");
          core.departure.address_xor = ksl_dev::RX_FIFO ^ ksl_dev::DB_SUM;
        }
      }
    };
  };
  scenario.verify = [departed](KslHarness& harness, TestResult& part) {
    part.expect(harness.fail_safe_seen(), "fail-safe not entered after the departure");
    uint64_t detect = harness.rollbacks().empty() ? 0 : harness.rollbacks().front().detect;
    for (const auto& access : harness.system().device_log)
      part.expect(!(access.cycle > detect && access.address == departed && !access.write),
                  "departed read reached the device at cycle " + std::to_string(access.cycle));
    uint32_t sources = read_register(harness, ksl_reg::SRC_INT, part);
    part.expect((sources >> 2) & 1, "departure source (2) not set in SRC_INT");
    part.expect((sources >> 1) & 1, "escalation source (1) not set in SRC_INT");
    uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
    part.expect((status >> 1) & 1, "FAULT_STATUS does not show fail-safe");
    part.expect(harness.fail_safe() == 0, "fail_safe_o is not 00 at the end");
  };
  run_scenario(dir, result, scenario);
}

void top_ld_st_order(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {16u, 17u, 18u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "ldst", seed)};
    scenario.config.system.write_min = 8;
    scenario.config.system.write_max = 32;
    scenario.config.system.ready_percent = 40;
    scenario.config.core.split_write_percent = 60;
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.config.core.max_delay = 0;
    scenario.rollbacks = 0;
    auto together = std::make_shared<int>(0);
    scenario.prepare = [together](KslHarness& harness) {
      harness.on_cycle = [together](KslHarness& h) {
        const CoreOutputs& out = h.core(0).outputs();
        if (out.arvalid && (out.awvalid || out.wvalid)) (*together)++;
      };
    };
    scenario.verify = [together](KslHarness&, TestResult& part) {
      part.expect(*together > 0, "core 0 never presented a load while a store waited, so the case was not exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_store_pileup(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "device", 19)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 2, 32)};
  scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
  scenario.rollbacks = 1;
  scenario.prepare = [](KslHarness& harness) {
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 9, symbol(harness, "pileup_loop"), 20));
  };
  run_scenario(dir, result, scenario);
}

// A tight loop that fits the fetch buffer: the stand-ins fetch its words again
// to keep the fetch-ahead bound, and the shadow state's record queue
// never overflows (source 5).
void top_fetch_ahead(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    CoreConfig::FetchShape shape;
    int read_latency;
  } cases[] = {{"single", CoreConfig::FETCH_SINGLE, 1}, {"incr16", CoreConfig::FETCH_INCR16, 3},
               {"slow_memory", CoreConfig::FETCH_RANDOM, 14}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "device", 41)};
    scenario.config.core.lookahead = 16;
    scenario.config.core.buffer_words = 64;
    scenario.config.core.max_delay = 0;
    scenario.config.core.fetch_shape = item.shape;
    scenario.config.system.latency_rules = {slow_range(RAM_RANGE.low, RAM_RANGE.high, item.read_latency, 2)};
    scenario.rollbacks = 0;
    struct Loop {
      uint32_t low = 0, high = 0;
      uint64_t records = 0, first = 0, last = 0;
      std::vector<uint64_t> beats;   // cycles of core 0's accepted fetch beats
      uint64_t beats_inside() const {
        uint64_t count = 0;
        for (uint64_t cycle : beats) count += cycle >= first && cycle <= last;
        return count;
      }
    };
    auto loop = std::make_shared<Loop>();
    scenario.prepare = [loop](KslHarness& harness) {
      probe_events().clear();
      loop->low = symbol(harness, "pileup_loop");
      loop->high = symbol(harness, "store_pileup_end");
      harness.on_inputs = [loop](KslHarness& h, const CoreInputs* in) {
        const CoreOutputs& out = h.core(0).outputs();
        bool inside = out.retire_valid && !out.retire_trap && out.retire_pc >= loop->low && out.retire_pc < loop->high;
        if (inside) {
          if (!loop->records) loop->first = h.cycle();
          loop->last = h.cycle();
          loop->records++;
        }
        if (in[0].irvalid && out.irready) loop->beats.push_back(h.cycle());
      };
    };
    bool slow = item.read_latency > 4;
    scenario.verify = [loop, slow](KslHarness& harness, TestResult& part) {
      const CoreStandIn& core = harness.core(0);
      std::printf("NOTE %s: %llu loop records, %llu fetch beats in the loop, %llu refetches, %llu stalled cycles, "
                  "at most %d records after a beat\n",
                  part.name.c_str(), static_cast<unsigned long long>(loop->records),
                  static_cast<unsigned long long>(loop->beats_inside()), static_cast<unsigned long long>(core.refetches()),
                  static_cast<unsigned long long>(core.retire_stalls()), harness.contract(0).max_records_after_fetch());
      part.expect(loop->records >= 200, "the loop retired " + std::to_string(loop->records) + " records, expected 200");
      uint64_t beats = loop->beats_inside();
      part.expect((beats + 1) * ksl::RETIRE_AHEAD >= loop->records,
                  std::to_string(beats) + " fetch beats for " + std::to_string(loop->records) + " loop records");
      part.expect(core.refetches() > 0 && harness.core(1).refetches() > 0, "buffered loop words never fetched again");
      if (slow) {
        part.expect(core.retire_stalls() > 0, "no retire stalled at the bound although memory answers slowly");
        part.expect(harness.contract(0).max_records_after_fetch() == ksl::RETIRE_AHEAD,
                    "the bound was not reached, so the stall was not exercised");
      }
      for (const ProbeEvent& event : probe_events())
        if (event.kind == ProbeKind::Source && event.value == 5)
          part.failures.push_back("shadow write-queue overflow (source 5) in cycle " + std::to_string(event.cycle));
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect(sticky == 0, "SRC_INT reads " + std::to_string(sticky));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_fetch_device(const std::string& dir, TestResult& result) {
  for (int bit : {30, 17}) {
    Scenario scenario{"bit" + std::to_string(bit), base_config(dir, "arith", 20)};
    scenario.rollbacks = 1;
    scenario.prepare = [bit](KslHarness& harness) {
      harness.arm_upset(upset_at(0, UpsetTarget::FETCH_ARADDR, bit, symbol(harness, "straight_line")));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_fetch_after_store(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {21u, 22u, 23u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "smc", seed)};
    scenario.config.system.write_min = 24;
    scenario.config.system.write_max = 32;
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.config.core.max_delay = 0;
    scenario.rollbacks = 0;
    auto first_fetch = std::make_shared<uint64_t>(0);
    scenario.prepare = [first_fetch](KslHarness& harness) {
      uint32_t copy = symbol(harness, "code_copy");
      harness.on_cycle = [first_fetch, copy](KslHarness& h) {
        const CoreOutputs& out = h.core(0).outputs();
        uint32_t end = out.iaraddr + 4u * (out.iarlen + 1u);
        if (!*first_fetch && out.iarvalid && out.iaraddr < copy + 64 && end > copy) *first_fetch = h.cycle();
      };
    };
    scenario.verify = [first_fetch](KslHarness& harness, TestResult& part) {
      // The copied code must have been requested while one of its writes was still unanswered
      uint32_t copy = harness.trace().symbol("code_copy");
      bool pending = false;
      for (const auto& access : harness.system().data_log)
        if (access.write && access.addr >= copy && access.addr < copy + 64 && access.resp_cycle > *first_fetch)
          pending = true;
      part.expect(*first_fetch && pending, "the copied code was not fetched while its write was outstanding");
    };
    run_scenario(dir, result, scenario);
  }
}

// A store issued ahead of its retirement into the block of the code that runs next. A fetch of that block
// must not wait for the store's write, because the core may reach its fetch-ahead bound before the store.
void top_fetch_store_ahead(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    CoreConfig::FetchShape shape;
    uint32_t seed;
  } cases[] = {{"single", CoreConfig::FETCH_SINGLE, 51}, {"incr16", CoreConfig::FETCH_INCR16, 52},
               {"random", CoreConfig::FETCH_RANDOM, 53}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "fetch_store", item.seed)};
    scenario.config.core.lookahead = 16;
    scenario.config.core.buffer_words = 32;
    scenario.config.core.data_depth = 4;
    scenario.config.core.max_delay = 0;
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.config.core.fetch_shape = item.shape;
    scenario.config.watchdog = 20000;
    scenario.rollbacks = 0;
    struct Overlap {
      std::deque<uint32_t> stores;   // accepted by core 0 and not yet retired, oldest first
      uint64_t fetches = 0;          // core 0 fetches accepted while such a store overlaps them
    };
    auto overlap = std::make_shared<Overlap>();
    scenario.prepare = [overlap](KslHarness& harness) {
      harness.on_inputs = [overlap](KslHarness& h, const CoreInputs* in) {
        const CoreOutputs& out = h.core(0).outputs();
        // the gate's overlap test: the fetch's start block or the next one of its page
        if (out.iarvalid && in[0].iarready) {
          uint32_t block = out.iaraddr >> 6;
          for (uint32_t address : overlap->stores) {
            uint32_t store_block = address >> 6;
            bool next = store_block == block + 1 && (store_block >> 6) == (block >> 6);
            if (store_block == block || next) {
              overlap->fetches++;
              break;
            }
          }
        }
        bool store = out.retire_valid && !out.retire_trap && (out.retire_insn & 0x7Fu) == 0x23u;
        if (store && !overlap->stores.empty()) overlap->stores.pop_front();
        if (out.awvalid && in[0].awready) overlap->stores.push_back(out.awaddr);
      };
    };
    scenario.verify = [overlap](KslHarness&, TestResult& part) {
      std::printf("NOTE %llu fetches accepted over a store that had not retired\n",
                  static_cast<unsigned long long>(overlap->fetches));
      part.expect(overlap->fetches > 0, "no fetch was accepted over a store that had not retired");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_wfi_rollback(const std::string& dir, TestResult& result) {
  // The WFI's own record differs (its pc compares equal), or the device load after a checked WFI differs
  const struct {
    const char* label;
    int offset;
    UpsetTarget target;
  } cases[] = {{"at_wfi", 0, UpsetTarget::RETIRE_INSN}, {"after_wfi", 1, UpsetTarget::RETIRE_PC}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "irq", 24)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 16, 2)};
    scenario.config.watchdog = 40000;
    scenario.rollbacks = 1;
    int offset = item.offset;
    UpsetTarget target = item.target;
    scenario.prepare = [offset, target](KslHarness& harness) {
      harness.arm_upset(upset_at(1, target, 3, pc_after(harness, "wfi_point", offset)));
    };
    scenario.verify = [offset](KslHarness& harness, TestResult& part) {
      // A differing WFI record also leaves the record before it uncommitted, because that commit needs the
      // WFI's pc. A checked WFI commits at once with pc+4 as its next pc.
      uint32_t expected = pc_after(harness, "wfi_point", offset ? 1 : -1);
      const auto& rewinds = harness.core(0).rewinds();
      part.expect(!rewinds.empty() && harness.trace().entries[rewinds.front()].pc == expected,
                  "core 0 did not resume at the " + std::string(offset ? "load after the WFI" : "record before the WFI"));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_load_err_seq(const std::string& dir, TestResult& result) {
  for (int occurrence : {0, 2}) {
    Scenario scenario{"poll" + std::to_string(occurrence), base_config(dir, "trap", 25)};
    scenario.rollbacks = 1;
    scenario.prepare = [occurrence](KslHarness& harness) {
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 1, pc_after(harness, "load_error_poll", 1), occurrence));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_rst_mid_traffic(const std::string& dir, TestResult& result) {
  for (uint64_t at : {400u, 777u}) {
    Scenario scenario{"at" + std::to_string(at), base_config(dir, "ldst", 26)};
    scenario.config.system.read_min = 8;
    scenario.config.system.read_max = 32;
    scenario.config.system.write_max = 32;
    scenario.prepare = [at](KslHarness& harness) { harness.schedule_reset(at, 3); };
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      const auto& reads = harness.captured_reads();
      part.expect(!reads.empty(), "no APB access after the reset");
      if (!reads.empty()) {
        part.expect(reads[0].setup_cycle == harness.reset_release_cycle(),
                    "APB access did not start in the first cycle after reset");
        part.expect(!reads[0].slverr && reads[0].data == ksl_reg::ID_VALUE, "ID read in the first cycle after reset failed");
      }
      part.expect(harness.reset_release_cycle() != 0, "the rst_n pulse was not applied");
      for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    };
    run_scenario(dir, result, scenario);
  }
}

void top_core_reset_mid_traffic(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {27u, 28u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "ldst", seed)};
    scenario.config.system.read_min = 8;
    scenario.config.system.read_max = 32;
    scenario.config.system.write_min = 8;
    scenario.config.system.write_max = 32;
    scenario.config.system.ready_percent = 60;
    scenario.rollbacks = 1;
    auto first_access = std::make_shared<int64_t>(-1);
    auto resume_cycle = std::make_shared<int64_t>(-1);
    scenario.prepare = [first_access, resume_cycle](KslHarness& harness) {
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 2, pc_after(harness, "ld_st_order", 4)));
      harness.on_cycle = [first_access, resume_cycle](KslHarness& h) {
        // The core's outputs for the next cycle are visible here
        if (*resume_cycle < 0 && !h.rollbacks().empty() && h.rollbacks().front().resume)
          *resume_cycle = static_cast<int64_t>(h.rollbacks().front().resume);
        if (*resume_cycle >= 0 && *first_access < 0 && h.core(0).outputs().iarvalid)
          *first_access = static_cast<int64_t>(h.cycle());
      };
    };
    scenario.verify = [first_access, resume_cycle](KslHarness& harness, TestResult& part) {
      part.expect(harness.resets_seen(0) == 1 && harness.resets_seen(1) == 1, "core resets seen " +
                  std::to_string(harness.resets_seen(0)) + "/" + std::to_string(harness.resets_seen(1)) + ", expected 1/1");
      part.expect(*first_access >= 0 && *first_access == *resume_cycle + 1,
                  "core 0's first fetch after resume was not presented in the first cycle after it");
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Protocol model counterexamples
// ----------------------------------------------------------------------------
void top_model_answer_order(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {30u, 31u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "protocol", seed)};
    scenario.config.core.rotate_data_ids = false;
    scenario.config.planted_breaks = {"presented a data read of length 1 and size 3"};
    scenario.rollbacks = 0;

    // Answers toward core 0 from the error load onwards, and how long the first one waited for RREADY
    struct Watch {
      uint64_t presented = 0;
      int waited = 0;
      std::vector<std::pair<uint8_t, uint8_t>> answers;   // ID and response
    };
    auto watch = std::make_shared<Watch>();
    scenario.prepare = [watch](KslHarness& harness) {
      // Both copies agree on an 8-byte read, an illegal shape, and keep RREADY low after it
      uint32_t load = symbol(harness, "order_error_load");
      for (int index = 0; index < 2; index++) harness.core(index).reshape = {true, load, 3, 12};
      harness.answer_inside(load);
      harness.on_cycle = [watch](KslHarness& h) {
        Vksl_dual_top* top = h.dut();
        const CoreOutputs& out = h.core(0).outputs();
        if (!watch->presented && out.arvalid && out.arsize == 3) watch->presented = h.cycle();
        if (!watch->presented || watch->answers.size() >= 2 || !top->s_c0_data_rvalid) return;
        if (!out.rready && watch->answers.empty()) watch->waited++;
        if (out.rready) watch->answers.push_back({top->s_c0_data_rid, top->s_c0_data_rresp});
      };
    };
    scenario.verify = [watch](KslHarness& harness, TestResult& part) {
      part.expect(watch->presented != 0, "core 0 never presented the reshaped load");
      part.expect(watch->waited > 0, "the local answer never waited for RREADY, so the case was not exercised");
      part.expect(watch->answers.size() == 2, "fewer than two read answers reached core 0 after the error load");
      if (watch->answers.size() == 2) {
        part.expect(watch->answers[0].first == 0 && watch->answers[0].second == 2,
                    "first answer after the error load is not SLVERR with ID 0");
        part.expect(watch->answers[1].first == 0 && watch->answers[1].second == 0,
                    "the younger ID 0 load was not answered OKAY after the error");
      }
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect(sticky == (1u << 8), "SRC_INT " + std::to_string(sticky) + ", expected the protocol source (8) only");
      uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
      uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
      part.expect(source == 0x80000008u, "FF_SOURCE does not hold the protocol source");
      part.expect(info == ksl_dev::BASE + ksl_dev::ERROR_FIRST, "FF_INFO does not hold the request address");
      part.expect(harness.irq_fault(), "irq_fault_o low although the protocol source reacts with an interrupt");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_model_store_after_load(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {32u, 33u, 34u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "protocol", seed)};
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.config.core.max_delay = 0;
    scenario.rollbacks = 1;
    auto store_shown = std::make_shared<uint64_t>(0);
    scenario.prepare = [store_shown](KslHarness& harness) {
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 4, symbol(harness, "store_after_load")));
      uint32_t word = symbol(harness, "slots") + 8;

      // Memory keeps the load's answer until core 0 shows the store, so the load's record, which differs,
      // cannot be compared before it. The hold ends 256 cycles after the load is sent otherwise, which fails
      // the test below.
      harness.system().held_reads = {{word, word + 4}};
      auto load_sent = std::make_shared<uint64_t>(0);
      harness.on_cycle = [store_shown, word, load_sent](KslHarness& h) {
        Vksl_dual_top* top = h.dut();
        if (!*load_sent && top->m_data_arvalid && top->m_data_araddr == word) *load_sent = h.cycle();
        const CoreOutputs& out = h.core(0).outputs();
        if (!*store_shown && out.awvalid && out.awaddr == word) *store_shown = h.cycle();
        bool late = *load_sent && h.cycle() > *load_sent + 256;
        if ((*store_shown || late) && !h.system().held_reads.empty()) h.system().held_reads.clear();
      };
    };
    scenario.verify = [store_shown](KslHarness& harness, TestResult& part) {
      uint32_t word = harness.trace().symbol("slots") + 8;
      int writes = 0;
      for (const auto& access : harness.system().data_log)
        if (access.write && access.addr == word) writes++;
      part.expect(writes == 1, "the store to the loaded word reached memory " + std::to_string(writes) + " times");
      part.expect(!harness.mismatches().empty() && *store_shown && *store_shown < harness.mismatches().front().cycle,
                  "the store was not presented before the mismatch, so the case was not exercised");
      if (!harness.mismatches().empty())
        std::printf("NOTE %s: store presented at cycle %llu, mismatch at cycle %llu\n", part.name.c_str(),
                    static_cast<unsigned long long>(*store_shown),
                    static_cast<unsigned long long>(harness.mismatches().front().cycle));
      // The record before the load is confirmed by the differing record, so it may be restored as well
      const auto& rewinds = harness.core(0).rewinds();
      uint32_t load = harness.trace().symbol("store_after_load");
      part.expect(!rewinds.empty() && harness.trace().entries[rewinds.front()].pc <= load &&
                      harness.trace().entries[rewinds.front()].pc >= pc_after(harness, "store_after_load", -1),
                  "core 0 did not resume at the load or the record before it");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_model_replay_store(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {35u, 36u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "protocol", seed)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 4, 24)};
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.config.core.split_write_percent = 100;
    scenario.config.core.fetch_shape = CoreConfig::FETCH_SINGLE;
    scenario.rollbacks = 1;
    auto shown = std::make_shared<int>(0);
    auto released = std::make_shared<uint64_t>(0);
    scenario.prepare = [shown, released](KslHarness& harness) {
      // The record after the store differs, so the released store stays uncommitted and is logged
      uint32_t next = symbol(harness, "replay_store_next");
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_PC, 2, next));

      // Memory keeps the word that ends the next instruction, which the store does not share, until the
      // store has been released. The store's release waits for older writes, so the mismatch could otherwise
      // come first.
      uint32_t word = (next + 3) & ~3u;
      harness.system().held_fetches = {{word, word + 4}};
      auto last = std::make_shared<bool>(false);
      auto first_shown = std::make_shared<uint64_t>(0);
      harness.on_cycle = [shown, last, released, first_shown](KslHarness& h) {
        Vksl_dual_top* top = h.dut();
        if (!*released && top->m_data_awvalid && top->m_data_awaddr == ksl_dev::BASE + ksl_dev::TX_FIFO)
          *released = h.cycle();
        const CoreOutputs& out = h.core(0).outputs();
        bool presenting = (out.awvalid && out.awaddr == ksl_dev::BASE + ksl_dev::TX_FIFO) ||
                          (out.wvalid && out.wdata == 0x5A5A0001u);
        if (presenting && !*last) (*shown)++;
        if (presenting && !*first_shown) *first_shown = h.cycle();
        *last = presenting;

        // The hold ends at the release, or 256 cycles after the store is shown, which fails the test below
        bool late = *first_shown && h.cycle() > *first_shown + 256;
        if ((*released || late) && !h.system().held_fetches.empty()) h.system().held_fetches.clear();
      };
    };
    scenario.verify = [shown, released](KslHarness& harness, TestResult& part) {
      int writes = 0;
      for (const auto& access : harness.system().data_log)
        if (access.write && access.addr == ksl_dev::BASE + ksl_dev::TX_FIFO && access.data == 0x5A5A0001u) writes++;
      part.expect(writes == 1, "the logged store reached the device " + std::to_string(writes) + " times");
      part.expect(!harness.mismatches().empty() && *released && *released < harness.mismatches().front().cycle,
                  "the store's release did not start before the mismatch, so it was never logged");
      part.expect(*shown >= 2, "core 0 did not present the store again after the rollback");
      const auto& rewinds = harness.core(0).rewinds();
      part.expect(!rewinds.empty() && harness.trace().entries[rewinds.front()].pc == harness.trace().symbol("replay_store"),
                  "core 0 did not resume at the logged store");
      if (!harness.mismatches().empty())
        std::printf("NOTE %s: store released at cycle %llu, mismatch at cycle %llu\n", part.name.c_str(),
                    static_cast<unsigned long long>(*released),
                    static_cast<unsigned long long>(harness.mismatches().front().cycle));
    };
    run_scenario(dir, result, scenario);
  }
}

void top_model_replay_upset(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {37u, 38u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "protocol", seed)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 8, 8)};
    // Window 1 makes the upset address normal memory
    scenario.config.setup_writes = {{ksl_reg::WIN_BASE0 + 8, 0xC0000001u}, {ksl_reg::WIN_MASK0 + 8, 0xFFFFF000u}};
    scenario.rollbacks = 2;
    scenario.prepare = [](KslHarness& harness) {
      uint32_t load = symbol(harness, "replay_upset_load");
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_PC, 2, symbol(harness, "replay_upset_next")));
      auto armed = std::make_shared<bool>(false);
      harness.on_cycle = [armed, load](KslHarness& h) {
        // During the replay core 0 reads 0xC000_000C instead of the logged device register
        if (!*armed && !h.mismatches().empty() && h.core(0).halted()) {
          h.core(0).arm_upset(upset_at(0, UpsetTarget::DATA_ARADDR, 31, load));
          *armed = true;
        }
      };
    };
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      uint32_t load = harness.trace().symbol("replay_upset_load");
      const auto& rewinds = harness.core(0).rewinds();
      part.expect(rewinds.size() == 2, "core 0 resumed " + std::to_string(rewinds.size()) + " times, expected 2");
      for (int position : rewinds)
        part.expect(harness.trace().entries[position].pc == load, "core 0 resumed elsewhere than the logged load");
      part.expect(harness.mismatches().size() == 2 && harness.mismatches()[1].code == 0x42,
                  "second mismatch is not the data read address (code 0x42)");
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect(!(sticky & 0x6u), "departure or escalation raised (SRC_INT " + std::to_string(sticky) + ")");
    };
    run_scenario(dir, result, scenario);
  }
}

// Replay cases: device reads reach the log at most one in five cycles, so from the take of the replayed store the
// replay count of the Depth section allows at most REPLAY_MOST entries for REPLAY_WINDOW cycles
const int REPLAY_MOST = 3;
const int REPLAY_WINDOW = 12;
const int HELD_READ_SPACING = 5;

// ----------------------------------------------------------------------------
// OCC_STATUS in every cycle
// ----------------------------------------------------------------------------
// One APB read of OCC_STATUS takes two cycles. Each case therefore runs twice, with the reads set up in even and
// then in odd cycles, and the two runs must show the same system traffic in the same cycles.
using OccupancyTrace = std::map<uint64_t, uint32_t>;

std::vector<std::string> traffic_fingerprint(KslHarness& harness) {
  std::vector<std::string> lines;
  char text[160];
  for (const auto& access : harness.system().data_log) {
    std::snprintf(text, sizeof text, "%llu %c %08x %08x %u %llu", static_cast<unsigned long long>(access.cycle),
                  access.write ? 'W' : 'R', access.addr, access.data, access.resp,
                  static_cast<unsigned long long>(access.resp_cycle));
    lines.push_back(text);
  }
  for (const auto& rollback : harness.rollbacks()) {
    std::snprintf(text, sizeof text, "rollback %llu %llu", static_cast<unsigned long long>(rollback.detect),
                  static_cast<unsigned long long>(rollback.resume));
    lines.push_back(text);
  }
  lines.push_back("records " + std::to_string(harness.core(0).retired()));
  return lines;
}

struct OddRun {
  std::vector<KslHarness::OccupancySample> samples;
  std::vector<std::string> traffic;
  std::string error;
};

OddRun odd_cycle_run(const std::string& dir, Scenario scenario) {
  OddRun odd;
  scenario.config.program_dir = dir;
  scenario.config.poll_parity = 1;
  KslHarness harness(scenario.config);
  if (!harness.loaded()) {
    odd.error = "program not loaded: " + harness.load_error();
    return odd;
  }
  harness.reset();
  if (scenario.prepare) scenario.prepare(harness);
  harness.run();
  odd.samples = harness.occupancy_samples();
  odd.traffic = traffic_fingerprint(harness);
  return odd;
}

// Samples of both runs by cycle; false with a failure when the runs differ or a cycle was not sampled
bool merge_occupancy(KslHarness& harness, const OddRun& odd, OccupancyTrace& merged, TestResult& part) {
  if (!odd.error.empty()) {
    part.failures.push_back("odd-cycle run: " + odd.error);
    return false;
  }
  std::vector<std::string> even = traffic_fingerprint(harness);
  if (even != odd.traffic) {
    size_t index = 0;
    while (index < even.size() && index < odd.traffic.size() && even[index] == odd.traffic[index]) index++;
    part.failures.push_back("the runs with OCC_STATUS read in even and in odd cycles differ at line " +
                            std::to_string(index) + " of their traffic (" +
                            (index < even.size() ? even[index] : std::string("end")) + " against " +
                            (index < odd.traffic.size() ? odd.traffic[index] : std::string("end")) + ")");
    return false;
  }
  for (const auto& sample : harness.occupancy_samples()) merged[sample.cycle] = sample.value;
  for (const auto& sample : odd.samples) merged[sample.cycle] = sample.value;
  if (merged.empty()) {
    part.failures.push_back("OCC_STATUS was never read");
    return false;
  }
  uint64_t first = merged.begin()->first, last = merged.rbegin()->first;
  uint64_t missing = (last - first + 1) - merged.size();
  std::printf("NOTE %s: OCC_STATUS read in %zu cycles from %llu to %llu, %llu cycles without a read\n",
              part.name.c_str(), merged.size(), static_cast<unsigned long long>(first),
              static_cast<unsigned long long>(last), static_cast<unsigned long long>(missing));
  return true;
}

int log_entries(uint32_t status) { return static_cast<int>((status >> 8) & 0xFu); }

Scenario log_full_no_replay(const std::string& dir) {
  Scenario scenario{"no_replay", base_config(dir, "protocol", 39)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 32, 32)};
  scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
  scenario.config.core.max_delay = 0;
  pipeline(scenario.config.core, 24);
  scenario.config.poll_occupancy = true;
  scenario.config.poll_parity = 0;
  scenario.rollbacks = 0;
  return scenario;
}

// The logged device store holds the seal point while the records behind it queue, and device loads to x0 retire
// before their data. The cycles in which core 0's device reads are taken after the resume go to accepted.
Scenario log_full_replay(const std::string& dir, const char* label, uint32_t seed,
                         std::shared_ptr<std::vector<uint64_t>> accepted) {
  Scenario scenario{label, base_config(dir, "log_depth", seed)};
  scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 32, 32)};
  scenario.config.system.read_min = scenario.config.system.read_max = 1;
  scenario.config.system.ready_percent = 100;
  scenario.config.system.valid_percent = 100;
  scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
  scenario.config.core.max_delay = 0;
  scenario.config.core.ready_percent = 100;
  scenario.config.core.split_write_percent = 0;
  pipeline(scenario.config.core, 24);
  scenario.config.poll_occupancy = true;
  scenario.config.poll_parity = 0;
  scenario.rollbacks = 1;
  scenario.prepare = [accepted](KslHarness& harness) {
    // The resume hold lets fetch and the loads' requests run ahead of the replayed store
    for (int index = 0; index < 2; index++) {
      harness.core(index).early_x0_loads = true;
      harness.core(index).resume_hold = 24;
    }
    harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 0, symbol(harness, "depth_gap")));
    harness.on_inputs = [accepted](KslHarness& h, const CoreInputs* in) {
      const CoreOutputs& out = h.core(0).outputs();
      bool resumed = !h.rollbacks().empty() && h.rollbacks().front().resume;
      if (resumed && out.arvalid && in[0].arready && DEVICE_RANGE.contains(out.araddr)) accepted->push_back(h.cycle());
    };
  };
  return scenario;
}

void top_model_log_full(const std::string& dir, TestResult& result) {
  // Outside a replay: a device store whose next record waits for the device loads behind it
  {
    Scenario scenario = log_full_no_replay(dir);
    OddRun odd = odd_cycle_run(dir, log_full_no_replay(dir));
    scenario.verify = [odd](KslHarness& harness, TestResult& part) {
      report_occupancy(part.name, harness);
      OccupancyTrace samples;
      if (merge_occupancy(harness, odd, samples, part)) {
        int most = 0;
        for (const auto& sample : samples) most = std::max(most, log_entries(sample.second));
        std::printf("NOTE %s: I/O log occupancy %d at most over every cycle read\n", part.name.c_str(), most);
        part.expect(most == LOG_DEPTH, "I/O log occupancy reached " + std::to_string(most) + " entries outside a "
                                       "replay, where the depth of " + std::to_string(LOG_DEPTH) + " must be reached");
      }
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect(sticky == 0 || sticky == 1, "fault sources raised (SRC_INT " + std::to_string(sticky) + ")");
    };
    run_scenario(dir, result, scenario);
  }

  // In a replay
  const struct {
    const char* label;
    uint32_t seed;
  } cases[] = {{"replay_hold_seed39", 39}, {"replay_hold_seed40", 40}};
  for (const auto& item : cases) {
    auto accepted = std::make_shared<std::vector<uint64_t>>();
    Scenario scenario = log_full_replay(dir, item.label, item.seed, accepted);
    OddRun odd = odd_cycle_run(dir, log_full_replay(dir, item.label, item.seed,
                                                    std::make_shared<std::vector<uint64_t>>()));
    scenario.verify = [accepted, odd](KslHarness& harness, TestResult& part) {
      report_occupancy(part.name, harness);
      uint64_t closest = 0;
      for (size_t index = 1; index < accepted->size(); index++) {
        uint64_t gap = (*accepted)[index] - (*accepted)[index - 1];
        if (!closest || gap < closest) closest = gap;
        part.expect(gap >= HELD_READ_SPACING, "device reads taken from core 0 in cycles " +
                                                  std::to_string((*accepted)[index - 1]) + " and " +
                                                  std::to_string((*accepted)[index]) + ", the Port timing rules keep "
                                                  "them at least " + std::to_string(HELD_READ_SPACING) + " cycles apart");
      }
      part.expect(accepted->size() >= 2, "fewer than two device reads taken from core 0 after the resume");
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      part.expect(sticky == 0 || sticky == 1, "fault sources raised (SRC_INT " + std::to_string(sticky) + ")");
      OccupancyTrace samples;
      if (!merge_occupancy(harness, odd, samples, part)) return;

      // The replay flag falls in the cycle after the last take, so the last cycle that shows it is the take
      uint64_t resume = harness.rollbacks().empty() ? 0 : harness.rollbacks().front().resume;
      uint64_t take = 0;
      for (const auto& sample : samples)
        if (resume && sample.first >= resume && (sample.second >> 16) & 1u) take = sample.first;
      part.expect(take != 0, "OCC_STATUS never showed the replay active after the resume");
      int window_most = 0, window_reads = 0;
      for (const auto& sample : samples) {
        int entries = log_entries(sample.second);
        bool in_window = take && sample.first >= take && sample.first <= take + REPLAY_WINDOW;
        int limit = in_window ? REPLAY_MOST : LOG_DEPTH;
        if (in_window) {
          window_most = std::max(window_most, entries);
          window_reads++;
        }
        part.expect(entries <= limit, "OCC_STATUS shows " + std::to_string(entries) + " I/O log entries in cycle " +
                                          std::to_string(sample.first) + ", at most " + std::to_string(limit) +
                                          (in_window ? " in the " + std::to_string(REPLAY_WINDOW) + " cycles from the "
                                                       "take of the replayed store (cycle " + std::to_string(take) + ")"
                                                     : std::string(" (depth)")));
      }
      part.expect(!take || window_reads == REPLAY_WINDOW + 1,
                  "OCC_STATUS was read in " + std::to_string(window_reads) + " of the " +
                      std::to_string(REPLAY_WINDOW + 1) + " cycles from the take of the replayed store");
      std::printf("NOTE %s: %zu device reads taken from core 0 after the resume, closest %llu cycles apart; last "
                  "replay cycle %llu, %d log entries at most in the %d cycles from it (derived %d)\n",
                  part.name.c_str(), accepted->size(), static_cast<unsigned long long>(closest),
                  static_cast<unsigned long long>(take), window_most, REPLAY_WINDOW, REPLAY_MOST);
      part.expect(window_most >= 2, "the log never held a new entry beside an older one in the " +
                                        std::to_string(REPLAY_WINDOW) + " cycles from the take of the replayed store "
                                        "(at most " + std::to_string(window_most) + "), so the replay hold was not "
                                        "exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Four requests outstanding on both ports
// ----------------------------------------------------------------------------
void top_outstanding_rollback_time(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    UpsetTarget target;
    int bit;
  } cases[] = {{"data_araddr", UpsetTarget::DATA_ARADDR, 7}, {"rd_data", UpsetTarget::RETIRE_RD_DATA, 3},
               {"fetch_araddr", UpsetTarget::FETCH_ARADDR, 6}, {"wdata", UpsetTarget::DATA_WDATA, 5}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "stream", 41)};
    // Single-beat fetches keep four bursts owed while the data requests wait on memory
    scenario.config.core.fetch_shape = CoreConfig::FETCH_SINGLE;
    pipeline(scenario.config.core, 24);
    scenario.config.core.ready_percent = 100;
    scenario.config.system.read_min = scenario.config.system.read_max = 32;
    scenario.config.system.write_min = scenario.config.system.write_max = 32;
    scenario.config.system.ready_percent = 100;
    scenario.config.system.valid_percent = 100;
    scenario.config.poll_occupancy = true;
    scenario.rollbacks = 1;
    UpsetTarget target = item.target;
    int bit = item.bit;

    // Requests owed at the upset and at the mismatch: m_instr bursts, core 0's data requests, m_data transactions
    struct Watch {
      uint64_t armed = 0;
      int fetches = 0, core_data = 0, system_data = 0;
      int fetches_at_mismatch = -1, system_data_at_mismatch = -1;
    };
    auto watch = std::make_shared<Watch>();
    scenario.prepare = [target, bit, watch](KslHarness& harness) {
      harness.on_cycle = [target, bit, watch](KslHarness& h) {
        int fetches = h.core(0).fetch_in_flight();
        int core_data = h.core(0).data_in_flight();
        if (!watch->armed && h.cycle() > 200 && fetches == 4 && core_data == 4) {
          Upset upset;
          upset.core = 0;
          upset.target = target;
          upset.bit = bit;
          upset.cycle = h.cycle();
          h.arm_upset(upset);
          *watch = {h.cycle(), fetches, core_data, h.system().data_outstanding(), -1, -1};
        }
        if (h.mismatches().size() == 1 && h.mismatches().front().cycle + 1 == h.cycle()) {
          watch->fetches_at_mismatch = h.system().fetches_outstanding();
          watch->system_data_at_mismatch = h.system().data_outstanding();
        }
      };
    };
    scenario.verify = [watch](KslHarness& harness, TestResult& part) {
      report_occupancy(part.name, harness);
      std::printf("NOTE %s: at the upset core 0 had %d fetch bursts and %d data requests in flight, m_data owed %d; "
                  "at the mismatch m_instr owed %d bursts and m_data %d transactions\n",
                  part.name.c_str(), watch->fetches, watch->core_data, watch->system_data,
                  watch->fetches_at_mismatch, watch->system_data_at_mismatch);
      part.expect(watch->armed != 0, "four fetch bursts and four data requests were never outstanding together");
      part.expect(harness.core(0).max_data_in_flight() == 4, "core 0 never had four data requests in flight");
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Restore time-out
// ----------------------------------------------------------------------------
void top_restore_timeout(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint32_t timeout;
    bool write;
  } cases[] = {{"reset_value", 0x100, false}, {"short", 0x30, true}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "arith", 43)};
    if (item.write) scenario.config.setup_writes = {{ksl_reg::RESTORE_TMO, item.timeout}};
    scenario.config.planted_breaks = {"dropped its halt acknowledge"};
    scenario.config.watchdog = 20000;
    scenario.complete = false;
    uint32_t timeout = item.timeout;

    struct Watch {
      uint64_t restore_start = 0, fail_safe = 0, cleared = 0;
    };
    auto watch = std::make_shared<Watch>();
    scenario.prepare = [watch](KslHarness& harness) {
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 3, pc_after(harness, "straight_line", 10)));
      // Both copies drop halt acknowledge after the sixth restore write, so the compare sees no difference
      harness.core(0).drop_halt_ack_after = 6;
      harness.core(1).drop_halt_ack_after = 6;
      harness.on_cycle = [watch](KslHarness& h) {
        if (!watch->restore_start && h.core(0).outputs().halt_ack && h.core(1).outputs().halt_ack)
          watch->restore_start = h.cycle();
        // The first fault (the mismatch) is cleared, so that the time-out's own sources are captured
        if (watch->restore_start && !watch->cleared) {
          h.queue_write(ksl_reg::FAULT_CLEAR, 1);
          watch->cleared = h.cycle();
        }
        if (!watch->fail_safe && h.fail_safe_seen()) watch->fail_safe = h.cycle();
      };
    };
    scenario.verify = [watch, timeout](KslHarness& harness, TestResult& part) {
      part.expect(watch->restore_start != 0, "both cores never acknowledged the halt, so the restore never started");
      part.expect(harness.fail_safe_seen(), "fail-safe not entered after the restore stalled");
      long after = static_cast<long>(watch->fail_safe) - static_cast<long>(watch->restore_start);
      std::printf("MEASURE %s restore_timeout fail_safe %ld cycles after both halt acknowledges (RESTORE_TMO %u)\n",
                  part.name.c_str(), after, timeout);
      part.expect(watch->fail_safe && after >= static_cast<long>(timeout) - 2 && after <= static_cast<long>(timeout) + 8,
                  "fail-safe " + std::to_string(after) + " cycles after the restore started, RESTORE_TMO is " +
                      std::to_string(timeout));
      for (const auto& rollback : harness.rollbacks())
        part.expect(rollback.resume == 0, "core 0 was resumed although its halt acknowledge had dropped");
      uint32_t setting = read_register(harness, ksl_reg::RESTORE_TMO, part);
      part.expect(setting == timeout, "RESTORE_TMO reads " + std::to_string(setting) + ", expected " + std::to_string(timeout));
      uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
      uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
      uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
      uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
      char text[160];
      std::snprintf(text, sizeof text, "SRC_INT 0x%08x, FF_SOURCE 0x%08x, FF_INFO 0x%08x, FAULT_STATUS 0x%08x", sticky,
                    source, info, status);
      std::printf("NOTE %s: %s\n", part.name.c_str(), text);
      part.expect((sticky >> 19) & 1, std::string("restore time-out source (19) not set: ") + text);
      part.expect((sticky >> 1) & 1, std::string("escalation source (1) not set: ") + text);
      part.expect((status >> 1) & 1, std::string("FAULT_STATUS does not show fail-safe: ") + text);
      bool escalation = source == 0x80000001u && (info & 0xFu) == 5;
      bool time_out = source == 0x80000013u && info == 0;
      part.expect(escalation || time_out,
                  std::string("first fault after the clear is neither source 1 with cause 5 nor source 19: ") + text);
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Access in the first cycle after rst_n
// ----------------------------------------------------------------------------
// The stand-ins are parked in reset and the core ports are driven directly: core 0 presents a data read and a
// four-beat fetch in the first cycle with rst_n high, core 1 the same two cycles later, as its inputs lag.
void top_rst_first_cycle(const std::string& dir, TestResult& result) {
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
      bool data_pending[2] = {true, true}, fetch_pending[2] = {true, true};
      uint64_t data_accepted[2] = {0, 0}, fetch_accepted[2] = {0, 0};
      std::vector<ResponseBeat> data[2], fetch[2];
    };
    auto probe = std::make_shared<Probe>();
    uint64_t at = item.at;
    scenario.prepare = [probe, at](KslHarness& harness) {
      harness.check_parked_ports(true);
      harness.schedule_reset(at, 3);
      auto start = [](KslHarness& h, int core) {
        uint64_t release = h.reset_release_cycle();
        return release && h.cycle() >= release + 2u * static_cast<uint64_t>(core);
      };
      harness.drive_override = [probe, start](KslHarness& h, int core, CoreOutputs& out) {
        if (!h.reset_release_cycle() && !h.config().park_cores) return;
        h.park_cores(true);
        clear_requests(out);
        if (!start(h, core)) return;
        if (probe->data_pending[core]) request_read(out, DATA_ID, PROBE_ADDRESS);
        if (probe->fetch_pending[core]) request_fetch(out, FETCH_ID, ksl::RESET_PC, FETCH_BEATS);
      };
      harness.on_inputs = [probe, start](KslHarness& h, const CoreInputs* in) {
        for (int core = 0; core < 2; core++) {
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
    scenario.verify = [probe](KslHarness& harness, TestResult& part) {
      uint64_t release = harness.reset_release_cycle();
      part.expect(release != 0, "the rst_n pulse was not applied");
      const auto& reads = harness.captured_reads();
      part.expect(!reads.empty() && reads[0].setup_cycle == release && !reads[0].slverr &&
                      reads[0].data == ksl_reg::ID_VALUE,
                  "APB read of ID did not start and complete from the first cycle after rst_n");
      uint32_t data_word = ksl::read_image_word(harness.trace().image, PROBE_ADDRESS);
      for (int core = 0; core < 2; core++) {
        std::string name = "core " + std::to_string(core) + " ";
        uint64_t first = release + 2u * static_cast<uint64_t>(core);
        std::printf("NOTE %s: %sdata AR presented in cycle %llu, accepted in %llu; fetch AR accepted in %llu\n",
                    part.name.c_str(), name.c_str(), static_cast<unsigned long long>(first),
                    static_cast<unsigned long long>(probe->data_accepted[core]),
                    static_cast<unsigned long long>(probe->fetch_accepted[core]));
        // Readies stay low until rst_n has been sampled high, so the first handshake falls in the next cycle
        part.expect(probe->data_accepted[core] >= first && probe->data_accepted[core] <= first + 1,
                    name + "data read presented from its first cycle not accepted in that cycle or the next");
        part.expect(probe->fetch_accepted[core] >= first && probe->fetch_accepted[core] <= first + 1,
                    name + "fetch presented from its first cycle not accepted in that cycle or the next");
        expect_read_answer(part, name, probe->data[core], DATA_ID, data_word);
        expect_fetch_answer(part, name, probe->fetch[core], FETCH_ID, FETCH_BEATS, harness.trace().image);
      }
      // Core 1 sees every response two cycles after core 0
      for (size_t index = 0; index < probe->data[1].size() && index < probe->data[0].size(); index++)
        part.expect(probe->data[1][index].cycle == probe->data[0][index].cycle + 2,
                    "core 1's read answer is not two cycles after core 0's");
      for (size_t index = 0; index < probe->fetch[1].size() && index < probe->fetch[0].size(); index++)
        part.expect(probe->fetch[1][index].cycle == probe->fetch[0][index].cycle + 2,
                    "core 1's fetch beat is not two cycles after core 0's");
      for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    };
    run_scenario(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Interrupt lines and NMI
// ----------------------------------------------------------------------------
// Fan-out of the interrupt lines: core 1 sees core 0's value two cycles later, both out of reset
struct LineWatch {
  uint64_t seen = 0;
  uint64_t history[3] = {0, 0, 0};
  bool reset[3] = {true, true, true};
  int skew_errors = 0;
  bool nmi_seen = false;
  void sample(const CoreInputs* in) {
    for (int index = 2; index > 0; index--) {
      history[index] = history[index - 1];
      reset[index] = reset[index - 1];
    }
    history[0] = in[0].irq;
    reset[0] = !in[0].rst_n;
    if (in[0].rst_n) seen |= history[0];
    nmi_seen = nmi_seen || (in[0].rst_n && in[0].nmi);
    if (!reset[2] && in[1].rst_n && in[1].irq != history[2]) skew_errors++;
  }
};

void top_irq_lines(const std::string& dir, TestResult& result) {
  Scenario scenario{"", base_config(dir, "irqlines", 47)};
  scenario.rollbacks = 0;
  auto watch = std::make_shared<LineWatch>();
  scenario.prepare = [watch](KslHarness& harness) {
    harness.on_inputs = [watch](KslHarness&, const CoreInputs* in) { watch->sample(in); };
  };
  scenario.verify = [watch](KslHarness& harness, TestResult& part) {
    uint64_t lines = 0;
    int nmis = 0;
    for (const auto& entry : harness.trace().entries) {
      if (entry.kind == TraceEntry::INTERRUPT) lines |= 1ull << entry.line;
      if (entry.kind == TraceEntry::NMI) nmis++;
    }
    part.expect(lines == ~0ull, "the reference run does not take every one of the 64 lines");
    part.expect(nmis == 1, "the reference run takes " + std::to_string(nmis) + " NMIs, expected 1");
    part.expect(watch->seen == ~0ull, "not every line reached c0_irq_o");
    part.expect(watch->nmi_seen, "c0_nmi_o never rose");
    part.expect(harness.core(0).irq_entries_taken() == 64 && harness.core(1).irq_entries_taken() == 64,
                "the stand-ins did not take 64 interrupt entries");
    part.expect(watch->skew_errors == 0, std::to_string(watch->skew_errors) +
                                             " cycles in which c1_irq_o differed from c0_irq_o two cycles earlier");
    part.expect(!harness.dut()->c0_nmi_o, "c0_nmi_o still high after the NMI entry committed");
  };
  run_scenario(dir, result, scenario);
}

void top_irq_lines_rollback(const std::string& dir, TestResult& result) {
  for (int line : {5, 40}) {
    Scenario scenario{"line" + std::to_string(line), base_config(dir, "irqlines", 48)};
    scenario.rollbacks = 1;
    auto restored = std::make_shared<std::vector<std::pair<uint16_t, uint32_t>>>();
    scenario.prepare = [restored, line](KslHarness& harness) {
      // The mirqen read-back after the line's handler differs, so the restore writes both enables
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_RD_DATA, 2, pc_after(harness, "line_return", 1), line));
      harness.on_cycle = [restored](KslHarness& h) {
        Vksl_dual_top* top = h.dut();
        if (top->c0_restore_csr_we_o) restored->push_back({top->c0_restore_csr_addr_o, top->c0_restore_csr_data_o});
      };
    };
    scenario.verify = [restored, line](KslHarness&, TestResult& part) {
      uint32_t want[2] = {line < 32 ? 1u << line : 0u, line < 32 ? 0u : 1u << (line - 32)};
      for (int word = 0; word < 2; word++) {
        uint16_t address = ksl::SHADOW_CSR_ADDR[ksl::CSR_MIRQEN0 + word];
        bool found = false;
        for (const auto& write : *restored)
          if (write.first == address) found = write.second == want[word];
        part.expect(found, "mirqen" + std::to_string(word) + " not restored with " + std::to_string(want[word]));
      }
    };
    run_scenario(dir, result, scenario);
  }
}

void top_irq_replay_mask(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {49u, 50u}) {
    Scenario scenario{"seed" + std::to_string(seed), base_config(dir, "irq", seed)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 8, 8),
                                            slow_range(ksl_dev::CLINT_MSIP, ksl_dev::CLINT_MSIP + 4, 8, 8)};
    scenario.config.poll_occupancy = true;
    scenario.rollbacks = 1;
    struct Watch {
      int masked = 0;
      bool resumed = false;
    };
    auto watch = std::make_shared<Watch>();
    scenario.prepare = [watch](KslHarness& harness) {
      // The enabling mstatus write differs, so the MSIP read before it stays uncommitted and is replayed with the
      // line already high
      harness.arm_upset(upset_at(1, UpsetTarget::RETIRE_PC, 2, symbol(harness, "irq_enable"), 0));
      harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) {
        if (!h.rollbacks().empty() && h.rollbacks().front().resume) watch->resumed = true;
        uint64_t line = 1ull << ksl_dev::CLINT_LINE;
        if (watch->resumed && (h.dut()->irq_i & line) && !(in[0].irq & line) && in[0].rst_n) watch->masked++;
      };
    };
    scenario.verify = [watch](KslHarness& harness, TestResult& part) {
      report_occupancy(part.name, harness);
      part.expect(watch->masked > 0, "the line was never held back from core 0 after resume, so replay masking "
                                     "was not exercised");
      part.expect(harness.max_log_occupancy() >= 1, "the I/O log never held an entry");
      std::printf("NOTE %s: line masked for %d cycles after resume\n", part.name.c_str(), watch->masked);
    };
    run_scenario(dir, result, scenario);
  }
}

void top_irq_at_mismatch(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    const char* symbol;
    int offset;
    UpsetTarget target;
    bool paced;
  } cases[] = {{"msip_read", "irq_enable", -1, UpsetTarget::RETIRE_RD_DATA, true},
               {"enable_csr", "irq_enable", 0, UpsetTarget::RETIRE_CSR_DATA, false},
               {"handler_first", "trap_entry", 0, UpsetTarget::RETIRE_RD_DATA, false}};
  for (const auto& item : cases) {
    Scenario scenario{item.label, base_config(dir, "irq", 51)};
    scenario.rollbacks = 1;
    // The entry comes two records after the msip read, and a differing read puts core 0 in reset five cycles
    // after core 0 presented it. Random delays per instruction can push the entry past that reset, so the
    // stand-ins run without them in this case.
    if (item.paced) scenario.config.core.max_delay = 0;
    auto entry_cycle = std::make_shared<uint64_t>(0);
    const char* label = item.symbol;
    int offset = item.offset;
    UpsetTarget target = item.target;
    scenario.prepare = [entry_cycle, label, offset, target](KslHarness& harness) {
      harness.arm_upset(upset_at(1, target, 1, pc_after(harness, label, offset), 0));
      harness.on_cycle = [entry_cycle](KslHarness& h) {
        const CoreOutputs& out = h.core(0).outputs();
        if (!*entry_cycle && out.retire_valid && out.retire_trap &&
            out.retire_cause == ksl::interrupt_cause(ksl_dev::CLINT_LINE))
          *entry_cycle = h.cycle();
      };
    };
    scenario.verify = [entry_cycle](KslHarness& harness, TestResult& part) {
      part.expect(*entry_cycle != 0, "core 0 never presented the interrupt entry");
      if (harness.mismatches().empty() || !*entry_cycle) return;
      long distance = static_cast<long>(harness.mismatches().front().cycle) - static_cast<long>(*entry_cycle);
      std::printf("NOTE %s: mismatch event %ld cycles after core 0 presented the interrupt entry\n", part.name.c_str(),
                  distance);
      part.expect(distance >= -6 && distance <= 8, "mismatch event " + std::to_string(distance) +
                                                       " cycles from the interrupt entry, so the case was not exercised");
    };
    run_scenario(dir, result, scenario);
  }
}

void top_nmi_during_rollback(const std::string& dir, TestResult& result) {
  for (int delay : {12, 20}) {
    Scenario scenario{"delay" + std::to_string(delay), base_config(dir, "irq", 52)};
    scenario.config.system.latency_rules = {slow_range(DEVICE_RANGE.low, DEVICE_RANGE.high, 2, 32)};
    scenario.config.core.store_retire = CoreConfig::STORE_EARLY;
    scenario.rollbacks = 1;
    auto rise = std::make_shared<uint64_t>(0);
    scenario.prepare = [rise, delay](KslHarness& harness) {
      // Core 1's fetch RREADY differs a few cycles after the NMI device write starts, while that write is
      // still on its way to the device
      uint32_t store = 0;
      const auto& entries = harness.trace().entries;
      for (size_t index = 2; index < entries.size() && !store; index++)
        if (entries[index].kind == TraceEntry::NMI) store = entries[index - 2].pc;
      if (!store) throw std::runtime_error("the reference run takes no NMI");
      Upset upset = upset_at(1, UpsetTarget::FETCH_RREADY, 0, store, 0);
      upset.delay = delay;
      harness.arm_upset(upset);
      auto last = std::make_shared<bool>(false);
      harness.on_cycle = [rise, last](KslHarness& h) {
        bool now = h.system().nmi_line();
        if (now && !*last && !*rise) *rise = h.cycle();
        *last = now;
      };
    };
    scenario.verify = [rise](KslHarness& harness, TestResult& part) {
      part.expect(*rise != 0, "nmi_i never rose");
      bool during = false;
      for (const auto& rollback : harness.rollbacks())
        if (*rise >= rollback.detect && (!rollback.resume || *rise < rollback.resume)) during = true;
      std::printf("NOTE %s: nmi_i rose in cycle %llu, rollback from %llu to %llu\n", part.name.c_str(),
                  static_cast<unsigned long long>(*rise),
                  static_cast<unsigned long long>(harness.rollbacks().empty() ? 0 : harness.rollbacks().front().detect),
                  static_cast<unsigned long long>(harness.rollbacks().empty() ? 0 : harness.rollbacks().front().resume));
      part.expect(during, "nmi_i did not rise during the rollback, so the case was not exercised");
      part.expect(!harness.dut()->c0_nmi_o, "c0_nmi_o still high after the NMI entry committed");
    };
    run_scenario(dir, result, scenario);
  }
}

}  // namespace

const std::vector<TestCase>& alarm_tests();
const std::vector<TestCase>& selftest_tests();
const std::vector<TestCase>& fetchbound_tests();
const std::vector<TestCase>& rate_tests();
const std::vector<TestCase>& replay_tests();
const std::vector<TestCase>& load_err_tests();
const std::vector<TestCase>& log_frozen_tests();
const std::vector<TestCase>& sequencer_tests();
const std::vector<TestCase>& fault_report_tests();
const std::vector<TestCase>& resume_freeze_tests();
const std::vector<TestCase>& reset_response_tests();
const std::vector<TestCase>& escalate_resume_tests();
const std::vector<TestCase>& resume_cause_tests();
#ifdef KSL_SPLIT_LOCK
const std::vector<TestCase>& split_tests();
#endif

const std::vector<TestCase>& top_tests() {
  static std::vector<TestCase> tests = {
      {"top_smoke", top_smoke},
      {"top_r1_doorbell", top_r1_doorbell},
      {"top_r5_mstatus_irq_rollback", top_r5_mstatus_irq_rollback},
      {"top_r6_store_commit", top_r6_store_commit},
      {"top_r7_replay_order", top_r7_replay_order},
      {"top_r8_multicycle", top_r8_multicycle},
      {"top_r10_rollback_time", top_r10_rollback_time},
      {"top_mm_during_restore", top_mm_during_restore},
      {"top_fault_at_irq_entry", top_fault_at_irq_entry},
      {"top_late_device_read", top_late_device_read},
      {"top_departure", top_departure},
      {"top_ld_st_order", top_ld_st_order},
      {"top_store_pileup", top_store_pileup},
      {"top_fetch_device", top_fetch_device},
      {"top_fetch_ahead", top_fetch_ahead},
      {"top_fetch_after_store", top_fetch_after_store},
      {"top_fetch_store_ahead", top_fetch_store_ahead},
      {"top_wfi_rollback", top_wfi_rollback},
      {"top_load_err_seq", top_load_err_seq},
      {"top_rst_mid_traffic", top_rst_mid_traffic},
      {"top_core_reset_mid_traffic", top_core_reset_mid_traffic},
      {"top_model_answer_order", top_model_answer_order},
      {"top_model_store_after_load", top_model_store_after_load},
      {"top_model_replay_store", top_model_replay_store},
      {"top_model_replay_upset", top_model_replay_upset},
      {"top_model_log_full", top_model_log_full},
      {"top_outstanding_rollback_time", top_outstanding_rollback_time},
      {"top_restore_timeout", top_restore_timeout},
      {"top_rst_first_cycle", top_rst_first_cycle},
      {"top_irq_lines", top_irq_lines},
      {"top_irq_lines_rollback", top_irq_lines_rollback},
      {"top_irq_replay_mask", top_irq_replay_mask},
      {"top_irq_at_mismatch", top_irq_at_mismatch},
      {"top_nmi_during_rollback", top_nmi_during_rollback},
  };
  static const bool joined = [] {
    for (const auto* more : {&alarm_tests(), &selftest_tests(), &fetchbound_tests(), &rate_tests(), &replay_tests(),
                              &load_err_tests(), &log_frozen_tests(), &sequencer_tests(), &fault_report_tests(),
                              &resume_freeze_tests(), &reset_response_tests(), &escalate_resume_tests(),
                              &resume_cause_tests()})
      tests.insert(tests.end(), more->begin(), more->end());
#ifdef KSL_SPLIT_LOCK
    tests.insert(tests.end(), split_tests().begin(), split_tests().end());
#endif
    return true;
  }();
  (void)joined;
  return tests;
}
