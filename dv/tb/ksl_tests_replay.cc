// ============================================================================
// ksl_tests_replay.cc : early-retiring device load and fetch age
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"

namespace {

using ksl_check::read_register;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
constexpr uint32_t RX_FIFO = ksl_dev::BASE + ksl_dev::RX_FIFO;

uint32_t symbol(KslHarness& harness, const char* name) {
  if (!harness.trace().has_symbol(name)) throw std::runtime_error(std::string("symbol missing: ") + name);
  return harness.trace().symbol(name);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

LatencyRule fixed_latency(uint32_t low, uint32_t high, int read, int write_min, int write_max) {
  LatencyRule rule;
  rule.range = {low, high};
  rule.read_min = rule.read_max = read;
  rule.write_min = write_min;
  rule.write_max = write_max;
  return rule;
}

struct Case {
  std::string label;
  HarnessConfig config;
  std::function<void(KslHarness&)> prepare;
  std::function<void(KslHarness&, TestResult&)> verify;
  int rollbacks = 0;
};

// Standard checks against the Spike run, the rollback count and the collector, then the case's own
void run_case(const std::string& dir, TestResult& result, Case item) {
  item.config.program_dir = dir;
  KslHarness harness(item.config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  harness.reset();
  try {
    if (item.prepare) item.prepare(harness);
  } catch (const std::exception& error) {
    result.failures.push_back(part.name + ": " + error.what());
    return;
  }
  uint64_t cycles = harness.run();
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
  harness.check_run(part);
  harness.check_timing(part);
  harness.report_measurements(part.name);

  uint32_t status = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect(static_cast<int>(status & 0xFFFF) == item.rollbacks,
              "RB_STATUS counts " + std::to_string(status & 0xFFFF) + " rollbacks, expected " +
                  std::to_string(item.rollbacks));
  part.expect(static_cast<int>(harness.mismatches().size()) == item.rollbacks,
              "mismatch_valid pulsed in " + std::to_string(harness.mismatches().size()) + " cycles, expected " +
                  std::to_string(item.rollbacks));
  // The lockstep mismatch (source 0) is the only internal source that a recovered upset raises
  uint32_t sources = read_register(harness, ksl_reg::SRC_INT, part);
  uint32_t allowed = item.rollbacks ? 1u : 0u;
  part.expect(sources == allowed, "SRC_INT reads " + hex(sources) + ", expected " + hex(allowed));
  if (harness.fail_safe_seen()) {
    uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
    part.failures.push_back("fail-safe entered (FF_SOURCE " + hex(source) + ")");
  }
  if (item.verify) item.verify(harness, part);

  std::printf("NOTE %s: %llu cycles, %llu records, %zu mismatch events, %zu rollbacks\n", part.name.c_str(),
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(harness.core(0).retired()),
              harness.mismatches().size(), harness.rollbacks().size());
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Replay of a device load that retires before its data
// ----------------------------------------------------------------------------
// The load's record differs in core 1, so neither it nor the normal load
// before it commits, and both run again after the rollback. By then the
// device read has been released and logged. In the replay both copies retire
// the load into x0 in the cycle after its AR handshake, and its answer from
// the log is held back, behind an older read of the same ID to slow memory
// or by the core's own RREADY, so that the load commits first. The device
// must see the read once, and both copies must get the logged word.
struct ReplayWatch {
  struct Copy {
    std::deque<uint32_t> reads;     // accepted since resume, all with ID 0
    uint64_t load_record = 0;       // the device load's record after resume
    uint64_t next_record = 0;       // the record after it
    uint64_t answer = 0;            // its read data beat
    uint32_t data = 0;
    uint8_t  resp = 0;
    bool     answered = false;
  } copy[2];
  bool switched[2] = {false, false};
};

void top_replay_x0_load(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    bool slow_older_read;
    bool early_first;     // the first execution retires the load early as well
    uint32_t seed;
  } cases[] = {{"same_id_seed61", true, false, 61}, {"same_id_seed62", true, false, 62},
               {"same_id_early_seed65", true, true, 65}, {"rready_low_seed63", false, false, 63},
               {"rready_low_seed64", false, false, 64}};
  Trace program;
  std::string error;
  if (!program.load(dir, "replay_x0", error) || !program.has_symbol("slow_word")) {
    result.failures.push_back("program replay_x0 not loaded: " + error);
    return;
  }
  uint32_t slow_word = program.symbol("slow_word");
  for (const auto& entry : cases) {
    Case item;
    item.label = entry.label;
    item.config.program = "replay_x0";
    item.config.seed = entry.seed;
    item.config.watchdog = 40000;
    item.config.core.data_depth = 4;
    item.config.core.lookahead = 8;
    item.config.core.buffer_words = 16;
    item.config.core.rotate_data_ids = false;
    item.config.core.ready_percent = 100;
    item.config.system.latency_rules = {fixed_latency(ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE, 2, 2, 2)};
    if (entry.slow_older_read)
      item.config.system.latency_rules.push_back(fixed_latency(slow_word, slow_word + 4, 32, 1, 1));
    item.rollbacks = 1;
    bool slow = entry.slow_older_read;
    bool early_first = entry.early_first;
    auto watch = std::make_shared<ReplayWatch>();

    item.prepare = [watch, slow, early_first](KslHarness& harness) {
      harness.core(0).early_x0_loads = early_first;
      harness.core(1).early_x0_loads = early_first;
      uint32_t load = symbol(harness, "x0_device_load");
      uint32_t next = symbol(harness, "x0_after");
      harness.arm_upset([&] {
        Upset upset;
        upset.core = 1;
        upset.target = UpsetTarget::RETIRE_PC;
        upset.bit = 2;
        upset.at_pc = load;
        return upset;
      }());
      harness.on_inputs = [watch, slow, load, next](KslHarness& h, const CoreInputs* in) {
        // I/O log occupancy over the run, for the report
        if (h.apb_idle()) h.queue_read(ksl_reg::OCC_STATUS);

        for (int index = 0; index < 2; index++) {
          CoreStandIn& core = h.core(index);
          if (core.rewinds().empty()) continue;

          // The replay's behaviour, switched on at each copy's own resume
          if (core.rewinds().size() == 1 && !watch->switched[index]) {
            watch->switched[index] = true;
            core.early_x0_loads = true;
            if (!slow) core.reshape = {true, load, 2, 40};
          }

          ReplayWatch::Copy& copy = watch->copy[index];
          const CoreOutputs& out = core.outputs();
          if (out.retire_valid && !out.retire_trap) {
            if (out.retire_pc == load && !copy.load_record) copy.load_record = h.cycle();
            if (out.retire_pc == next && copy.load_record && !copy.next_record) copy.next_record = h.cycle();
          }
          if (in[index].rvalid && out.rready && !copy.reads.empty()) {
            uint32_t address = copy.reads.front();
            copy.reads.pop_front();
            if (address == RX_FIFO && !copy.answered) {
              copy.answered = true;
              copy.answer = h.cycle();
              copy.data = in[index].rdata;
              copy.resp = in[index].rresp;
            }
          }
          if (out.arvalid && in[index].arready) copy.reads.push_back(out.araddr);
        }
      };
    };

    item.verify = [watch](KslHarness& harness, TestResult& part) {
      const Trace& trace = harness.trace();
      uint32_t load = trace.symbol("x0_device_load");
      uint32_t normal = trace.symbol("x0_normal_load");

      // Expected word of the device load: the device model run over the Spike run's device traffic
      KslDevice device;
      uint32_t expected = 0;
      int spike_reads = 0;
      bool found = false;
      for (const auto& access : trace.device_traffic()) {
        if (!access.write && access.address == RX_FIFO) spike_reads++;
        uint32_t data = 0;
        if (access.write) {
          device.store(access.address, access.data);
          continue;
        }
        device.load(access.address, data);
        if (access.pc == load && !found) {
          expected = data;
          found = true;
        } else if (access.data_known) {
          part.expect(data == access.data, "device model gives " + hex(data) + " for the read at pc " +
                                               hex(access.pc) + ", Spike " + hex(access.data));
        }
      }
      part.expect(found, "the Spike run has no device read at the x0 load");

      // Exactly once, and released before the mismatch in the first execution
      std::vector<uint64_t> reads;
      for (const auto& access : harness.system().device_log)
        if (!access.write && access.address == RX_FIFO) reads.push_back(access.cycle);
      part.expect(static_cast<int>(reads.size()) == spike_reads,
                  "the device saw " + std::to_string(reads.size()) + " reads of RX_FIFO, the program makes " +
                      std::to_string(spike_reads));
      uint64_t mismatch = harness.mismatches().empty() ? 0 : harness.mismatches().front().cycle;
      part.expect(reads.size() >= 2 && mismatch && reads[1] < mismatch,
                  "the device load was not released before the mismatch, so it was never logged");

      const auto& rewinds = harness.core(0).rewinds();
      part.expect(!rewinds.empty() && trace.entries[rewinds.front()].pc == normal,
                  "core 0 did not resume at the normal load before the device load");

      // Both copies get the logged word, after the load has retired and the next record is out
      for (int index = 0; index < 2; index++) {
        const ReplayWatch::Copy& copy = watch->copy[index];
        std::string who = "core " + std::to_string(index) + ": ";
        part.expect(copy.answered, who + "the re-executed device load was never answered");
        if (!copy.answered) continue;
        part.expect(copy.resp == 0 && copy.data == expected, who + "the re-executed device load got " + hex(copy.data) +
                                                                 " response " + std::to_string(copy.resp) +
                                                                 ", the logged word is " + hex(expected));
        part.expect(copy.load_record && copy.load_record < copy.answer,
                    who + "the re-executed device load did not retire before its answer, so the case was not reached");
      }
      const ReplayWatch::Copy& lead = watch->copy[0];
      const ReplayWatch::Copy& trail = watch->copy[1];
      part.expect(trail.next_record && trail.next_record + 4 <= lead.answer,
                  "core 1 presented the record after the device load in cycle " + std::to_string(trail.next_record) +
                      " and core 0 got the load's answer in cycle " + std::to_string(lead.answer) +
                      ", too close for the load to commit first");
      part.expect(harness.core(0).early_retired_loads() > 0 && harness.core(1).early_retired_loads() > 0,
                  "no load retired before its data");

      // Log occupancy (OCC_STATUS[11:8]) read last before the load's record and before its answer
      int at_record = -1, at_answer = -1;
      for (const auto& read : harness.captured_reads()) {
        if (read.setup_cycle + 1 < lead.load_record) at_record = (read.data >> 8) & 0xF;
        if (read.setup_cycle + 1 < lead.answer) at_answer = (read.data >> 8) & 0xF;
      }
      std::printf("NOTE %s: I/O log holds %d entries before the replayed load's record and %d before its answer\n",
                  part.name.c_str(), at_record, at_answer);
      std::printf("NOTE %s: device reads in cycles", part.name.c_str());
      for (uint64_t cycle : reads) std::printf(" %llu", static_cast<unsigned long long>(cycle));
      std::printf(", mismatch %llu, replayed load retired by core 0 in %llu, next record of core 1 in %llu, "
                  "answer to core 0 in %llu (%s), expected %s\n",
                  static_cast<unsigned long long>(mismatch), static_cast<unsigned long long>(lead.load_record),
                  static_cast<unsigned long long>(trail.next_record), static_cast<unsigned long long>(lead.answer),
                  hex(lead.data).c_str(), hex(expected).c_str());
    };
    run_case(dir, result, item);
  }
}

// ----------------------------------------------------------------------------
// Fetch age
// ----------------------------------------------------------------------------
// Each round stores the next instruction word and runs it after fence.i. The
// stand-ins keep their fetched words coherent with their own stores, so
// core 0 fetches the patched word again from the cycle of the store's record,
// and the fetch is accepted in that cycle. A fetch returns the data of every
// store whose record core 0 presented no later than its handshake, so it
// must wait for the store's slow system write response. The stand-ins check
// every executed word against the Spike run, which executes the stored word.
struct FetchWatch {
  struct Fetch {
    uint64_t cycle;
    uint32_t address;
    uint8_t  len;
    bool     matched;
  };
  std::vector<uint64_t> store_records;    // core 0's records of the patching store
  std::vector<Fetch> fetches;             // core 0's accepted fetches that cover the patched word
  std::vector<Fetch> released;            // m_instr handshakes that cover it
};

bool covers(uint32_t address, uint8_t len, uint8_t burst, uint32_t word) {
  uint32_t span = 4u * (len + 1u);
  uint32_t start = burst == 2 ? address & ~(span - 1) : address;
  return word >= (start & ~3u) && word < start + span;
}

void top_fetch_age(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    CoreConfig::FetchShape shape;
    uint32_t seed;
  } cases[] = {{"single_seed71", CoreConfig::FETCH_SINGLE, 71}, {"single_seed72", CoreConfig::FETCH_SINGLE, 72},
               {"incr16_seed73", CoreConfig::FETCH_INCR16, 73}, {"random_seed74", CoreConfig::FETCH_RANDOM, 74}};
  for (const auto& entry : cases) {
    Case item;
    item.label = entry.label;
    item.config.program = "fetch_age";
    item.config.seed = entry.seed;
    item.config.watchdog = 40000;
    item.config.core.fetch_shape = entry.shape;
    item.config.core.store_retire = CoreConfig::STORE_EARLY;
    item.config.core.split_write_percent = 0;
    item.config.core.max_delay = 0;
    item.config.core.lookahead = 16;
    item.config.core.buffer_words = 32;
    item.config.core.ready_percent = 100;
    item.config.system.read_min = 1;
    item.config.system.read_max = 3;
    item.config.system.write_min = 24;
    item.config.system.write_max = 32;
    item.config.system.ready_percent = 100;
    item.rollbacks = 0;
    auto watch = std::make_shared<FetchWatch>();

    item.prepare = [watch](KslHarness& harness) {
      uint32_t store = symbol(harness, "patch_store");
      uint32_t word = symbol(harness, "patch_slot");
      harness.core(0).coherent_fetch = true;
      harness.core(1).coherent_fetch = true;
      harness.on_inputs = [watch, store, word](KslHarness& h, const CoreInputs* in) {
        const CoreOutputs& out = h.core(0).outputs();
        if (out.retire_valid && !out.retire_trap && out.retire_pc == store) watch->store_records.push_back(h.cycle());
        if (out.iarvalid && in[0].iarready && covers(out.iaraddr, out.iarlen, out.iarburst, word))
          watch->fetches.push_back({h.cycle(), out.iaraddr, out.iarlen, false});
        Vksl_dual_top* top = h.dut();
        if (top->m_instr_arvalid && top->m_instr_arready &&
            covers(top->m_instr_araddr, top->m_instr_arlen, top->m_instr_arburst, word))
          watch->released.push_back({h.cycle(), top->m_instr_araddr, static_cast<uint8_t>(top->m_instr_arlen), false});
      };
    };

    item.verify = [watch](KslHarness& harness, TestResult& part) {
      uint32_t word = harness.trace().symbol("patch_slot");
      std::vector<const SystemAccess*> writes;
      for (const auto& access : harness.system().data_log)
        if (access.write && (access.addr & ~3u) == word) writes.push_back(&access);
      part.expect(writes.size() == watch->store_records.size() && writes.size() == 8,
                  std::to_string(writes.size()) + " writes of the patched word reached memory for " +
                      std::to_string(watch->store_records.size()) + " store records, the program makes 8");

      // Each accepted fetch leaves as the first unmatched m_instr request of its address and length
      std::vector<uint64_t> left(watch->fetches.size(), 0);
      for (size_t index = 0; index < watch->fetches.size(); index++) {
        const FetchWatch::Fetch& fetch = watch->fetches[index];
        for (auto& release : watch->released)
          if (!release.matched && release.cycle >= fetch.cycle && release.address == fetch.address &&
              release.len == fetch.len) {
            release.matched = true;
            left[index] = release.cycle;
            break;
          }
      }

      // Rounds whose refetch was accepted in the cycle of the store's record
      int same_cycle = 0;
      for (size_t round = 0; round < watch->store_records.size() && round < writes.size(); round++) {
        uint64_t record = watch->store_records[round];
        size_t index = 0;
        while (index < watch->fetches.size() && watch->fetches[index].cycle != record) index++;
        if (index == watch->fetches.size()) continue;
        same_cycle++;
        const SystemAccess& write = *writes[round];
        std::string at = "round " + std::to_string(round) + ": ";
        part.expect(write.resp_seen && write.resp_cycle >= record + 8,
                    at + "the store's write response came within 8 cycles of its record, so it was not slow");
        part.expect(left[index] != 0, at + "the fetch accepted with the store's record never left");
        if (!left[index]) continue;
        part.expect(left[index] >= write.resp_cycle,
                    at + "the fetch accepted in cycle " + std::to_string(record) + " with the store's record left in cycle " +
                        std::to_string(left[index]) + ", before the store's write response in cycle " +
                        std::to_string(write.resp_cycle));
        std::printf("NOTE %s: round %zu store record and fetch in cycle %llu, write response %llu, fetch released %llu\n",
                    part.name.c_str(), round, static_cast<unsigned long long>(record),
                    static_cast<unsigned long long>(write.resp_cycle), static_cast<unsigned long long>(left[index]));
      }
      part.expect(same_cycle > 0, "no fetch of the patched word was accepted in the cycle of the store's record");
      std::printf("NOTE %s: %d of %zu rounds fetched the patched word in the cycle of the store's record\n",
                  part.name.c_str(), same_cycle, watch->store_records.size());
    };
    run_case(dir, result, item);
  }
}

}  // namespace

const std::vector<TestCase>& replay_tests() {
  static const std::vector<TestCase> tests = {
      {"top_replay_x0_load", top_replay_x0_load},
      {"top_fetch_age", top_fetch_age},
  };
  return tests;
}
