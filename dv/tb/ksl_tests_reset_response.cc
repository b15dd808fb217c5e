// ============================================================================
// ksl_tests_reset_response.cc : responses toward a core in its reset
// ============================================================================
#include <cstdio>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"
#include "ksl_ref_model.h"
#include "ksl_reset_watch.h"

namespace {

using ksl_check::read_register;
using ksl_reset::Recording;
using ksl_model::SourceFire;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int SKEW = 2;                            // core 1 sees every input two cycles after core 0
constexpr int RD_DATA_FIELD = 38;
constexpr uint32_t INJECT_RD_DATA = 0x80000000u | RD_DATA_FIELD;
constexpr uint16_t REACT_INT1 = 0x104;
constexpr uint32_t REACT_INT1_ALARM_ROLLBACK = 0x31141551u;   // source 15 rolls back
constexpr uint32_t REACT_INT0_SHADOW_UE_OFF = 0x11501553u;    // source 4 disabled
constexpr uint32_t SW_ROLLBACK = 1u << 0, SW_ALARM = 1u << 2;
constexpr uint32_t MSCRATCH_WORD = 35;
constexpr uint32_t INJECT_DOUBLE = 0x80000000u | (1u << 30) | (9u << 16) | (3u << 8) | MSCRATCH_WORD;
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr int SOURCE_MISMATCH = 0, SOURCE_ESCALATION = 1, SOURCE_DEPARTURE = 2, SOURCE_SHADOW_UE = 4;
constexpr int SOURCE_DRAIN_TMO = 10, SOURCE_SW_ALARM = 15, SOURCE_RESTORE_TMO = 19;

constexpr uint64_t SEARCH_FROM = 300;        // the stream program's loads and stores are running by then
constexpr uint64_t CALIBRATE_GAP = 40;       // reference run: its own trigger this long after the target
constexpr uint64_t REFERENCE_LIMIT = 8000;
constexpr uint64_t SCRIPT_FIRST_ROLLBACK = 120;
constexpr uint64_t SCRIPT_RUN_ON = 300;      // scripted runs: cycles after the marker
constexpr int RESET_LENGTH = 3;
constexpr uint32_t SCRIPT_STORE_ADDRESS = ksl::RAM_BASE + 0x400, SCRIPT_STORE_DATA = 0x5EC0DE01u;
constexpr uint8_t SCRIPT_STORE_ID = 1;
const AddressRange RAM_RANGE{ksl::RAM_BASE, ksl::RAM_BASE + ksl::RAM_SIZE};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string at(uint64_t cycle) { return std::to_string(cycle); }

// ----------------------------------------------------------------------------
// Triggers and probes
// ----------------------------------------------------------------------------
// SOFTWARE is SW_CMD bit 0, COLLECTOR the software alarm (source 15) with a
// rollback reaction, MISMATCH an INJ_CMP of core 1's retire rd_data, RESET an
// rst_n pulse, and NONE a case that times itself.
enum class Trigger { SOFTWARE, COLLECTOR, MISMATCH, RESET, NONE };
enum class Marker { RESET_FALL, HALT_RISE };

const char* trigger_name(Trigger trigger) {
  switch (trigger) {
    case Trigger::SOFTWARE: return "SW_CMD bit 0";
    case Trigger::COLLECTOR: return "software alarm with a rollback reaction";
    case Trigger::MISMATCH: return "INJ_CMP of core 1's retire rd_data";
    case Trigger::RESET: return "rst_n";
    default: return "none";
  }
}

std::vector<std::pair<uint16_t, uint32_t>> trigger_writes(Trigger trigger) {
  switch (trigger) {
    case Trigger::SOFTWARE: return {{ksl_reg::SW_CMD, SW_ROLLBACK}};
    case Trigger::COLLECTOR: return {{ksl_reg::SW_CMD, SW_ALARM}};
    case Trigger::MISMATCH: return {{ksl_reg::INJ_CMP, INJECT_RD_DATA}};
    default: return {};
  }
}

struct Script;

// One run of a probe. The reference run finds the target cycle and the
// trigger's latency; the probe run repeats it with the trigger placed.
struct Pass {
  KslHarness* harness = nullptr;
  Recording recording;
  bool reference = true;
  uint64_t target = 0;
  uint64_t trigger_setup = 0;    // setup cycle of the trigger's own APB write, or the cycle of rst_n low
  bool apb_busy = false;
  int phase = 0;
  uint64_t marks[4] = {0, 0, 0, 0};
  std::shared_ptr<Script> script;
  std::shared_ptr<ksl_check::DifferenceTracker> tracker;
};

struct Probe {
  Probe(std::string name, HarnessConfig settings) : label(std::move(name)), config(std::move(settings)) {}

  std::string label;
  HarnessConfig config;
  Trigger trigger = Trigger::SOFTWARE;
  std::vector<std::pair<uint16_t, uint32_t>> before;   // APB writes queued ahead of the trigger's own
  Marker marker = Marker::RESET_FALL;
  int after_target = 0;       // the marker is placed this many cycles after the target
  bool complete = true;       // program runs to its end
  bool scripted = false;      // parked stand-ins, ports driven by the script
  std::function<void(Pass&)> prepare;
  std::function<void(Pass&)> watch;                   // each sample, before the edge, in both runs
  std::function<void(Pass&)> step;                    // after every edge, in both runs
  std::function<bool(const Pass&, uint64_t)> target;  // reference run: this sample is the target
  std::function<void(Pass&, const Pass&, TestResult&)> verify;
};

// ----------------------------------------------------------------------------
// Scripted cores
// ----------------------------------------------------------------------------
// Each core is driven by its own copy of one script, which sees only its own
// ports, so core 1 repeats core 0 two cycles later. The script acknowledges a
// halt request once out of reset and presents a store, AW and W together, in
// the first cycle after each resume. Its outputs follow its inputs of the
// cycle before, as those of a core with synchronous reset do, so a store due
// in the first cycle of a reset is still presented in that cycle.
struct CoreScript {
  bool halted = false;
  bool store = false, aw_done = false, w_done = false;
};

struct Script {
  CoreScript core[2];
};

void drive_script(const Script& script, int core, CoreOutputs& out) {
  const CoreScript& own = script.core[core];
  clear_requests(out);
  out.halt_ack = own.halted;
  if (!own.store) return;
  if (!own.aw_done) request_write_address(out, SCRIPT_STORE_ID, SCRIPT_STORE_ADDRESS);
  if (!own.w_done) request_write_data(out, SCRIPT_STORE_DATA);
}

void observe_script(Script& script, KslHarness& h, const CoreInputs* in) {
  for (int core = 0; core < 2; core++) {
    CoreScript& own = script.core[core];
    const CoreInputs& port = in[core];
    const CoreOutputs& out = h.driven(core);
    if (!port.rst_n) {
      own = CoreScript();
      continue;
    }
    if (own.store) {
      own.aw_done = own.aw_done || (out.awvalid && port.awready);
      own.w_done = own.w_done || (out.wvalid && port.wready);
      if (own.aw_done && own.w_done) own.store = false;
    }
    if (port.resume) {
      own.halted = false;
      own.store = true;
      own.aw_done = own.w_done = false;
    } else if (port.halt_req) {
      own.halted = true;
    }
  }
}

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
uint64_t find_marker(const Pass& pass, Marker marker, uint64_t from) {
  return marker == Marker::RESET_FALL ? pass.recording.reset_fall(0, from) : pass.recording.halt_rise(0, from);
}

void attach(Pass& pass, const Probe& probe, uint64_t planned) {
  KslHarness& harness = *pass.harness;
  Pass* run = &pass;
  const Probe* item = &probe;
  harness.on_inputs = [run, item](KslHarness& h, const CoreInputs* in) {
    run->recording.sample(h, in);
    if (run->script) observe_script(*run->script, h, in);
    if (item->watch) item->watch(*run);
    if (run->reference && !run->target && item->target && item->target(*run, h.cycle())) run->target = h.cycle();
  };
  harness.on_cycle = [run, item, planned](KslHarness& h) {
    if (run->tracker) run->tracker->sample(h);
    if (item->step) item->step(*run);
    if (item->trigger == Trigger::NONE || item->trigger == Trigger::RESET || run->trigger_setup) return;
    uint64_t cycle = h.cycle();
    bool now = run->reference ? run->target && cycle >= run->target + CALIBRATE_GAP && h.apb_idle() : cycle == planned;
    if (!now) return;
    if (!h.apb_idle()) run->apb_busy = true;
    for (const auto& write : item->before) h.queue_write(write.first, write.second);
    for (const auto& write : trigger_writes(item->trigger)) h.queue_write(write.first, write.second);
    run->trigger_setup = cycle + 2 * item->before.size();
  };
  if (pass.script)
    harness.drive_override = [run](KslHarness&, int core, CoreOutputs& out) { drive_script(*run->script, core, out); };
}

void detach(KslHarness& harness) {
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
  harness.drive_override = nullptr;
}

void start(KslHarness& harness, Pass& pass, const Probe& probe) {
  pass.harness = &harness;
  if (probe.scripted) {
    harness.check_parked_ports(true);
    pass.script = std::make_shared<Script>();
  }
  harness.reset();
  if (probe.prepare) probe.prepare(pass);
}

// Reference run: the target, then the trigger's latency from its setup phase to the marker
bool run_reference(const Probe& probe, Pass& pass, uint64_t& offset, TestResult& part) {
  KslHarness harness(probe.config);
  if (!harness.loaded()) {
    part.failures.push_back("program not loaded: " + harness.load_error());
    return false;
  }
  try {
    start(harness, pass, probe);
  } catch (const std::exception& error) {
    part.failures.push_back(error.what());
    return false;
  }
  attach(pass, probe, 0);
  uint64_t marker = 0;
  while (harness.cycle() < REFERENCE_LIMIT) {
    harness.step();
    if (probe.trigger == Trigger::RESET) {
      if (pass.target && harness.cycle() > pass.target + 4) break;
      continue;
    }
    if (!pass.trigger_setup) continue;
    marker = find_marker(pass, probe.marker, pass.trigger_setup);
    if (marker && harness.cycle() > marker + 4) break;
  }
  detach(harness);
  pass.harness = nullptr;
  if (!pass.target) {
    part.failures.push_back("reference run: no target cycle by cycle " + at(REFERENCE_LIMIT) +
                            ", so the case was not reached");
    return false;
  }
  if (probe.trigger == Trigger::RESET) {
    // rst_n sampled low at the end of a cycle resets the outputs from the next
    offset = 1;
    return true;
  }
  if (!marker) {
    part.failures.push_back("reference run: " + std::string(trigger_name(probe.trigger)) + " set up in cycle " +
                            at(pass.trigger_setup) + " never " +
                            (probe.marker == Marker::RESET_FALL ? "reset core 0" : "raised c0_halt_req_o"));
    return false;
  }
  offset = marker - pass.trigger_setup;
  return true;
}

// ----------------------------------------------------------------------------
// Collector outcome from the reference model's collector
// ----------------------------------------------------------------------------
ksl_model::Config collector_config(const HarnessConfig& config) {
#ifdef KSL_SPLIT_LOCK
  ksl_model::Config model = ksl_model::Config::split_lock(false);
#else
  ksl_model::Config model;
#endif
  for (const auto& write : config.setup_writes) {
    if (write.first == ksl_reg::CTRL) model.ctrl = write.second;
    int index = (write.first - ksl_reg::REACT_INT0) / 4;
    if (write.first >= ksl_reg::REACT_INT0 && index < 4)
      model.react_int[index] = ksl_model::Config::react_int_stored(index, write.second, model.split_build);
  }
  return model;
}

// Sources in the order and grouping in which the specification has them fire
void expect_collector(KslHarness& harness, const std::vector<std::vector<SourceFire>>& fires, TestResult& part) {
  ksl_model::CollectorModel model(collector_config(harness.config()));
  for (const auto& group : fires) model.fire(group);
  uint32_t status = (model.multiple ? 1u : 0u) | (model.fail_safe ? 2u : 0u) | (model.reset_request ? 4u : 0u);
  const struct {
    const char* name;
    uint16_t address;
    uint32_t value;
  } registers[] = {{"SRC_INT", ksl_reg::SRC_INT, model.sticky_word(0)},
                   {"FF_SOURCE", ksl_reg::FF_SOURCE, model.ff_valid ? SOURCE_VALID | static_cast<uint32_t>(model.ff_source) : 0},
                   {"FF_INFO", ksl_reg::FF_INFO, model.ff_info},
                   {"FAULT_STATUS", ksl_reg::FAULT_STATUS, status}};
  for (const auto& entry : registers) {
    uint32_t seen = read_register(harness, entry.address, part);
    part.expect(seen == entry.value, std::string(entry.name) + " reads " + hex(seen) + ", the collector model gives " +
                                         hex(entry.value));
  }
  part.expect(harness.fail_safe_seen() == model.fail_safe,
              std::string("fail_safe_o ") + (harness.fail_safe_seen() ? "took" : "did not take") +
                  " fail-safe, the collector model " + (model.fail_safe ? "takes it" : "does not"));
  part.expect(harness.irq_fault() == model.irq_fault(), "irq_fault_o reads " + std::to_string(harness.irq_fault()) +
                                                            ", the collector model gives " +
                                                            std::to_string(model.irq_fault()));
}

void expect_counts(KslHarness& harness, int rollbacks, int mismatches, TestResult& part,
                   uint32_t code = ksl_model::field_code(RD_DATA_FIELD)) {
  uint32_t rb = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect(static_cast<int>(rb & 0xFFFFu) == rollbacks,
              "RB_STATUS counts " + std::to_string(rb & 0xFFFFu) + " rollbacks, expected " + std::to_string(rollbacks));
  uint32_t mm = read_register(harness, ksl_reg::MM_STATUS, part);
  uint32_t want = mismatches ? (static_cast<uint32_t>(mismatches) << 16) | code : 0;
  part.expect(mm == want, "MM_STATUS reads " + hex(mm) + ", expected " + hex(want));
}

// Fires of a trigger that resumes
std::vector<std::vector<SourceFire>> trigger_fires(Trigger trigger) {
  if (trigger == Trigger::COLLECTOR) return {{{SOURCE_SW_ALARM, 0}}};
  if (trigger == Trigger::MISMATCH) return {{{SOURCE_MISMATCH, ksl_model::field_code(RD_DATA_FIELD)}}};
  return {};
}

// ----------------------------------------------------------------------------
// Checks of every probe run
// ----------------------------------------------------------------------------
std::string beats(const Recording& recording, uint64_t cycle, int core) {
  if (cycle >= recording.size()) return "not sampled";
  const ksl_reset::CoreSample& side = recording.core(cycle, core);
  std::string text = "c" + std::to_string(core) + "_rst_n_o " + std::to_string(side.rst_n) + ", ";
  for (int channel = 0; channel < ksl_reset::CHANNELS; channel++)
    text += std::string(channel ? ", " : "") + ksl_reset::CHANNEL_NAMES[channel] + " " +
            std::to_string(side.channel[channel].valid) + "/" + std::to_string(side.channel[channel].ready);
  return text;
}

// A core in its reset has no request accepted, whatever it presents
void check_no_transfer(const Recording& recording, int core, TestResult& part) {
  for (uint64_t cycle : recording.reset_cycles(core)) {
    const ksl_reset::CoreSample& side = recording.core(cycle, core);
    if (side.aw_taken || side.w_taken || side.ar_taken || side.fetch_taken) {
      part.failures.push_back("core " + std::to_string(core) + " had a request accepted in cycle " + at(cycle) +
                              " with c" + std::to_string(core) + "_rst_n_o low");
      return;
    }
  }
}

void run_probe(const std::string& dir, TestResult& result, Probe probe) {
  probe.config.program_dir = dir;
  TestResult part;
  part.name = result.name + "/" + probe.label;
  auto finish = [&result, &part]() {
    for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  };

  Pass reference;
  uint64_t offset = 0;
  if (probe.trigger != Trigger::NONE && !run_reference(probe, reference, offset, part)) {
    finish();
    return;
  }
  uint64_t wanted = reference.target + static_cast<uint64_t>(probe.after_target);
  uint64_t planned = 0;
  if (probe.trigger != Trigger::NONE && probe.trigger != Trigger::RESET) {
    uint64_t lead = offset + 2 * probe.before.size();
    if (wanted <= lead + 1) {
      part.failures.push_back("target cycle " + at(wanted) + " lies before any trigger could be set up");
      finish();
      return;
    }
    planned = wanted - lead;
  }

  // Probe run
  KslHarness harness(probe.config);
  Pass pass;
  pass.reference = false;
  pass.target = reference.target;
  try {
    start(harness, pass, probe);
  } catch (const std::exception& error) {
    result.failures.push_back(part.name + ": " + error.what());
    return;
  }
  attach(pass, probe, planned);
  if (probe.trigger == Trigger::RESET) {
    harness.schedule_reset(wanted - 1, RESET_LENGTH);
    pass.trigger_setup = wanted - 1;
  }
  if (probe.scripted) {
    while (harness.cycle() < wanted + SCRIPT_RUN_ON) harness.step();
  } else {
    harness.run();
  }

  // Timing reached, and the same path as the reference up to the marker
  uint64_t marker = 0;
  if (probe.trigger != Trigger::NONE) {
    marker = find_marker(pass, probe.marker, planned ? planned : wanted - 1);
    part.expect(!pass.apb_busy, "APB was busy in cycle " + at(planned) + ", so the trigger was not placed");
    part.expect(marker == wanted, std::string(probe.marker == Marker::RESET_FALL ? "core 0's reset" : "c0_halt_req_o") +
                                      " began in cycle " + at(marker) + ", the probe places it in cycle " + at(wanted));
    // A mismatch event freezes the gate in its own cycle, one cycle before the reset, so the ports may differ
    // from then on
    uint64_t same = probe.trigger == Trigger::MISMATCH ? wanted - 1 : wanted;
    uint64_t differs = pass.recording.first_difference(reference.recording, same);
    part.expect(differs == same, "the core ports left the reference run's values in cycle " + at(differs) +
                                     ", before cycle " + at(same));
  }
  // The scripts keep driving both copies through the register reads of the checks
  if (probe.verify) probe.verify(pass, reference, part);
  detach(harness);
  harness.check_run(part, probe.complete);
  if (probe.complete) harness.check_timing(part);
  harness.report_measurements(part.name);

  // The rules, over the whole run
  uint64_t checked[2] = {0, 0};
  for (int core = 0; core < 2; core++) {
    ksl_reset::check_reset_rule(pass.recording, core, part, &checked[core]);
    ksl_reset::check_freeze_rule(pass.recording, core, part);
    check_no_transfer(pass.recording, core, part);
  }
  if (probe.trigger == Trigger::NONE) {
    std::printf("NOTE %s: reset cycles checked %llu and %llu\n", part.name.c_str(),
                static_cast<unsigned long long>(checked[0]), static_cast<unsigned long long>(checked[1]));
    finish();
    return;
  }
  std::printf("NOTE %s: trigger %s, target %llu, marker %llu (latency %llu), reset cycles checked %llu and %llu; "
              "cycle %llu: %s; %llu: %s; %llu: %s; %llu: %s\n",
              part.name.c_str(), trigger_name(probe.trigger), static_cast<unsigned long long>(reference.target),
              static_cast<unsigned long long>(marker), static_cast<unsigned long long>(offset),
              static_cast<unsigned long long>(checked[0]), static_cast<unsigned long long>(checked[1]),
              static_cast<unsigned long long>(wanted - 1), beats(pass.recording, wanted - 1, 0).c_str(),
              static_cast<unsigned long long>(wanted), beats(pass.recording, wanted, 0).c_str(),
              static_cast<unsigned long long>(wanted + SKEW - 1), beats(pass.recording, wanted + SKEW - 1, 1).c_str(),
              static_cast<unsigned long long>(wanted + SKEW), beats(pass.recording, wanted + SKEW, 1).c_str());
  finish();
}

// ----------------------------------------------------------------------------
// Targets
// ----------------------------------------------------------------------------
// A beat first shown to core 0 on the channel, from a cycle on
std::function<bool(const Pass&, uint64_t)> new_beat_from(int channel, uint64_t from) {
  return [channel, from](const Pass& pass, uint64_t cycle) {
    return cycle >= from && pass.recording.new_beat(cycle, 0, channel);
  };
}

// Data RREADY and BREADY held low from the cycle after core 0 completes a
// store (write response) or has a load accepted (read beat), core 1 two cycles
// later. A stand-in takes a new ready into its outputs of the next cycle, so
// the hold is set before the edge.
std::function<void(Pass&)> hold_readies(int channel) {
  return [channel](Pass& pass) {
    KslHarness& h = *pass.harness;
    uint64_t cycle = h.cycle();
    const ksl_reset::CoreSample& now = pass.recording.core(cycle, 0);
    bool start = channel == ksl_reset::DATA_B ? now.aw_taken && now.w_taken : now.ar_taken;
    if (!pass.marks[0] && cycle > SEARCH_FROM && start) {
      h.core(0).hold_response_readies = true;
      pass.marks[0] = cycle + 1;
    }
    if (pass.marks[0] && cycle + 1 == pass.marks[0] + SKEW) h.core(1).hold_response_readies = true;
  };
}

// A response first shown to core 0 with its ready held low
std::function<bool(const Pass&, uint64_t)> held_on(int channel) {
  return [channel](const Pass& pass, uint64_t cycle) {
    if (!pass.marks[0] || cycle < pass.marks[0]) return false;
    return pass.recording.new_beat(cycle, 0, channel) && !pass.recording.core(cycle, 0).channel[channel].ready;
  };
}

// The beat of the target is shown to core 0 in the reference run, which the probe run follows up to the marker
void expect_due(const Pass& reference, int channel, uint64_t cycle, TestResult& part) {
  part.expect(reference.recording.new_beat(cycle, 0, channel),
              std::string("the reference run shows no new ") + ksl_reset::CHANNEL_NAMES[channel] + " beat to core 0 " +
                  "in cycle " + at(cycle));
}

// The copies wait on the response in the cycle before their first reset cycle. An rst_n pulse resets both
// copies at once, so only core 0 is seen waiting then.
void expect_held(const Pass& pass, int channel, uint64_t cycle, int copies, TestResult& part) {
  for (int core = 0; core < copies; core++) {
    uint64_t own = cycle + static_cast<uint64_t>(core * SKEW);
    const ksl_reset::Beat& beat = pass.recording.core(own, core).channel[channel];
    part.expect(beat.valid && !beat.ready, "core " + std::to_string(core) + " was not waiting on a " +
                                               ksl_reset::CHANNEL_NAMES[channel] + " response in cycle " + at(own) +
                                               " (" + beat.text(channel) + ")");
  }
}

// ----------------------------------------------------------------------------
// Rollback start
// ----------------------------------------------------------------------------
// The trigger is placed so that core 0's first reset cycle is the cycle in
// which the reference run shows it a new write response, read beat or fetch
// beat, which was loaded at the edge before. In the held cases core 0 and
// core 1 hold their data RREADY and BREADY low, and the trigger falls in the
// cycle after the one in which the response is first shown, so the response
// waits in the trigger cycle. A fetch beat is never held, because a core keeps
// its instruction RREADY high outside its reset.
struct StartCase {
  const char* label;
  int channel;
  bool held;
  uint32_t seed;
};

const StartCase START_CASES[] = {{"posted_write_response", ksl_reset::DATA_B, false, 81},
                                 {"read_beat", ksl_reset::DATA_R, false, 82},
                                 {"fetch_beat", ksl_reset::INSTR_R, false, 83},
                                 {"held_write_response", ksl_reset::DATA_B, true, 84},
                                 {"held_read_beat", ksl_reset::DATA_R, true, 85}};

// Settings of a start case and the cycle of core 0's first reset cycle that it aims at
void aim(Probe& probe, const StartCase& item) {
  if (item.held) {
    probe.watch = hold_readies(item.channel);
    probe.target = held_on(item.channel);
    probe.after_target = 2;
  } else {
    probe.target = new_beat_from(item.channel, SEARCH_FROM);
  }
}

// Core 0's first reset cycle
uint64_t first_reset(const Pass& reference, const StartCase& item) { return reference.target + (item.held ? 2 : 0); }

void expect_aimed(const Pass& pass, const Pass& reference, const StartCase& item, int copies, TestResult& part) {
  uint64_t first = first_reset(reference, item);
  if (item.held) expect_held(pass, item.channel, first - 1, copies, part);
  else expect_due(reference, item.channel, first, part);
}

void run_start(const std::string& dir, TestResult& result, Trigger trigger) {
  for (const auto& item : START_CASES) {
    Probe probe{item.label, stream_system(item.seed)};
    probe.trigger = trigger;
    if (trigger == Trigger::COLLECTOR) probe.config.setup_writes = {{REACT_INT1, REACT_INT1_ALARM_ROLLBACK}};
    aim(probe, item);
    StartCase shape = item;
    probe.verify = [shape, trigger](Pass& pass, const Pass& reference, TestResult& part) {
      KslHarness& h = *pass.harness;
      expect_aimed(pass, reference, shape, 2, part);
      uint64_t first = first_reset(reference, shape);
      uint64_t core1 = pass.recording.reset_fall(1, first);
      part.expect(core1 == first + SKEW, "core 1's reset began in cycle " + at(core1) + ", expected " +
                                             at(first + SKEW));
      expect_counts(h, 1, trigger == Trigger::MISMATCH ? 1 : 0, part);
      expect_collector(h, trigger_fires(trigger), part);
    };
    run_probe(dir, result, probe);
  }
}

void top_reset_response_software(const std::string& dir, TestResult& result) { run_start(dir, result, Trigger::SOFTWARE); }
void top_reset_response_collector(const std::string& dir, TestResult& result) { run_start(dir, result, Trigger::COLLECTOR); }
void top_reset_response_mismatch(const std::string& dir, TestResult& result) { run_start(dir, result, Trigger::MISMATCH); }

// ----------------------------------------------------------------------------
// Rollback at a resume
// ----------------------------------------------------------------------------
// Scripted cores, a first rollback by SW_CMD, and a second trigger that starts
// a rollback in the cycle of core 0's resume or in the cycle after. In the
// cycle after the resume core 0 presents a store, accepted under the usual
// rules, whose posted write response falls in the first reset cycle of the
// later trigger, unless a mismatch event in that cycle has frozen the gate.
// With the earlier trigger the store is presented in core 0's first reset
// cycle and must not be accepted. A read or fetch beat cannot be
// due that early, because its request is accepted in the cycle after the
// resume at the soonest and the system answers no earlier than the next cycle.
void top_reset_response_resume(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    Trigger trigger;
    int after;   // trigger this many cycles after core 0's resume
  } cases[] = {{"software_at_resume", Trigger::SOFTWARE, 0},   {"software_after_resume", Trigger::SOFTWARE, 1},
               {"collector_at_resume", Trigger::COLLECTOR, 0}, {"collector_after_resume", Trigger::COLLECTOR, 1},
               {"mismatch_at_resume", Trigger::MISMATCH, 0},   {"mismatch_after_resume", Trigger::MISMATCH, 1}};
  for (const auto& item : cases) {
    HarnessConfig config;
    config.program = "ldst";
    config.seed = 85;
    config.park_cores = true;
    Probe probe{item.label, config};
    probe.scripted = true;
    probe.complete = false;
    probe.trigger = item.trigger;
    if (item.trigger == Trigger::COLLECTOR) probe.config.setup_writes = {{REACT_INT1, REACT_INT1_ALARM_ROLLBACK}};
    probe.step = [](Pass& pass) {
      KslHarness& h = *pass.harness;
      if (pass.phase == 0 && h.cycle() == SCRIPT_FIRST_ROLLBACK) {
        pass.phase = h.apb_idle() ? 1 : -1;
        h.queue_write(ksl_reg::SW_CMD, SW_ROLLBACK);
      }
    };
    // Core 0's first resume, and the trigger in that cycle or the next
    probe.target = [](const Pass& pass, uint64_t cycle) {
      return cycle > SCRIPT_FIRST_ROLLBACK && pass.recording.core(cycle, 0).resume;
    };
    probe.after_target = 1 + item.after;
    Trigger trigger = item.trigger;
    int after = item.after;
    probe.verify = [trigger, after](Pass& pass, const Pass& reference, TestResult& part) {
      KslHarness& h = *pass.harness;
      part.expect(pass.phase == 1, "APB was busy when the first rollback was requested");
      uint64_t resume = reference.target;
      uint64_t first = resume + 1 + static_cast<uint64_t>(after);
      const Recording& run = pass.recording;
      const Recording& base = reference.recording;
      if (after == 1) {
        // Store accepted in the cycle after the resume, its response due in the first reset cycle
        part.expect(base.core(resume + 1, 0).aw_taken && base.core(resume + 1, 0).w_taken,
                    "the reference run did not accept core 0's store in cycle " + at(resume + 1) +
                        ", the first cycle after its resume");
        part.expect(base.new_beat(first, 0, ksl_reset::DATA_B),
                    "the reference run shows core 0 no write response in cycle " + at(first));
        bool taken = run.core(resume + 1, 0).aw_taken && run.core(resume + 1, 0).w_taken;
        if (trigger != Trigger::MISMATCH)
          part.expect(taken, "the probe run did not accept core 0's store in cycle " + at(resume + 1));
        else
          part.notes.push_back(std::string("the store presented in the mismatch event's cycle ") + at(resume + 1) +
                               (taken ? " was accepted" : " was refused by the frozen gate"));
      } else {
        // Presented in the first reset cycle, which check_no_transfer finds not accepted
        part.expect(run.core(first, 0).requests, "core 0 presented no store in cycle " + at(first) +
                                                     ", its first reset cycle");
      }
      uint64_t core1 = run.reset_fall(1, first);
      part.expect(core1 == first + SKEW, "core 1's reset began in cycle " + at(core1) + ", expected " + at(first + SKEW));
      uint64_t second = run.resume(0, first);
      part.expect(second != 0, "core 0 never resumed after the second rollback");
      expect_counts(h, 2, trigger == Trigger::MISMATCH ? 1 : 0, part);
      expect_collector(h, trigger_fires(trigger), part);
    };
    run_probe(dir, result, probe);
  }
}

// ----------------------------------------------------------------------------
// Escalations of the rollback sequencer
// ----------------------------------------------------------------------------
// A system data read that has been taken and not answered
bool read_owed(KslHarness& harness) {
  for (const auto& access : harness.system().data_log)
    if (!access.write && RAM_RANGE.contains(access.addr) && !access.resp_seen) return true;
  return false;
}

// After an escalation both cores stay halted, out of reset, and never resume
void expect_held_halted(const Pass& pass, uint64_t from, TestResult& part) {
  const Recording& run = pass.recording;
  uint64_t last = run.size() - 1;
  for (int core = 0; core < 2; core++) {
    uint64_t after = run.resume(core, from);
    part.expect(after == 0, "core " + std::to_string(core) + " resumed in cycle " + at(after) + " after the escalation");
    const ksl_reset::CoreSample& end = run.core(last, core);
    part.expect(end.rst_n && end.halt_req && !end.readies,
                "core " + std::to_string(core) + " at the end of the run: c" + std::to_string(core) + "_rst_n_o " +
                    std::to_string(end.rst_n) + ", halt request " + std::to_string(end.halt_req) + ", readies " +
                    std::to_string(end.readies) + ", expected held halted out of reset with every ready low");
  }
}

// Two software rollbacks, then a third within RB_WINDOW in the cycle before
// core 0 is first shown a new write response
void escalation_window(const std::string& dir, TestResult& result) {
  Probe probe{"window", stream_system(86)};
  probe.complete = false;
  probe.marker = Marker::HALT_RISE;
  probe.step = [](Pass& pass) {
    KslHarness& h = *pass.harness;
    uint64_t cycle = h.cycle();
    switch (pass.phase) {
      case 0:
      case 2:
        if (cycle < (pass.phase ? pass.marks[1] + 150 : SEARCH_FROM) || !h.apb_idle()) return;
        h.queue_write(ksl_reg::SW_CMD, SW_ROLLBACK);
        pass.marks[pass.phase] = cycle;
        pass.phase++;
        return;
      case 1:
      case 3: {
        uint64_t resume = pass.recording.resume(0, pass.marks[pass.phase - 1]);
        if (!resume) return;
        pass.marks[pass.phase] = resume;
        pass.phase++;
        return;
      }
      default:
        return;
    }
  };
  probe.target = [](const Pass& pass, uint64_t cycle) {
    return pass.phase == 4 && cycle > pass.marks[3] + 100 && pass.recording.new_beat(cycle, 0, ksl_reset::DATA_B);
  };
  probe.verify = [](Pass& pass, const Pass& reference, TestResult& part) {
    KslHarness& h = *pass.harness;
    uint64_t escalated = reference.target;
    part.expect(pass.phase == 4, "the two rollbacks before the third did not both resume");
    part.expect(pass.recording.reset_fall(0, escalated) == 0,
                "core 0 was reset by the third rollback, which escalates and holds the cores out of reset");
    expect_held_halted(pass, escalated, part);
    expect_counts(h, 3, 0, part);
    expect_collector(h, {{{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateWindow, 3)}}}, part);
    if (pass.recording.core(escalated, 0).channel[ksl_reset::DATA_B].valid)
      part.notes.push_back("BVALID shown to core 0 in cycle " + at(escalated) +
                           ", the first cycle of its halt request after the escalation");
  };
  run_probe(dir, result, probe);
}

// A read beat due in core 0's first reset cycle while the system owes another
// data read. In the probe run the system keeps every data read that it has not
// answered by the trigger cycle, so the drain never ends.
void escalation_drain(const std::string& dir, TestResult& result, const char* label, uint32_t timeout, bool set) {
  Probe probe{label, stream_system(87)};
  if (set) probe.config.setup_writes = {{ksl_reg::DRAIN_TMO, timeout}};
  probe.complete = false;
  probe.config.watchdog = 20000;
  probe.step = [](Pass& pass) {
    KslHarness& h = *pass.harness;
    if (pass.reference || pass.phase || h.cycle() + 1 != pass.target) return;
    h.system().held_reads = {RAM_RANGE};
    pass.phase = 1;
  };
  probe.target = [](const Pass& pass, uint64_t cycle) {
    return cycle >= SEARCH_FROM && pass.recording.new_beat(cycle, 0, ksl_reset::DATA_R) && read_owed(*pass.harness);
  };
  probe.verify = [](Pass& pass, const Pass& reference, TestResult& part) {
    KslHarness& h = *pass.harness;
    uint64_t first = reference.target;
    expect_due(reference, ksl_reset::DATA_R, first, part);
    part.expect(read_owed(h), "no system data read was owed from the trigger cycle on, so the drain could end");
    expect_held_halted(pass, first, part);
    expect_counts(h, 1, 0, part);
    expect_collector(h,
                     {{{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateDrainTmo, 1)},
                       {SOURCE_DRAIN_TMO, 0}}},
                     part);
    uint64_t fall[2] = {first, pass.recording.reset_fall(1, first)}, rise[2] = {0, 0};
    for (int core = 0; core < 2; core++)
      for (uint64_t cycle = fall[core]; fall[core] && cycle < pass.recording.size() && !rise[core]; cycle++)
        if (pass.recording.core(cycle, core).rst_n) rise[core] = cycle;
    uint64_t fail_safe = 0;
    for (uint64_t cycle = first; cycle < pass.recording.size() && !fail_safe; cycle++)
      if (pass.recording.at(cycle).fail_safe == 0) fail_safe = cycle;
    std::printf("NOTE %s: core 0 in reset from %llu to %llu, core 1 from %llu to %llu, fail_safe_o 00 from %llu\n",
                part.name.c_str(), static_cast<unsigned long long>(fall[0]), static_cast<unsigned long long>(rise[0]),
                static_cast<unsigned long long>(fall[1]), static_cast<unsigned long long>(rise[1]),
                static_cast<unsigned long long>(fail_safe));
  };
  run_probe(dir, result, probe);
}

// A response due in core 0's first reset cycle, and a restore that fails
void escalation_restore(const std::string& dir, TestResult& result, bool error) {
  Probe probe{error ? "restore_error" : "restore_timeout", stream_system(error ? 89 : 88)};
  probe.complete = false;
  probe.config.watchdog = 20000;
  if (error) {
    // Scrub off, so that the double flip stays until the restore reads the word
    probe.config.setup_writes = {{ksl_reg::CTRL, 1}, {ksl_reg::REACT_INT0, REACT_INT0_SHADOW_UE_OFF}};
    probe.before = {{ksl_reg::INJ_ECC, INJECT_DOUBLE}};
  } else {
    probe.config.setup_writes = {{ksl_reg::RESTORE_TMO, 0x10}};
  }
  probe.target = new_beat_from(ksl_reset::DATA_B, SEARCH_FROM);
  probe.verify = [error](Pass& pass, const Pass& reference, TestResult& part) {
    KslHarness& h = *pass.harness;
    uint64_t first = reference.target;
    expect_due(reference, ksl_reset::DATA_B, first, part);
    expect_held_halted(pass, first, part);
    expect_counts(h, 1, 0, part);
    if (error)
      expect_collector(h,
                       {{{SOURCE_SHADOW_UE, 0}},
                        {{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateRestoreUe, 1)}}},
                       part);
    else
      expect_collector(h,
                       {{{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateRestoreTmo, 1)},
                         {SOURCE_RESTORE_TMO, 0}}},
                       part);
  };
  run_probe(dir, result, probe);
}

// Rollback disabled: the mismatch escalates from idle, in the cycle before a new write response
void escalation_rollback_off(const std::string& dir, TestResult& result) {
  Probe probe{"rollback_disabled", stream_system(90)};
  probe.config.setup_writes = {{ksl_reg::CTRL, 2}};
  probe.complete = false;
  probe.config.watchdog = 20000;
  probe.trigger = Trigger::MISMATCH;
  probe.marker = Marker::HALT_RISE;
  probe.target = new_beat_from(ksl_reset::DATA_B, SEARCH_FROM);
  probe.verify = [](Pass& pass, const Pass& reference, TestResult& part) {
    KslHarness& h = *pass.harness;
    uint64_t escalated = reference.target;
    part.expect(pass.recording.reset_fall(0, escalated) == 0 && pass.recording.reset_fall(1, escalated) == 0,
                "a core was reset although rollback is disabled");
    expect_held_halted(pass, escalated, part);
    expect_counts(h, 0, 1, part);
    expect_collector(h,
                     {{{SOURCE_MISMATCH, ksl_model::field_code(RD_DATA_FIELD)}},
                      {{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateRollbackOff, 0)}}},
                     part);
    if (pass.recording.core(escalated, 0).channel[ksl_reset::DATA_B].valid)
      part.notes.push_back("BVALID shown to core 0 in cycle " + at(escalated) +
                           ", the first cycle of its halt request after the escalation");
  };
  run_probe(dir, result, probe);
}

// Core 1's record of a logged device load differs, and after the resume both
// copies read another register than the logged one
void escalation_departure(const std::string& dir, TestResult& result) {
  HarnessConfig config;
  config.program = "device";
  config.seed = 15;
  LatencyRule device;
  device.range = {ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE};
  device.read_min = device.read_max = device.write_min = device.write_max = 2;
  config.system.latency_rules = {device};
  config.watchdog = 6000;
  Probe probe{"departure", config};
  probe.trigger = Trigger::NONE;
  probe.complete = false;
  probe.prepare = [](Pass& pass) {
    KslHarness& h = *pass.harness;
    if (!h.trace().has_symbol("replay_device_load")) throw std::runtime_error("symbol missing: replay_device_load");
    Upset upset;
    upset.core = 1;
    upset.target = UpsetTarget::RETIRE_PC;
    upset.bit = 2;
    upset.at_pc = h.trace().symbol("replay_device_load");
    h.arm_upset(upset);
    pass.tracker = std::make_shared<ksl_check::DifferenceTracker>();
  };
  probe.step = [](Pass& pass) {
    KslHarness& h = *pass.harness;
    for (int index = 0; index < 2; index++) {
      CoreStandIn& core = h.core(index);
      if (core.rewinds().size() == 1 && !core.departure.armed && core.departure.at_pc == 0) {
        core.departure.armed = true;
        core.departure.at_pc = h.trace().symbol("replay_device_load");
        core.departure.address_xor = ksl_dev::RX_FIFO ^ ksl_dev::DB_SUM;
      }
    }
  };
  probe.verify = [](Pass& pass, const Pass&, TestResult& part) {
    KslHarness& h = *pass.harness;
    const Recording& run = pass.recording;
    uint64_t reset = run.reset_fall(0, 9);
    uint64_t resume = reset ? run.resume(0, reset) : 0;
    uint64_t escalated = resume ? run.halt_rise(0, resume + 1) : 0;
    part.expect(reset && resume && escalated,
                "no rollback that resumed and then escalated (reset " + at(reset) + ", resume " + at(resume) +
                    ", halt request " + at(escalated) + ")");
    if (escalated) {
      part.expect(run.reset_fall(0, escalated) == 0, "core 0 was reset after the departure's escalation");
      expect_held_halted(pass, escalated, part);
    }
    const auto& plan = pass.tracker->plan;
    part.expect(plan.size() == 1, std::to_string(plan.size()) + " output differences between the copies, expected 1");
    if (plan.empty()) return;
    expect_counts(h, 1, 1, part, plan.front().first_code);
    expect_collector(h,
                     {{{SOURCE_MISMATCH, plan.front().first_code}},
                      {{SOURCE_ESCALATION, ksl_model::escalation_info(ksl_model::kEscalateDeparture, 1)},
                       {SOURCE_DEPARTURE, 0}}},
                     part);
    std::printf("NOTE %s: core 0 reset %llu, resume %llu, escalation (halt request) %llu\n", part.name.c_str(),
                static_cast<unsigned long long>(reset), static_cast<unsigned long long>(resume),
                static_cast<unsigned long long>(escalated));
  };
  run_probe(dir, result, probe);
}

void top_reset_response_escalation(const std::string& dir, TestResult& result) {
  escalation_window(dir, result);
  escalation_drain(dir, result, "drain_in_reset_step", 0, true);
  escalation_drain(dir, result, "drain_in_drain_wait", 0x100, false);
  escalation_restore(dir, result, false);
  escalation_restore(dir, result, true);
  escalation_rollback_off(dir, result);
  escalation_departure(dir, result);
}

// ----------------------------------------------------------------------------
// rst_n in mid-traffic
// ----------------------------------------------------------------------------
// rst_n is driven low in the cycle before the one in which the reference run
// shows core 0 a new beat, so that beat falls in the first cycle of the cores'
// reset. In the held cases rst_n is low in the cycle after the one in which a
// data response is first shown with its ready held low.
void top_reset_response_rst(const std::string& dir, TestResult& result) {
  for (const auto& item : START_CASES) {
    Probe probe{item.label, stream_system(item.seed + 10)};
    probe.trigger = Trigger::RESET;
    aim(probe, item);
    // Memory and device restart with the system, so that the program runs again from its start
    probe.step = [](Pass& pass) {
      KslHarness& h = *pass.harness;
      if (pass.reference || pass.phase || h.cycle() != pass.trigger_setup + 1) return;
      h.reload_memory();
      pass.phase = 1;
    };
    StartCase shape = item;
    probe.verify = [shape](Pass& pass, const Pass& reference, TestResult& part) {
      KslHarness& h = *pass.harness;
      expect_aimed(pass, reference, shape, 1, part);
      uint64_t first = first_reset(reference, shape);
      part.expect(pass.recording.reset_fall(1, first) == first,
                  "core 1's reset did not begin with core 0's in cycle " + at(first));
      part.expect(h.reset_release_cycle() != 0, "the rst_n pulse was not applied");
      for (const auto& text : h.reset_errors()) part.failures.push_back(text);
      expect_counts(h, 0, 0, part);
      expect_collector(h, {}, part);
    };
    run_probe(dir, result, probe);
  }
}

}  // namespace

const std::vector<TestCase>& reset_response_tests() {
  static const std::vector<TestCase> tests = {
      {"top_reset_response_software", top_reset_response_software},
      {"top_reset_response_collector", top_reset_response_collector},
      {"top_reset_response_mismatch", top_reset_response_mismatch},
      {"top_reset_response_resume", top_reset_response_resume},
      {"top_reset_response_escalation", top_reset_response_escalation},
      {"top_reset_response_rst", top_reset_response_rst},
#ifdef KSL_SPLIT_LOCK
      // Lock mode of the split-lock configuration
      {"split_lock_reset_response_software", top_reset_response_software},
      {"split_lock_reset_response_collector", top_reset_response_collector},
      {"split_lock_reset_response_mismatch", top_reset_response_mismatch},
      {"split_lock_reset_response_resume", top_reset_response_resume},
      {"split_lock_reset_response_escalation", top_reset_response_escalation},
      {"split_lock_reset_response_rst", top_reset_response_rst},
#endif
  };
  return tests;
}
