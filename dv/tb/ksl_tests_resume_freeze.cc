// ============================================================================
// ksl_tests_resume_freeze.cc : interrupt mask at resume, responses in a freeze
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"

namespace {

// ----------------------------------------------------------------------------
// Constants and helpers
// ----------------------------------------------------------------------------
constexpr int SKEW = 2;                        // core 1 sees every input two cycles after core 0
constexpr uint32_t INJECT_RD_DATA = 0x80000000u | 38u;
constexpr uint64_t INJECT_WAIT = 64;           // cycles of readies low before the injection is forced
constexpr size_t LISTED = 6;                   // failing cycles listed per port

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string at(uint64_t cycle) { return std::to_string(cycle); }

uint32_t symbol(KslHarness& harness, const char* name) {
  if (!harness.trace().has_symbol(name)) throw std::runtime_error(std::string("symbol missing: ") + name);
  return harness.trace().symbol(name);
}

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& part) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value)) part.failures.push_back("APB read of " + hex(address) + " answered PSLVERR");
  return value;
}

// Recovery by one rollback
void check_recovery(KslHarness& harness, TestResult& part) {
  harness.check_run(part);
  harness.check_timing(part);
  harness.report_measurements(part.name);
  part.expect(harness.mismatches().size() == 1 && harness.rollbacks().size() == 1,
              std::to_string(harness.mismatches().size()) + " mismatch events and " +
                  std::to_string(harness.rollbacks().size()) + " rollbacks, the case makes one of each");
  uint32_t status = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect((status & 0xFFFFu) == 1, "RB_STATUS counts " + std::to_string(status & 0xFFFFu) + " rollbacks, expected 1");
  if (harness.fail_safe_seen()) {
    uint32_t source = read_register(harness, ksl_reg::FF_SOURCE, part);
    uint32_t info = read_register(harness, ksl_reg::FF_INFO, part);
    part.failures.push_back("fail-safe entered (FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ")");
  }
}

void report(TestResult& result, const TestResult& part) {
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Interrupt lines and NMI masked from resume until the replay ends
// ----------------------------------------------------------------------------
// Core 0's record of a logged device load differs, and irq_i[0] and nmi_i
// rise after the mismatch event and stay high. The last logged entry cannot
// be replayed before core 0 presents its access again, so the outputs are
// checked from the resume pulse to that handshake. A replayed access never
// reaches the system, which gives the number of replayed entries.
struct MaskCase {
  const char* label;
  uint32_t seed;
  const char* symbol;
};

struct MaskWatch {
  struct Sample {
    uint64_t irq[2] = {0, 0};
    bool nmi[2] = {false, false};
    bool resume[2] = {false, false};
  };
  std::map<uint64_t, Sample> samples;
  std::vector<uint64_t> logged_kind;   // core 0's handshakes of device reads and of writes (AW)
  uint64_t raised = 0;
};

bool logged_kind(bool write, uint32_t address) { return write || KslDevice::is_device(address); }

void check_masked(TestResult& part, const MaskWatch& watch, int core, uint64_t from, uint64_t to) {
  std::string name = "c" + std::to_string(core);
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = from; cycle <= to; cycle++) {
    auto found = watch.samples.find(cycle);
    if (found == watch.samples.end()) {
      part.failures.push_back(name + " outputs not sampled in cycle " + at(cycle));
      return;
    }
    const MaskWatch::Sample& sample = found->second;
    if (sample.irq[core] == 0 && !sample.nmi[core]) continue;
    count++;
    if (seen.size() < LISTED)
      seen.push_back(at(cycle) + " (resume+" + at(cycle - from) + ": " + name + "_irq_o " + hex(sample.irq[core]) + ", " +
                     name + "_nmi_o " + std::to_string(sample.nmi[core]) + ")");
  }
  if (!count) return;
  std::string text = name + "_irq_o or " + name + "_nmi_o not 0 in " + std::to_string(count) + " of the cycles " +
                     at(from) + " to " + at(to) + ", from " + name + "_resume_o to the end of the replay:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

void run_mask(const std::string& dir, TestResult& result, const MaskCase& item) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "resume_mask";
  config.seed = item.seed;
  KslHarness harness(config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  harness.reset();

  Upset upset;
  upset.core = 0;
  upset.target = UpsetTarget::RETIRE_RD_DATA;
  upset.bit = 3;
  upset.at_pc = symbol(harness, item.symbol);
  harness.arm_upset(upset);

  auto watch = std::make_shared<MaskWatch>();
  harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) {
    MaskWatch::Sample& sample = watch->samples[h.cycle()];
    for (int core = 0; core < 2; core++) {
      sample.irq[core] = in[core].irq;
      sample.nmi[core] = in[core].nmi;
      sample.resume[core] = in[core].resume;
    }
    const CoreOutputs& out = h.driven(0);
    if (!in[0].rst_n) return;
    if (out.arvalid && in[0].arready && logged_kind(false, out.araddr)) watch->logged_kind.push_back(h.cycle());
    if (out.awvalid && in[0].awready) watch->logged_kind.push_back(h.cycle());
  };
  // Lines high from the cycle after the mismatch event
  harness.on_cycle = [watch](KslHarness& h) {
    if (watch->raised || h.mismatches().empty()) return;
    h.set_extra_irq(1);
    h.set_extra_nmi(true);
    watch->raised = h.cycle();
  };
  harness.run();
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
  check_recovery(harness, part);

  // Resume pulses
  uint64_t resume[2] = {0, 0};
  for (const auto& entry : watch->samples)
    for (int core = 0; core < 2; core++)
      if (!resume[core] && watch->raised && entry.first > watch->raised && entry.second.resume[core])
        resume[core] = entry.first;
  part.expect(watch->raised != 0, "no mismatch event, so irq_i[0] and nmi_i never rose");
  part.expect(resume[0] != 0 && resume[1] != 0, "c0_resume_o or c1_resume_o never pulsed after the lines rose");
  if (!watch->raised || !resume[0] || !resume[1]) {
    report(result, part);
    return;
  }
  part.expect(resume[1] == resume[0] + SKEW, "c1_resume_o in cycle " + at(resume[1]) + ", core 0's in " +
                                                 at(resume[0]) + ", expected two cycles later");
  part.expect(watch->raised + 1 < resume[0], "the lines rose in cycle " + at(watch->raised) +
                                                 ", too late to reach c0_irq_o by the resume in cycle " + at(resume[0]));

  // Replayed entries
  std::vector<uint64_t> presented;
  for (uint64_t cycle : watch->logged_kind)
    if (cycle >= resume[0]) presented.push_back(cycle);
  size_t sent = 0;
  for (const auto& access : harness.system().data_log)
    if (access.cycle >= resume[0] && logged_kind(access.write, access.addr)) sent++;
  long replayed = static_cast<long>(presented.size()) - static_cast<long>(sent);
  part.expect(replayed >= 1, "no logged entry was replayed after the resume (" + std::to_string(presented.size()) +
                                 " device reads and writes presented, " + std::to_string(sent) +
                                 " sent), so the mask was not needed at the resume");
  if (replayed < 1 || replayed > static_cast<long>(presented.size())) {
    report(result, part);
    return;
  }
  uint64_t last = presented[static_cast<size_t>(replayed - 1)];
  check_masked(part, *watch, 0, resume[0], last);
  check_masked(part, *watch, 1, resume[1], last + SKEW);

  // Masked, not lost
  uint64_t line_back = 0, nmi_back = 0;
  for (auto it = watch->samples.upper_bound(last); it != watch->samples.end(); ++it) {
    if (!line_back && (it->second.irq[0] & 1u)) line_back = it->first;
    if (!nmi_back && it->second.nmi[0]) nmi_back = it->first;
  }
  part.expect(line_back != 0 && nmi_back != 0, "irq_i[0] or nmi_i never reached core 0 after the replay");

  const auto& first = watch->samples[resume[0]];
  std::printf("NOTE %s: mismatch %llu, lines raised %llu, c0_resume_o %llu (c0_irq_o %s, c0_nmi_o %d), "
              "c1_resume_o %llu, %ld replayed entries, last presented again %llu, line 0 back at core 0 %llu, NMI %llu\n",
              part.name.c_str(), static_cast<unsigned long long>(harness.mismatches().front().cycle),
              static_cast<unsigned long long>(watch->raised), static_cast<unsigned long long>(resume[0]),
              hex(first.irq[0]).c_str(), first.nmi[0], static_cast<unsigned long long>(resume[1]), replayed,
              static_cast<unsigned long long>(last), static_cast<unsigned long long>(line_back),
              static_cast<unsigned long long>(nmi_back));
  report(result, part);
}

void top_resume_irq_mask(const std::string& dir, TestResult& result) {
  const MaskCase cases[] = {{"device_read", 61, "mask_read"}, {"second_read", 62, "mask_second_read"}};
  for (const auto& item : cases) run_mask(dir, result, item);
}

// ----------------------------------------------------------------------------
// Responses shown to a core stay across the freeze
// ----------------------------------------------------------------------------
// Core 0 holds data RREADY and BREADY low from the cycle after its n-th store
// handshake, and core 1 two cycles later. Once core 0 shows both a read beat
// and a write response, INJ_CMP of core 1's retire rd_data starts a
// rollback. Every beat or response shown with its ready low must stay, with
// its payload, until the handshake or the first cycle of the core's reset.
struct HoldCase {
  const char* label;
  uint32_t seed;
  int store;   // store handshake that starts the readies low, from 1
};

struct Shown {
  bool valid = false, ready = false;
  uint8_t id = 0;
  uint32_t data = 0;
  uint8_t resp = 0;
  bool last = false;
  bool same(const Shown& other) const {
    return valid == other.valid && id == other.id && data == other.data && resp == other.resp && last == other.last;
  }
  std::string text(bool write) const {
    char buffer[96];
    if (write)
      std::snprintf(buffer, sizeof buffer, "BVALID %d BREADY %d BID %u BRESP %u", valid, ready, id, resp);
    else
      std::snprintf(buffer, sizeof buffer, "RVALID %d RREADY %d RID %u RDATA 0x%08x RRESP %u RLAST %d", valid, ready,
                    id, data, resp, last);
    return buffer;
  }
};

constexpr int CHANNELS = 3;
const char* const CHANNEL_NAMES[CHANNELS] = {"instr_r", "data_r", "data_b"};

struct HoldWatch {
  struct Sample {
    Shown channel[2][CHANNELS];
    bool rst_n[2] = {false, false};
    bool halt_req[2] = {false, false};
  };
  std::map<uint64_t, Sample> samples;
  int stores = 0;
  uint64_t hold_from = 0;   // first cycle of core 0's readies low
  uint64_t injected = 0;
};

void run_hold(const std::string& dir, TestResult& result, const HoldCase& item) {
  HarnessConfig config = stream_system(item.seed);
  config.program_dir = dir;
  KslHarness harness(config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  harness.reset();

  auto watch = std::make_shared<HoldWatch>();
  int store = item.store;
  harness.on_inputs = [watch, store](KslHarness& h, const CoreInputs* in) {
    HoldWatch::Sample& sample = watch->samples[h.cycle()];
    for (int core = 0; core < 2; core++) {
      const CoreOutputs& out = h.driven(core);
      const CoreInputs& port = in[core];
      sample.channel[core][0] = {port.irvalid, out.irready, port.irid, port.irdata, port.irresp, port.irlast};
      sample.channel[core][1] = {port.rvalid, out.rready, port.rid, port.rdata, port.rresp, port.rlast};
      sample.channel[core][2] = {port.bvalid, out.bready, port.bid, 0, port.bresp, false};
      sample.rst_n[core] = port.rst_n;
      sample.halt_req[core] = port.halt_req;
    }

    // A stand-in drives new readies from the next cycle on
    uint64_t cycle = h.cycle();
    if (!watch->hold_from && in[0].rst_n && h.driven(0).awvalid && in[0].awready && ++watch->stores == store) {
      h.core(0).hold_response_readies = true;
      watch->hold_from = cycle + 1;
    }
    if (watch->hold_from && cycle + 1 == watch->hold_from + SKEW) h.core(1).hold_response_readies = true;
    bool both = in[0].rvalid && in[0].bvalid && !h.driven(0).rready && !h.driven(0).bready;
    if (watch->hold_from && !watch->injected && (both || cycle >= watch->hold_from + INJECT_WAIT)) {
      h.queue_write(ksl_reg::INJ_CMP, INJECT_RD_DATA);
      watch->injected = cycle;
    }
  };
  harness.unlock();
  harness.run();
  harness.on_inputs = nullptr;
  check_recovery(harness, part);

  part.expect(watch->hold_from != 0 && watch->injected != 0, "core 0 made fewer than " + std::to_string(store) +
                                                                 " stores, so the readies were never held low");
  if (!watch->hold_from || !watch->injected || harness.mismatches().empty()) {
    report(result, part);
    return;
  }
  uint64_t event = harness.mismatches().front().cycle;
  part.expect(event > watch->injected, "the mismatch event in cycle " + at(event) + " came before INJ_CMP");

  // First cycle of each core's reset
  uint64_t reset[2] = {0, 0};
  for (int core = 0; core < 2; core++)
    for (auto it = watch->samples.upper_bound(event); it != watch->samples.end() && !reset[core]; ++it)
      if (!it->second.rst_n[core]) reset[core] = it->first;
  part.expect(reset[0] != 0 && reset[1] != 0, "a core was never reset after the mismatch event");
  if (!reset[0] || !reset[1]) {
    report(result, part);
    return;
  }

  // Case reached
  const uint64_t frozen[2] = {event, event + SKEW};
  for (int core = 0; core < 2; core++) {
    const HoldWatch::Sample& before = watch->samples[frozen[core] - 1];
    bool read = before.channel[core][1].valid && !before.channel[core][1].ready;
    bool write = before.channel[core][2].valid && !before.channel[core][2].ready;
    part.expect(read && write, "core " + std::to_string(core) + " did not wait on both a read beat and a write " +
                                   "response in cycle " + at(frozen[core] - 1) + " (" +
                                   before.channel[core][1].text(false) + ", " + before.channel[core][2].text(true) +
                                   "), so the case was not reached");
  }

  // Held until handshake or reset
  const uint64_t from[2] = {watch->hold_from, watch->hold_from + SKEW};
  for (int core = 0; core < 2; core++) {
    for (int channel = 0; channel < CHANNELS; channel++) {
      std::string port = "s_c" + std::to_string(core) + "_" + CHANNEL_NAMES[channel];
      std::vector<std::string> seen;
      for (uint64_t cycle = from[core] + 1; cycle < reset[core]; cycle++) {
        const Shown& previous = watch->samples[cycle - 1].channel[core][channel];
        const Shown& now = watch->samples[cycle].channel[core][channel];
        if (!previous.valid || previous.ready || now.same(previous)) continue;
        if (seen.size() < LISTED)
          seen.push_back("cycle " + at(cycle) + " (event" + (cycle >= event ? "+" : "-") +
                         at(cycle >= event ? cycle - event : event - cycle) + ", " + "c" + std::to_string(core) +
                         "_rst_n_o " + std::to_string(watch->samples[cycle].rst_n[core]) + ", c" +
                         std::to_string(core) + "_halt_req_o " + std::to_string(watch->samples[cycle].halt_req[core]) +
                         "): expected " + previous.text(channel == 2) + ", seen " + now.text(channel == 2));
      }
      if (seen.empty()) continue;
      std::string text = port + " changed before its handshake and before core " + std::to_string(core) +
                         "'s reset in cycle " + at(reset[core]) + ":";
      for (const auto& entry : seen) text += " " + entry;
      part.failures.push_back(text);
    }
  }

  const HoldWatch::Sample& last = watch->samples[event - 1];
  const HoldWatch::Sample& freeze = watch->samples[event];
  std::printf("NOTE %s: readies low from %llu, INJ_CMP queued %llu, mismatch %llu, core 0 reset %llu, core 1 reset "
              "%llu; c0 in %llu: %s, %s; in %llu: %s, %s\n",
              part.name.c_str(), static_cast<unsigned long long>(watch->hold_from),
              static_cast<unsigned long long>(watch->injected), static_cast<unsigned long long>(event),
              static_cast<unsigned long long>(reset[0]), static_cast<unsigned long long>(reset[1]),
              static_cast<unsigned long long>(event - 1), last.channel[0][1].text(false).c_str(),
              last.channel[0][2].text(true).c_str(), static_cast<unsigned long long>(event),
              freeze.channel[0][1].text(false).c_str(), freeze.channel[0][2].text(true).c_str());
  report(result, part);
}

void top_freeze_response_hold(const std::string& dir, TestResult& result) {
  const HoldCase cases[] = {{"fourth_store", 72, 4}, {"eighth_store", 71, 8}, {"ninth_store", 73, 9}};
  for (const auto& item : cases) run_hold(dir, result, item);
}

}  // namespace

const std::vector<TestCase>& resume_freeze_tests() {
  static const std::vector<TestCase> tests = {
      {"top_resume_irq_mask", top_resume_irq_mask},
      {"top_freeze_response_hold", top_freeze_response_hold},
#ifdef KSL_SPLIT_LOCK
      // Lock mode of the split-lock configuration
      {"split_lock_resume_irq_mask", top_resume_irq_mask},
      {"split_lock_freeze_response_hold", top_freeze_response_hold},
#endif
  };
  return tests;
}
