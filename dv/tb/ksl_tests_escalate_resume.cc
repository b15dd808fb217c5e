// ============================================================================
// ksl_tests_escalate_resume.cc : escalation requested in a rollback's resume cycle
// ============================================================================
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_ref_model.h"
#include "ksl_reset_watch.h"
#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"

namespace {

using ksl_check::read_register;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int SKEW = 2;                        // core 1 sees every input two cycles after core 0
constexpr int PORTS = 4;
const char* const READY_NAMES[PORTS] = {"instr_arready", "data_arready", "data_awready", "data_wready"};
const char* const SYSTEM_NAMES[PORTS] = {"m_instr AR", "m_data AR", "m_data AW", "m_data W"};
constexpr uint32_t SW_ROLLBACK = 1u;
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr int SOURCE_ESCALATION = 1;
constexpr uint16_t MODE_STATUS = 0x0B8;
constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;

constexpr uint64_t FIRST_REQUEST = 120;        // both cores are running their programs by then
constexpr uint64_t SECOND_GAP = 150;           // second request after the first resume
constexpr uint64_t RUN_ON = 500;               // cycles run after the third request is taken
constexpr uint64_t REFERENCE_LIMIT = 6000;
constexpr int ATTEMPTS = 4;
constexpr size_t LISTED = 6;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string at(uint64_t cycle) { return std::to_string(cycle); }

std::string signed_offset(long offset) { return (offset < 0 ? "" : "+") + std::to_string(offset); }

// ----------------------------------------------------------------------------
// Samples
// ----------------------------------------------------------------------------
// Core-side request channels in the order fetch AR, data AR, AW, W. The value
// kept is the address, or the write data on W.
struct Sample {
  bool rst_n = false;
  bool resume[2] = {false, false}, halt_req[2] = {false, false}, core_rst_n[2] = {false, false};
  bool ready[2][PORTS] = {};
  bool presented[2][PORTS] = {};
  uint32_t value[2][PORTS] = {};
  bool sent[PORTS] = {};
  uint32_t sent_value[PORTS] = {};
  bool sw_rollback = false;                    // access phase of an SW_CMD write with bit 0
  uint8_t fail_safe = 0;
  bool split_busy = false;                     // an m1 valid or ready high
};

struct Watch {
  std::vector<Sample> samples;
  ksl_reset::Recording recording;
  uint64_t third_setup = 0;                    // setup cycle of the third write, 0 for none
  bool apb_busy = false;
  int phase = 0;
  uint64_t first_resume = 0;

  const Sample& at(uint64_t cycle) const { return samples.at(cycle); }

  // Cycles in which SW_CMD requests are taken, the cycle after each access phase
  std::vector<uint64_t> taken() const {
    std::vector<uint64_t> cycles;
    for (uint64_t cycle = 0; cycle < samples.size(); cycle++)
      if (samples[cycle].sw_rollback) cycles.push_back(cycle + 1);
    return cycles;
  }

  uint64_t resume(int core, uint64_t from) const {
    for (uint64_t cycle = from; cycle < samples.size(); cycle++)
      if (samples[cycle].resume[core]) return cycle;
    return 0;
  }
};

void sample(Watch& watch, KslHarness& h, const CoreInputs* in) {
  uint64_t cycle = h.cycle();
  if (watch.samples.size() <= cycle) watch.samples.resize(cycle + 1);
  Sample& now = watch.samples[cycle];
  Vksl_dual_top* top = h.dut();
  now.rst_n = top->rst_n;
  for (int core = 0; core < 2; core++) {
    const CoreInputs& port = in[core];
    const CoreOutputs& out = h.driven(core);
    now.resume[core] = port.resume;
    now.halt_req[core] = port.halt_req;
    now.core_rst_n[core] = port.rst_n;
    const bool ready[PORTS] = {port.iarready, port.arready, port.awready, port.wready};
    const bool valid[PORTS] = {out.iarvalid, out.arvalid, out.awvalid, out.wvalid};
    const uint32_t value[PORTS] = {out.iaraddr, out.araddr, out.awaddr, out.wdata};
    for (int channel = 0; channel < PORTS; channel++) {
      now.ready[core][channel] = ready[channel];
      now.presented[core][channel] = valid[channel] && port.rst_n;
      now.value[core][channel] = value[channel];
    }
  }
  const SystemOutputs& system = h.system().outputs();
  const bool sent[PORTS] = {top->m_instr_arvalid && system.instr_arready, top->m_data_arvalid && system.data_arready,
                            top->m_data_awvalid && system.awready, top->m_data_wvalid && system.wready};
  const uint32_t sent_value[PORTS] = {top->m_instr_araddr, top->m_data_araddr, top->m_data_awaddr, top->m_data_wdata};
  for (int channel = 0; channel < PORTS; channel++) {
    now.sent[channel] = sent[channel];
    now.sent_value[channel] = sent_value[channel];
  }
  now.sw_rollback = top->s_apb_psel && top->s_apb_penable && top->s_apb_pwrite && top->s_apb_pready &&
                    top->s_apb_paddr == ksl_reg::SW_CMD && (top->s_apb_pwdata & SW_ROLLBACK);
  now.fail_safe = top->fail_safe_o;
#ifdef KSL_SPLIT_LOCK
  now.split_busy = top->m1_instr_arvalid || top->m1_instr_rready || top->m1_data_arvalid || top->m1_data_rready ||
                   top->m1_data_awvalid || top->m1_data_wvalid || top->m1_data_bready;
#endif
}

// Two rollbacks by SW_CMD, the second SECOND_GAP cycles after the first
// resume, and a third write set up in a given cycle
void schedule(Watch& watch, KslHarness& h) {
  uint64_t cycle = h.cycle();
  if (watch.third_setup && cycle == watch.third_setup) {
    if (!h.apb_idle()) watch.apb_busy = true;
    h.queue_write(ksl_reg::SW_CMD, SW_ROLLBACK);
  }
  std::vector<uint64_t> taken = watch.taken();
  switch (watch.phase) {
    case 0:
    case 2: {
      uint64_t due = watch.phase ? watch.first_resume + SECOND_GAP : FIRST_REQUEST;
      if (cycle < due || !h.apb_idle()) return;
      h.queue_write(ksl_reg::SW_CMD, SW_ROLLBACK);
      watch.phase++;
      return;
    }
    case 1:
      if (taken.empty()) return;
      watch.first_resume = watch.resume(0, taken[0]);
      if (watch.first_resume) watch.phase = 2;
      return;
    default:
      return;
  }
}

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
struct Run {
  std::unique_ptr<KslHarness> harness;
  std::shared_ptr<Watch> watch;
  std::vector<uint64_t> taken;
  uint64_t resume[2] = {0, 0};                 // core 0's resume of the first and second rollback
};

bool start(const HarnessConfig& config, Run& run, uint64_t third_setup, TestResult& part) {
  run.harness = std::make_unique<KslHarness>(config);
  run.watch = std::make_shared<Watch>();
  run.taken.clear();
  run.resume[0] = run.resume[1] = 0;
  if (!run.harness->loaded()) {
    part.failures.push_back("program not loaded: " + run.harness->load_error());
    return false;
  }
  run.watch->third_setup = third_setup;
  Watch* watch = run.watch.get();
  run.harness->on_inputs = [watch](KslHarness& h, const CoreInputs* in) {
    sample(*watch, h, in);
    watch->recording.sample(h, in);
  };
  run.harness->on_cycle = [watch](KslHarness& h) { schedule(*watch, h); };
  run.harness->reset();
  return true;
}

void find_resumes(Run& run) {
  run.taken = run.watch->taken();
  for (size_t index = 0; index < 2 && index < run.taken.size(); index++)
    run.resume[index] = run.watch->resume(0, run.taken[index]);
}

bool stopped(KslHarness& h) { return !h.core(0).fatal().empty() || !h.core(1).fatal().empty(); }

// Reference run without the third write: the cycle of the second resume
uint64_t reference_resume(const HarnessConfig& config, TestResult& part) {
  Run run;
  if (!start(config, run, 0, part)) return 0;
  while (run.harness->cycle() < REFERENCE_LIMIT && !stopped(*run.harness) && !run.harness->program_done()) {
    run.harness->step();
    find_resumes(run);
    if (run.resume[1] && run.harness->cycle() > run.resume[1] + 4) break;
  }
  part.expect(run.resume[1] != 0, "reference run: the second rollback did not resume by cycle " +
                                      at(run.harness->cycle()) + " (" + std::to_string(run.taken.size()) +
                                      " SW_CMD requests taken)");
  return run.resume[1];
}

// Placement run: the third request taken offset cycles from the second resume.
// The setup cycle comes from the reference run and is corrected until the
// request lands where it should.
bool place(const HarnessConfig& config, uint64_t reference, long offset, bool escalates, Run& run,
           TestResult& part) {
  uint64_t setup = reference + offset - 2;
  std::string tries;
  for (int attempt = 0; attempt < ATTEMPTS; attempt++) {
    TestResult scratch;
    if (!start(config, run, setup, scratch)) {
      part.failures.insert(part.failures.end(), scratch.failures.begin(), scratch.failures.end());
      return false;
    }
    KslHarness& h = *run.harness;
    uint64_t limit = setup + 2 + RUN_ON, frozen = 0;
    while (!stopped(h) && !h.program_done() && h.cycle() < h.config().watchdog && (!escalates || h.cycle() < limit)) {
      if (!frozen && h.fail_safe_seen()) frozen = h.cycle();
      if (frozen && h.cycle() > frozen + RUN_ON) break;
      h.step();
    }
    find_resumes(run);
    if (run.taken.size() == 3 && run.resume[1] && !run.watch->apb_busy) {
      long seen = static_cast<long>(run.taken[2]) - static_cast<long>(run.resume[1]);
      if (seen == offset) return true;
      tries += " setup " + at(setup) + " took it in " + at(run.taken[2]) + " (resume" + signed_offset(seen) + ");";
      setup += offset - seen;
      continue;
    }
    tries += " setup " + at(setup) + ": " + std::to_string(run.taken.size()) + " requests taken, second resume " +
             at(run.resume[1]) + (run.watch->apb_busy ? ", APB busy" : "") + ";";
    break;
  }
  part.failures.push_back("could not place the third SW_CMD request in resume" + signed_offset(offset) + ":" + tries);
  return false;
}

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
ksl_model::Config model_config(const HarnessConfig& config) {
#ifdef KSL_SPLIT_LOCK
  ksl_model::Config model = ksl_model::Config::split_lock(false);
#else
  ksl_model::Config model;
#endif
  if (config.set_window) model.windows[0] = {ksl::RAM_BASE, ~(ksl::RAM_SIZE - 1u), true};
  model.nmi_vector = ksl::NMI_VECTOR;
  return model;
}

struct Registers {
  uint32_t rb_status = 0, ff_source = 0, ff_info = 0;
};

// System traffic, memory image and collector against the model, with the
// software requests that the specification lets start a rollback
Registers check_model(KslHarness& h, const std::vector<uint64_t>& counted, TestResult& part) {
  Registers seen;
  const HarnessConfig& config = h.config();
  ksl_model::ElfImage elf;
  ksl_model::Trace trace;
  ksl_model::Prediction prediction;
  std::string error;
  std::string base = config.program_dir + "/" + config.program;
  ksl_model::Config model_settings = model_config(config);
  ksl_model::RefModel model(model_settings);
  if (!ksl_model::load_elf(base + ".elf", elf, error) || !ksl_model::parse_spike_log(base + ".log", elf.entry, trace, error)) {
    part.failures.push_back("reference model: " + error);
    return seen;
  }
  model.set_initial_memory(elf.memory);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  if (!model.predict(trace, prediction, error)) {
    part.failures.push_back("reference model: " + error);
    return seen;
  }
  std::vector<ksl_model::FaultEvent> plan;
  for (uint64_t cycle : counted) {
    ksl_model::FaultEvent event;
    event.kind = ksl_model::FaultEvent::Kind::kSoftwareRollback;
    event.cycle = cycle;
    plan.push_back(event);
  }
  model.predict_collector(plan, prediction);

  ksl_model::Observation observation = ksl_model::observe_system(h.system(), 0);
  ksl_check::read_collector(h, observation, part);
#ifdef KSL_SPLIT_LOCK
  observation.registers.mode_status = read_register(h, MODE_STATUS, part);
  observation.registers.mode_read = true;
#endif
  observation.timing_bounded = false;
  size_t writes = 0;
  for (const auto& access : observation.traffic) writes += access.write;
  for (const auto& check : {ksl_model::check_traffic(prediction, model_settings, observation),
                            ksl_model::check_memory(prediction, elf.memory, observation, writes),
                            ksl_model::check_collector(prediction, observation)})
    for (const auto& text : check.failures) part.failures.push_back("model: " + text);
  for (const auto& note : prediction.notes) part.failures.push_back("model: " + note);
  seen.rb_status = observation.registers.rb_status;
  seen.ff_source = observation.registers.ff_source;
  seen.ff_info = observation.registers.ff_info;
  return seen;
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void report_cycles(TestResult& part, const std::string& what, int count, const std::vector<std::string>& seen) {
  if (!count) return;
  std::string text = what + " in " + std::to_string(count) + " cases:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

// Every ready toward the core low from the cycle its halt request starts to the end of the run
void check_readies(const Watch& watch, int core, uint64_t from, uint64_t halt, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = from; cycle < watch.samples.size(); cycle++)
    for (int channel = 0; channel < PORTS; channel++) {
      if (!watch.at(cycle).ready[core][channel]) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back("s_c" + std::to_string(core) + "_" + READY_NAMES[channel] + " in cycle " + at(cycle) +
                       " (halt request+" + at(cycle - halt) + (watch.at(cycle).presented[core][channel] ? ", taken" : "") +
                       ")");
    }
  report_cycles(part, "ready high toward core " + std::to_string(core) + " from cycle " + at(from) +
                          ", where every ready must be low after the escalation's halt request in cycle " + at(halt),
                count, seen);
}

// Halted, out of reset and never resumed from the first cycle of the halt request to the end of the run
void check_held(const Watch& watch, int core, uint64_t from, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  std::string name = "c" + std::to_string(core);
  for (uint64_t cycle = from; cycle < watch.samples.size(); cycle++) {
    const Sample& now = watch.at(cycle);
    if (now.halt_req[core] && now.core_rst_n[core] && !now.resume[core]) continue;
    count++;
    if (seen.size() < LISTED)
      seen.push_back("cycle " + at(cycle) + " (" + name + "_halt_req_o " + std::to_string(now.halt_req[core]) + ", " +
                     name + "_rst_n_o " + std::to_string(now.core_rst_n[core]) + ", " + name + "_resume_o " +
                     std::to_string(now.resume[core]) + ")");
  }
  report_cycles(part, "core " + std::to_string(core) + " not held halted out of reset from cycle " + at(from), count,
                seen);
}

// No response beat first shown to the core after the first cycle of its freeze
void check_no_new_response(const Watch& watch, int core, uint64_t from, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = from; cycle < watch.recording.size(); cycle++)
    for (int channel = 0; channel < ksl_reset::CHANNELS; channel++) {
      if (!watch.recording.new_beat(cycle, core, channel)) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back("s_c" + std::to_string(core) + "_" + ksl_reset::CHANNEL_NAMES[channel] + " in cycle " +
                       at(cycle) + ": " + watch.recording.core(cycle, core).channel[channel].text(channel));
    }
  report_cycles(part, "new response shown to core " + std::to_string(core) + " from cycle " + at(from) +
                          ", after the escalation's freeze began",
                count, seen);
}

// Every system request from the halt request on belongs to a request that
// core 0 handed over between the last resume and the halt request
void check_system_requests(const Watch& watch, uint64_t resumed, uint64_t halt, TestResult& part) {
  std::vector<std::pair<uint64_t, uint32_t>> handed[PORTS];
  for (uint64_t cycle = resumed; cycle < halt; cycle++)
    for (int channel = 0; channel < PORTS; channel++) {
      const Sample& now = watch.at(cycle);
      if (now.presented[0][channel] && now.ready[0][channel])
        handed[channel].push_back({cycle, now.value[0][channel]});
    }
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = resumed; cycle < watch.samples.size(); cycle++)
    for (int channel = 0; channel < PORTS; channel++) {
      const Sample& now = watch.at(cycle);
      if (!now.sent[channel]) continue;
      auto& pending = handed[channel];
      auto match = pending.begin();
      while (match != pending.end() && (match->second != now.sent_value[channel] || match->first >= cycle)) ++match;
      if (match != pending.end()) {
        pending.erase(match);
        continue;
      }
      if (cycle < halt) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back(std::string(SYSTEM_NAMES[channel]) + " " + hex(now.sent_value[channel]) + " in cycle " +
                       at(cycle));
    }
  report_cycles(part, "system request from cycle " + at(halt) + " on that core 0 did not hand over between its resume in " +
                          at(resumed) + " and the escalation's halt request",
                count, seen);
}

// First cycle from "from" on with a request presented by the core, 0 for none
uint64_t first_request(const Watch& watch, int core, uint64_t from) {
  for (uint64_t cycle = from; cycle < watch.samples.size(); cycle++)
    for (int channel = 0; channel < PORTS; channel++)
      if (watch.at(cycle).presented[core][channel]) return cycle;
  return 0;
}

void check_split_idle(const Watch& watch, TestResult& part) {
#ifdef KSL_SPLIT_LOCK
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = 1; cycle < watch.samples.size(); cycle++) {
    if (!watch.at(cycle).rst_n || !watch.at(cycle).split_busy) continue;
    count++;
    if (seen.size() < LISTED) seen.push_back("cycle " + at(cycle));
  }
  report_cycles(part, "m1 valid or ready high in lock mode", count, seen);
#else
  (void)watch;
  (void)part;
#endif
}

// ----------------------------------------------------------------------------
// One placement
// ----------------------------------------------------------------------------
// A request taken before the second resume falls in a running rollback and is
// ignored. One taken in the resume cycle or later is the third rollback within
// RB_WINDOW and escalates with cause 1.
struct Outcome {
  bool placed = false;
  std::string line;
  uint32_t ff_info = 0;
};

Outcome run_placement(const HarnessConfig& config, uint64_t reference, long offset, TestResult& part) {
  Outcome outcome;
  bool escalates = offset >= 0;
  Run run;
  if (!place(config, reference, offset, escalates, run, part)) return outcome;
  outcome.placed = true;
  KslHarness& h = *run.harness;
  Watch& watch = *run.watch;
  uint64_t third = run.taken[2], resumed = run.resume[1];
  h.on_cycle = nullptr;
  h.check_run(part, !escalates);
  h.check_timing(part);
  part.expect(run.taken[1] >= run.resume[0] + SECOND_GAP,
              "second request taken in cycle " + at(run.taken[1]) + ", less than " + at(SECOND_GAP) +
                  " cycles after the first resume in " + at(run.resume[0]));

  // Register reads add cycles, which the port checks below cover too
  std::vector<uint64_t> counted = {run.taken[0], run.taken[1]};
  if (escalates) counted.push_back(third);
  Registers registers = check_model(h, counted, part);
  outcome.ff_info = registers.ff_info;
  uint64_t end = watch.samples.size();
  check_split_idle(watch, part);
  for (int core = 0; core < 2; core++) ksl_reset::check_freeze_rule(watch.recording, core, part);

  if (!escalates) {
    uint64_t fall = watch.recording.reset_fall(0, resumed + 1);
    uint64_t rise = watch.recording.halt_rise(0, resumed + 1);
    part.expect(!fall && !rise, "a rollback started after the second resume in " + at(resumed) + " (c0_rst_n_o fell in " +
                                    at(fall) + ", c0_halt_req_o rose in " + at(rise) +
                                    "), where the request taken in " + at(third) + " falls in the running rollback");
    part.expect(!h.fail_safe_seen(), "fail_safe_o read 00 after a request taken during the rollback");
    outcome.line = "SW_CMD access phase " + at(third - 1) + ", taken " + at(third) + ", second resume " + at(resumed) + ": ignored, program " +
                   (h.program_done() ? "completed" : "not completed") + ", RB_STATUS " + hex(registers.rb_status);
    return outcome;
  }

  // Escalation
  uint64_t halt = third + 1;
  check_held(watch, 0, halt, part);
  check_held(watch, 1, halt + SKEW, part);
  check_readies(watch, 0, halt, halt, part);
  check_readies(watch, 1, halt + SKEW, halt, part);
  check_no_new_response(watch, 0, halt + 1, part);
  check_no_new_response(watch, 1, halt + 1 + SKEW, part);
  check_system_requests(watch, resumed, halt, part);
  // A core resumed in the cycle before its halt request is still fetching, so
  // its readies are tried by requests. Later ones may already wait on a beat.
  uint64_t presented[2] = {first_request(watch, 0, halt), first_request(watch, 1, halt + SKEW)};
  for (int core = 0; core < 2 && offset == 0; core++)
    part.expect(presented[core] != 0, "core " + std::to_string(core) + " presented no request after the halt request, " +
                                          "so the readies were not tried by a request");

  uint64_t frozen = 0;
  for (uint64_t cycle = third; cycle < end && !frozen; cycle++)
    if (watch.at(cycle).fail_safe == 0) frozen = cycle;
  part.expect(frozen != 0, "fail_safe_o never read 00 after the third request taken in cycle " + at(third));
  for (uint64_t cycle = frozen; frozen && cycle < watch.samples.size(); cycle++)
    if (watch.at(cycle).fail_safe != 0) {
      part.failures.push_back("fail_safe_o left 00 in cycle " + at(cycle) + " after reading 00 from " + at(frozen));
      break;
    }
  uint32_t count = registers.rb_status & 0xFFFFu;
  uint32_t want = ksl_model::escalation_info(ksl_model::kEscalateWindow, count);
  part.expect(registers.ff_source == (SOURCE_VALID | SOURCE_ESCALATION),
              "FF_SOURCE reads " + hex(registers.ff_source) + ", expected " + hex(SOURCE_VALID | SOURCE_ESCALATION));
  part.expect(registers.ff_info == want, "FF_INFO reads " + hex(registers.ff_info) + ", expected " + hex(want) +
                                             " (cause 1 with the rollback count of RB_STATUS)");

  outcome.line = "SW_CMD access phase " + at(third - 1) + ", taken " + at(third) + ", second resume " + at(resumed) + ": escalated, halt request from " +
                 at(halt) + ", first request after it from core 0 " + (presented[0] ? at(presented[0]) : "none") +
                 ", from core 1 " + (presented[1] ? at(presented[1]) : "none") +
                 ", fail_safe_o 00 from " + at(frozen) + ", FF_INFO " + hex(registers.ff_info) + ", checked to cycle " +
                 at(end - 1);
  return outcome;
}

void merge(TestResult& result, const TestResult& part) {
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Programs on always-ready memory: the stream program and a campaign program
const struct {
  const char* program;
  uint32_t seed;
} PROGRAMS[] = {{"stream", 91}, {"camp_101", 93}};

HarnessConfig program_config(const std::string& dir, const char* program, uint32_t seed) {
  HarnessConfig config = stream_system(seed);
  config.program = program;
  config.program_dir = dir;
  return config;
}

void escalate_at_resume(const std::string& dir, TestResult& result) {
  for (const auto& item : PROGRAMS) {
    HarnessConfig config = program_config(dir, item.program, item.seed);
    TestResult part;
    part.name = result.name + "/" + item.program;
    uint64_t reference = reference_resume(config, part);
    if (reference) {
      Outcome outcome = run_placement(config, reference, 0, part);
      if (outcome.placed) std::printf("NOTE %s: resume+0: %s\n", part.name.c_str(), outcome.line.c_str());
    }
    merge(result, part);
  }
}

void top_escalate_resume_sweep(const std::string& dir, TestResult& result) {
  HarnessConfig config = program_config(dir, PROGRAMS[0].program, PROGRAMS[0].seed);
  TestResult reference_part;
  reference_part.name = result.name;
  uint64_t reference = reference_resume(config, reference_part);
  merge(result, reference_part);
  if (!reference) return;
  uint32_t escalation_info = 0;
  for (long offset = -3; offset <= 4; offset++) {
    TestResult part;
    part.name = result.name + "/resume" + signed_offset(offset);
    Outcome outcome = run_placement(config, reference, offset, part);
    if (outcome.placed)
      std::printf("NOTE %s: %s%s\n", part.name.c_str(), outcome.line.c_str(), part.pass() ? "" : " (failed)");
    if (outcome.placed && offset >= 0) {
      if (!escalation_info) escalation_info = outcome.ff_info;
      part.expect(outcome.ff_info == escalation_info, "FF_INFO reads " + hex(outcome.ff_info) + ", the request taken " +
                                                          "in the resume cycle gave " + hex(escalation_info));
    }
    merge(result, part);
  }
}

}  // namespace

const std::vector<TestCase>& escalate_resume_tests() {
  static const std::vector<TestCase> tests = {
      {"top_escalate_at_resume", escalate_at_resume},
      {"top_escalate_resume_sweep", top_escalate_resume_sweep},
#ifdef KSL_SPLIT_LOCK
      // Lock mode of the split-lock configuration
      {"split_lock_escalate_at_resume", escalate_at_resume},
#endif
  };
  return tests;
}
