// ============================================================================
// ksl_tests_resume_causes.cc : rollbacks and escalations begun in a resume cycle
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_probe.h"
#include "ksl_ref_model.h"
#include "ksl_reset_watch.h"
#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"

namespace {

using ksl_check::read_register;
using ksl_model::SourceFire;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int SKEW = 2;                          // core 1 sees every input two cycles after core 0
constexpr uint16_t SRC_EXT0 = 0x0A0, REACT_EXT0 = 0x140;
constexpr uint32_t SW_ROLLBACK = 0x1;
constexpr uint32_t CTRL_ROLLBACK_OFF = 0x2;      // scrub on, rollback off
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr int RD_DATA_FIELD = 38;
constexpr uint32_t INJECT_RD_DATA = 0x80000000u | RD_DATA_FIELD;
constexpr unsigned ALARM_LEAF = 37;
constexpr int ALARM_SOURCE = ksl_model::kSrcInternal + ALARM_LEAF;
constexpr uint64_t ALARM_HIGH = 4;               // cycles the alarm pin stays high
constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;

constexpr uint64_t FIRST_REQUEST = 300;          // the stream program's loads and stores are running by then
constexpr uint64_t NEXT_REQUEST = 150;           // cycles after the resume of the rollback before
constexpr uint64_t CTRL_AFTER = 10;              // CTRL write after the last software request
constexpr uint64_t CALIBRATE_GAP = 40;           // reference run: the cause this long after the resume
constexpr uint64_t REFERENCE_LIMIT = 8000;
const int PLACE_TRIES[] = {0, 1, -1, 2, -2};     // further offsets when the first placement misses

constexpr int READIES = 4;
const char* const READY_NAMES[READIES] = {"instr ARREADY", "data ARREADY", "AWREADY", "WREADY"};
constexpr int REQUESTS = 4;
const char* const SYSTEM_NAMES[REQUESTS] = {"m_instr AR", "m_data AR", "m_data AW", "m_data W"};
const char* const CORE_NAMES[REQUESTS] = {"fetch AR", "data AR", "AW", "W"};
constexpr size_t LISTED = 6;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string at(uint64_t cycle) { return std::to_string(cycle); }

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
// Software rollbacks run first. The cause is placed so that its request is
// taken in core 0's resume cycle of the last of them, which puts the new halt
// request in the cycle after.
enum class Cause { MISMATCH, ALARM };

struct CauseCase {
  uint32_t seed;
  Cause cause;
  int before;          // software rollbacks ahead of the cause
  bool rollback_off;   // CTRL bit 0 cleared during the last of them
};

// A third start within RB_WINDOW, or a mismatch with rollback disabled, escalates
bool escalates(const CauseCase& item) { return item.rollback_off || item.before >= 2; }
unsigned rollback_count(const CauseCase& item) { return static_cast<unsigned>(item.before) + (item.rollback_off ? 0 : 1); }
uint32_t escalation_cause(const CauseCase& item) {
  return item.rollback_off ? ksl_model::kEscalateRollbackOff : ksl_model::kEscalateWindow;
}

const char* cause_name(Cause cause) {
  return cause == Cause::MISMATCH ? "INJ_CMP of core 1's retire rd_data" : "alarm pin with a rollback reaction";
}

// Reactions, with the alarm leaf's set to rollback
ksl_model::Config collector_config() {
#ifdef KSL_SPLIT_LOCK
  ksl_model::Config config = ksl_model::Config::split_lock(false);
#else
  ksl_model::Config config;
#endif
  config.set_reaction(ALARM_SOURCE, ksl_model::kReactRollback);
  return config;
}

HarnessConfig case_config(const std::string& dir, const CauseCase& item) {
  HarnessConfig config = stream_system(item.seed);
  config.program_dir = dir;
  if (item.cause == Cause::ALARM) {
    int word = static_cast<int>(ALARM_LEAF / 8);
    config.setup_writes = {{static_cast<uint16_t>(REACT_EXT0 + 4 * word), collector_config().react_ext[word]}};
  }
  if (escalates(item)) config.watchdog = 20000;
  return config;
}

// ----------------------------------------------------------------------------
// Watch
// ----------------------------------------------------------------------------
// Core-side samples, readies by name, core 0's handshakes and every request
// first shown on m_instr and m_data
struct Request {
  uint64_t cycle;
  int channel;
  uint64_t key;   // address, or data and strobes for W
};

struct Watch {
  ksl_reset::Recording recording;
  std::vector<std::array<std::array<bool, READIES>, 2>> readies;
  std::vector<Request> handed;
  std::vector<Request> shown;
  bool valid_last[REQUESTS] = {}, ready_last[REQUESTS] = {};
  uint64_t error_edge = 0;   // the first design assertion fired at the edge that closed this cycle

  void sample(KslHarness& h, const CoreInputs* in) {
    recording.sample(h, in);
    uint64_t cycle = h.cycle();
    if (!error_edge && cycle && h.dut()->contextp()->gotError()) error_edge = cycle - 1;
    if (readies.size() <= cycle) readies.resize(cycle + 1);
    for (int core = 0; core < 2; core++)
      readies[cycle][core] = {in[core].iarready, in[core].arready, in[core].awready, in[core].wready};

    Vksl_dual_top* top = h.dut();
    const CoreOutputs& out = h.driven(0);
    if (top->rst_n && in[0].rst_n) {
      if (out.iarvalid && in[0].iarready) handed.push_back({cycle, 0, out.iaraddr});
      if (out.arvalid && in[0].arready) handed.push_back({cycle, 1, out.araddr});
      if (out.awvalid && in[0].awready) handed.push_back({cycle, 2, out.awaddr});
      if (out.wvalid && in[0].wready) handed.push_back({cycle, 3, (uint64_t(out.wdata) << 4) | out.wstrb});
    }

    const bool valid[REQUESTS] = {bool(top->m_instr_arvalid), bool(top->m_data_arvalid), bool(top->m_data_awvalid),
                                  bool(top->m_data_wvalid)};
    const bool ready[REQUESTS] = {bool(top->m_instr_arready), bool(top->m_data_arready), bool(top->m_data_awready),
                                  bool(top->m_data_wready)};
    const uint64_t key[REQUESTS] = {top->m_instr_araddr, top->m_data_araddr, top->m_data_awaddr,
                                    (uint64_t(top->m_data_wdata) << 4) | top->m_data_wstrb};
    for (int channel = 0; channel < REQUESTS; channel++) {
      bool waiting = valid_last[channel] && !ready_last[channel];
      if (top->rst_n && valid[channel] && !waiting) shown.push_back({cycle, channel, key[channel]});
      valid_last[channel] = top->rst_n && valid[channel];
      ready_last[channel] = ready[channel];
    }
  }
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
struct Drive {
  CauseCase item{};
  bool reference = true;
  uint64_t planned = 0;
  int requests = 0;
  uint64_t requested[2] = {0, 0};
  uint64_t resumed[2] = {0, 0};
  uint64_t ctrl_written = 0;
  uint64_t stimulus = 0;
  bool apb_busy = false;
  uint32_t pins[4] = {0, 0, 0, 0};

  uint64_t last_resume() const { return requests == item.before ? resumed[item.before - 1] : 0; }

  void set_pin(KslHarness& h, bool high) {
    if (high) pins[ALARM_LEAF / 32] |= 1u << (ALARM_LEAF % 32);
    else pins[ALARM_LEAF / 32] &= ~(1u << (ALARM_LEAF % 32));
    h.set_alarm_pins(pins);
  }

  void step(KslHarness& h, const Watch& watch) {
    uint64_t cycle = h.cycle();
    for (int index = 0; index < requests; index++)
      if (!resumed[index]) resumed[index] = watch.recording.resume(0, requested[index] + 1);

    // Software rollbacks
    if (requests < item.before) {
      uint64_t due = requests == 0 ? FIRST_REQUEST : resumed[requests - 1] ? resumed[requests - 1] + NEXT_REQUEST : 0;
      if (due && cycle >= due && h.apb_idle()) {
        h.queue_write(ksl_reg::SW_CMD, SW_ROLLBACK);
        requested[requests++] = cycle;
      }
    }
    if (item.rollback_off && !ctrl_written && requests == item.before &&
        cycle >= requested[requests - 1] + CTRL_AFTER && h.apb_idle()) {
      h.queue_write(ksl_reg::CTRL, CTRL_ROLLBACK_OFF);
      ctrl_written = cycle;
    }

    // The cause
    if (!stimulus) {
      bool now = reference ? last_resume() && cycle >= last_resume() + CALIBRATE_GAP && h.apb_idle() : cycle == planned;
      if (now) {
        if (item.cause == Cause::MISMATCH) {
          if (!h.apb_idle()) apb_busy = true;
          h.queue_write(ksl_reg::INJ_CMP, INJECT_RD_DATA);
        } else {
          set_pin(h, true);
        }
        stimulus = cycle;
      }
    }
    if (item.cause == Cause::ALARM && stimulus && cycle == stimulus + ALARM_HIGH) set_pin(h, false);
  }
};

struct Run {
  std::unique_ptr<KslHarness> harness;
  std::shared_ptr<Watch> watch = std::make_shared<Watch>();
  std::shared_ptr<Drive> drive = std::make_shared<Drive>();
};

bool start(Run& run, const HarnessConfig& config, const CauseCase& item, bool reference, uint64_t planned,
           TestResult& part) {
  run.harness = std::make_unique<KslHarness>(config);
  if (!run.harness->loaded()) {
    part.failures.push_back("program not loaded: " + run.harness->load_error());
    return false;
  }
  run.drive->item = item;
  run.drive->reference = reference;
  run.drive->planned = planned;
  probe_events().clear();
  auto watch = run.watch;
  auto drive = run.drive;
  run.harness->on_inputs = [watch](KslHarness& h, const CoreInputs* in) { watch->sample(h, in); };
  run.harness->on_cycle = [watch, drive](KslHarness& h) { drive->step(h, *watch); };
  run.harness->reset();
  return true;
}

void stop(Run& run) {
  run.harness->on_inputs = nullptr;
  run.harness->on_cycle = nullptr;
}

// Reference run: the last software rollback's resume, and the cause's latency to core 0's halt request
bool run_reference(const HarnessConfig& config, const CauseCase& item, uint64_t& resume, uint64_t& latency,
                   TestResult& part) {
  Run run;
  if (!start(run, config, item, true, 0, part)) return false;
  KslHarness& h = *run.harness;
  uint64_t marker = 0;
  while (h.cycle() < REFERENCE_LIMIT) {
    h.step();
    if (!run.drive->stimulus) continue;
    marker = run.watch->recording.halt_rise(0, run.drive->stimulus);
    if (marker) break;
  }
  stop(run);
  if (run.watch->error_edge)
    part.failures.push_back("reference run: a design assertion fired at the edge that closed cycle " +
                            at(run.watch->error_edge));
  resume = run.drive->last_resume();
  if (!resume) {
    part.failures.push_back("reference run: " + std::to_string(run.drive->requests) + " of " +
                            std::to_string(item.before) + " software rollbacks requested and resumed by cycle " +
                            at(REFERENCE_LIMIT) + ", so the case was not reached");
    return false;
  }
  if (!marker) {
    part.failures.push_back("reference run: " + std::string(cause_name(item.cause)) + " in cycle " +
                            at(run.drive->stimulus) + " never raised c0_halt_req_o");
    return false;
  }
  latency = marker - run.drive->stimulus;
  return true;
}

// ----------------------------------------------------------------------------
// Checks from the new halt request
// ----------------------------------------------------------------------------
// Every ready toward the core low in [from, to)
void check_readies(const Watch& watch, int core, uint64_t halt, uint64_t from, uint64_t to, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = from; cycle < to && cycle < watch.readies.size(); cycle++) {
    const auto& ready = watch.readies[cycle][core];
    std::string names;
    for (int index = 0; index < READIES; index++)
      if (ready[index]) names += std::string(names.empty() ? "" : ", ") + READY_NAMES[index];
    if (names.empty()) continue;
    count++;
    if (seen.size() < LISTED) seen.push_back(at(cycle) + " (halt request+" + at(cycle - halt) + ": " + names + ")");
  }
  if (!count) return;
  std::string text = "ready toward core " + std::to_string(core) + " high in " + std::to_string(count) +
                     " of the cycles " + at(from) + " to " + at(to - 1) + ", expected every ready low:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

// No response first shown to the core in [from, to)
void check_responses(const Watch& watch, int core, uint64_t halt, uint64_t from, uint64_t to, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = from; cycle < to && cycle < watch.recording.size(); cycle++)
    for (int channel = 0; channel < ksl_reset::CHANNELS; channel++) {
      if (!watch.recording.new_beat(cycle, core, channel)) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back("s_c" + std::to_string(core) + "_" + ksl_reset::CHANNEL_NAMES[channel] + " in cycle " +
                       at(cycle) + " (halt request+" + at(cycle - halt) + "): " +
                       watch.recording.core(cycle, core).channel[channel].text(channel));
    }
  if (!count) return;
  std::string text = "new response shown to core " + std::to_string(core) + " in " + std::to_string(count) +
                     " cases from cycle " + at(from) + " to " + at(to - 1) + ", expected none during the freeze:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

// Every request shown on m_instr and m_data in [from, to) stems from one that core 0 handed over before the halt
// request. Requests are paired by channel and address (data and strobes for W), oldest first.
int check_system_requests(const Watch& watch, uint64_t halt, uint64_t from, uint64_t to, TestResult& part) {
  std::vector<bool> used(watch.handed.size(), false);
  std::vector<std::string> seen;
  int count = 0, checked_count = 0;
  for (const Request& request : watch.shown) {
    bool checked = request.cycle >= from && request.cycle < to;
    checked_count += checked;
    long before = -1, after = -1;
    for (size_t index = 0; index < watch.handed.size(); index++) {
      const Request& core = watch.handed[index];
      if (used[index] || core.cycle >= request.cycle || core.channel != request.channel || core.key != request.key)
        continue;
      if (core.cycle < halt && before < 0) before = static_cast<long>(index);
      if (core.cycle >= halt && after < 0) after = static_cast<long>(index);
    }
    long match = before >= 0 ? before : after;
    if (match >= 0) used[static_cast<size_t>(match)] = true;
    if (!checked || before >= 0) continue;
    count++;
    if (seen.size() >= LISTED) continue;
    std::string key = request.channel == 3 ? "data " + hex(static_cast<uint32_t>(request.key >> 4)) + " strobes " +
                                                 std::to_string(request.key & 0xFu)
                                           : "address " + hex(static_cast<uint32_t>(request.key));
    std::string from = after >= 0 ? "core 0's " + std::string(CORE_NAMES[request.channel]) + " taken in cycle " +
                                        at(watch.handed[static_cast<size_t>(after)].cycle) + ", after the halt request"
                                  : "no request that core 0 handed over before the halt request";
    seen.push_back(std::string(SYSTEM_NAMES[request.channel]) + " in cycle " + at(request.cycle) + " (halt request+" +
                   at(request.cycle - halt) + ", " + key + ") from " + from);
  }
  if (!count) return checked_count;
  std::string text = std::to_string(count) + " requests on m_instr or m_data from cycle " + at(from) + " to " +
                     at(to - 1) + " that core 0 did not hand over before its halt request in cycle " + at(halt) + ":";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
  return checked_count;
}

// After the escalation both cores halted, out of reset, and never resumed, to the end of the run
void check_held(const Watch& watch, uint64_t halt, TestResult& part) {
  const ksl_reset::Recording& run = watch.recording;
  for (int core = 0; core < 2; core++) {
    uint64_t from = halt + static_cast<uint64_t>(core * SKEW);
    for (uint64_t cycle = from; cycle < run.size(); cycle++) {
      const ksl_reset::CoreSample& side = run.core(cycle, core);
      if (side.rst_n && side.halt_req && !side.resume) continue;
      part.failures.push_back("core " + std::to_string(core) + " in cycle " + at(cycle) + ": c" +
                              std::to_string(core) + "_rst_n_o " + std::to_string(side.rst_n) + ", halt request " +
                              std::to_string(side.halt_req) + ", resume " + std::to_string(side.resume) +
                              ", expected held halted out of reset from cycle " + at(from) + " to the end of the run");
      break;
    }
  }
}

// ----------------------------------------------------------------------------
// Reference model and collector
// ----------------------------------------------------------------------------
// Memory image and system traffic against the prediction from the Spike run. After an escalation the traffic is
// a prefix of the prediction and the image holds the writes that were released.
void check_traffic(KslHarness& harness, bool complete, TestResult& part) {
  const HarnessConfig& config = harness.config();
  ksl_model::ElfImage elf;
  ksl_model::Trace trace;
  std::string error;
  std::string base = config.program_dir + "/" + config.program;
  if (!ksl_model::load_elf(base + ".elf", elf, error) ||
      !ksl_model::parse_spike_log(base + ".log", elf.entry, trace, error)) {
    part.failures.push_back("reference model: " + error);
    return;
  }
  ksl_model::Config model_config = ksl_check::model_config(config);
  ksl_model::RefModel model(model_config);
  model.set_initial_memory(elf.memory);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  ksl_model::Prediction prediction;
  if (!model.predict(trace, prediction, error)) {
    part.failures.push_back("reference model: " + error);
    return;
  }
  prediction.collector.traffic_complete = complete;

  ksl_model::Observation observation = ksl_model::observe_system(harness.system(), 0);
  size_t writes = 0;
  for (const auto& access : observation.traffic) writes += access.write;
  for (const auto& check : {ksl_model::check_traffic(prediction, model_config, observation),
                            ksl_model::check_memory(prediction, elf.memory, observation, writes)})
    for (const auto& failure : check.failures) part.failures.push_back("model: " + failure);
  for (const auto& note : prediction.notes) part.failures.push_back("model: " + note);
}

// Collector registers and pins against the collector model, fed with the sources in the order the
// specification has them fire
void check_collector(KslHarness& harness, const std::vector<std::vector<SourceFire>>& fires, TestResult& part) {
  ksl_model::CollectorModel model(collector_config());
  for (const auto& group : fires) model.fire(group);
  uint32_t status = (model.multiple ? 1u : 0u) | (model.fail_safe ? 2u : 0u) | (model.reset_request ? 4u : 0u);
  int word = ALARM_SOURCE / 32;
  const struct {
    std::string name;
    uint16_t address;
    uint32_t value;
  } registers[] = {
      {"SRC_INT", ksl_reg::SRC_INT, model.sticky_word(0)},
      {"SRC_EXT" + std::to_string(word - 1), static_cast<uint16_t>(SRC_EXT0 + 4 * (word - 1)), model.sticky_word(word)},
      {"FF_SOURCE", ksl_reg::FF_SOURCE, model.ff_valid ? SOURCE_VALID | static_cast<uint32_t>(model.ff_source) : 0},
      {"FF_INFO", ksl_reg::FF_INFO, model.ff_info},
      {"FAULT_STATUS", ksl_reg::FAULT_STATUS, status}};
  for (const auto& entry : registers) {
    uint32_t seen = read_register(harness, entry.address, part);
    part.expect(seen == entry.value,
                entry.name + " reads " + hex(seen) + ", the collector model gives " + hex(entry.value));
  }
  part.expect(harness.fail_safe_seen() == model.fail_safe,
              std::string("fail_safe_o ") + (harness.fail_safe_seen() ? "took" : "did not take") +
                  " fail-safe, the collector model " + (model.fail_safe ? "takes it" : "does not"));
  part.expect(harness.irq_fault() == model.irq_fault(), "irq_fault_o reads " + std::to_string(harness.irq_fault()) +
                                                            ", the collector model gives " +
                                                            std::to_string(model.irq_fault()));
}

// Source 1 at the collector: once with the cause and count after an escalation, otherwise never
void check_escalation_source(bool expected, uint32_t word, TestResult& part) {
  std::vector<ProbeEvent> raised;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Source && event.value == ksl_model::kSrcEscalation) raised.push_back(event);
  if (!expected) {
    part.expect(raised.empty(), "source 1 (escalation) raised in cycle " +
                                    (raised.empty() ? std::string("-") : at(raised[0].cycle)) + ", expected never");
    return;
  }
  part.expect(raised.size() == 1, "source 1 (escalation) raised " + std::to_string(raised.size()) + " times, expected once");
  if (raised.empty()) return;
  uint32_t seen = ksl_model::info_word(ksl_model::kSrcEscalation, raised[0].info);
  part.expect(seen == word, "source 1 carries " + hex(seen) + ", expected " + hex(word));
}

// ----------------------------------------------------------------------------
// Runner
// ----------------------------------------------------------------------------
void run_case(const std::string& dir, TestResult& result, const CauseCase& item) {
  TestResult part;
  part.name = result.name;
  auto finish = [&result, &part]() {
    for (const auto& note : part.notes) result.notes.push_back(note);
    for (const auto& failure : part.failures) result.failures.push_back(failure);
  };
  HarnessConfig config = case_config(dir, item);

  // Timing from a reference run
  uint64_t resume = 0, latency = 0;
  if (!run_reference(config, item, resume, latency, part)) {
    finish();
    return;
  }
  const uint64_t halt = resume + 1;
  if (halt <= latency + 1) {
    part.failures.push_back("resume cycle " + at(resume) + " lies before any cause could be placed");
    finish();
    return;
  }

  // Probe run, with the cause placed so that its request is taken in the resume cycle
  Run run;
  uint64_t planned = 0, marker = 0, probe_resume = 0;
  std::string tries;
  for (int offset : PLACE_TRIES) {
    planned = halt - latency + static_cast<uint64_t>(static_cast<int64_t>(offset));
    run = Run();
    if (!start(run, config, item, false, planned, part)) {
      finish();
      return;
    }
    KslHarness& h = *run.harness;
    while (h.cycle() < planned + latency + 8 && !h.program_done()) h.step();
    probe_resume = run.drive->last_resume();
    marker = run.watch->recording.halt_rise(0, planned);
    tries += std::string(tries.empty() ? "" : ", ") + at(planned) + " -> " + at(marker);
    if (marker == halt && probe_resume == resume && !run.drive->apb_busy) break;
  }
  KslHarness& harness = *run.harness;
  harness.run();
  const Watch& watch = *run.watch;
  const Drive& drive = *run.drive;

  part.expect(!drive.apb_busy, "APB was busy in cycle " + at(planned) + ", so INJ_CMP was not placed");
  part.expect(probe_resume == resume, "core 0 resumed in cycle " + at(probe_resume) + ", the reference run in " +
                                          at(resume));
  part.expect(marker == halt, "c0_halt_req_o rose in cycle " + at(marker) + " after the cause, the test places it in " +
                                  at(halt) + ", the cycle after the resume (tries: " + tries + ")");
  if (item.rollback_off)
    part.expect(drive.ctrl_written && drive.ctrl_written + 4 < resume,
                "CTRL was not written before the resume in cycle " + at(resume));
  const auto& mismatches = harness.mismatches();
  if (item.cause == Cause::MISMATCH) {
    bool event = !mismatches.empty() && mismatches.back().cycle == resume;
    part.expect(event, "no mismatch event in the resume cycle " + at(resume) + " (last in " +
                           (mismatches.empty() ? std::string("none") : at(mismatches.back().cycle)) + ")");
  }
  uint64_t request = 0;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Rollback && event.cycle + 8 >= resume && !request) request = event.cycle;
  if (item.cause == Cause::ALARM)
    part.expect(request == resume, "the collector's rollback request after the alarm pin rose in cycle " +
                                       at(drive.stimulus) + " came in cycle " + (request ? at(request) : "none") +
                                       ", expected the resume cycle " + at(resume));
  if (marker != halt || probe_resume != resume) {
    harness.check_run(part, false);
    finish();
    return;
  }

  // Freeze from the halt request
  const ksl_reset::Recording& recording = watch.recording;
  bool escalation = escalates(item);
  uint64_t next[2] = {0, 0};
  if (!escalation) {
    next[0] = recording.resume(0, halt);
    next[1] = recording.resume(1, halt + SKEW);
    part.expect(next[0] != 0 && next[1] != 0, "the rollback begun in cycle " + at(resume) + " never resumed");
    part.expect(recording.reset_fall(0, halt) == halt && recording.reset_fall(1, halt) == halt + SKEW,
                "the rollback's core resets began in cycles " + at(recording.reset_fall(0, halt)) + " and " +
                    at(recording.reset_fall(1, halt)) + ", expected " + at(halt) + " and " + at(halt + SKEW));
  } else {
    part.expect(recording.reset_fall(0, halt) == 0 && recording.reset_fall(1, halt) == 0,
                "a core was reset after the escalation, which holds the cores out of reset");
    check_held(watch, halt, part);
  }
  uint64_t end = recording.size();
  uint64_t to[2] = {next[0] ? next[0] : end, next[1] ? next[1] : end};
  for (int core = 0; core < 2; core++) {
    uint64_t from = halt + static_cast<uint64_t>(core * SKEW);
    check_readies(watch, core, halt, from, to[core], part);
    check_responses(watch, core, halt, from, to[core], part);
  }
  int released = check_system_requests(watch, halt, halt, to[0], part);

  // Recovery or escalation
  uint32_t code = ksl_model::field_code(RD_DATA_FIELD);
  std::vector<std::vector<SourceFire>> fires;
  fires.push_back({{item.cause == Cause::MISMATCH ? ksl_model::kSrcMismatch : ALARM_SOURCE,
                    item.cause == Cause::MISMATCH ? code : 0u}});
  uint32_t word = ksl_model::escalation_info(escalation_cause(item), rollback_count(item));
  if (escalation) fires.push_back({{ksl_model::kSrcEscalation, word}});
  harness.check_run(part, !escalation);
  if (watch.error_edge)
    part.failures.push_back("the first design assertion fired at the edge that closed cycle " + at(watch.error_edge));
  if (!escalation) harness.check_timing(part);
  harness.report_measurements(part.name);
  check_traffic(harness, !escalation, part);
  uint32_t rb = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect((rb & 0xFFFFu) == rollback_count(item), "RB_STATUS counts " + std::to_string(rb & 0xFFFFu) +
                                                          " rollbacks, expected " + std::to_string(rollback_count(item)));
  uint32_t mm = read_register(harness, ksl_reg::MM_STATUS, part);
  uint32_t mm_want = item.cause == Cause::MISMATCH ? (1u << 16) | code : 0u;
  part.expect(mm == mm_want, "MM_STATUS reads " + hex(mm) + ", expected " + hex(mm_want));
  check_collector(harness, fires, part);
  check_escalation_source(escalation, word, part);
  if (item.rollback_off) {
    uint32_t ctrl = read_register(harness, ksl_reg::CTRL, part);
    part.expect(ctrl == CTRL_ROLLBACK_OFF, "CTRL reads " + hex(ctrl) + ", expected " + hex(CTRL_ROLLBACK_OFF));
  }

  // The register reads above run on, so the held state is checked to their end as well
  stop(run);
  if (escalation) {
    uint64_t last = recording.size();
    for (int core = 0; core < 2; core++) {
      uint64_t from = halt + static_cast<uint64_t>(core * SKEW);
      check_readies(watch, core, halt, std::max<uint64_t>(from, end), last, part);
      check_responses(watch, core, halt, std::max<uint64_t>(from, end), last, part);
    }
    released += check_system_requests(watch, halt, end, last, part);
    check_held(watch, halt, part);
  }
  for (int core = 0; core < 2; core++) {
    ksl_reset::check_reset_rule(recording, core, part);
    ksl_reset::check_freeze_rule(recording, core, part);
  }

  auto readies_text = [&watch](uint64_t cycle, int core) {
    if (cycle >= watch.readies.size()) return std::string("not sampled");
    std::string text;
    for (int index = 0; index < READIES; index++) text += watch.readies[cycle][core][index] ? "1" : "0";
    return text;
  };
  std::printf("NOTE %s: seed %u, %s %s in cycle %llu (latency %llu, tries %s), c0_resume_o %llu, "
              "c0_halt_req_o %llu, mismatch event %s, collector rollback request %s, %s, %d system requests shown from "
              "the halt request on; readies c0 %s/%s/%s, c1 %s/%s/%s (cycles resume, halt request, halt request+1, "
              "core 1 two later)\n",
              part.name.c_str(), item.seed, cause_name(item.cause), item.cause == Cause::MISMATCH ? "set up" : "raised",
              static_cast<unsigned long long>(drive.stimulus), static_cast<unsigned long long>(latency), tries.c_str(),
              static_cast<unsigned long long>(resume), static_cast<unsigned long long>(halt),
              mismatches.empty() ? "none" : at(mismatches.back().cycle).c_str(), request ? at(request).c_str() : "none",
              escalation ? "escalation" : ("next resume " + at(next[0])).c_str(), released,
              readies_text(resume, 0).c_str(),
              readies_text(halt, 0).c_str(), readies_text(halt + 1, 0).c_str(),
              readies_text(resume + SKEW, 1).c_str(), readies_text(halt + SKEW, 1).c_str(),
              readies_text(halt + SKEW + 1, 1).c_str());
  finish();
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void top_resume_mismatch(const std::string& dir, TestResult& result) {
  run_case(dir, result, {111, Cause::MISMATCH, 1, false});
}

void top_resume_mismatch_escalate(const std::string& dir, TestResult& result) {
  run_case(dir, result, {112, Cause::MISMATCH, 2, false});
}

void top_resume_rollback_off(const std::string& dir, TestResult& result) {
  run_case(dir, result, {113, Cause::MISMATCH, 1, true});
}

void top_resume_alarm_rollback(const std::string& dir, TestResult& result) {
  run_case(dir, result, {114, Cause::ALARM, 1, false});
}

void top_resume_alarm_escalate(const std::string& dir, TestResult& result) {
  run_case(dir, result, {115, Cause::ALARM, 2, false});
}

}  // namespace

const std::vector<TestCase>& resume_cause_tests() {
  static const std::vector<TestCase> tests = {
      {"top_resume_mismatch", top_resume_mismatch},
      {"top_resume_mismatch_escalate", top_resume_mismatch_escalate},
      {"top_resume_rollback_off", top_resume_rollback_off},
      {"top_resume_alarm_rollback", top_resume_alarm_rollback},
      {"top_resume_alarm_escalate", top_resume_alarm_escalate},
#ifdef KSL_SPLIT_LOCK
      // Lock mode of the split-lock configuration
      {"split_lock_resume_mismatch", top_resume_mismatch},
      {"split_lock_resume_mismatch_escalate", top_resume_mismatch_escalate},
      {"split_lock_resume_rollback_off", top_resume_rollback_off},
      {"split_lock_resume_alarm_rollback", top_resume_alarm_rollback},
      {"split_lock_resume_alarm_escalate", top_resume_alarm_escalate},
#endif
  };
  return tests;
}
