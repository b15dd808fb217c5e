// ============================================================================
// ksl_triple_tests_resume.cc : escalation requests around a restore's resume
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_triple_top.h"
#include "ksl_ref_model.h"
#include "ksl_triple_bench.h"
#include "ksl_triple_harness.h"

namespace {

using namespace ksl_triple;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr uint64_t FIRST_QUEUED  = 300;    // SW_CMD writes of the two restores that resume
constexpr uint64_t SECOND_QUEUED = 600;
constexpr uint64_t APB_LEAD      = 2;      // queued in c: setup phase c, access phase c+1, request taken in c+2
constexpr uint64_t PROBE_LIMIT   = 4000;   // cycles for the second restore to resume
constexpr int      RESUMED       = 2;
constexpr int      SWEEP_FIRST   = -3;     // request placements, cycles from the resume cycle
constexpr int      SWEEP_LAST    = 4;
constexpr size_t   LISTED        = 4;      // failing cycles listed per port
constexpr uint32_t SOURCE_VALID  = 0x80000000u;

enum Channel { FETCH_AR, DATA_AR, DATA_AW, DATA_W, CHANNELS };
const char* const CHANNEL_NAMES[CHANNELS] = {"instruction AR", "data AR", "AW", "W"};
const char* const READY_NAMES[CHANNELS] = {"instruction ARREADY", "data ARREADY", "AWREADY", "WREADY"};
const char* const SYSTEM_NAMES[CHANNELS] = {"m_instr AR", "m_data AR", "m_data AW", "m_data W"};
const char* const SHOWN_NAMES[3] = {"instruction RVALID", "data RVALID", "BVALID"};

std::string text(uint64_t value) { return std::to_string(value); }

std::string relative(uint64_t cycle, uint64_t resume) {
  if (cycle >= resume) return "resume+" + text(cycle - resume);
  return "resume-" + text(resume - cycle);
}

// ----------------------------------------------------------------------------
// Observation
// ----------------------------------------------------------------------------
struct Sample {
  uint8_t readies[COPIES] = {};   // bit per channel, in CHANNEL order
  uint8_t shown[COPIES] = {};     // instruction RVALID, data RVALID, BVALID
  bool rst_n[COPIES] = {};
  bool halt_req[COPIES] = {};
  bool resume[COPIES] = {};
  uint8_t presented = 0;          // core 0's valids, in CHANNEL order
  uint8_t fail_safe = 0;
};

struct Handshake {
  uint64_t cycle;
  uint32_t value;                 // address, or the write data on W
};

struct Watch {
  std::map<uint64_t, Sample> samples;
  std::vector<Handshake> core_taken[CHANNELS];     // core 0
  std::vector<Handshake> system_taken[CHANNELS];
  std::vector<uint64_t> sw_cmd_access;
};

void observe(KslTripleHarness& h, const CoreInputs* in, Watch& watch) {
  Vksl_triple_top* top = h.dut();
  if (!top->rst_n) return;
  uint64_t cycle = h.cycle();
  Sample& sample = watch.samples[cycle];
  for (int copy = 0; copy < COPIES; copy++) {
    const CoreInputs& port = in[copy];
    sample.readies[copy] = (port.iarready ? 1 : 0) | (port.arready ? 2 : 0) | (port.awready ? 4 : 0) |
                           (port.wready ? 8 : 0);
    sample.shown[copy] = (port.irvalid ? 1 : 0) | (port.rvalid ? 2 : 0) | (port.bvalid ? 4 : 0);
    sample.rst_n[copy] = port.rst_n;
    sample.halt_req[copy] = port.halt_req;
    sample.resume[copy] = port.resume;
  }
  sample.fail_safe = top->fail_safe_o;

  // core 0's handshakes
  const bool valid[CHANNELS] = {top->s_c0_instr_arvalid != 0, top->s_c0_data_arvalid != 0,
                                top->s_c0_data_awvalid != 0, top->s_c0_data_wvalid != 0};
  const uint32_t value[CHANNELS] = {top->s_c0_instr_araddr, top->s_c0_data_araddr, top->s_c0_data_awaddr,
                                    top->s_c0_data_wdata};
  for (int channel = 0; channel < CHANNELS; channel++) {
    if (!valid[channel]) continue;
    sample.presented |= static_cast<uint8_t>(1u << channel);
    if (sample.readies[0] & (1u << channel)) watch.core_taken[channel].push_back({cycle, value[channel]});
  }

  // system side
  if (top->m_instr_arvalid && top->m_instr_arready) watch.system_taken[FETCH_AR].push_back({cycle, top->m_instr_araddr});
  if (top->m_data_arvalid && top->m_data_arready) watch.system_taken[DATA_AR].push_back({cycle, top->m_data_araddr});
  if (top->m_data_awvalid && top->m_data_awready) watch.system_taken[DATA_AW].push_back({cycle, top->m_data_awaddr});
  if (top->m_data_wvalid && top->m_data_wready) watch.system_taken[DATA_W].push_back({cycle, top->m_data_wdata});

  if (top->s_apb_psel && top->s_apb_penable && top->s_apb_pwrite && top->s_apb_paddr == SW_CMD &&
      top->s_apb_pready)
    watch.sw_cmd_access.push_back(cycle);
}

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
struct Case {
  const char* program;
  uint32_t seed;
};

// Every ready high and memory answering in one cycle, so core 0 presents requests back to back
HarnessConfig run_config(const std::string& dir, const Case& item) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = item.program;
  config.seed = item.seed;
  config.system.read_min = config.system.read_max = 1;
  config.system.write_min = config.system.write_max = 1;
  config.system.ready_percent = 100;
  config.system.valid_percent = 100;
  config.core.data_depth = 4;
  return config;
}

void queue_requests(KslTripleHarness& harness, std::vector<uint64_t> queued) {
  harness.on_cycle = [queued](KslTripleHarness& h) {
    if (std::find(queued.begin(), queued.end(), h.cycle()) != queued.end()) h.queue_write(SW_CMD, 1);
  };
}

// Resume cycle of the second restore without a third request, 0 when it cannot be found
uint64_t find_resume(const std::string& dir, const Case& item, std::string& why) {
  KslTripleHarness harness(run_config(dir, item));
  if (!harness.loaded()) {
    why = "program not loaded: " + harness.load_error();
    return 0;
  }
  queue_requests(harness, {FIRST_QUEUED, SECOND_QUEUED});
  harness.reset();
  auto resumed = [&harness](size_t index) {
    return harness.restores().size() > index && harness.restores()[index].resume != 0;
  };
  while (!resumed(1) && !harness.program_done() && harness.cycle() < PROBE_LIMIT) harness.step();
  if (!resumed(1)) {
    why = "the second software restore did not resume by cycle " + text(harness.cycle());
    return 0;
  }
  if (harness.restores()[0].resume >= SECOND_QUEUED) {
    why = "the first restore resumed in cycle " + text(harness.restores()[0].resume) + ", after the second request";
    return 0;
  }
  if (harness.program_done()) {
    why = "the program ended before the second restore resumed";
    return 0;
  }
  return harness.restores()[1].resume;
}

struct Run {
  Case item;
  uint64_t resume = 0;            // R, the second restore's resume cycle from the first run
  uint64_t taken = 0;             // P = R + offset, the cycle in which the request is taken
  bool escalates = false;         // the outcome the specification gives for the placement
  std::unique_ptr<KslTripleHarness> harness;
  std::shared_ptr<Watch> watch;
  ksl_triple_model::TripleProgram program;
  uint64_t halt = 0;              // E, first cycle of the escalation's halt request
  TestResult part;
};

// A request taken before the resume cycle finds the restore running and is ignored. The restore ends at
// resume and the readies are high again in the resume cycle, so a request taken there or later finds no
// restore running and is the third within RB_WINDOW, which escalates with cause 1.
bool execute(const std::string& dir, Run& run) {
  HarnessConfig config = run_config(dir, run.item);
  std::string error;
  if (!run.program.load(dir, run.item.program, config, error)) {
    run.part.failures.push_back("reference model: " + error);
    return false;
  }
  run.harness = std::make_unique<KslTripleHarness>(config);
  KslTripleHarness& harness = *run.harness;
  if (!harness.loaded()) {
    run.part.failures.push_back("program not loaded: " + harness.load_error());
    return false;
  }
  run.watch = std::make_shared<Watch>();
  auto watch = run.watch;
  harness.on_inputs = [watch](KslTripleHarness& h, const CoreInputs* in) { observe(h, in, *watch); };
  queue_requests(harness, {FIRST_QUEUED, SECOND_QUEUED, run.taken - APB_LEAD});
  harness.reset();
  harness.run();
  harness.on_cycle = nullptr;

  // placement
  const auto& restores = harness.restores();
  uint64_t resume = restores.size() > 1 ? restores[1].resume : 0;
  const auto& access = watch->sw_cmd_access;
  bool placed = access.size() == 3 && access[2] + 1 == run.taken && resume == run.resume;
  run.part.expect(placed, "request not placed: SW_CMD access phases in " +
                              (access.empty() ? std::string("none") : text(access.front())) +
                              (access.size() > 1 ? " and " + text(access.back()) : std::string()) + " (" +
                              text(access.size()) + " in all), second resume in " + text(resume) +
                              ", expected the third access in " + text(run.taken - 1) + " and the resume in " +
                              text(run.resume));
  return placed;
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Every flagged cycle of one port from the first cycle on, listed up to LISTED
void list_cycles(Run& run, uint64_t first, const std::string& what,
                 const std::function<std::string(const Sample&)>& flagged) {
  std::vector<std::string> seen;
  size_t count = 0;
  for (auto it = run.watch->samples.lower_bound(first); it != run.watch->samples.end(); ++it) {
    std::string found = flagged(it->second);
    if (found.empty()) continue;
    if (count++ < LISTED) seen.push_back(text(it->first) + " (" + relative(it->first, run.resume) + ":" + found + ")");
  }
  if (!count) return;
  std::string message = what + " in " + text(count) + " cycles from " + text(first) + ":";
  for (const auto& entry : seen) message += " " + entry;
  run.part.failures.push_back(message);
}

std::string bit_names(uint8_t bits, const char* const* names, int count) {
  std::string found;
  for (int bit = 0; bit < count; bit++)
    if (bits & (1u << bit)) found += std::string(" ") + names[bit];
  return found;
}

// Ports toward each copy from the escalation's halt request, copy k from E+k
void check_freeze(Run& run) {
  const Watch& watch = *run.watch;
  bool before = true;
  for (auto it = watch.samples.lower_bound(run.resume); it != watch.samples.end(); ++it) {
    bool high = it->second.halt_req[0];
    if (high && !before && it->first > run.resume && it->first >= run.taken) {
      run.halt = it->first;
      break;
    }
    before = high;
  }
  if (!run.halt) {
    run.part.failures.push_back("c0_halt_req_o never rose after the resume in " + text(run.resume) +
                                " for the request taken in " + text(run.taken));
    return;
  }
  auto at = [&watch](uint64_t cycle) {
    auto found = watch.samples.find(cycle);
    return found == watch.samples.end() ? Sample() : found->second;
  };
  run.part.expect(!at(run.halt).rst_n[0], "c0_rst_n_o high in " + text(run.halt) +
                                              ", the first cycle of the escalation's halt request");

  for (int copy = 0; copy < COPIES; copy++) {
    uint64_t from = run.halt + static_cast<uint64_t>(copy);
    std::string core = "c" + text(copy);
    list_cycles(run, from, "ready high toward core " + text(copy), [copy](const Sample& sample) {
      return bit_names(sample.readies[copy], READY_NAMES, CHANNELS);
    });
    list_cycles(run, from, "response shown to core " + text(copy), [copy](const Sample& sample) {
      return bit_names(sample.shown[copy], SHOWN_NAMES, 3);
    });
    list_cycles(run, from, core + " not held in reset and halted", [copy, core](const Sample& sample) {
      std::string found;
      if (sample.rst_n[copy]) found += " " + core + "_rst_n_o high";
      if (!sample.halt_req[copy]) found += " " + core + "_halt_req_o low";
      if (sample.resume[copy]) found += " " + core + "_resume_o high";
      return found;
    });
  }

  // Every system request from E on belongs to a handshake of core 0 before E
  for (int channel = 0; channel < CHANNELS; channel++) {
    const std::vector<Handshake>& core = watch.core_taken[channel];
    std::vector<bool> used(core.size(), false);
    std::vector<std::string> strays;
    for (const Handshake& request : watch.system_taken[channel]) {
      size_t match = core.size();
      for (size_t index = 0; index < core.size() && core[index].cycle < request.cycle; index++)
        if (!used[index] && core[index].value == request.value) {
          match = index;
          break;
        }
      if (match < core.size()) used[match] = true;
      if (request.cycle < run.halt || (match < core.size() && core[match].cycle < run.halt)) continue;
      std::string from = match < core.size() ? "taken from core 0 in " + text(core[match].cycle)
                                             : std::string("with no handshake of core 0");
      if (strays.size() < LISTED) strays.push_back(text(request.cycle) + " (" + hex(request.value) + ", " + from + ")");
    }
    if (strays.empty()) continue;
    std::string message = std::string(SYSTEM_NAMES[channel]) + " took a request presented by core 0 from the halt " +
                          "request in " + text(run.halt) + " on:";
    for (const auto& entry : strays) message += " " + entry;
    run.part.failures.push_back(message);
  }
}

// Collector state against the reference model: its prediction of the requests the specification takes, and
// the collector fed with the pulses seen
void check_collector(Run& run) {
  KslTripleHarness& harness = *run.harness;
  std::map<uint64_t, std::vector<ksl_model::SourceFire>> fired;
  std::string listed;
  for (const ProbeEvent& event : harness.probe()) {
    if (event.kind != ProbeKind::Source) continue;
    fired[event.cycle].push_back({static_cast<int>(event.value), event.info});
    listed += " " + text(event.value) + "@" + text(event.cycle) + "/" + hex(event.info);
  }

  std::vector<ksl_model::FaultEvent> plan;
  std::vector<uint64_t> requests = {FIRST_QUEUED + APB_LEAD, SECOND_QUEUED + APB_LEAD};
  if (run.escalates) requests.push_back(run.taken);
  for (uint64_t cycle : requests) {
    ksl_model::FaultEvent event;
    event.kind = ksl_model::FaultEvent::Kind::kSoftwareRollback;
    event.cycle = cycle;
    plan.push_back(event);
  }
  ksl_model::Prediction prediction = run.program.prediction;
  ksl_model::RefModel model(run.program.config);
  model.predict_collector(plan, prediction);
  const ksl_model::CollectorExpect& expect = prediction.collector;

  ksl_model::CollectorModel collector(run.program.config);
  uint64_t fail_safe_from = 0;
  for (const auto& cycle : fired) {
    collector.fire(cycle.second);
    if (collector.fail_safe && !fail_safe_from) fail_safe_from = cycle.first + 1;
  }

  uint32_t source = 0, info = 0, status = 0, sticky = 0, restores = 0;
  bool read = harness.apb_read(ksl_reg::FF_SOURCE, source) && harness.apb_read(ksl_reg::FF_INFO, info) &&
              harness.apb_read(ksl_reg::FAULT_STATUS, status) && harness.apb_read(ksl_reg::SRC_INT, sticky) &&
              harness.apb_read(ksl_reg::RB_STATUS, restores);
  if (!read) {
    run.part.failures.push_back("collector registers not readable over APB");
    return;
  }
  restores &= 0xFFFFu;

  // prediction
  bool ff_valid = (source & SOURCE_VALID) != 0;
  int ff_source = static_cast<int>(source & 0xFFu);
  bool allowed = expect.first_fault.empty() ? !ff_valid : false;
  for (const ksl_model::FirstFault& first : expect.first_fault)
    if (ff_valid && first.source == ff_source && (!first.info_known || first.info == info)) allowed = true;
  run.part.expect(allowed, "FF_SOURCE " + hex(source) + " with FF_INFO " + hex(info) + ", the model's first fault is " +
                               (expect.first_fault.empty() ? std::string("none")
                                                           : "source " + text(expect.first_fault.begin()->source)));
  run.part.expect((sticky & expect.sticky_must) == expect.sticky_must && (sticky & ~expect.sticky_may) == 0,
                  "SRC_INT " + hex(sticky) + ", the model needs " + hex(expect.sticky_must) + " and allows " +
                      hex(expect.sticky_may));
  bool fail_safe = (status & 2u) != 0;
  run.part.expect(expect.fail_safe == ksl_model::Tri::kEither || fail_safe == (expect.fail_safe == ksl_model::Tri::kYes),
                  "FAULT_STATUS " + hex(status) + ", the model's fail-safe is " + ksl_model::tri_name(expect.fail_safe));
  uint32_t counted = static_cast<uint32_t>(RESUMED + (run.escalates ? 1 : 0));
  run.part.expect(restores == counted && restores >= expect.rollbacks_min && restores <= expect.rollbacks_max,
                  "RB_STATUS counts " + text(restores) + " restores, expected " + text(counted) + " (model " +
                      text(expect.rollbacks_min) + " to " + text(expect.rollbacks_max) + ")");

  // source 1 and the collector registers
  std::vector<ProbeEvent> escalations = harness.sources(SRC_ESCALATION);
  if (run.escalates) {
    uint32_t word = ksl_model::escalation_info(ksl_model::kEscalateWindow, counted);
    run.part.expect(escalations.size() == 1 && escalations[0].info == word && escalations[0].cycle >= run.taken,
                    "source 1 pulsed " + text(escalations.size()) + " times, expected once from " + text(run.taken) +
                        " with " + hex(word) + " (sources seen:" + listed + ")");
  } else {
    run.part.expect(escalations.empty(), "source 1 pulsed for a request taken while the restore ran (sources seen:" +
                                             listed + ")");
  }
  uint32_t want_source = collector.ff_valid ? SOURCE_VALID | static_cast<uint32_t>(collector.ff_source) : 0u;
  uint32_t want_info = collector.ff_valid ? collector.ff_info : 0u;
  uint32_t want_status = (collector.multiple ? 1u : 0u) | (collector.fail_safe ? 2u : 0u) |
                         (collector.reset_request ? 4u : 0u);
  run.part.expect(source == want_source && info == want_info && (status & 7u) == want_status &&
                      sticky == collector.sticky_word(0),
                  "FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", FAULT_STATUS " + hex(status) + ", SRC_INT " +
                      hex(sticky) + ", collector model " + hex(want_source) + ", " + hex(want_info) + ", " +
                      hex(want_status) + ", " + hex(collector.sticky_word(0)));

  // fail_safe_o alternates up to the reaction and reads 00 from the cycle after it
  uint64_t first_zero = 0;
  uint8_t last = 0;
  for (const auto& entry : run.watch->samples) {
    uint8_t now = entry.second.fail_safe;
    if (entry.first < 10) {
      last = now;
      continue;
    }
    if (now == 0) {
      if (!first_zero) first_zero = entry.first;
    } else if (first_zero || (now != 1 && now != 2) || now == last) {
      run.part.failures.push_back("fail_safe_o reads " + text(now) + " in cycle " + text(entry.first) +
                                  (first_zero ? " after 00 from " + text(first_zero) : std::string(" out of turn")));
      break;
    }
    last = now;
  }
  run.part.expect(first_zero == fail_safe_from, "fail_safe_o first reads 00 in cycle " + text(first_zero) +
                                                    ", the collector model's reaction gives " + text(fail_safe_from));
}

void check_outcome(Run& run) {
  KslTripleHarness& harness = *run.harness;
  const auto& restores = harness.restores();
  int finished = 0;
  for (const RestoreSeen& restore : restores) finished += restore.resume != 0;
  size_t seen = restores.size();
  if (run.escalates) {
    run.part.expect(seen == RESUMED + 1 && finished == RESUMED && restores.back().resume == 0,
                    text(seen) + " halt requests and " + text(finished) + " resumes, expected " + text(RESUMED + 1) +
                        " and " + text(RESUMED) + ", with none after the escalation");
    run.part.expect(harness.fail_safe_seen(), "fail-safe not taken after the escalation");
  } else {
    run.part.expect(seen == RESUMED && finished == RESUMED,
                    text(seen) + " halt requests and " + text(finished) + " resumes, expected " + text(RESUMED) +
                        " of each, the request falling in the running restore");
  }
  for (int copy = 0; copy < COPIES; copy++)
    run.part.expect(static_cast<int>(harness.core(copy).rewinds().size()) == RESUMED,
                    "core " + text(copy) + " resumed at a restored pc " + text(harness.core(copy).rewinds().size()) +
                        " times, expected " + text(RESUMED));

  // Stand-ins, ports and the Spike run, then traffic and memory against the reference model
  harness.check_run(run.part, !run.escalates);
  for (const auto& failure : ksl_triple_model::check_against_model(harness, run.program, !run.escalates))
    run.part.failures.push_back("reference model: " + failure);
}

// Each copy resumes k cycles after core 0 with every ready toward it high in that cycle
void check_resume(Run& run) {
  for (int copy = 0; copy < COPIES; copy++) {
    uint64_t cycle = run.resume + static_cast<uint64_t>(copy);
    auto found = run.watch->samples.find(cycle);
    if (found == run.watch->samples.end()) {
      run.part.failures.push_back("ports not sampled in cycle " + text(cycle));
      continue;
    }
    const Sample& sample = found->second;
    std::string core = "c" + text(copy);
    run.part.expect(sample.resume[copy], core + "_resume_o low in " + text(cycle) + ", " + text(copy) +
                                             " cycles after core 0's resume");
    uint8_t low = static_cast<uint8_t>(~sample.readies[copy] & 0xFu);
    run.part.expect(!low, "ready low toward core " + text(copy) + " in its resume cycle " + text(cycle) + ":" +
                              bit_names(low, READY_NAMES, CHANNELS));
  }
}

void execute_and_check(const std::string& dir, Run& run) {
  std::vector<std::string>& violations = ResponseMonitor::run_violations();
  size_t before = violations.size();
  if (execute(dir, run)) {
    check_resume(run);
    if (run.escalates) check_freeze(run);
    check_collector(run);
    check_outcome(run);
  }
  for (size_t index = before; index < violations.size(); index++)
    run.part.failures.push_back("response channel: " + violations[index]);
  violations.resize(before);
}

// One line per placement
void print_run(const Run& run) {
  std::string outcome;
  if (!run.harness || !run.watch) {
    outcome = "not run";
  } else if (!run.escalates) {
    outcome = "expected ignored, " + text(run.harness->restores().size()) + " halt requests, " +
              (run.harness->fail_safe_seen() ? "fail-safe" : "no fail-safe");
  } else if (!run.halt) {
    outcome = "expected escalation, no halt request after the resume";
  } else {
    uint8_t presented = 0;
    for (auto it = run.watch->samples.lower_bound(run.halt);
         it != run.watch->samples.end() && it->first < run.halt + 2; ++it)
      presented |= it->second.presented;
    std::vector<ProbeEvent> escalations = run.harness->sources(SRC_ESCALATION);
    outcome = "expected escalation, halt request " + text(run.halt) + " (" + relative(run.halt, run.resume) +
              "), source 1 in " + (escalations.empty() ? std::string("none") : text(escalations[0].cycle)) +
              ", fail-safe from " + text(run.harness->fail_safe_cycle()) + ", core 0 presented in E and E+1:" +
              (presented ? bit_names(presented, CHANNEL_NAMES, CHANNELS) : std::string(" nothing"));
  }
  std::printf("NOTE %s: request taken in %llu (%s), resume %llu, %s, %s\n", run.part.name.c_str(),
              static_cast<unsigned long long>(run.taken), relative(run.taken, run.resume).c_str(),
              static_cast<unsigned long long>(run.resume), outcome.c_str(),
              run.part.pass() ? "as specified" : (text(run.part.failures.size()) + " failures").c_str());
}

void run_placements(const std::string& dir, TestResult& result, const Case& item, int first, int last) {
  std::string why;
  uint64_t resume = find_resume(dir, item, why);
  if (!resume) {
    result.failures.push_back(std::string(item.program) + ": request cannot be placed, " + why);
    return;
  }
  for (int offset = first; offset <= last; offset++) {
    Run run;
    run.item = item;
    run.resume = resume;
    run.taken = resume + static_cast<uint64_t>(static_cast<int64_t>(offset));
    run.escalates = offset >= 0;
    run.part.name = result.name + "/" + item.program + "/" + relative(run.taken, resume);
    execute_and_check(dir, run);
    print_run(run);
    for (const auto& failure : run.part.failures) result.failures.push_back(run.part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Two software restores resume, and a third SW_CMD write is taken in the second one's resume cycle
void triple_escalate_at_resume(const std::string& dir, TestResult& result) {
  const Case cases[] = {{"stream", 31}, {"ldst", 32}, {"device", 33}, {"camp_101", 34}};
  for (const Case& item : cases) run_placements(dir, result, item, 0, 0);
}

void triple_resume_sweep(const std::string& dir, TestResult& result) {
  const Case cases[] = {{"stream", 41}, {"camp_101", 42}};
  for (const Case& item : cases) run_placements(dir, result, item, SWEEP_FIRST, SWEEP_LAST);
}

}  // namespace

const std::vector<TripleTestCase>& triple_resume_tests() {
  static const std::vector<TripleTestCase> tests = {
      {"triple_escalate_at_resume", triple_escalate_at_resume},
      {"triple_resume_sweep", triple_resume_sweep},
  };
  return tests;
}
