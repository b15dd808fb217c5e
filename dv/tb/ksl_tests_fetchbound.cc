// ============================================================================
// ksl_tests_fetchbound.cc : rollback at the fetch-ahead bound, reset edges
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"

namespace {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
constexpr uint64_t WATCHDOG = 60000;
constexpr uint32_t CAMPAIGN_UPSET_PC = 0x800001DC;
constexpr int CAMPAIGN_UPSET_OCCURRENCE = 0;

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& result) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value))
    result.failures.push_back("APB read of register " + std::to_string(address) + " answered PSLVERR");
  return value;
}

LatencyRule fixed_latency(uint32_t low, uint32_t high, int read_min, int read_max, int write) {
  LatencyRule rule;
  rule.range = {low, high};
  rule.read_min = read_min;
  rule.read_max = read_max;
  rule.write_min = rule.write_max = write;
  return rule;
}

// Memory answers within 32 cycles, the condition of the rollback-time limit
HarnessConfig slow_config(const std::string& dir, const std::string& program, uint32_t seed) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = program;
  config.seed = seed;
  config.watchdog = WATCHDOG;
  config.system.read_min = 1;
  config.system.read_max = 32;
  config.system.write_min = 1;
  config.system.write_max = 32;
  config.core.ready_percent = 100;
  return config;
}

// ----------------------------------------------------------------------------
// Port watch
// ----------------------------------------------------------------------------
// Follows both cores' ports from the handshakes alone: records since the last
// accepted fetch beat (the fetch-ahead count of the core contract), fetch
// bursts and data reads owed, and core 0's writes not yet sent on m_data.
struct PortWatch {
  struct Burst {
    uint8_t burst;
    int beats;
  };
  struct Core {
    int records = 0;
    bool fetch_waiting = false;
    std::map<uint8_t, std::deque<Burst>> bursts;
    int reads = 0;
    int owed_bursts() const {
      int count = 0;
      for (const auto& id : bursts) count += static_cast<int>(id.second.size());
      return count;
    }
    int owed_of(uint8_t burst, int min_beats) const {
      int count = 0;
      for (const auto& id : bursts)
        for (const auto& item : id.second) count += item.burst == burst && item.beats >= min_beats;
      return count;
    }
  };
  Core core[2];
  uint64_t writes_accepted = 0, writes_sent = 0;
  uint64_t withheld_cycles = 0, last_withheld = 0;
  std::deque<uint64_t> handed;        // cycles in which m_instr handed a beat not yet shown to core 0
  uint64_t late_cycles = 0, last_late = 0, late_bound_cycles = 0;
  std::map<uint64_t, uint64_t> delays;   // beats by cycles from the system's handshake to core 0
  uint64_t bound_cycles = 0, both_at_bound_cycles = 0;

  void sample(KslHarness& h, const CoreInputs* in) {
    for (int index = 0; index < 2; index++) {
      const CoreOutputs& out = h.core(index).outputs();
      Core& state = core[index];
      if (!in[index].rst_n) {
        state = Core();
        continue;
      }
      bool beat = in[index].irvalid && out.irready;
      if (beat) state.records = 0;
      else if (out.retire_valid) state.records++;
      if (out.iarvalid && in[index].iarready)
        state.bursts[out.iarid].push_back({out.iarburst, out.iarlen + 1});
      if (beat) {
        auto& queue = state.bursts[in[index].irid];
        if (!queue.empty() && (--queue.front().beats <= 0 || in[index].irlast)) queue.pop_front();
      }
      state.fetch_waiting = out.iarvalid && !in[index].iarready;
      if (out.arvalid && in[index].arready) state.reads++;
      if (in[index].rvalid && out.rready && state.reads > 0) state.reads--;
    }
    const CoreOutputs& lead = h.core(0).outputs();
    if (in[0].rst_n && lead.awvalid && in[0].awready) writes_accepted++;
    Vksl_dual_top* top = h.dut();
    if (top->m_data_awvalid && top->m_data_awready) writes_sent++;

    // The gate's two-entry beat queue is full only while beats are withheld from core 0,
    // because core 0 takes every shown beat.
    if (top->m_instr_rvalid && !top->m_instr_rready && top->c0_rst_n_o && !top->c0_halt_req_o) {
      withheld_cycles++;
      last_withheld = h.cycle();
    }
    // A beat that the system handed over and that core 0 is not shown in the next cycle is withheld
    // as well. Beats are dropped while the cores are held.
    if (!top->c0_rst_n_o || top->c0_halt_req_o) {
      handed.clear();
    } else {
      if (top->m_instr_rvalid && top->m_instr_rready) handed.push_back(h.cycle());
      if (top->s_c0_instr_rvalid && !handed.empty()) {
        delays[h.cycle() - handed.front()]++;
        handed.pop_front();
      } else if (!handed.empty() && handed.front() < h.cycle()) {
        late_cycles++;
        last_late = h.cycle();
      }
    }
    if (at_bound()) bound_cycles++;
    if (at_bound() && last_late && last_late + 2 >= h.cycle()) late_bound_cycles++;
    if (both_at_bound()) both_at_bound_cycles++;
  }

  bool both_at_bound() const {
    return core[0].records == ksl::RETIRE_AHEAD && core[1].records == ksl::RETIRE_AHEAD;
  }
  bool at_bound() const { return both_at_bound() && core[0].fetch_waiting; }
  uint64_t writes_held() const { return writes_accepted - writes_sent; }
};

// State at the first mismatch event, taken from the watch of that cycle
struct Snapshot {
  uint64_t cycle = 0;
  bool bound = false;
  int records[2] = {0, 0};
  bool fetch_waiting = false;
  int bursts = 0, wraps = 0, incrs = 0;
  int reads = 0;
  uint64_t writes_held = 0;
  bool throttled = false;
  bool late = false;          // a handed beat not shown to core 0 in the last cycles
};

Snapshot snapshot_of(const PortWatch& watch, uint64_t cycle) {
  Snapshot shot;
  shot.cycle = cycle;
  shot.bound = watch.at_bound();
  shot.records[0] = watch.core[0].records;
  shot.records[1] = watch.core[1].records;
  shot.fetch_waiting = watch.core[0].fetch_waiting;
  shot.bursts = watch.core[0].owed_bursts();
  shot.wraps = watch.core[0].owed_of(2, 4);
  shot.incrs = watch.core[0].owed_of(1, 2);
  shot.reads = watch.core[0].reads;
  shot.writes_held = watch.writes_held();
  shot.throttled = watch.last_withheld && watch.last_withheld + 4 >= cycle;
  shot.late = watch.last_late && watch.last_late + 4 >= cycle;
  return shot;
}

// ----------------------------------------------------------------------------
// Scenario runner
// ----------------------------------------------------------------------------
// The trigger is checked every cycle from cycle 100, after the shadow state's
// reset fill. When it holds, the case's upset is armed, by default a one-cycle
// RREADY inversion in one copy, which the compare sees in the next cycle and
// which changes no handshake.
using Trigger = std::function<bool(KslHarness&, const PortWatch&)>;

Upset ready_upset() {
  Upset upset;
  upset.core = 1;
  upset.target = UpsetTarget::FETCH_RREADY;
  return upset;
}

using Check = std::function<void(KslHarness&, const std::vector<Snapshot>&, TestResult&)>;

struct BoundCase {
  std::string label;
  HarnessConfig config;
  int upset_core = 1;
  Trigger trigger;
  Check check;
  int rollbacks = 1;
  Trigger second;            // a second trigger after the first resume, for a second rollback
  uint64_t from = 100;
  Upset upset = ready_upset();
  bool at_pc = false;        // upset armed before the run on its own pc, without a trigger
  bool starve = false;       // memory refuses fetches in turns from cycle from until the trigger fires
};

// Memory refuses fetch addresses for STARVE_ON cycles, long enough for every fetch it holds to be answered
// and for both cores to use up their beats, then takes them again for STARVE_OFF cycles, in turn. Core 0
// then stops at the bound with the fetches of the gate's queue owed and the next one waiting.
constexpr uint64_t STARVE_ON = 160, STARVE_OFF = 40;
constexpr int STARVE_TURNS = 25;

void run_bound_case(const std::string& dir, TestResult& result, BoundCase item) {
  item.config.program_dir = dir;
  KslHarness harness(item.config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  auto watch = std::make_shared<PortWatch>();
  auto shots = std::make_shared<std::vector<Snapshot>>();
  auto armed = std::make_shared<int>(0);
  Upset first_upset = item.upset;
  first_upset.core = item.upset_core;
  Trigger trigger = item.trigger, second = item.second;
  uint64_t from = item.from;
  bool starve = item.starve;
  auto turns = std::make_shared<int>(0);
  auto carrier = std::make_shared<std::pair<uint32_t, int>>(0, -1);

  harness.reset();
  if (item.at_pc) {
    harness.arm_upset(first_upset);
    *armed = 1;
  }
  harness.on_inputs = [=](KslHarness& h, const CoreInputs* in) {
    // The watch still holds the state of the previous cycle, in which the event was seen
    for (const auto& event : h.mismatches())
      if (shots->size() < h.mismatches().size() && event.cycle + 1 == h.cycle())
        shots->push_back(snapshot_of(*watch, event.cycle));
    watch->sample(h, in);

    // Pc and occurrence of the record that carries a retire upset
    for (int index = 0; index < 2 && carrier->second < 0; index++)
      if (h.core(index).upset_done() && h.core(index).upset_presented() == h.cycle()) {
        const CoreOutputs& out = h.core(index).outputs();
        int seen = 0;
        for (int position = 0; position < h.core(index).position() && position < static_cast<int>(h.trace().entries.size());
             position++)
          seen += h.trace().entries[position].pc == out.retire_pc;
        *carrier = {out.retire_pc, seen};
      }
    if (starve) {
      uint64_t since = h.cycle() >= from ? h.cycle() - from : 0;
      bool refuse = *armed == 0 && h.cycle() >= from && since % (STARVE_ON + STARVE_OFF) < STARVE_ON &&
                    since / (STARVE_ON + STARVE_OFF) < STARVE_TURNS;
      if (refuse && !h.system().refuse_fetches) (*turns)++;
      h.system().refuse_fetches = refuse;
    }
    bool fire = false;
    if (*armed == 0 && h.cycle() >= from && trigger(h, *watch)) fire = true;
    if (*armed == 1 && second && !h.rollbacks().empty() && h.rollbacks().front().resume && second(h, *watch)) fire = true;
    if (!fire) return;
    Upset upset = first_upset;
    if (*armed) {
      upset = ready_upset();
      upset.core = 1 - first_upset.core;
    }
    upset.cycle = h.cycle();
    h.arm_upset(upset);
    (*armed)++;
  };
  uint64_t cycles = harness.run();
  harness.on_inputs = nullptr;
  harness.check_run(part, true);
  harness.check_timing(part);
  harness.report_measurements(part.name);

  // One difference, one rollback (two for the second-rollback case)
  int expected = item.rollbacks;
  part.expect(*armed == expected, "the trigger fired " + std::to_string(*armed) + " times, the case needs " +
                                       std::to_string(expected) + ", so the case was not reached");
  uint32_t rb_status = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect(static_cast<int>(rb_status & 0xFFFF) == expected,
              "RB_STATUS counts " + std::to_string(rb_status & 0xFFFF) + " rollbacks, expected " + std::to_string(expected));
  part.expect(static_cast<int>(harness.rollbacks().size()) == expected,
              "rollback_busy rose " + std::to_string(harness.rollbacks().size()) + " times, expected " +
                  std::to_string(expected));
  uint32_t mm_status = read_register(harness, ksl_reg::MM_STATUS, part);
  part.expect(static_cast<int>(mm_status >> 16) == expected,
              "MM_STATUS counts " + std::to_string(mm_status >> 16) + " mismatch events, expected " + std::to_string(expected));
  part.expect(harness.resets_seen(0) == static_cast<uint64_t>(expected) &&
                  harness.resets_seen(1) == static_cast<uint64_t>(expected),
              "core resets " + std::to_string(harness.resets_seen(0)) + "/" + std::to_string(harness.resets_seen(1)) +
                  ", expected one per rollback");
  part.expect(!harness.fail_safe_seen(), "fail-safe entered");
  uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, part);
  part.expect((sticky & ~(expected ? 1u : 0u)) == 0, "fault sources other than the mismatch raised (SRC_INT " + std::to_string(sticky) + ")");

  if (harness.hung()) {
    const CoreOutputs& out = harness.core(0).outputs();
    std::printf("NOTE %s: hang state: core 0 at log entry %d, core 1 at %d, records after the last beat %d/%d, core 0 "
                "fetch presented %d (araddr 0x%08x len %u), ARREADY %d, m_instr owed %d, m_data owed %d\n",
                part.name.c_str(), harness.core(0).position(), harness.core(1).position(), watch->core[0].records,
                watch->core[1].records, out.iarvalid, out.iaraddr, out.iarlen, harness.dut()->s_c0_instr_arready,
                harness.system().fetches_outstanding(), harness.system().data_outstanding());
  }
  for (size_t index = 0; index < shots->size(); index++) {
    const Snapshot& shot = (*shots)[index];
    std::printf("NOTE %s: mismatch %zu at cycle %llu: records after the last beat %d/%d, core 0 fetch waiting %d, "
                "fetch bursts owed to core 0 %d (wrap %d, incr %d), data reads owed %d, writes held %llu, "
                "beats withheld %d, a handed beat late %d\n",
                part.name.c_str(), index + 1, static_cast<unsigned long long>(shot.cycle), shot.records[0],
                shot.records[1], shot.fetch_waiting, shot.bursts, shot.wraps, shot.incrs, shot.reads,
                static_cast<unsigned long long>(shot.writes_held), shot.throttled, shot.late);
  }
  if (starve) std::printf("NOTE %s: memory refused fetches in %d turns before the trigger\n", part.name.c_str(), *turns);
  if (carrier->second >= 0)
    std::printf("NOTE %s: the upset record has pc 0x%08x, log entries with that pc before it %d\n", part.name.c_str(),
                carrier->first, carrier->second);
  part.expect(expected == 0 || !shots->empty(), "no mismatch event");
  if (!shots->empty() && item.check) item.check(harness, *shots, part);
  std::printf("NOTE %s: %llu cycles, %llu records, %zu mismatch events, %zu rollbacks, %llu cycles at the bound (%llu with core 0's "
              "fetch waiting, %llu of them with a beat late), %llu cycles with beats withheld, %llu with a handed beat late\n",
              part.name.c_str(), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(harness.core(0).retired()), harness.mismatches().size(),
              harness.rollbacks().size(), static_cast<unsigned long long>(watch->both_at_bound_cycles),
              static_cast<unsigned long long>(watch->bound_cycles), static_cast<unsigned long long>(watch->late_bound_cycles),
              static_cast<unsigned long long>(watch->withheld_cycles), static_cast<unsigned long long>(watch->late_cycles));
  std::string delays;
  for (const auto& item : watch->delays)
    delays += " " + std::to_string(item.first) + ":" + std::to_string(item.second);
  std::printf("NOTE %s: instruction beats by cycles from m_instr to core 0,%s\n", part.name.c_str(), delays.c_str());
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

const AddressRange RAM{ksl::RAM_BASE, ksl::RAM_BASE + ksl::RAM_SIZE};

// Slow fetches and a deep lookahead: the stand-ins reach the bound with a fetch presented behind four owed ones
HarnessConfig bound_config(const std::string& dir, const std::string& program, uint32_t seed,
                           CoreConfig::FetchShape shape, int fetch_min, int fetch_max) {
  HarnessConfig config = slow_config(dir, program, seed);
  config.core.fetch_shape = shape;
  config.core.lookahead = 24;
  config.core.buffer_words = 48;
  config.core.max_delay = 0;
  config.system.latency_rules = {fixed_latency(RAM.low, RAM.high, fetch_min, fetch_max, 2)};
  config.system.ready_percent = 10;
  return config;
}

void expect_bound(const Snapshot& shot, TestResult& part) {
  part.expect(shot.bound, "at the mismatch the cores were not both at the bound with core 0's fetch waiting");
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void top_fb_bound_mismatch(const std::string& dir, TestResult& result) {
  for (int core : {1, 0}) {
    BoundCase item;
    item.label = "upset_core" + std::to_string(core);
    item.config = bound_config(dir, "device", 70, CoreConfig::FETCH_SINGLE, 32, 32);
    item.config.system.ready_percent = 3;
    item.upset_core = core;
    item.trigger = [](KslHarness&, const PortWatch& watch) { return watch.at_bound(); };
    item.check = [](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) { expect_bound(shots.front(), part); };
    run_bound_case(dir, result, item);
  }
}

void top_fb_bursts_outstanding(const std::string& dir, TestResult& result) {
  // Core 0's fetch waits at the bound behind incrementing bursts
  {
    BoundCase item;
    item.label = "incr";
    item.config = bound_config(dir, "arith", 70, CoreConfig::FETCH_RANDOM, 32, 32);
    item.config.system.ready_percent = 5;
    item.from = 400;
    item.starve = true;
    item.trigger = [](KslHarness&, const PortWatch& watch) { return watch.at_bound() && watch.core[0].owed_of(1, 2) > 0; };
    item.check = [](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) {
      expect_bound(shots.front(), part);
      part.expect(shots.front().incrs > 0, "no incrementing burst was owed to core 0 at the mismatch");
    };
    run_bound_case(dir, result, item);
  }
  // Wrapping bursts, the same case
  {
    BoundCase item;
    item.label = "wrap";
    item.config = bound_config(dir, "arith", 70, CoreConfig::FETCH_WRAP, 32, 32);
    item.config.system.ready_percent = 5;
    item.starve = true;
    item.trigger = [](KslHarness&, const PortWatch& watch) { return watch.at_bound() && watch.core[0].owed_of(2, 4) > 0; };
    item.check = [](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) {
      expect_bound(shots.front(), part);
      part.expect(shots.front().wraps > 0, "no wrapping burst was owed to core 0 at the mismatch");
    };
    run_bound_case(dir, result, item);
  }
}

// Core 0's fetch waits at the bound while the gate withholds beats for the shadow
// state's mark. Memory takes one fetch and then refuses addresses for 100 cycles,
// so core 0 stops at the bound with a fetch presented while the last beats come in.
bool beat_withheld(const PortWatch& watch, uint64_t cycle, uint64_t within) {
  return (watch.last_withheld && watch.last_withheld + within >= cycle) ||
         (watch.last_late && watch.last_late + within >= cycle);
}

void top_fb_throttle_bound(const std::string& dir, TestResult& result) {
  BoundCase item;
  item.label = "bound";
  item.config = bound_config(dir, "device", 70, CoreConfig::FETCH_RANDOM, 8, 32);
  item.config.system.fetch_accept_run = 1;
  item.config.system.fetch_refuse = 100;
  item.trigger = [](KslHarness& h, const PortWatch& watch) {
    return watch.at_bound() && beat_withheld(watch, h.cycle(), 2);
  };
  item.check = [](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) {
    expect_bound(shots.front(), part);
    part.expect(shots.front().throttled || shots.front().late,
                "instruction beats were not withheld at the mismatch, so the throttle was not active");
  };
  run_bound_case(dir, result, item);
}

// The difference comes while beats are withheld, in programs with trap entries
// and CSR writes, which fill the shadow state's queues
void top_fb_throttle(const std::string& dir, TestResult& result) {
  for (const char* program : {"trap", "irq"}) {
    BoundCase item;
    item.label = program;
    item.config = slow_config(dir, program, 64);
    item.config.core.fetch_shape = CoreConfig::FETCH_INCR16;
    item.config.core.lookahead = 24;
    item.config.core.buffer_words = 48;
    item.config.core.max_delay = 0;
    item.config.system.latency_rules = {fixed_latency(RAM.low, RAM.high, 1, 1, 2)};
    item.config.system.ready_percent = 100;
    item.config.system.valid_percent = 100;
    item.from = 300;
    item.trigger = [](KslHarness& h, const PortWatch& watch) { return watch.last_withheld == h.cycle(); };
    item.check = [](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) {
      part.expect(shots.front().throttled, "instruction beats were not withheld at the mismatch, so the throttle was not active");
    };
    run_bound_case(dir, result, item);
  }
}

void top_fb_data_outstanding(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    bool write;
  } cases[] = {{"read", false}, {"held_write", true}};
  for (const auto& kind : cases) {
    BoundCase item;
    item.label = kind.label;
    item.config = bound_config(dir, "stream", 70, CoreConfig::FETCH_SINGLE, 32, 32);
    bool write = kind.write;
    item.trigger = [write](KslHarness&, const PortWatch& watch) {
      return watch.at_bound() && (write ? watch.writes_held() > 0 : watch.core[0].reads > 0);
    };
    item.check = [write](KslHarness&, const std::vector<Snapshot>& shots, TestResult& part) {
      const Snapshot& shot = shots.front();
      expect_bound(shot, part);
      if (write) part.expect(shot.writes_held > 0, "no write of core 0 was held in the gate at the mismatch");
      else part.expect(shot.reads > 0, "no data read of core 0 was owed at the mismatch");
    };
    run_bound_case(dir, result, item);
  }
}

// The second difference comes while core 0's first fetch after the resume is owed
void top_fb_second_rollback(const std::string& dir, TestResult& result) {
  for (const char* program : {"device", "stream"}) {
    BoundCase item;
    item.label = program;
    item.config = bound_config(dir, program, 70, CoreConfig::FETCH_SINGLE, 32, 32);
    item.config.system.ready_percent = 3;
    item.rollbacks = 2;
    item.trigger = [](KslHarness&, const PortWatch& watch) { return watch.at_bound(); };
    item.second = [](KslHarness& h, const PortWatch& watch) {
      uint64_t resume = h.rollbacks().front().resume;
      return h.cycle() <= resume + 80 && (watch.core[0].owed_bursts() > 0 || watch.core[0].fetch_waiting) &&
             watch.core[0].records == 0;
    };
    item.check = [](KslHarness& h, const std::vector<Snapshot>& shots, TestResult& part) {
      expect_bound(shots.front(), part);
      part.expect(shots.size() == 2, "second mismatch not seen");
      if (shots.size() < 2 || h.rollbacks().empty()) return;
      uint64_t resume = h.rollbacks().front().resume;
      part.expect((shots[1].bursts > 0 || shots[1].fetch_waiting) && shots[1].cycle <= resume + 88,
                  "the second mismatch did not come while the first fetches after the resume were owed");
    };
    run_bound_case(dir, result, item);
  }
}

// ----------------------------------------------------------------------------
// Transfers across the end of rst_n
// ----------------------------------------------------------------------------
// The stand-ins are parked and the core ports driven directly. Core 0 presents a
// data read, a four-beat fetch and, one cycle after the read, a write, and holds
// each until its handshake. Core 1 presents the same two cycles later. The read
// and the fetch must complete with the image's words, the write must be answered
// OKAY (its response is posted), no handshake may fall before rst_n is high at
// the core. The APB test sets up a read of ID during reset, which must complete
// with ID once rst_n is high.
struct HeldCase {
  const char* label;
  int start;          // first cycle of core 0's requests, relative to the first cycle with rst_n high
  bool system_ready;  // system readies always high and one-cycle answers
  bool apb;           // APB read set up in the second cycle with rst_n low
};

void run_held_transfers(const std::string& dir, TestResult& result, const std::vector<HeldCase>& cases) {
  for (const auto& item : cases) {
    constexpr uint64_t RESET_AT = 60;
    constexpr int RESET_LENGTH = 6;
    constexpr uint64_t RELEASE = RESET_AT + RESET_LENGTH;
    constexpr uint32_t READ_ADDRESS = ksl::RAM_BASE + 0x40, WRITE_ADDRESS = ksl::RAM_BASE + 0x200;
    constexpr uint8_t READ_ID = 1, FETCH_ID = 2, WRITE_ID = 3, FETCH_BEATS = 4;

    HarnessConfig config = slow_config(dir, "ldst", 67);
    config.park_cores = true;
    config.watchdog = RELEASE + 1500;
    // The read is presented while the core is still in its reset and held into its first cycle, where the write
    // joins it, so the core's own view has both first presented together.
    config.planted_breaks = {"presented a load and a store first in the same cycle"};
    if (item.system_ready) {
      config.system.read_min = config.system.read_max = 1;
      config.system.write_min = config.system.write_max = 1;
      config.system.ready_percent = 100;
      config.system.valid_percent = 100;
    }
    KslHarness harness(config);
    TestResult part;
    part.name = result.name + "/" + item.label;
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }

    struct Probe {
      bool read_pending[2] = {true, true}, fetch_pending[2] = {true, true};
      bool aw_pending[2] = {true, true}, w_pending[2] = {true, true};
      uint64_t read_accepted[2] = {0, 0}, fetch_accepted[2] = {0, 0}, aw_accepted[2] = {0, 0}, w_accepted[2] = {0, 0};
      std::vector<ResponseBeat> read[2], fetch[2], response[2];
      bool apb_queued = false;
      uint64_t apb_done = 0;
      uint32_t apb_data = 0;
      bool apb_error = false;
      uint64_t first_instr_ar = 0, first_data_ar = 0;
    };
    auto probe = std::make_shared<Probe>();
    uint64_t first = static_cast<uint64_t>(static_cast<int64_t>(RELEASE) + item.start);
    bool across = item.apb;

    harness.reset();
    harness.check_parked_ports(true);
    harness.schedule_reset(RESET_AT, RESET_LENGTH);
    // The write follows the read by one cycle at the earliest and never before rst_n, so that the
    // gate sees the read first (a core never presents both first in one cycle)
    auto presenting = [first](KslHarness& h, int core, int offset) {
      uint64_t start = offset ? std::max(first + 1, RELEASE + 1) : first;
      return h.cycle() >= start + 2u * static_cast<uint64_t>(core);
    };
    harness.drive_override = [=](KslHarness& h, int core, CoreOutputs& out) {
      clear_requests(out);
      if (presenting(h, core, 0) && probe->read_pending[core]) request_read(out, READ_ID, READ_ADDRESS);
      if (presenting(h, core, 0) && probe->fetch_pending[core]) request_fetch(out, FETCH_ID, ksl::RESET_PC, FETCH_BEATS);
      if (presenting(h, core, 1) && probe->aw_pending[core]) request_write_address(out, WRITE_ID, WRITE_ADDRESS);
      if (presenting(h, core, 1) && probe->w_pending[core]) request_write_data(out, 0x5A5AC3C3u);
    };
    harness.on_inputs = [=](KslHarness& h, const CoreInputs* in) {
      Vksl_dual_top* top = h.dut();
      for (int core = 0; core < 2; core++) {
        if (presenting(h, core, 0) && probe->read_pending[core] && in[core].arready) {
          probe->read_pending[core] = false;
          probe->read_accepted[core] = h.cycle();
        }
        if (presenting(h, core, 0) && probe->fetch_pending[core] && in[core].iarready) {
          probe->fetch_pending[core] = false;
          probe->fetch_accepted[core] = h.cycle();
        }
        if (presenting(h, core, 1) && probe->aw_pending[core] && in[core].awready) {
          probe->aw_pending[core] = false;
          probe->aw_accepted[core] = h.cycle();
        }
        if (presenting(h, core, 1) && probe->w_pending[core] && in[core].wready) {
          probe->w_pending[core] = false;
          probe->w_accepted[core] = h.cycle();
        }
        if (h.cycle() < RESET_AT) continue;
        if (in[core].rvalid) probe->read[core].push_back({h.cycle(), in[core].rid, in[core].rresp, in[core].rdata, in[core].rlast});
        if (in[core].irvalid)
          probe->fetch[core].push_back({h.cycle(), in[core].irid, in[core].irresp, in[core].irdata, in[core].irlast});
        if (in[core].bvalid) probe->response[core].push_back({h.cycle(), in[core].bid, in[core].bresp, 0, true});
      }
      if (!probe->first_instr_ar && h.cycle() > RESET_AT && top->m_instr_arvalid && top->m_instr_arready)
        probe->first_instr_ar = h.cycle();
      if (!probe->first_data_ar && h.cycle() > RESET_AT && top->m_data_arvalid && top->m_data_arready)
        probe->first_data_ar = h.cycle();
      if (probe->apb_queued && !probe->apb_done && top->s_apb_psel && top->s_apb_penable && top->s_apb_pready) {
        probe->apb_done = h.cycle();
        probe->apb_data = top->s_apb_prdata;
        probe->apb_error = top->s_apb_pslverr;
      }
    };
    harness.on_cycle = [=](KslHarness& h) {
      // Set up in the second cycle with rst_n low, after the harness has emptied its queue
      if (across && !probe->apb_queued && h.cycle() == RESET_AT + 2) {
        h.queue_read_across_reset(ksl_reg::ID);
        probe->apb_queued = true;
      }
    };
    harness.run();
    harness.drive_override = nullptr;
    harness.on_inputs = nullptr;
    harness.on_cycle = nullptr;
    harness.check_run(part, false);

    uint64_t release = harness.reset_release_cycle();
    part.expect(release == RELEASE, "rst_n rose in cycle " + std::to_string(release) + ", expected " + std::to_string(RELEASE));
    for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    uint32_t read_word = ksl::read_image_word(harness.trace().image, READ_ADDRESS);
    for (int core = 0; core < 2; core++) {
      std::string name = "core " + std::to_string(core) + " ";
      uint64_t awake = release + 2u * static_cast<uint64_t>(core);
      std::printf("NOTE %s: %spresented from cycle %llu, rst_n high at the core from %llu; accepted: read %llu, "
                  "fetch %llu, AW %llu, W %llu\n",
                  part.name.c_str(), name.c_str(), static_cast<unsigned long long>(first + 2u * core),
                  static_cast<unsigned long long>(awake), static_cast<unsigned long long>(probe->read_accepted[core]),
                  static_cast<unsigned long long>(probe->fetch_accepted[core]),
                  static_cast<unsigned long long>(probe->aw_accepted[core]),
                  static_cast<unsigned long long>(probe->w_accepted[core]));
      const uint64_t accepted[4] = {probe->read_accepted[core], probe->fetch_accepted[core], probe->aw_accepted[core],
                                    probe->w_accepted[core]};
      const char* channels[4] = {"data AR", "fetch AR", "AW", "W"};
      for (int channel = 0; channel < 4; channel++) {
        part.expect(accepted[channel] != 0, name + channels[channel] + " never accepted");
        part.expect(accepted[channel] == 0 || accepted[channel] >= awake,
                    name + channels[channel] + " accepted in cycle " + std::to_string(accepted[channel]) +
                        ", before rst_n was high at the core");
      }
      expect_read_answer(part, name, probe->read[core], READ_ID, read_word);
      expect_fetch_answer(part, name, probe->fetch[core], FETCH_ID, FETCH_BEATS, harness.trace().image);
      const auto& response = probe->response[core];
      part.expect(response.size() == 1 && response[0].id == WRITE_ID && response[0].resp == 0,
                  name + "write not answered once with OKAY and its ID (" + std::to_string(response.size()) + " responses)");
    }
    for (int channel = 0; channel < 2; channel++) {
      uint64_t lead = channel ? probe->fetch_accepted[0] : probe->read_accepted[0];
      uint64_t trail = channel ? probe->fetch_accepted[1] : probe->read_accepted[1];
      part.expect(trail == lead + 2, std::string(channel ? "fetch" : "data read") +
                                         " taken from core 1 not two cycles after core 0");
    }
    part.expect(probe->first_instr_ar >= release && probe->first_data_ar >= release,
                "a system-side request was accepted before rst_n was high");
    if (across) {
      const auto& captured = harness.captured_reads();
      std::printf("NOTE %s: APB read set up during reset completed in cycle %llu\n", part.name.c_str(),
                  static_cast<unsigned long long>(probe->apb_done));
      part.expect(probe->apb_done >= release, "APB read set up during reset completed in cycle " +
                                                  std::to_string(probe->apb_done) + ", before rst_n rose");
      part.expect(!captured.empty() && captured[0].setup_cycle < release && !captured[0].slverr &&
                      captured[0].data == ksl_reg::ID_VALUE && probe->apb_data == ksl_reg::ID_VALUE && !probe->apb_error,
                  "APB read of ID set up during reset did not complete with ID and no error");
    }
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

void top_rst_held_transfers(const std::string& dir, TestResult& result) {
  run_held_transfers(dir, result, {{"in_reset", -4, false, false}, {"first_cycle", 0, false, false},
                                   {"in_reset_system_ready", -4, true, false}});
}

void top_rst_apb_in_reset(const std::string& dir, TestResult& result) {
  run_held_transfers(dir, result, {{"apb_in_reset", 0, false, true}});
}

// Upset 948 of the dual campaign, on the campaign's settings: core 0's retire
// instruction word, bit 31, armed in cycle 238 of camp_101. The second case arms
// the same flip on the record's own pc.
HarnessConfig campaign_settings(const std::string& dir) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "camp_101";
  config.seed = 1;
  config.watchdog = 20000;
  config.drain_cycles = 100;
  config.system.read_min = 1;
  config.system.read_max = 32;
  config.system.write_min = 1;
  config.system.write_max = 32;
  config.system.ready_percent = 70;
  config.system.valid_percent = 80;
  config.core.max_delay = 1;
  config.core.data_depth = 4;
  config.core.lookahead = 16;
  config.core.buffer_words = 32;
  config.poll_occupancy = true;
  return config;
}

void top_fb_campaign_hang(const std::string& dir, TestResult& result) {
  constexpr uint64_t UPSET_CYCLE = 238;
  for (bool by_pc : {false, true}) {
    BoundCase item;
    item.label = by_pc ? "at_pc" : "at_cycle";
    item.config = campaign_settings(dir);
    item.upset_core = 0;
    item.upset.target = UpsetTarget::RETIRE_INSN;
    item.upset.bit = 31;
    item.from = UPSET_CYCLE;
    item.trigger = [](KslHarness& h, const PortWatch&) { return h.cycle() == UPSET_CYCLE; };
    if (by_pc) {
      item.at_pc = true;
      item.upset.at_pc = CAMPAIGN_UPSET_PC;
      item.upset.occurrence = CAMPAIGN_UPSET_OCCURRENCE;
    }
    run_bound_case(dir, result, item);
  }
}

// The same program without an upset, on harness seeds whose timing lets a fetch
// meet a held store in its block while the cores stand at the bound
void top_fb_store_near_fetch(const std::string& dir, TestResult& result) {
  for (uint32_t seed : {7u, 39u}) {
    BoundCase item;
    item.label = "seed" + std::to_string(seed);
    item.config = campaign_settings(dir);
    item.config.seed = seed;
    item.rollbacks = 0;
    item.trigger = [](KslHarness&, const PortWatch&) { return false; };
    run_bound_case(dir, result, item);
  }
}

}  // namespace

const std::vector<TestCase>& fetchbound_tests() {
  static const std::vector<TestCase> tests = {
      {"top_fb_bound_mismatch", top_fb_bound_mismatch},
      {"top_fb_bursts_outstanding", top_fb_bursts_outstanding},
      {"top_fb_throttle", top_fb_throttle},
      {"top_fb_throttle_bound", top_fb_throttle_bound},
      {"top_fb_data_outstanding", top_fb_data_outstanding},
      {"top_fb_second_rollback", top_fb_second_rollback},
      {"top_fb_campaign_hang", top_fb_campaign_hang},
      {"top_fb_store_near_fetch", top_fb_store_near_fetch},
      {"top_rst_held_transfers", top_rst_held_transfers},
      {"top_rst_apb_in_reset", top_rst_apb_in_reset},
  };
  return tests;
}
