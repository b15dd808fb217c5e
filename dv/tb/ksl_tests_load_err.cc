// ============================================================================
// ksl_tests_load_err.cc : loads answered with SLVERR or DECERR
// ============================================================================
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_output_compare.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"

namespace {

using ksl_check::DifferenceTracker;
using ksl_check::ModelRun;
using ksl_check::read_register;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr uint8_t RESP_SLVERR = 2, RESP_DECERR = 3;
constexpr uint32_t SCRATCH = ksl_dev::BASE + ksl_dev::SCRATCH;
constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;
constexpr uint32_t PAGE_MASK = 0xFFFFF000u;
constexpr int NEWER_REQUESTS = 17;      // taken behind a late load, more than the 16 positions of the error bits
constexpr uint64_t HOLD_LIMIT = 2000;   // cycles a held answer or fetch waits at most

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t symbol(KslHarness& harness, const char* name) {
  if (!harness.trace().has_symbol(name)) throw std::runtime_error(std::string("symbol missing: ") + name);
  return harness.trace().symbol(name);
}

LatencyRule fixed_latency(uint32_t low, uint32_t high, int read) {
  LatencyRule rule;
  rule.range = {low, high};
  rule.read_min = rule.read_max = read;
  rule.write_min = 1;
  rule.write_max = 4;
  return rule;
}

Upset upset_at(int core, UpsetTarget target, int bit, uint32_t pc, int delay = 0) {
  Upset upset;
  upset.core = core;
  upset.target = target;
  upset.bit = bit;
  upset.at_pc = pc;
  upset.delay = delay;
  return upset;
}

// ----------------------------------------------------------------------------
// Reference model of the run
// ----------------------------------------------------------------------------
// System traffic, collector state and dropped errors against the model
void check_with_model(KslHarness& harness, const DifferenceTracker& tracker, TestResult& part) {
  ModelRun run;
  if (!ksl_check::check_with_model(harness, tracker.plan, part, run)) return;
  for (int index = 0; index < 2; index++)
    part.expect(harness.core(index).late_errors() == run.prediction.errors_dropped,
                "core " + std::to_string(index) + " took " + std::to_string(harness.core(index).late_errors()) +
                    " error answers to loads that had retired, the model predicts " +
                    std::to_string(run.prediction.errors_dropped));
  std::printf("NOTE %s: model predicts %zu system accesses, %u faulted loads, %u dropped errors, %u..%u rollbacks\n",
              part.name.c_str(), run.prediction.traffic.size(), run.prediction.loads_faulted,
              run.prediction.errors_dropped, run.prediction.collector.rollbacks_min,
              run.prediction.collector.rollbacks_max);
}

// ----------------------------------------------------------------------------
// Watch of core 0's data reads
// ----------------------------------------------------------------------------
// Every read uses ID 0, so answers come in acceptance order. An answer must be an error exactly when its
// address answers with one.
struct ReadWatch {
  struct Answer {
    uint64_t cycle;
    uint32_t address;
    uint8_t  resp;
    int      older_open;    // reads accepted before it and not answered at its acceptance
    int      newer_taken;   // requests taken after it by the cycle of its answer
  };
  struct Open {
    uint32_t address;
    int      older_open;
    int      taken_at;
  };
  std::vector<AddressRange> errors;
  std::deque<Open> open;
  std::vector<Answer> answers;
  int taken = 0;            // data requests taken from core 0
  std::vector<std::string> failures;

  bool error_address(uint32_t address) const {
    for (const auto& range : errors)
      if (range.contains(address)) return true;
    return false;
  }

  void sample(KslHarness& harness, const CoreInputs& in) {
    const CoreOutputs& out = harness.core(0).outputs();
    if (in.rvalid && out.rready) {
      if (open.empty()) {
        if (failures.size() < 4) failures.push_back("read answer in cycle " + std::to_string(harness.cycle()) + " with no read open");
      } else {
        const Open& read = open.front();
        answers.push_back({harness.cycle(), read.address, in.rresp, read.older_open, taken - read.taken_at});
        bool error = error_address(read.address);
        if ((in.rresp != 0) != error && failures.size() < 4)
          failures.push_back("read of " + hex(read.address) + " answered with response " + std::to_string(in.rresp) +
                             " in cycle " + std::to_string(harness.cycle()) + ", expected " +
                             (error ? "an error" : "OKAY"));
        open.pop_front();
      }
    }
    if (out.arvalid && in.arready) {
      open.push_back({out.araddr, static_cast<int>(open.size()), taken + 1});
      taken++;
    }
    if (out.awvalid && in.awready) taken++;
  }

  // A rollback drops the reads that core 0 will not be answered
  void core_reset() { open.clear(); }

  const Answer* find(uint32_t address, int occurrence = 0) const {
    for (const auto& answer : answers)
      if (answer.address == address && occurrence-- == 0) return &answer;
    return nullptr;
  }
};

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
struct Scenario {
  std::string label;
  HarnessConfig config;
  std::vector<Upset> upsets;
  const char* count_store = nullptr;   // device store whose next record differs, held until it is released
  int count_store_index = 0;           // its place among the program's writes of SCRATCH
  int count_store_core = 1;            // copy whose record differs
  std::function<void(KslHarness&, ReadWatch&)> prepare;
  std::function<void(KslHarness&, const ReadWatch&, TestResult&)> verify;
  int rollbacks = 1;
};

HarnessConfig load_err_config(uint32_t seed) {
  HarnessConfig config;
  config.program = "load_err";
  config.seed = seed;
  config.watchdog = 60000;
  config.core.data_depth = 4;
  config.core.lookahead = 8;
  config.core.buffer_words = 16;
  config.core.rotate_data_ids = false;
  config.core.ready_percent = 100;
  config.core.fetch_shape = CoreConfig::FETCH_SINGLE;
  config.core.store_retire = CoreConfig::STORE_EARLY;
  config.system.latency_rules = {fixed_latency(ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE, 2)};
  return config;
}

bool load_program(const std::string& dir, Trace& program, TestResult& result) {
  std::string error;
  if (program.load(dir, "load_err", error)) return true;
  result.failures.push_back("program load_err not loaded: " + error);
  return false;
}

struct StoreWatch {
  uint64_t shown = 0, released = 0;
  int scratch_writes = 0;
};

void run(const std::string& dir, TestResult& result, Scenario item) {
  item.config.program_dir = dir;
  KslHarness harness(item.config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  harness.reset();
  auto watch = std::make_shared<ReadWatch>();
  auto tracker = std::make_shared<DifferenceTracker>();
  auto store = std::make_shared<StoreWatch>();
  watch->errors = {{ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE}};
  for (const auto& range : item.config.system.error_ranges) watch->errors.push_back(range);
  uint32_t store_pc = 0, held_word = 0;
  try {
    for (const auto& upset : item.upsets) harness.arm_upset(upset);
    if (item.count_store) {
      store_pc = symbol(harness, item.count_store);
      uint32_t next = symbol(harness, (std::string(item.count_store) + "_next").c_str());
      held_word = next & ~3u;
      harness.arm_upset(upset_at(item.count_store_core, UpsetTarget::RETIRE_PC, 2, next));
      harness.system().held_fetches = {{held_word, held_word + 4}};
    }
    if (item.prepare) item.prepare(harness, *watch);
  } catch (const std::exception& error) {
    result.failures.push_back(part.name + ": " + error.what());
    return;
  }
  int store_index = item.count_store_index;
  auto previous = harness.on_inputs;
  harness.on_inputs = [=](KslHarness& h, const CoreInputs* in) {
    if (previous) previous(h, in);
    if (!in[0].rst_n) watch->core_reset();
    else watch->sample(h, in[0]);

    // The device store leaves before the record that differs can be compared
    Vksl_dual_top* top = h.dut();
    const CoreOutputs& out = h.core(0).outputs();
    if (store_pc && !store->shown && out.awvalid && out.awaddr == SCRATCH && store->scratch_writes == store_index)
      store->shown = h.cycle();
    if (top->m_data_awvalid && top->m_data_awready && top->m_data_awaddr == SCRATCH) {
      if (store->scratch_writes == store_index && !store->released) store->released = h.cycle();
      store->scratch_writes++;
    }
    bool late = store->shown && h.cycle() > store->shown + HOLD_LIMIT;
    if ((store->released || late) && !h.system().held_fetches.empty()) h.system().held_fetches.clear();
  };
  harness.on_cycle = [tracker](KslHarness& h) { tracker->sample(h); };

  uint64_t cycles = harness.run();
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
  harness.check_run(part);
  harness.check_timing(part);
  harness.report_measurements(part.name);
  for (const auto& text : watch->failures) part.failures.push_back(text);

  part.expect(static_cast<int>(harness.rollbacks().size()) == item.rollbacks,
              std::to_string(harness.rollbacks().size()) + " rollbacks, the scenario makes " +
                  std::to_string(item.rollbacks));
  if (store_pc) {
    uint64_t mismatch = 0;
    for (const auto& event : harness.mismatches())
      if (event.cycle > store->shown && store->shown) {
        mismatch = event.cycle;
        break;
      }
    part.expect(store->released && mismatch && store->released < mismatch,
                "the device store at " + hex(store_pc) + " did not leave before the mismatch, so it was not logged");
    bool resumed = false;
    for (int position : harness.core(0).rewinds()) resumed |= harness.trace().entries[position].pc == store_pc;
    part.expect(resumed, "core 0 never resumed at the logged device store");
  }
  check_with_model(harness, *tracker, part);
  if (item.verify) item.verify(harness, *watch, part);

  std::printf("NOTE %s: %llu cycles, %llu records, %zu mismatch events, %zu rollbacks\n", part.name.c_str(),
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(harness.core(0).retired()),
              harness.mismatches().size(), harness.rollbacks().size());
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// The load is answered with an error behind three older loads of slow memory that retired before their data.
// The trap record of the load counts as a memory instruction, so the device store after it is logged at the
// right sequence number and the replay after its rollback matches it.
void top_load_err_older(const std::string& dir, TestResult& result) {
  Trace program;
  if (!load_program(dir, program, result)) return;
  uint32_t slow = program.symbol("slow_words");
  const struct {
    const char* label;
    bool normal;
    uint8_t resp;
    uint32_t seed;
  } cases[] = {{"normal_slverr", true, RESP_SLVERR, 81}, {"normal_decerr", true, RESP_DECERR, 82},
               {"device_slverr", false, RESP_SLVERR, 83}, {"device_decerr", false, RESP_DECERR, 84}};
  for (const auto& entry : cases) {
    Scenario item;
    item.label = entry.label;
    item.config = load_err_config(entry.seed);
    item.config.system.error_resp = entry.resp;
    // Window 1 makes the device page normal memory
    if (entry.normal)
      item.config.setup_writes = {{ksl_reg::WIN_BASE0 + 8, ksl_dev::BASE | 1u}, {ksl_reg::WIN_MASK0 + 8, PAGE_MASK}};
    item.count_store = "older_count";
    item.count_store_index = 0;
    item.config.system.latency_rules.push_back(fixed_latency(slow, slow + 16, 40));
    item.prepare = [](KslHarness& harness, ReadWatch&) {
      for (int index = 0; index < 2; index++) harness.core(index).early_x0_loads = true;
    };
    uint8_t resp = entry.resp;
    item.verify = [resp](KslHarness& harness, const ReadWatch& watch, TestResult& part) {
      const ReadWatch::Answer* answer = watch.find(ERROR_WORD);
      part.expect(answer != nullptr, "core 0 never got an answer to the load of " + hex(ERROR_WORD));
      if (!answer) return;
      part.expect(answer->older_open >= 1, "no older read was open when the error load was taken, so the case was not "
                                           "reached");
      std::printf("NOTE %s: error load taken with %d older reads open, answered in cycle %llu with response %u "
                  "(system gave %u)\n",
                  part.name.c_str(), answer->older_open, static_cast<unsigned long long>(answer->cycle), answer->resp,
                  resp);
    };
    run(dir, result, item);
  }
}

// A load into x0 retires before its data, and memory keeps its answer until 17 newer loads and stores have been
// taken, so its sequence number has been given out again when the error comes. The error reaches the core behind
// no younger answer and changes no count, so the trap of the error load after it and the replay of the device
// store after that still match.
void top_load_err_late(const std::string& dir, TestResult& result) {
  Trace program;
  if (!load_program(dir, program, result)) return;
  const struct {
    const char* label;
    const char* load;
    bool device;
    uint32_t seed;
  } cases[] = {{"normal_seed85", "late_normal_load", false, 85}, {"device_seed86", "late_device_load", true, 86}};
  uint32_t slow = program.symbol("slow_words");
  for (const auto& entry : cases) {
    Scenario item;
    item.label = entry.label;
    item.config = load_err_config(entry.seed);
    uint32_t load_pc = program.symbol(entry.load);
    int index = program.find_pc(load_pc);
    if (index < 0) {
      result.failures.push_back(item.label + ": label " + entry.load + " not executed");
      continue;
    }
    uint32_t word = program.entries[index].address & ~3u;
    item.config.system.error_ranges = {{word, word + 4}};
    item.config.system.latency_rules.push_back(fixed_latency(slow, slow + 16, 8));
    if (entry.device) item.config.errored_reads = {load_pc};
    item.count_store = "late_count";
    item.count_store_index = 1;
    item.prepare = [word](KslHarness& harness, ReadWatch& watch) {
      for (int copy = 0; copy < 2; copy++) {
        harness.core(copy).early_x0_loads = true;
        harness.core(copy).late_errors_allowed = true;
      }
      harness.system().held_reads = {{word, word + 4}};

      // Memory keeps the answer until core 0 has had the newer requests taken
      auto taken_at = std::make_shared<int>(-1);
      auto since = std::make_shared<uint64_t>(0);
      ReadWatch* reads = &watch;
      harness.on_inputs = [word, taken_at, since, reads](KslHarness& h, const CoreInputs* in) {
        const CoreOutputs& out = h.core(0).outputs();
        if (*taken_at < 0 && out.arvalid && in[0].arready && (out.araddr & ~3u) == word) {
          *taken_at = reads->taken + 1;
          *since = h.cycle();
        }
        bool enough = *taken_at >= 0 && reads->taken - *taken_at >= NEWER_REQUESTS;
        bool late = *since && h.cycle() > *since + HOLD_LIMIT;
        if ((enough || late) && !h.system().held_reads.empty()) h.system().held_reads.clear();
      };
    };
    item.verify = [word](KslHarness& harness, const ReadWatch& watch, TestResult& part) {
      const ReadWatch::Answer* answer = watch.find(word);
      part.expect(answer != nullptr, "core 0 never got the answer to the late load of " + hex(word));
      if (!answer) return;
      part.expect(answer->newer_taken >= NEWER_REQUESTS,
                  "the late answer came after " + std::to_string(answer->newer_taken) + " newer requests, fewer than " +
                      std::to_string(NEWER_REQUESTS) + ", so the case was not reached");
      for (int copy = 0; copy < 2; copy++)
        part.expect(harness.core(copy).early_retired_loads() > 0,
                    "core " + std::to_string(copy) + " retired no load before its data");
      std::printf("NOTE %s: late answer in cycle %llu with response %u after %d newer requests\n", part.name.c_str(),
                  static_cast<unsigned long long>(answer->cycle), answer->resp, answer->newer_taken);
    };
    run(dir, result, item);
  }
}

// A device load is answered with SLVERR and logged. Its trap record does not commit before the rollback, either
// because it differs (the answer came before the mismatch) or because core 1's RREADY differs while the read is
// out (the answer comes after it). The re-executed load is answered from the log, the device sees the read once,
// and the trap counts as a memory instruction, so the device store after it replays in a second rollback.
void top_load_err_replay(const std::string& dir, TestResult& result) {
  Trace program;
  if (!load_program(dir, program, result)) return;
  const struct {
    const char* label;
    bool answer_first;
    uint32_t seed;
  } cases[] = {{"answered_before_seed87", true, 87}, {"answered_after_seed88", false, 88}};
  // The load traps in the Spike run, so its entry is a trap entry
  uint32_t load_pc = program.symbol("replay_error_load");
  const TraceEntry* fault = nullptr;
  for (const auto& entry : program.entries)
    if (entry.pc == load_pc && entry.kind == TraceEntry::EXCEPTION && entry.access == TraceEntry::LOAD) fault = &entry;
  if (!fault) {
    result.failures.push_back("the load at replay_error_load does not take an access fault in the Spike run");
    return;
  }
  uint32_t address = fault->address;
  for (const auto& entry : cases) {
    Scenario item;
    item.label = entry.label;
    item.config = load_err_config(entry.seed);
    item.config.system.latency_rules = {fixed_latency(address, address + 4, entry.answer_first ? 2 : 24),
                                        fixed_latency(ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE, 2)};
    item.rollbacks = 2;
    if (entry.answer_first) item.upsets = {upset_at(1, UpsetTarget::RETIRE_CSR_DATA, 0, load_pc)};
    else item.upsets = {upset_at(1, UpsetTarget::DATA_RREADY, 0, load_pc, 12)};
    // The second rollback starts in core 0, whose upset slot is free
    item.count_store = "replay_count";
    item.count_store_index = 2;
    item.count_store_core = 0;
    bool answer_first = entry.answer_first;
    item.verify = [address, answer_first](KslHarness& harness, const ReadWatch& watch, TestResult& part) {
      std::vector<const SystemAccess*> reads;
      for (const auto& access : harness.system().data_log)
        if (!access.write && access.addr == address) reads.push_back(&access);
      part.expect(reads.size() == 1, "the device saw " + std::to_string(reads.size()) + " reads of " + hex(address) +
                                         ", the program makes 1");
      uint64_t mismatch = harness.mismatches().empty() ? 0 : harness.mismatches().front().cycle;
      if (!reads.empty() && mismatch) {
        part.expect(reads[0]->cycle < mismatch, "the error load left after the mismatch, so it was not logged");
        bool before = reads[0]->resp_seen && reads[0]->resp_cycle < mismatch;
        part.expect(before == answer_first, std::string("the system answered the error load ") +
                                                (before ? "before" : "after") + " the mismatch, the case needs " +
                                                (answer_first ? "before" : "after"));
      }
      const ReadWatch::Answer* replayed = watch.find(address, answer_first ? 1 : 0);
      part.expect(replayed && replayed->resp != 0 && (!mismatch || replayed->cycle > mismatch),
                  "core 0 was not answered with an error for the re-executed load after the rollback");
      if (replayed)
        std::printf("NOTE %s: re-executed error load answered in cycle %llu with response %u, mismatch in %llu\n",
                    part.name.c_str(), static_cast<unsigned long long>(replayed->cycle), replayed->resp,
                    static_cast<unsigned long long>(mismatch));
    };
    run(dir, result, item);
  }
}

// A load answered with an error sets the error flag of its sequence number, and exactly 15 memory instructions
// later a load takes its access fault before the access, so no request takes that number on. The early fault
// is no memory instruction, because Kaslo-DCLS did not answer it, so the device store after it is logged at the
// number the gate gives it and its replay after a rollback matches.
void top_load_err_early_fault(const std::string& dir, TestResult& result) {
  Trace program;
  if (!load_program(dir, program, result)) return;
  uint32_t error_pc = program.symbol("early_fault_error"), fault_pc = program.symbol("early_fault_load");

  // Memory instructions between the two trap entries, counted as the shadow state counts them
  int first = -1, last = -1, between = 0;
  for (size_t index = 0; index < program.entries.size(); index++) {
    const TraceEntry& entry = program.entries[index];
    bool fault = entry.kind == TraceEntry::EXCEPTION && entry.access == TraceEntry::LOAD;
    if (fault && entry.pc == error_pc && first < 0) first = static_cast<int>(index);
    if (fault && entry.pc == fault_pc && first >= 0 && last < 0) last = static_cast<int>(index);
    if (first >= 0 && last < 0 && static_cast<int>(index) > first && (entry.requests_data() || fault)) between++;
  }
  if (first < 0 || last < 0) {
    result.failures.push_back("the loads at early_fault_error and early_fault_load do not both fault in the Spike run");
    return;
  }
  if (between != 15) {
    result.failures.push_back(std::to_string(between) + " memory instructions lie between the error load and the early "
                              "fault, the case needs 15");
    return;
  }
  uint32_t address = program.entries[last].address;
  for (uint32_t seed : {89u, 90u}) {
    Scenario item;
    item.label = "seed" + std::to_string(seed);
    item.config = load_err_config(seed);
    item.config.core.faults_before_access = {fault_pc};
    item.count_store = "early_count";
    item.count_store_index = 3;
    item.verify = [address](KslHarness& harness, const ReadWatch&, TestResult& part) {
      for (const auto& access : harness.system().data_log)
        part.expect(access.write || access.addr != address,
                    "the load that faults before its access reached the system in cycle " + std::to_string(access.cycle));
    };
    run(dir, result, item);
  }
}

}  // namespace

const std::vector<TestCase>& load_err_tests() {
  static const std::vector<TestCase> tests = {
      {"top_load_err_older", top_load_err_older},
      {"top_load_err_late", top_load_err_late},
      {"top_load_err_replay", top_load_err_replay},
      {"top_load_err_early_fault", top_load_err_early_fault},
  };
  return tests;
}
