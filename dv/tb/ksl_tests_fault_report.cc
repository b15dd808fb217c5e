// ============================================================================
// ksl_tests_fault_report.cc : rollback-disabled escalation and self-test word
// ============================================================================
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_probe.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"

namespace {

using ksl_check::read_collector;
using ksl_check::read_register;

// ----------------------------------------------------------------------------
// Registers and values
// ----------------------------------------------------------------------------
constexpr uint16_t REACT_INT1 = 0x104, SELFTEST_CFG = 0x024, ST_STATUS = 0x0B0;
constexpr uint32_t REACT_INT0_RESET = 0x11511553u, REACT_INT1_RESET = 0x11141551u;
constexpr uint32_t CTRL_ROLLBACK_OFF = 0x2;  // scrub on, rollback off
constexpr uint32_t CTRL_SELFTEST = 0x7;
constexpr uint32_t SW_ROLLBACK = 0x1, SW_ALARM = 0x4;
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr uint64_t INJECT_CYCLE = 458;
constexpr int INJECT_FIELD = 40;       // retire csr_addr
constexpr uint64_t STOP_WINDOW = 400;  // cycles without a record that count as stopped cores
constexpr uint64_t RUN_AFTER = 700;
constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string text(uint64_t value) { return std::to_string(value); }

uint32_t with_reaction(uint32_t word, int source, int code) {
  int nibble = source % 8;
  return (word & ~(0xFu << (4 * nibble))) | (static_cast<uint32_t>(code) << (4 * nibble));
}

void merge(TestResult& result, const TestResult& part) {
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// The probe must see reset released in cycle 8, so that its cycles are the harness's
bool probe_aligned(TestResult& part) {
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Release) {
      part.expect(event.cycle == 8, "probe saw reset released in cycle " + text(event.cycle) + ", expected 8");
      return event.cycle == 8;
    }
  part.failures.push_back("probe saw no reset release");
  return false;
}

std::vector<ProbeEvent> source_events(int source) {
  std::vector<ProbeEvent> found;
  for (const ProbeEvent& event : probe_events())
    if (event.kind == ProbeKind::Source && static_cast<int>(event.value) == source) found.push_back(event);
  return found;
}

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
ksl_model::Config model_config(const HarnessConfig& config) {
#ifdef KSL_SPLIT_LOCK
  ksl_model::Config model = ksl_model::Config::split_lock(config.split_strap);
  const bool split_build = true;
#else
  ksl_model::Config model;
  const bool split_build = false;
#endif
  if (config.set_window) model.windows[0] = {ksl::RAM_BASE, ~(ksl::RAM_SIZE - 1u), true};
  for (const auto& write : config.setup_writes) {
    if (write.first == ksl_model::kRegCtrl) model.ctrl = write.second;
    if (write.first >= ksl_model::kRegReactInt0 && write.first < ksl_model::kRegReactInt0 + 16) {
      int k = (write.first - ksl_model::kRegReactInt0) / 4;
      model.react_int[k] = ksl_model::Config::react_int_stored(k, write.second, split_build);
    }
  }
  model.nmi_vector = ksl::NMI_VECTOR;
  return model;
}

bool predict(const HarnessConfig& config, const std::vector<ksl_model::FaultEvent>& plan,
             ksl_model::Prediction& prediction, ksl_model::MemoryImage& initial, TestResult& part) {
  ksl_model::ElfImage elf;
  ksl_model::Trace trace;
  std::string error;
  std::string base = config.program_dir + "/" + config.program;
  if (!ksl_model::load_elf(base + ".elf", elf, error) ||
      !ksl_model::parse_spike_log(base + ".log", elf.entry, trace, error)) {
    part.failures.push_back("reference model: " + error);
    return false;
  }
  ksl_model::RefModel model(model_config(config));
  model.set_initial_memory(elf.memory);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  if (!model.predict(trace, prediction, error)) {
    part.failures.push_back("reference model: " + error);
    return false;
  }
  model.predict_collector(plan, prediction);
  initial = elf.memory;
  return true;
}

// System traffic, memory image, collector registers and pins against the prediction
void check_model(KslHarness& harness, const ksl_model::Prediction& prediction, const ksl_model::MemoryImage& initial,
                 TestResult& part) {
  ksl_model::Config config = model_config(harness.config());
  ksl_model::Observation observation = ksl_model::observe_system(harness.system(), 0);
  read_collector(harness, observation, part);
  const ksl_model::CollectorReadback& registers = observation.registers;
  observation.timing_bounded = false;

  size_t writes = 0;
  for (const auto& access : observation.traffic) writes += access.write;
  for (const auto& check : {ksl_model::check_traffic(prediction, config, observation),
                            ksl_model::check_memory(prediction, initial, observation, writes),
                            ksl_model::check_collector(prediction, observation)})
    for (const auto& failure : check.failures) part.failures.push_back("model: " + failure);
  for (const auto& note : prediction.notes) part.failures.push_back("model: " + note);
  part.notes.push_back("MM_STATUS " + hex(registers.mm_status) + ", RB_STATUS " + hex(registers.rb_status) +
                       ", FF_SOURCE " + hex(registers.ff_source) + ", FF_INFO " + hex(registers.ff_info) +
                       ", FAULT_STATUS " + hex(registers.fault_status) + ", SRC_INT " + hex(registers.src_int));
}

// ----------------------------------------------------------------------------
// Pins and records, cycle by cycle
// ----------------------------------------------------------------------------
struct PinWatch {
  std::vector<uint8_t> fail_safe;  // fail_safe_o by cycle
  std::vector<uint64_t> records;   // cycles in which core 0 presented a record outside its reset

  void sample(KslHarness& harness, const CoreInputs* in) {
    uint64_t cycle = harness.cycle();
    if (fail_safe.size() <= cycle) fail_safe.resize(cycle + 1, 0xFF);
    fail_safe[cycle] = harness.dut()->fail_safe_o;
    if (in[0].rst_n && harness.driven(0).retire_valid) records.push_back(cycle);
  }

  bool toggling(uint64_t cycle) const {
    if (cycle == 0 || cycle >= fail_safe.size()) return false;
    uint8_t now = fail_safe[cycle];
    return (now == 1 || now == 2) && now != fail_safe[cycle - 1];
  }

  // Last cycle up to limit in which core 0 presented a record, 0 if none
  uint64_t last_record(uint64_t limit) const {
    uint64_t last = 0;
    for (uint64_t cycle : records)
      if (cycle <= limit) last = cycle;
    return last;
  }
};

// Healthy pins up to the cycle before first_frozen, then 00 to the end. Every
// cycle after the trigger in which the pair still toggles must have a record
// of core 0 in the STOP_WINDOW cycles before it.
void expect_pins(const PinWatch& watch, uint64_t trigger, uint64_t first_frozen, TestResult& part) {
  uint64_t end = watch.fail_safe.size();
  uint64_t healthy_until = 0, frozen_from = 0;
  for (uint64_t cycle = 10; cycle < end; cycle++) {
    if (watch.fail_safe[cycle] == 0) {
      if (!frozen_from) frozen_from = cycle;
    } else if (frozen_from) {
      part.failures.push_back("fail_safe_o left 00 in cycle " + text(cycle) + " after it froze in cycle " +
                              text(frozen_from));
      break;
    } else if (!watch.toggling(cycle)) {
      part.failures.push_back("fail_safe_o reads " + std::to_string(watch.fail_safe[cycle]) + " in cycle " +
                              text(cycle) + " without alternating");
      break;
    } else {
      healthy_until = cycle;
    }
  }
  part.expect(frozen_from == first_frozen, "fail_safe_o first reads 00 in cycle " +
                                               (frozen_from ? text(frozen_from) : std::string("never")) +
                                               ", expected " + text(first_frozen) + " (mismatch event in " +
                                               text(trigger) + "); it alternated up to cycle " + text(healthy_until));

  for (uint64_t cycle = trigger + STOP_WINDOW; cycle < end; cycle++) {
    if (!watch.toggling(cycle)) continue;
    uint64_t last = watch.last_record(cycle);
    if (last + STOP_WINDOW > cycle) continue;
    part.failures.push_back("cores stopped behind a healthy pair: no record of core 0 from cycle " + text(last + 1) +
                            " to " + text(cycle) + " while fail_safe_o kept alternating");
    break;
  }
}

// ----------------------------------------------------------------------------
// Mismatch with CTRL bit 0 clear
// ----------------------------------------------------------------------------
// A program runs with window 0 set and rollback off. INJ_CMP of retire
// csr_addr is written in cycle 458. The mismatch event in cycle T finds the
// sequencer idle, so source 1 is raised with cause 6 and a rollback count of
// 0, whatever source 0's reaction. Source 0 acts in T and the escalation in
// T+1, each output changing in the cycle after, so fail_safe_o reads 00 from
// T+2 (from T+1 when source 0 itself takes fail-safe).
void rollback_off_mismatch(const std::string& dir, TestResult& result) {
  for (int code : {0, 1, 3, 4, 5}) {
    TestResult part;
    part.name = result.name + "/code" + std::to_string(code);
    HarnessConfig config;
    config.program_dir = dir;
    config.program = "ldst";
    config.seed = 120 + static_cast<uint32_t>(code);
    config.setup_writes = {{ksl_reg::CTRL, CTRL_ROLLBACK_OFF},
                           {ksl_reg::REACT_INT0, with_reaction(REACT_INT0_RESET, ksl_model::kSrcMismatch, code)}};
    KslHarness harness(config);
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }
    auto watch = std::make_shared<PinWatch>();
    harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) { watch->sample(h, in); };
    probe_events().clear();
    harness.reset();
    harness.step(INJECT_CYCLE - harness.cycle());
    bool answered = harness.apb_write(ksl_reg::INJ_CMP, 0x80000000u | INJECT_FIELD);
    part.expect(answered, "INJ_CMP write answered PSLVERR");
    harness.step(INJECT_CYCLE + RUN_AFTER - harness.cycle());
    harness.on_inputs = nullptr;
    if (!probe_aligned(part)) {
      merge(result, part);
      continue;
    }

    // One mismatch event with the field's code
    const uint8_t field_code = ksl_model::field_code(INJECT_FIELD);
    const auto& events = harness.mismatches();
    part.expect(events.size() == 1 && events[0].code == field_code,
                std::to_string(events.size()) + " mismatch events, expected one with code " + hex(field_code));
    if (events.empty()) {
      merge(result, part);
      continue;
    }
    uint64_t trigger = events[0].cycle;

    ksl_model::FaultEvent injected;
    injected.kind = ksl_model::FaultEvent::Kind::kInjectCompare;
    injected.cycle = trigger;
    injected.first_code = field_code;
    ksl_model::Prediction prediction;
    ksl_model::MemoryImage initial;
    if (!predict(config, {injected}, prediction, initial, part)) {
      merge(result, part);
      continue;
    }
    const ksl_model::CollectorExpect& expect = prediction.collector;

    // Sources at the collector: the mismatch in T, the escalation once in T+1 with its word
    std::vector<ProbeEvent> mismatch = source_events(ksl_model::kSrcMismatch);
    part.expect(mismatch.size() == 1 && mismatch[0].cycle == trigger &&
                    ksl_model::info_word(ksl_model::kSrcMismatch, mismatch[0].info) == field_code,
                "source 0 was not raised once in cycle " + text(trigger) + " with code " + hex(field_code));
    std::vector<ProbeEvent> escalation = source_events(ksl_model::kSrcEscalation);
    part.expect(expect.escalation_known, "the model predicts no escalation");
    if (escalation.empty()) {
      part.failures.push_back("source 1 (escalation) never raised after the mismatch event in cycle " + text(trigger));
    } else {
      uint32_t word = ksl_model::info_word(ksl_model::kSrcEscalation, escalation[0].info);
      part.expect(escalation.size() == 1 && escalation[0].cycle == trigger + 1,
                  "source 1 raised " + std::to_string(escalation.size()) + " times, first in cycle " +
                      text(escalation[0].cycle) + ", expected once in cycle " + text(trigger + 1));
      part.expect(word == expect.escalation_word, "source 1 carries " + hex(word) + ", expected " +
                                                      hex(expect.escalation_word) + " (cause 6, rollback count 0)");
    }

    // Pins, then no rollback: neither core was reset
    uint64_t first_frozen = trigger + (code >= 5 ? 1 : 2);
    expect_pins(*watch, trigger, first_frozen, part);
    part.expect(harness.resets_seen(0) == 0 && harness.resets_seen(1) == 0,
                "cores reset " + text(harness.resets_seen(0)) + " and " + text(harness.resets_seen(1)) +
                    " times with rollback off");
    part.notes.push_back("mismatch event in cycle " + text(trigger) + ", last record of core 0 in cycle " +
                         text(watch->last_record(UINT64_MAX)) + ", fail_safe_o " +
                         std::to_string(watch->fail_safe.back()) + " at the end");

    check_model(harness, prediction, initial, part);
    harness.check_run(part, false);
    merge(result, part);
  }
}

// ----------------------------------------------------------------------------
// Requests that CTRL bit 0 clear leaves alone
// ----------------------------------------------------------------------------
// A software rollback request in cycle 458 and a software alarm in cycle 600,
// whose source (15) takes the rollback reaction. Both are ignored, the program
// runs to its end, and the only fault is source 15.
void rollback_off_requests(const std::string& dir, TestResult& result) {
  TestResult part;
  part.name = result.name + "/ldst";
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "ldst";
  config.seed = 131;
  config.setup_writes = {
      {ksl_reg::CTRL, CTRL_ROLLBACK_OFF},
      {REACT_INT1, with_reaction(REACT_INT1_RESET, ksl_model::kSrcSwAlarm, ksl_model::kReactRollback)}};
  KslHarness harness(config);
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  auto watch = std::make_shared<PinWatch>();
  harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) { watch->sample(h, in); };
  probe_events().clear();
  harness.reset();
  harness.step(INJECT_CYCLE - harness.cycle());
  part.expect(harness.apb_write(ksl_reg::SW_CMD, SW_ROLLBACK), "SW_CMD rollback request answered PSLVERR");
  uint64_t request = harness.cycle();
  harness.step(600 - harness.cycle());
  part.expect(harness.apb_write(ksl_reg::SW_CMD, SW_ALARM), "SW_CMD software alarm answered PSLVERR");
  uint64_t alarm = harness.cycle();
  harness.run();
  harness.on_inputs = nullptr;
  if (!probe_aligned(part)) {
    merge(result, part);
    return;
  }

  // The collector took the rollback reaction, and nothing started
  unsigned pulses = 0;
  for (const ProbeEvent& event : probe_events()) pulses += event.kind == ProbeKind::Rollback;
  part.expect(pulses == 1, "collector rollback requests: " + std::to_string(pulses) + ", expected 1 from source 15");
  part.expect(harness.rollbacks().empty(), std::to_string(harness.rollbacks().size()) + " rollbacks started");
  part.expect(harness.resets_seen(0) == 0 && harness.resets_seen(1) == 0, "a core was reset");
  part.expect(harness.mismatches().empty(), std::to_string(harness.mismatches().size()) + " mismatch events");
  uint64_t after = watch->last_record(UINT64_MAX);
  part.expect(after > alarm + STOP_WINDOW, "core 0's last record in cycle " + text(after) +
                                               ", the requests in cycles " + text(request) + " and " + text(alarm));

  ksl_model::FaultEvent software_rollback;
  software_rollback.kind = ksl_model::FaultEvent::Kind::kSoftwareRollback;
  software_rollback.cycle = request;
  ksl_model::FaultEvent software_alarm;
  software_alarm.kind = ksl_model::FaultEvent::Kind::kSoftwareAlarm;
  software_alarm.cycle = alarm;
  ksl_model::Prediction prediction;
  ksl_model::MemoryImage initial;
  if (predict(config, {software_rollback, software_alarm}, prediction, initial, part)) {
    part.expect(!prediction.collector.escalation_known, "the model predicts an escalation");
    check_model(harness, prediction, initial, part);
  }
  harness.check_run(part, true);
  merge(result, part);
}

// ----------------------------------------------------------------------------
// Self-test check not run
// ----------------------------------------------------------------------------
// The stand-ins are parked. Each copy presents five one-beat fetches, the
// same script two cycles apart, and a system that answers fetches after 3,000
// cycles takes four of them, so the fifth waits for ARREADY in every cycle
// and the instruction channel is never idle. The comparator check of field 0
// is given up after 1,024 cycles of waiting and reported with bit 14 set.
struct FetchScript {
  uint64_t start = UINT64_MAX;
  int accepted = 0;
};

constexpr int FETCHES = 5;
constexpr int SYSTEM_LATENCY = 3000;
constexpr uint32_t NOT_RUN_WORD = (1u << 14) | (1u << 8) | 0u;  // check not run, comparator, field 0
constexpr uint32_t ST_EXPECTED = (1u << 31) | (1u << 28) | ((NOT_RUN_WORD & 0xFFFu) << 16);
constexpr uint64_t WAIT_BOUND = 1024;

void top_selftest_not_run_info(const std::string& dir, TestResult& result) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "arith";
  config.seed = 140;
  config.park_cores = true;
  config.system.ready_percent = 100;
  config.system.latency_rules = {
      {{ksl::RAM_BASE, ksl::RAM_BASE + ksl::RAM_SIZE}, SYSTEM_LATENCY, SYSTEM_LATENCY, SYSTEM_LATENCY, SYSTEM_LATENCY}};
  KslHarness harness(config);
  if (!harness.loaded()) {
    result.failures.push_back("program not loaded: " + harness.load_error());
    return;
  }
  auto scripts = std::make_shared<std::vector<FetchScript>>(2);
  harness.check_parked_ports(true);
  harness.drive_override = [scripts](KslHarness& h, int core, CoreOutputs& out) {
    FetchScript& script = (*scripts)[core];
    clear_requests(out);
    if (h.cycle() < script.start || script.accepted >= FETCHES) return;
    request_fetch(out, 0, ksl::RAM_BASE + 0x40u * static_cast<uint32_t>(script.accepted), 1);
  };
  harness.on_inputs = [scripts](KslHarness& h, const CoreInputs* in) {
    for (int core = 0; core < 2; core++) {
      FetchScript& script = (*scripts)[core];
      if (h.driven(core).iarvalid && in[core].iarready) script.accepted++;
    }
  };
  probe_events().clear();
  harness.reset();
  for (int guard = 0; guard < 100 && !harness.apb_idle(); guard++) harness.step(1);
  (*scripts)[0].start = harness.cycle() + 4;
  (*scripts)[1].start = harness.cycle() + 6;
  harness.step(200 - harness.cycle());

  result.expect(harness.apb_write(SELFTEST_CFG, 100), "SELFTEST_CFG write answered PSLVERR");
  result.expect(harness.apb_write(ksl_reg::CTRL, CTRL_SELFTEST), "CTRL write answered PSLVERR");
  // The write's access phase is the last cycle stepped, so CTRL bit 2 is set from the current cycle
  uint64_t enabled = harness.cycle();

  // To the first source 14, then read the report while the next check still waits
  uint64_t limit = enabled + WAIT_BOUND + 100;
  while (harness.cycle() < limit && source_events(ksl_model::kSrcSelftest).empty()) harness.step(1);
  std::vector<ProbeEvent> reports = source_events(ksl_model::kSrcSelftest);
  if (!probe_aligned(result)) return;
  if (reports.empty()) {
    result.failures.push_back("source 14 not raised within " + text(WAIT_BOUND + 100) + " cycles of CTRL bit 2");
    return;
  }
  uint64_t reported = reports[0].cycle;
  uint32_t ff_source = read_register(harness, ksl_reg::FF_SOURCE, result);
  uint32_t ff_info = read_register(harness, ksl_reg::FF_INFO, result);
  uint32_t st_status = read_register(harness, ST_STATUS, result);
  uint32_t sticky = read_register(harness, ksl_reg::SRC_INT, result);
  std::printf("NOTE %s: CTRL bit 2 from cycle %llu, source 14 in cycle %llu with %s, FF_INFO %s, ST_STATUS %s\n",
              result.name.c_str(), static_cast<unsigned long long>(enabled), static_cast<unsigned long long>(reported),
              hex(reports[0].info).c_str(), hex(ff_info).c_str(), hex(st_status).c_str());

  // The stimulus held: four fetches taken by each copy, the fifth still shown, none answered
  const FetchScript& lead = (*scripts)[0];
  const FetchScript& trail = (*scripts)[1];
  result.expect(lead.accepted == FETCHES - 1 && trail.accepted == FETCHES - 1 && harness.driven(0).iarvalid,
                "fetches accepted: core 0 " + std::to_string(lead.accepted) + ", core 1 " +
                    std::to_string(trail.accepted) + ", expected 4 each with the fifth waiting");
  result.expect(
      harness.system().fetches_outstanding() == FETCHES - 1,
      std::to_string(harness.system().fetches_outstanding()) + " fetches outstanding at the system, expected 4");
  result.expect(harness.mismatches().empty(), std::to_string(harness.mismatches().size()) + " mismatch events");

  // Report: one source 14 after the wait bound, first fault with bit 14, the status word with bit 28
  result.expect(reports.size() == 1, std::to_string(reports.size()) + " source 14 reports, expected 1");
  result.expect(reported >= enabled + WAIT_BOUND && reported <= enabled + WAIT_BOUND + 4,
                "source 14 in cycle " + text(reported) + ", " + text(reported - enabled) +
                    " cycles after CTRL bit 2 was set, expected just after the bound of " + text(WAIT_BOUND));
  ksl_model::CollectorModel collector{ksl_model::Config()};
  collector.fire({{ksl_model::kSrcSelftest, reports[0].info}});
  result.expect(collector.ff_info == NOT_RUN_WORD, "the model keeps " + hex(collector.ff_info) + " of the report " +
                                                       hex(reports[0].info) + ", expected " + hex(NOT_RUN_WORD));
  result.expect(ff_source == (SOURCE_VALID | ksl_model::kSrcSelftest),
                "FF_SOURCE reads " + hex(ff_source) + ", expected " + hex(SOURCE_VALID | ksl_model::kSrcSelftest));
  result.expect(ff_info == NOT_RUN_WORD, "FF_INFO reads " + hex(ff_info) + ", expected " + hex(NOT_RUN_WORD) +
                                             " (comparator check of field 0 not run)");
  result.expect(st_status == ST_EXPECTED, "ST_STATUS reads " + hex(st_status) + ", expected " + hex(ST_EXPECTED));
  result.expect(sticky == (1u << ksl_model::kSrcSelftest),
                "SRC_INT reads " + hex(sticky) + ", expected " + hex(1u << ksl_model::kSrcSelftest));
  result.expect(harness.irq_fault(), "source 14 took no interrupt");
  result.expect(!harness.fail_safe_seen(), "fail-safe taken");

  harness.drive_override = nullptr;
  harness.on_inputs = nullptr;
  harness.check_run(result, false);
}

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void top_rb_off_mismatch(const std::string& dir, TestResult& result) { rollback_off_mismatch(dir, result); }
void top_rb_off_requests_ignored(const std::string& dir, TestResult& result) { rollback_off_requests(dir, result); }

}  // namespace

const std::vector<TestCase>& fault_report_tests() {
  static const std::vector<TestCase> tests = {
      {"top_rb_off_mismatch", top_rb_off_mismatch},
      {"top_rb_off_requests_ignored", top_rb_off_requests_ignored},
      {"top_selftest_not_run_info", top_selftest_not_run_info},
#ifdef KSL_SPLIT_LOCK
      {"split_lock_rb_off_mismatch", rollback_off_mismatch},
      {"split_lock_rb_off_requests_ignored", rollback_off_requests},
#endif
  };
  return tests;
}
