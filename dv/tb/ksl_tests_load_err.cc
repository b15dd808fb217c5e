// ============================================================================
// ksl_tests_load_err.cc : loads answered with SLVERR or DECERR
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_output_compare.h"
#include "ksl_probe.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"

namespace {

using ksl_check::DifferenceTracker;
using ksl_check::ModelRun;
using ksl_check::read_collector;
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

// ----------------------------------------------------------------------------
// Load and store first presented in the same cycle
// ----------------------------------------------------------------------------
// Both stand-ins are parked and their ports driven by one script per copy, which reacts only to its own inputs,
// so core 1 repeats core 0 two cycles later. After a record that sets mtvec, the copy presents a load and a store
// (AW and W together) first in the same cycle, which the contract forbids. The load is answered with SLVERR and
// retires as a load access fault, the store retires at the handler and a last record confirms it. The load must
// never reach the system, the store must reach it as any store, and the protocol source must be raised once
// with the load's address.
namespace same_cycle {

constexpr uint32_t PROLOGUE_PC = 0x80000400u, LOAD_PC = 0x80000404u, HANDLER_PC = 0x80000200u;
constexpr uint32_t INSN_CSRW_MTVEC = 0x30529073u;   // csrw mtvec, t0
constexpr uint32_t INSN_LW = 0x00052283u;           // lw x5, 0(x10)
constexpr uint32_t INSN_SW = 0x00652023u;           // sw x6, 0(x10)
constexpr uint32_t INSN_NOP = 0x00000013u;
constexpr uint16_t CSR_MTVEC = 0x305;
constexpr uint8_t LOAD_ID = 1, STORE_ID = 2;
constexpr uint64_t START = 48;      // cycles out of reset before the requests, after the window setup
constexpr uint64_t RUN = 400;       // cycles after the harness reset
constexpr int RECORDS = 4;

struct Case {
  const char* label;
  uint32_t load;
  uint32_t store;
  uint32_t data;
};

// One copy's script
struct Copy {
  uint64_t awake = 0;               // cycles with its rst_n high
  bool ar_done = false, aw_done = false, w_done = false;
  uint64_t ar_at = 0, aw_at = 0, w_at = 0, first_shown = 0;
  int record = 0;                   // next record of the sequence
  bool record_shown = false;
  std::vector<ResponseBeat> reads, writes;
};

void drive(Copy& copy, const Case& item, CoreOutputs& out, uint64_t cycle) {
  clear_requests(out);
  copy.record_shown = false;
  if (!copy.awake) return;

  // requests, each held until its handshake
  if (copy.awake >= START) {
    if (!copy.first_shown) copy.first_shown = cycle;
    if (!copy.ar_done) request_read(out, LOAD_ID, item.load);
    if (!copy.aw_done) request_write_address(out, STORE_ID, item.store);
    if (!copy.w_done) request_write_data(out, item.data);
  }

  // records in order, each after what it depends on
  bool due = false;
  switch (copy.record) {
    case 0: due = copy.awake >= START - 4; break;
    case 1: due = !copy.reads.empty() && copy.reads.front().cycle < cycle; break;
    case 2: due = copy.aw_done && copy.w_done; break;
    case 3: due = true; break;
    default: break;
  }
  if (!due) return;
  copy.record_shown = true;
  out.retire_valid = true;
  if (copy.record == 0) {
    out.retire_pc = PROLOGUE_PC;
    out.retire_insn = INSN_CSRW_MTVEC;
    out.retire_csr_we = true;
    out.retire_csr_addr = CSR_MTVEC;
    out.retire_csr_data = HANDLER_PC;
  } else if (copy.record == 1) {
    out.retire_pc = LOAD_PC;
    out.retire_insn = INSN_LW;
    out.retire_trap = true;
    out.retire_cause = ksl::CAUSE_LOAD_ACCESS;
    out.retire_csr_data = item.load;
  } else if (copy.record == 2) {
    out.retire_pc = HANDLER_PC;
    out.retire_insn = INSN_SW;
  } else {
    out.retire_pc = HANDLER_PC + 4;
    out.retire_insn = INSN_NOP;
  }
}

void observe(Copy& copy, const CoreOutputs& out, const CoreInputs& in, uint64_t cycle) {
  if (!in.rst_n) {
    copy = Copy();
    return;
  }
  copy.awake++;
  if (out.arvalid && in.arready && !copy.ar_done) {
    copy.ar_done = true;
    copy.ar_at = cycle;
  }
  if (out.awvalid && in.awready && !copy.aw_done) {
    copy.aw_done = true;
    copy.aw_at = cycle;
  }
  if (out.wvalid && in.wready && !copy.w_done) {
    copy.w_done = true;
    copy.w_at = cycle;
  }
  if (in.rvalid && out.rready) copy.reads.push_back({cycle, in.rid, in.rresp, in.rdata, in.rlast});
  if (in.bvalid && out.bready) copy.writes.push_back({cycle, in.bid, in.bresp, 0, true});
  if (copy.record_shown) copy.record++;
}

// The records of the script as the reference model reads a Spike run
ksl_model::Trace script_trace(const Case& item) {
  ksl_model::Trace trace;
  trace.source = "same-cycle script";
  ksl_model::Retired prologue;
  prologue.pc = PROLOGUE_PC;
  prologue.insn = INSN_CSRW_MTVEC;
  prologue.csr_writes = {{CSR_MTVEC, HANDLER_PC}};
  ksl_model::Retired fault;
  fault.pc = LOAD_PC;
  fault.insn = INSN_LW;
  fault.trap = true;
  fault.cause = ksl::CAUSE_LOAD_ACCESS;
  fault.tval = item.load;
  ksl_model::Retired store;
  store.pc = HANDLER_PC;
  store.insn = INSN_SW;
  store.mem = ksl_model::MemKind::kStore;
  store.mem_addr = item.store;
  store.mem_data = item.data;
  store.mem_size = 2;
  ksl_model::Retired last;
  last.pc = HANDLER_PC + 4;
  last.insn = INSN_NOP;
  trace.records = {prologue, fault, store, last};
  return trace;
}

void run(const std::string& dir, TestResult& result, const Case& item) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "ldst";
  config.seed = 91;
  config.park_cores = true;
  config.system.read_min = config.system.read_max = 2;
  config.system.write_min = config.system.write_max = 2;
  config.system.ready_percent = 100;
  config.system.valid_percent = 100;
  config.planted_breaks = {"presented a load and a store first in the same cycle"};
  KslHarness harness(config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }

  // The scripts drive the ports from the first cycle to the last register read, so that no copy changes source
  // while the compare runs
  auto copies = std::make_shared<std::vector<Copy>>(2);
  probe_events().clear();
  harness.check_parked_ports(true);
  harness.drive_override = [copies, item](KslHarness& h, int core, CoreOutputs& out) {
    drive((*copies)[core], item, out, h.cycle());
  };
  harness.on_inputs = [copies](KslHarness& h, const CoreInputs* in) {
    for (int core = 0; core < 2; core++) observe((*copies)[core], h.driven(core), in[core], h.cycle());
  };
  harness.reset();
  harness.step(RUN);
  harness.check_run(part, false);

  // core side, both copies alike
  for (int core = 0; core < 2; core++) {
    const Copy& copy = (*copies)[core];
    std::string name = "core " + std::to_string(core) + " ";
    part.expect(copy.ar_done && copy.aw_done && copy.w_done,
                name + "presented the load and the store from cycle " + std::to_string(copy.first_shown) +
                    ", taken: AR " + std::to_string(copy.ar_at) + ", AW " + std::to_string(copy.aw_at) + ", W " +
                    std::to_string(copy.w_at) + " (0: never)");
    part.expect(copy.reads.size() == 1 && copy.reads[0].id == LOAD_ID && copy.reads[0].resp == RESP_SLVERR &&
                    copy.reads[0].last && copy.reads[0].data == 0,
                name + "load answered with " + std::to_string(copy.reads.size()) + " beats" +
                    (copy.reads.empty() ? std::string()
                                        : ", the first in cycle " + std::to_string(copy.reads[0].cycle) + " with ID " +
                                              std::to_string(copy.reads[0].id) + ", response " +
                                              std::to_string(copy.reads[0].resp) + ", data " + hex(copy.reads[0].data)) +
                    "; expected one beat with ID 1, SLVERR, data 0 and RLAST");
    part.expect(copy.writes.size() == 1 && copy.writes[0].id == STORE_ID && copy.writes[0].resp == 0,
                name + "store answered with " + std::to_string(copy.writes.size()) +
                    " write responses, expected one OKAY with ID 2");
    part.expect(copy.record == RECORDS, name + "presented " + std::to_string(copy.record) + " of its " +
                                            std::to_string(RECORDS) + " records");
  }
  const Copy& leading = (*copies)[0];
  part.expect(leading.first_shown && leading.ar_at && leading.aw_at && leading.w_at,
              "core 0's load or store was never taken");

  // protocol source: one pulse with the load's address, from the handshake to the SLVERR beat
  uint64_t taken = std::max({leading.ar_at, leading.aw_at, leading.w_at});
  uint64_t answered = leading.reads.empty() ? 0 : leading.reads.front().cycle;
  std::vector<ProbeEvent> protocol;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Source && event.value == ksl_model::kSrcProtocol) protocol.push_back(event);
  std::string pulses;
  for (const ProbeEvent& event : protocol)
    pulses += " cycle " + std::to_string(event.cycle) + " info " + hex(event.info) + ";";
  part.expect(protocol.size() == 1, "protocol source (8) pulsed " + std::to_string(protocol.size()) +
                                        " times, expected once, after the handshake in cycle " + std::to_string(taken) +
                                        (pulses.empty() ? std::string() : ":" + pulses));
  if (protocol.size() == 1) {
    part.expect(protocol[0].info == item.load, "protocol source information " + hex(protocol[0].info) +
                                                   ", expected the load's address " + hex(item.load));
    part.expect(protocol[0].cycle >= taken && answered && protocol[0].cycle <= answered,
                "protocol source raised in cycle " + std::to_string(protocol[0].cycle) + ", expected from the "
                "handshake in cycle " + std::to_string(taken) + " to core 0's SLVERR beat in cycle " +
                std::to_string(answered));
  }
  std::printf("NOTE %s: core 0 presented both in cycle %llu, AR taken %llu, AW %llu, W %llu; SLVERR beat %llu; "
              "protocol source%s\n",
              part.name.c_str(), static_cast<unsigned long long>(leading.first_shown),
              static_cast<unsigned long long>(leading.ar_at), static_cast<unsigned long long>(leading.aw_at),
              static_cast<unsigned long long>(leading.w_at), static_cast<unsigned long long>(answered),
              pulses.empty() ? " never raised" : pulses.c_str());

  // system traffic, memory and collector against the reference model
  ksl_model::Config model_config = ksl_check::model_config(harness.config());
  ksl_model::RefModel model(model_config);
  ksl_model::MemoryImage initial;
  initial.write_bytes(ksl::RAM_BASE, harness.trace().image.data(), harness.trace().image.size());
  model.set_initial_memory(initial);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  model.add_answered_inside(LOAD_PC);
  ksl_model::Prediction prediction;
  std::string error;
  if (!model.predict(script_trace(item), prediction, error)) {
    part.failures.push_back("reference model: " + error);
  } else {
    ksl_model::FaultEvent violation;
    violation.kind = ksl_model::FaultEvent::Kind::kProtocol;
    violation.cycle = taken;
    violation.info = item.load;
    model.predict_collector({violation}, prediction);

    ksl_model::Observation observation = ksl_model::observe_system(harness.system(), 0);
    read_collector(harness, observation, part);
    const ksl_model::CollectorReadback& registers = observation.registers;
    observation.timing_bounded = false;
    ksl_model::CheckResult check = ksl_model::check_all(prediction, model_config, initial, observation);
    for (const auto& text : check.failures) part.failures.push_back("model: " + text);
    for (const auto& note : prediction.notes) part.failures.push_back("model: " + note);
    std::printf("NOTE %s: model predicts %zu system accesses, %u committed memory instructions; seen %zu; FF_SOURCE "
                "0x%08x, FF_INFO 0x%08x, SRC_INT 0x%08x, irq_fault_o %d\n",
                part.name.c_str(), prediction.traffic.size(), prediction.committed_memory, observation.traffic.size(),
                registers.ff_source, registers.ff_info, registers.src_int, harness.irq_fault() ? 1 : 0);
  }
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

}  // namespace same_cycle

void top_load_store_same_cycle(const std::string& dir, TestResult& result) {
  const same_cycle::Case cases[] = {
      {"normal", ksl::RAM_BASE + 0x3F00u, ksl::RAM_BASE + 0x3F40u, 0x5A5A0F0Fu},
      {"device", ksl_dev::BASE + ksl_dev::RX_FIFO, SCRATCH, 0xC3C3A5A5u},
  };
  for (const auto& item : cases) same_cycle::run(dir, result, item);
}

}  // namespace

const std::vector<TestCase>& load_err_tests() {
  static const std::vector<TestCase> tests = {
      {"top_load_err_older", top_load_err_older},
      {"top_load_err_late", top_load_err_late},
      {"top_load_err_replay", top_load_err_replay},
      {"top_load_err_early_fault", top_load_err_early_fault},
      {"top_load_store_same_cycle", top_load_store_same_cycle},
  };
  return tests;
}
