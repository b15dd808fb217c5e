// ============================================================================
// ksl_triple_tests_errors.cc : load error tests of the triple build
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <memory>

#include "Vksl_triple_top.h"
#include "ksl_triple_traffic.h"

namespace {

using namespace ksl_triple;

// ----------------------------------------------------------------------------
// Addresses and system behaviour
// ----------------------------------------------------------------------------
constexpr uint8_t RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3;

constexpr uint32_t DATA_BASE = ksl::RAM_BASE + 0xC000u;      // normal memory, slow enough to keep reads outstanding
constexpr uint32_t ERROR_BASE = ksl::RAM_BASE + 0xE000u;     // normal memory answered with SLVERR
constexpr uint32_t SLOW_BASE = ksl::RAM_BASE + 0xE800u;      // normal memory, SLVERR after a long wait
constexpr uint32_t UNMAPPED_BASE = 0x90000000u;              // window 1, no memory behind it (DECERR)
constexpr uint32_t DEVICE_SCRATCH = ksl_dev::BASE + ksl_dev::SCRATCH;
constexpr uint32_t DEVICE_ERROR = ksl_dev::BASE + ksl_dev::ERROR_FIRST + 0x10u;
constexpr uint32_t NO_DEVICE = 0x50000040u;                  // device region, no device (DECERR)
constexpr uint16_t WIN_BASE1 = 0x048, WIN_MASK1 = 0x04C;
constexpr uint16_t CSR_MSTATUS = 0x300, CSR_MTVEC = 0x305, CSR_MEPC = 0x341, CSR_MCAUSE = 0x342, CSR_MTVAL = 0x343;

constexpr int START_DELAY = 40;
constexpr int DATA_LATENCY = 16;
constexpr int SLOW_LATENCY = 150;

// Response of the system model for a single-word read: memory and devices answer OKAY, the error ranges
// SLVERR and an address with nothing behind it DECERR
uint8_t system_response(uint32_t address) {
  bool ram = address - ksl::RAM_BASE < ksl::RAM_SIZE;
  if (KslDevice::is_error(address) || (ram && address >= ERROR_BASE && address < SLOW_BASE + 0x100u)) return RESP_SLVERR;
  if (ram || KslDevice::is_device(address)) return RESP_OKAY;
  return RESP_DECERR;
}

HarnessConfig error_system(const std::string& dir, uint32_t seed) {
  HarnessConfig config = parked_system(dir, seed);
  config.setup_writes = {{WIN_BASE1, UNMAPPED_BASE | 1u}, {WIN_MASK1, 0xFFFF0000u}};
  config.system.read_min = config.system.read_max = 2;
  config.system.write_min = config.system.write_max = 2;
  config.system.error_ranges = {{ERROR_BASE, SLOW_BASE + 0x100u}};
  LatencyRule data;
  data.range = {DATA_BASE, DATA_BASE + 0x1000u};
  data.read_min = data.read_max = DATA_LATENCY;
  LatencyRule slow;
  slow.range = {SLOW_BASE, SLOW_BASE + 0x100u};
  slow.read_min = slow.read_max = SLOW_LATENCY;
  config.system.latency_rules = {data, slow};
  return config;
}

MemoryOp load(uint32_t address, bool early = false) {
  MemoryOp op;
  op.address = address;
  op.fault = system_response(address) != RESP_OKAY;
  op.early = early;
  return op;
}

MemoryOp store(uint32_t address, uint32_t data) {
  MemoryOp op;
  op.store = true;
  op.address = address;
  op.data = data;
  return op;
}

// ----------------------------------------------------------------------------
// Three trapping traffic stand-ins
// ----------------------------------------------------------------------------
struct ErrorBench : TripleTraffic {
  std::vector<ResponseBeat> beats[COPIES];   // data read beats at each copy
  uint64_t core_reset = 0;                   // first cycle of core 0's reset in a restore
};

std::shared_ptr<ErrorBench> attach(KslTripleHarness& harness, std::vector<MemoryOp> ops) {
  auto bench = std::make_shared<ErrorBench>();
  attach_traffic(harness, bench, std::move(ops), START_DELAY, true);
  ErrorBench* self = bench.get();
  bench->watch_copy = [self](KslTripleHarness& h, int index, const CoreOutputs&, const CoreInputs& inputs) {
    if (index == 0 && h.dut()->rst_n && !inputs.rst_n && !h.restores().empty() && !self->core_reset)
      self->core_reset = h.cycle();
    if (inputs.rst_n && inputs.rvalid && self->beats[index].size() < 4096)
      self->beats[index].push_back({h.cycle(), inputs.rid, inputs.rresp, inputs.rdata, inputs.rlast});
  };
  return bench;
}

// ----------------------------------------------------------------------------
// Checks of every run
// ----------------------------------------------------------------------------
// The stand-ins check each answer against the prediction (value, or an error for a load predicted to fault) and
// take a load access fault for every error. Here: every copy saw core 0's beats one cycle per copy later, each
// access reached the system exactly once and in program order per direction, the last store of each word is in
// memory, and no collector source was raised.
void check_errors(KslTripleHarness& harness, ErrorBench& bench, TestResult& part, int restores) {
  check_traffic_run(harness, bench, part);
  for (int source = 0; source < 32; source++)
    part.expect(harness.sources(source).empty(), "source " + std::to_string(source) + " raised");
  int resumed = 0;
  for (const auto& restore : harness.restores()) resumed += restore.resume != 0;
  part.expect(static_cast<int>(harness.restores().size()) == restores && resumed == restores,
              std::to_string(harness.restores().size()) + " restores started and " + std::to_string(resumed) +
                  " resumed, expected " + std::to_string(restores));

  // the same beats at every copy, one cycle apart
  for (int index = 1; index < COPIES; index++) {
    const auto& lead = bench.beats[0];
    const auto& copy = bench.beats[index];
    size_t beat = 0;
    for (; beat < lead.size() && beat < copy.size(); beat++)
      if (copy[beat].cycle != lead[beat].cycle + static_cast<uint64_t>(index) || copy[beat].id != lead[beat].id ||
          copy[beat].resp != lead[beat].resp || copy[beat].data != lead[beat].data)
        break;
    if (beat < lead.size() || beat < copy.size()) {
      std::string seen = beat < copy.size() ? "cycle " + std::to_string(copy[beat].cycle) + " ID " +
                                                  std::to_string(copy[beat].id) + " response " +
                                                  std::to_string(copy[beat].resp) + " data " + hex(copy[beat].data)
                                            : "none";
      std::string lead_beat = beat < lead.size() ? "cycle " + std::to_string(lead[beat].cycle) + " ID " +
                                                       std::to_string(lead[beat].id) + " response " +
                                                       std::to_string(lead[beat].resp) + " data " + hex(lead[beat].data)
                                                 : "none";
      part.failures.push_back("read beat " + std::to_string(beat) + " at core " + std::to_string(index) + ": " + seen +
                              ", core 0 saw " + lead_beat + " (expected " + std::to_string(index) + " cycles later)");
    }
  }

  // system traffic, once per access, in program order per direction
  std::vector<const SystemAccess*> reads, writes;
  for (const auto& access : harness.system().data_log) (access.write ? writes : reads).push_back(&access);
  size_t read = 0, write = 0;
  for (size_t index = 0; index < bench.ops.size(); index++) {
    const MemoryOp& op = bench.ops[index];
    auto& list = op.store ? writes : reads;
    size_t& next = op.store ? write : read;
    bool match = next < list.size() && list[next]->addr == op.address &&
                 (!op.store || list[next]->data == bench.values[index]);
    if (!match) {
      part.failures.push_back("access " + std::to_string(index) + " (" + (op.store ? "store" : "load") + " at " +
                              hex(op.address) + ") is not the next " + (op.store ? "write" : "read") +
                              " on the system port");
      break;
    }
    next++;
  }
  part.expect(read == reads.size() || !part.failures.empty(),
              std::to_string(reads.size() - read) + " system reads beyond the program's loads");
  part.expect(write == writes.size() || !part.failures.empty(),
              std::to_string(writes.size() - write) + " system writes beyond the program's stores");

  check_last_stores(harness, bench, part);
}

// Responses of the faulting loads at core 0, against the system's codes
void note_responses(const std::string& name, ErrorBench& bench, TestResult& part) {
  const TrafficCore& core = *bench.cores[0];
  int faults = 0, errors = 0, codes = 0;
  for (size_t index = 0; index < bench.ops.size(); index++) {
    const MemoryOp& op = bench.ops[index];
    if (op.store || system_response(op.address) == RESP_OKAY) continue;
    faults += !op.early;
    errors += core.timing()[index].resp != RESP_OKAY;
    codes += core.timing()[index].resp == system_response(op.address);
  }
  for (int index = 0; index < COPIES; index++) {
    int expected = 0;
    for (size_t op = 0; op < bench.ops.size() && op < static_cast<size_t>(bench.cores[index]->retired()); op++)
      expected += bench.ops[op].fault && !bench.ops[op].early;
    part.expect(bench.cores[index]->traps_taken() == expected,
                "core " + std::to_string(index) + " took " + std::to_string(bench.cores[index]->traps_taken()) +
                    " load access faults, " + std::to_string(expected) + " loads were predicted to fault");
  }
  std::printf("NOTE %s: %d loads answered with an error, %d of them with the system's own code, %d access faults\n",
              name.c_str(), errors, codes, faults);
}

// The shadow CSRs that a restore must write back, from the records of core 0 before its halt: the prologue sets
// mtvec, a load access fault sets mcause, mtval and the mstatus stack (trap entry), and its handler sets mepc to
// the next access and returns (mret)
void check_restored_csrs(ErrorBench& bench, int last_fault, TestResult& part) {
  // Before any trap mepc, mcause and mtval hold the SRAM's reset codeword, zero. The reset value of the mstatus
  // flops is not specified, so mstatus is checked only after a trap.
  uint32_t mepc = 0, mcause = 0, mtval = 0, mstatus = 0, mstatus_mask = 0;
  if (last_fault >= 0) {
    mstatus_mask = ksl::MSTATUS_MASK;
    mepc = ksl_traffic::op_pc(last_fault + 1);
    mcause = ksl::CAUSE_LOAD_ACCESS;
    mtval = bench.ops[last_fault].address;
    mstatus = 0x1880u;   // trap entry: MPIE = MIE = 0, MPP = 3; mret: MIE = MPIE = 0, MPIE = 1
  }
  const struct {
    uint16_t csr;
    uint32_t value;
    uint32_t mask;
  } expected[] = {{CSR_MTVEC, ksl_traffic::HANDLER_PC, ~0u},
                  {CSR_MEPC, mepc, ~0u},
                  {CSR_MCAUSE, mcause, ~0u},
                  {CSR_MTVAL, mtval, ~0u},
                  {CSR_MSTATUS, mstatus, mstatus_mask}};
  for (int index = 0; index < COPIES; index++) {
    const auto& restored = bench.cores[index]->restored_csrs();
    for (const auto& item : expected) {
      auto found = restored.find(item.csr);
      std::string label = "core " + std::to_string(index) + " CSR " + hex(item.csr);
      if (found == restored.end()) {
        part.failures.push_back(label + " not restored");
        continue;
      }
      part.expect((found->second & item.mask) == item.value,
                  label + " restored " + hex(found->second) + ", the records give " + hex(item.value));
    }
  }
}

struct Run {
  std::string name;
  std::unique_ptr<KslTripleHarness> harness;
  std::shared_ptr<ErrorBench> bench;
  TestResult part;
};

// Runs a stream to its end; restore_at starts a software restore in that cycle (0: none)
bool run_stream(Run& run, const std::string& dir, uint32_t seed, std::vector<MemoryOp> ops, uint64_t restore_at,
                TestResult& result) {
  HarnessConfig config = error_system(dir, seed);
  config.watchdog = 40 * ops.size() + 4000;
  run.harness = std::make_unique<KslTripleHarness>(config);
  if (!run.harness->loaded()) {
    result.failures.push_back(run.name + ": program not loaded: " + run.harness->load_error());
    return false;
  }
  run.bench = attach(*run.harness, std::move(ops));
  if (restore_at)
    run.harness->on_cycle = [restore_at](KslTripleHarness& h) {
      if (h.cycle() != restore_at) return;
      h.unlock();
      h.queue_write(SW_CMD, 1);
    };
  run.harness->reset();
  while (!run.bench->finished() && run.harness->cycle() < config.watchdog) run.harness->step();
  run.part.expect(run.bench->finished(), "the stream did not finish within the cycle watchdog of " +
                                             std::to_string(config.watchdog) + " cycles");
  run.harness->step(300);
  return true;
}

void finish(Run& run, TestResult& result) {
  for (const auto& failure : run.part.failures) result.failures.push_back(run.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Error answers with older reads outstanding
// ----------------------------------------------------------------------------
// Each round takes three normal loads from slow memory, then the load answered with an error while they are
// outstanding, then a store, a load of the stored word, a load-to-store pair and a device read. The store after
// the fault is released only once the fault's trap record has counted as a committed memory instruction.
std::vector<MemoryOp> outstanding_stream(uint32_t fault_address, int rounds) {
  std::vector<MemoryOp> ops;
  for (int round = 0; round < rounds; round++) {
    uint32_t base = DATA_BASE + 0x40u * static_cast<uint32_t>(round % 8);
    for (uint32_t word = 0; word < 3; word++) ops.push_back(load(base + 4u * word));
    ops.push_back(load(fault_address + 4u * static_cast<uint32_t>(round % 4)));
    ops.push_back(store(base + 12u, 0x5E000000u + static_cast<uint32_t>(round)));
    ops.push_back(load(base + 12u));
    ops.push_back(load(base + 4u));
    MemoryOp pair = store(base + 16u, 3);
    pair.source = static_cast<int>(ops.size()) - 1;
    ops.push_back(pair);
    ops.push_back(load(DEVICE_SCRATCH));
  }
  return ops;
}

void triple_load_error_outstanding(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint32_t address;
  } cases[] = {{"normal_slverr", ERROR_BASE},
               {"normal_decerr", UNMAPPED_BASE + 0x100u},
               {"device_slverr", DEVICE_ERROR},
               {"device_decerr", NO_DEVICE}};
  for (const auto& item : cases) {
    Run run;
    run.name = result.name + "/" + item.label;
    if (!run_stream(run, dir, 61, outstanding_stream(item.address, 12), 0, result)) return;
    ErrorBench& bench = *run.bench;
    check_errors(*run.harness, bench, run.part, 0);
    note_responses(run.name, bench, run.part);

    // the fault's answer came while an older read was still owed to core 0
    int older_owed = 0;
    const auto& timing = bench.cores[0]->timing();
    for (size_t index = 0; index < bench.ops.size(); index++) {
      if (!bench.ops[index].fault || !timing[index].taken) continue;
      for (size_t older = 0; older < index; older++)
        if (!bench.ops[older].store && timing[older].answered > timing[index].taken) {
          older_owed++;
          break;
        }
    }
    std::printf("NOTE %s: %d of 12 faulting loads taken while an older read was unanswered\n", run.name.c_str(),
                older_owed);
    run.part.expect(older_owed >= 6, "only " + std::to_string(older_owed) +
                                         " faulting loads were taken with an older read unanswered");
    finish(run, result);
  }
}

// ----------------------------------------------------------------------------
// Error answers past sixteen newer requests
// ----------------------------------------------------------------------------
// The error bit of a load is kept per sequence number modulo 16. In the first case faulting loads fall on
// sequence numbers 16 and 17 apart, and past the wrap at 256, with loads and stores between them. In the second
// a load to x0 retires before its data, and its SLVERR comes after more than sixteen younger stores and loads
// were taken; faulting loads follow on the same bit.
std::vector<MemoryOp> spaced_stream() {
  std::vector<MemoryOp> ops;
  const int faults[] = {5, 21, 22, 38, 39, 54, 100, 116, 117, 255, 256, 271, 272};
  for (int index = 0; index < 300; index++) {
    bool fault = std::find(std::begin(faults), std::end(faults), index) != std::end(faults);
    uint32_t word = DATA_BASE + 4u * static_cast<uint32_t>(index % 32);
    if (fault) ops.push_back(load(index % 2 ? DEVICE_ERROR : ERROR_BASE + 4u * static_cast<uint32_t>(index % 16)));
    else if (index % 3 == 1) ops.push_back(store(word, 0x51000000u + static_cast<uint32_t>(index)));
    else ops.push_back(load(word));
  }
  return ops;
}

std::vector<MemoryOp> late_stream(int& late) {
  std::vector<MemoryOp> ops;
  for (int index = 0; index < 10; index++) ops.push_back(load(DATA_BASE + 4u * static_cast<uint32_t>(index)));
  late = static_cast<int>(ops.size());
  ops.push_back(load(SLOW_BASE, true));
  for (int index = 0; index < 20; index++)
    ops.push_back(store(DATA_BASE + 0x100u + 4u * static_cast<uint32_t>(index), 0x1A000000u + static_cast<uint32_t>(index)));
  for (int index = 0; index < 3; index++) ops.push_back(load(DATA_BASE + 0x100u + 4u * static_cast<uint32_t>(index)));
  while (ops.size() < 120) {
    int index = static_cast<int>(ops.size());
    uint32_t word = DATA_BASE + 0x200u + 4u * static_cast<uint32_t>(index % 16);
    if ((index - late) % 16 == 0) ops.push_back(load(ERROR_BASE + 4u * static_cast<uint32_t>(index % 8)));
    else if (index % 2) ops.push_back(store(word, 0x2B000000u + static_cast<uint32_t>(index)));
    else ops.push_back(load(word));
  }
  return ops;
}

void triple_load_error_seq_wrap(const std::string& dir, TestResult& result) {
  {
    Run run;
    run.name = result.name + "/spaced";
    if (!run_stream(run, dir, 67, spaced_stream(), 0, result)) return;
    check_errors(*run.harness, *run.bench, run.part, 0);
    note_responses(run.name, *run.bench, run.part);
    finish(run, result);
  }
  {
    Run run;
    run.name = result.name + "/late";
    int late = 0;
    if (!run_stream(run, dir, 71, late_stream(late), 0, result)) return;
    ErrorBench& bench = *run.bench;
    check_errors(*run.harness, bench, run.part, 0);
    note_responses(run.name, bench, run.part);
    for (int index = 0; index < COPIES; index++) {
      const auto& timing = bench.cores[index]->timing()[late];
      int younger = 0;
      for (size_t op = late + 1; op < bench.ops.size(); op++)
        younger += bench.cores[index]->timing()[op].taken != 0 && bench.cores[index]->timing()[op].taken < timing.answered;
      if (index == 0)
        std::printf("NOTE %s: the early load retired in %llu, answered in %llu with response %d after %d younger "
                    "requests were taken\n",
                    run.name.c_str(), static_cast<unsigned long long>(timing.retired),
                    static_cast<unsigned long long>(timing.answered), timing.resp, younger);
      std::string label = "core " + std::to_string(index) + " ";
      run.part.expect(timing.answered != 0 && timing.resp != RESP_OKAY, label + "did not get the early load's error");
      run.part.expect(timing.retired != 0 && timing.retired < timing.answered, label + "did not retire the early load first");
      run.part.expect(younger > 16, label + "took only " + std::to_string(younger) +
                                        " younger requests before the early load's answer");
    }
    finish(run, result);
  }
}

// ----------------------------------------------------------------------------
// Error answers in a restore
// ----------------------------------------------------------------------------
// SW_CMD starts a restore at points around a faulting load: before it is taken, while its answer is owed, as
// it traps and while its handler runs. The core halts after the handler, so the quiesce point needs the trap
// record counted as a committed memory instruction, and the restore writes back the fault's CSRs. In the late
// cases a load to x0 has retired and its SLVERR arrives after the quiesce point, in the drain: it reaches no
// core, and nothing answers a later read in its place.
void triple_load_error_restore(const std::string& dir, TestResult& result) {
  std::vector<MemoryOp> ops;
  for (int index = 0; index < 30; index++)
    ops.push_back(index % 4 == 3 ? store(DATA_BASE + 4u * static_cast<uint32_t>(index), 0x77000000u + static_cast<uint32_t>(index))
                                 : load(DATA_BASE + 4u * static_cast<uint32_t>(index)));
  int fault = 32;
  ops.push_back(load(DATA_BASE + 0x80u));
  ops.push_back(load(DATA_BASE + 0x84u));
  ops.push_back(load(SLOW_BASE - 0x100u));   // error range, answered fast
  ops.push_back(store(DATA_BASE + 0x88u, 0x12345678u));
  for (int index = 0; index < 40; index++)
    ops.push_back(index % 3 == 0 ? store(DATA_BASE + 0x100u + 4u * static_cast<uint32_t>(index), 0x66000000u + static_cast<uint32_t>(index))
                                 : load(DATA_BASE + 0x100u + 4u * static_cast<uint32_t>(index)));
  // Only stores follow the early load for a while, because a younger load would be answered after it and keep
  // the core from halting before the answer
  std::vector<MemoryOp> late_ops = ops;
  int late = fault;
  late_ops[late] = load(SLOW_BASE, true);
  for (int index = 1; index <= 20; index++)
    late_ops[late + index] = store(DATA_BASE + 0x200u + 4u * static_cast<uint32_t>(index), 0x44000000u + static_cast<uint32_t>(index));

  // Runs without a restore give the cycles of the faulting and the early load. The collector probe is shared by
  // every harness, so each run is checked before the next is built.
  TrafficCore::OpTiming fault_timing, late_timing;
  for (int late_case = 0; late_case < 2; late_case++) {
    Run reference;
    reference.name = result.name + (late_case ? "/late_reference" : "/reference");
    if (!run_stream(reference, dir, 73, late_case ? late_ops : ops, 0, result)) return;
    check_errors(*reference.harness, *reference.bench, reference.part, 0);
    finish(reference, result);
    (late_case ? late_timing : fault_timing) = reference.bench->cores[0]->timing()[fault];
  }
  if (!fault_timing.taken || !fault_timing.retired || !late_timing.taken || !late_timing.answered) {
    result.failures.push_back("the reference runs did not take and answer the loads under test");
    return;
  }

  int before = 0, owed = 0, after = 0, in_drain = 0;
  for (int late_case = 0; late_case < 2; late_case++) {
    uint64_t from = late_case ? late_timing.taken - 4 : fault_timing.taken - 20;
    uint64_t to = late_case ? late_timing.taken + 40 : fault_timing.retired + 6;
    for (uint64_t at = from; at <= to; at += 2) {
      Run run;
      run.name = result.name + (late_case ? "/late_at" : "/at") + std::to_string(at);
      if (!run_stream(run, dir, 73, late_case ? late_ops : ops, at, result)) return;
      ErrorBench& bench = *run.bench;
      check_errors(*run.harness, bench, run.part, 1);
      if (run.harness->restores().empty()) {
        finish(run, result);
        continue;
      }
      uint64_t halt = run.harness->restores()[0].halt_request;
      const auto& timing = bench.cores[0]->timing()[late_case ? late : fault];
      if (!late_case) {
        bool faulted_first = timing.retired != 0 && timing.retired < run.harness->restores()[0].resume;
        check_restored_csrs(bench, faulted_first ? fault : -1, run.part);
        before += !timing.taken || timing.taken > halt;
        owed += timing.taken && timing.taken <= halt && timing.answered > halt;
        after += timing.answered && timing.answered <= halt;
      } else {
        // the early load's answer is owed at the reset: every copy loses it and sees no stray answer
        bool dropped = true;
        for (const auto& core : bench.cores) dropped = dropped && core->dropped_reads() == 1;
        if (dropped) {
          in_drain++;
          const SystemAccess* answer = nullptr;
          for (const auto& access : run.harness->system().data_log)
            if (!access.write && access.addr == SLOW_BASE) answer = &access;
          run.part.expect(answer && answer->resp_seen && answer->resp == RESP_SLVERR && bench.core_reset &&
                              answer->resp_cycle < bench.core_reset,
                          "the system's SLVERR for the early load did not come before the core reset in " +
                              std::to_string(bench.core_reset));
        }
        check_restored_csrs(bench, -1, run.part);
      }
      finish(run, result);
    }
  }
  std::printf("NOTE %s: halt requested before the faulting load in %d restores, while its answer was owed in %d, "
              "after its answer in %d; early load's error answer owed at the core reset in %d\n",
              result.name.c_str(), before, owed, after, in_drain);
  result.expect(before > 0 && owed > 0 && after > 0,
                "the restores did not fall before, during and after the faulting load");
  result.expect(in_drain > 0, "no restore reset the cores while the early load's error answer was owed");
}

}  // namespace

const std::vector<TripleTestCase>& triple_error_tests() {
  static const std::vector<TripleTestCase> tests = {
      {"triple_load_error_outstanding", triple_load_error_outstanding},
      {"triple_load_error_seq_wrap", triple_load_error_seq_wrap},
      {"triple_load_error_restore", triple_load_error_restore},
  };
  return tests;
}
