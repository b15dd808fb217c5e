// ============================================================================
// ksl_triple_tests_escalate.cc : escalation timing sweep of the triple build
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vksl_triple_top.h"
#include "ksl_ref_model.h"
#include "ksl_triple_harness.h"

namespace {

using namespace ksl_triple;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int      OFFSETS          = 24;     // consecutive cycles swept per window
constexpr uint64_t FIRST_REQUEST    = 320;    // software restores that resume before the window
constexpr uint64_t SECOND_REQUEST   = 560;
constexpr uint64_t ESCALATION_LIMIT = 600;    // cycles from the swept event to fail-safe
constexpr uint64_t RUN_ON           = 32;     // cycles run after fail-safe
constexpr int      MEMORY_LATENCY   = 32;     // every answer within this many cycles
constexpr uint32_t CTRL_ROLLBACK_OFF = 0x2;   // scrub on, rollback off
constexpr uint32_t SOURCE_VALID     = 0x80000000u;

std::string text(uint64_t value) { return std::to_string(value); }

// ----------------------------------------------------------------------------
// Paths and response kinds
// ----------------------------------------------------------------------------
enum Path { WINDOW, DRAIN, NO_MAJORITY, PATHS };
enum Kind { FETCH_BEAT, READ_BEAT, WRITE_RESPONSE, KINDS };

const char* const PATH_NAMES[PATHS] = {"window", "drain_tmo_0", "no_majority_rb_off"};
const char* const KIND_NAMES[KINDS] = {"instruction beat", "data read beat", "posted write response"};

uint32_t escalation_cause(Path path) {
  switch (path) {
    case WINDOW:  return ksl_model::kEscalateWindow;
    case DRAIN:   return ksl_model::kEscalateDrainTmo;
    default:      return ksl_model::kEscalateRollbackOff;
  }
}

// Restores counted at the escalation and restores that resume before it
int restores_counted(Path path) { return path == WINDOW ? 3 : path == DRAIN ? 1 : 0; }
int restores_resumed(Path path) { return path == WINDOW ? 2 : 0; }

// One window of a path: program, seed and the first swept cycle. The swept cycle is the setup phase of the
// restore request, or the cycle in which copy 0 presents its half of the no-majority frame. Each window lies
// where the program's loads and stores are dense under the settings below.
struct Window {
  const char* program;
  uint64_t    first;
};

const std::vector<Window>& windows(Path path) {
  static const std::vector<Window> lists[PATHS] = {
      {{"device", 700}, {"stream", 800}, {"camp_101", 900}, {"ldst", 1000}},
      {{"ldst", 250}, {"device", 500}, {"stream", 1300}},
      {{"device", 500}, {"stream", 750}, {"camp_101", 850}},
  };
  return lists[path];
}

uint32_t path_seed(Path path) { return 11u + 10u * static_cast<uint32_t>(path); }

// ----------------------------------------------------------------------------
// One run
// ----------------------------------------------------------------------------
// Handshakes seen at the ports by cycle. A system beat taken in cycle c is shown to the cores in c+1, and a
// write whose later half core 0 hands over in t has its response posted in t+3. A run places a response kind in
// the first reset cycle R when its system beat falls in R-1 or core 0 completes a write in R-3. An instruction
// beat can still be withheld in R by the shadow state's record count, which the testbench does not model, so
// the instruction count is of beats due in R.
struct Observed {
  std::vector<uint8_t> fail_safe;             // fail_safe_o by cycle
  std::vector<uint8_t> shown;                 // response valids toward core 0 by cycle, bit per kind
  std::vector<uint64_t> fetch_beats, read_beats, writes_completed;
  std::deque<uint64_t> aw_waiting, w_waiting;  // core 0's halves taken and not yet paired
  std::vector<uint64_t> reset_falls[COPIES];   // cN_rst_n_o falls with rst_n high
  bool reset_last[COPIES] = {false, false, false};
};

struct Run {
  Path path;
  Window window;
  uint64_t swept;                             // cycle of the swept event
  std::unique_ptr<KslTripleHarness> harness;
  std::shared_ptr<Observed> seen;
  uint64_t reset = 0;                         // first cycle of the escalation's core reset
  bool reached[KINDS] = {false, false, false};
  TestResult part;
};

bool contains(const std::vector<uint64_t>& cycles, uint64_t cycle) {
  return std::binary_search(cycles.begin(), cycles.end(), cycle);
}

void observe(KslTripleHarness& h, const CoreInputs* in, Observed& seen) {
  Vksl_triple_top* top = h.dut();
  uint64_t cycle = h.cycle();
  if (seen.fail_safe.size() <= cycle) {
    seen.fail_safe.resize(cycle + 1, 0xFF);
    seen.shown.resize(cycle + 1, 0);
  }
  seen.fail_safe[cycle] = top->fail_safe_o;
  seen.shown[cycle] =
      (top->s_c0_instr_rvalid ? 1 : 0) | (top->s_c0_data_rvalid ? 2 : 0) | (top->s_c0_data_bvalid ? 4 : 0);
  if (top->m_instr_rvalid && top->m_instr_rready) seen.fetch_beats.push_back(cycle);
  if (top->m_data_rvalid && top->m_data_rready) seen.read_beats.push_back(cycle);

  // writes completed by core 0, the nth AW with the nth W
  if (top->s_c0_data_awvalid && top->s_c0_data_awready) seen.aw_waiting.push_back(cycle);
  if (top->s_c0_data_wvalid && top->s_c0_data_wready) seen.w_waiting.push_back(cycle);
  if (!seen.aw_waiting.empty() && !seen.w_waiting.empty()) {
    seen.writes_completed.push_back(std::max(seen.aw_waiting.front(), seen.w_waiting.front()));
    seen.aw_waiting.pop_front();
    seen.w_waiting.pop_front();
  }

  for (int copy = 0; copy < COPIES; copy++) {
    bool core_rst_n = top->rst_n && in[copy].rst_n;
    if (seen.reset_last[copy] && !core_rst_n && top->rst_n) {
      seen.reset_falls[copy].push_back(cycle);
      if (copy == 0) {
        seen.aw_waiting.clear();
        seen.w_waiting.clear();
      }
    }
    seen.reset_last[copy] = core_rst_n;
  }
}

HarnessConfig run_config(const std::string& dir, Path path, const Window& window) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = window.program;
  config.seed = path_seed(path);
  config.system.read_min = 1;
  config.system.read_max = 12;
  config.system.write_min = 1;
  config.system.write_max = 12;
  config.system.valid_percent = 100;
  config.system.ready_percent = 80;
  config.core.data_depth = 4;
  if (path == DRAIN) config.setup_writes.push_back({ksl_reg::DRAIN_TMO, 0});
  if (path == NO_MAJORITY) config.setup_writes.push_back({ksl_reg::CTRL, CTRL_ROLLBACK_OFF});
  return config;
}

bool execute(const std::string& dir, Run& run) {
  HarnessConfig config = run_config(dir, run.path, run.window);
  run.harness = std::make_unique<KslTripleHarness>(config);
  KslTripleHarness& harness = *run.harness;
  if (!harness.loaded()) {
    run.part.failures.push_back("program not loaded: " + harness.load_error());
    return false;
  }
  run.seen = std::make_shared<Observed>();
  auto seen = run.seen;
  harness.on_inputs = [seen](KslTripleHarness& h, const CoreInputs* in) { observe(h, in, *seen); };

  // restore requests
  std::vector<uint64_t> requests;
  if (run.path == WINDOW) requests = {FIRST_REQUEST, SECOND_REQUEST};
  if (run.path != NO_MAJORITY) requests.push_back(run.swept);
  harness.on_cycle = [requests](KslTripleHarness& h) {
    if (std::find(requests.begin(), requests.end(), h.cycle()) != requests.end()) h.queue_write(SW_CMD, 1);
  };

  harness.reset();

  // Copies 0 and 1 flip different bits of rd_data in one frame, copy 1 a cycle later, so the field has three
  // values in frame swept+2 whether or not a record is presented
  if (run.path == NO_MAJORITY) {
    uint64_t swept = run.swept;
    harness.drive_override = [swept](KslTripleHarness& h, int copy, CoreOutputs& out) {
      if (copy < 2 && h.cycle() == swept + static_cast<uint64_t>(copy)) out.retire_rd_data ^= 1u << copy;
    };
  }

  uint64_t limit = run.swept + ESCALATION_LIMIT;
  while (!harness.fail_safe_seen() && harness.cycle() < limit && !harness.program_done()) harness.step();
  if (!harness.fail_safe_seen()) {
    run.part.failures.push_back("no fail-safe by cycle " + text(harness.cycle()));
    return false;
  }
  harness.step(RUN_ON);
  harness.on_cycle = nullptr;
  return true;
}

uint32_t read_register(Run& run, uint16_t address) {
  uint32_t value = 0;
  if (!run.harness->apb_read(address, value)) run.part.failures.push_back("APB read of " + hex(address) + " failed");
  return value;
}

// ----------------------------------------------------------------------------
// Checks of one run
// ----------------------------------------------------------------------------
// The source pulses that the path must give, from the testbench's own view of the run
void check_sources(Run& run, std::map<uint64_t, std::vector<ksl_model::SourceFire>>& fired) {
  KslTripleHarness& harness = *run.harness;
  std::vector<ProbeEvent> pulses;
  for (const ProbeEvent& event : harness.probe())
    if (event.kind == ProbeKind::Source) pulses.push_back(event);
  std::string listed;
  for (const ProbeEvent& pulse : pulses) {
    listed += " " + text(pulse.value) + "@" + text(pulse.cycle) + "/" + hex(pulse.info);
    fired[pulse.cycle].push_back({static_cast<int>(pulse.value), pulse.info});
  }
  auto pulses_of = [&](int source) {
    std::vector<ProbeEvent> found;
    for (const ProbeEvent& pulse : pulses)
      if (static_cast<int>(pulse.value) == source) found.push_back(pulse);
    return found;
  };

  std::vector<ProbeEvent> escalations = pulses_of(SRC_ESCALATION);
  unsigned counted = static_cast<unsigned>(restores_counted(run.path));
  uint32_t word = ksl_model::escalation_info(escalation_cause(run.path), counted);
  bool once = escalations.size() == 1 && escalations[0].info == word;
  run.part.expect(once, "source 1 pulsed " + text(escalations.size()) + " times, expected once with " + hex(word) +
                            " (sources seen:" + listed + ")");
  if (escalations.empty()) return;
  uint64_t escalated = escalations[0].cycle;

  size_t expected = 1;
  if (run.path == WINDOW) {
    run.part.expect(harness.frames().empty(), "the stand-ins differed without an upset");
    run.part.expect(escalated > run.swept, "source 1 in cycle " + text(escalated) +
                                               ", before the request's access phase in " + text(run.swept + 1));
  }
  if (run.path == DRAIN) {
    std::vector<ProbeEvent> timeouts = pulses_of(SRC_DRAIN_TMO);
    run.part.expect(timeouts.size() == 1 && timeouts[0].cycle == escalated && timeouts[0].info == 0,
                    "source 10 pulsed " + text(timeouts.size()) +
                        " times, expected once with 0 in the cycle of source 1 (" + text(escalated) + ")");
    run.part.expect(harness.frames().empty(), "the stand-ins differed without an upset");
    expected = 2;
  }
  if (run.path == NO_MAJORITY) {
    const VoteFrame* frame = nullptr;
    for (const VoteFrame& each : harness.frames()) {
      run.part.expect(each.no_majority,
                      "frame " + text(each.cycle) + " has a lone copy in " + field_name(each.field));
      if (!frame && each.no_majority) frame = &each;
    }
    std::vector<ProbeEvent> reports = pulses_of(SRC_NO_MAJORITY);
    if (!frame) {
      run.part.failures.push_back("the stand-ins never presented three different values");
    } else {
      run.part.expect(frame->cycle == run.swept + 2, "the first frame without a majority is " + text(frame->cycle) +
                                                         ", expected " + text(run.swept + 2));
      uint64_t report = frame->cycle + 2;
      run.part.expect(reports.size() == 1 && reports[0].cycle == report &&
                          (reports[0].info & 0x3Fu) == static_cast<uint32_t>(frame->no_majority_field),
                      "source 17 pulsed " + text(reports.size()) + " times, expected once in " + text(report) +
                          " with field " + text(frame->no_majority_field));
      run.part.expect(escalated == report || escalated == report + 1,
                      "source 1 in cycle " + text(escalated) + ", expected " + text(report) + " or " +
                          text(report + 1));
    }
    expected = 2;
  }
  run.part.expect(pulses.size() == expected, "sources pulsed" + listed + ", expected " + text(expected) + " pulses");
}

// Collector registers and fail_safe_o against the reference model fed with the pulses
void check_collector(Run& run, const std::map<uint64_t, std::vector<ksl_model::SourceFire>>& fired) {
  ksl_model::Config config;
  if (run.path == NO_MAJORITY) config.ctrl = CTRL_ROLLBACK_OFF;
  if (run.path == DRAIN) config.drain_timeout = 0;
  ksl_model::CollectorModel collector(config);
  uint64_t fail_safe_from = 0;
  for (const auto& cycle : fired) {
    collector.fire(cycle.second);
    if (collector.fail_safe && !fail_safe_from) fail_safe_from = cycle.first + 1;
  }

  uint32_t source = read_register(run, ksl_reg::FF_SOURCE);
  uint32_t info = read_register(run, ksl_reg::FF_INFO);
  uint32_t status = read_register(run, ksl_reg::FAULT_STATUS);
  uint32_t sticky = read_register(run, ksl_reg::SRC_INT);
  uint32_t counted = read_register(run, ksl_reg::RB_STATUS) & 0xFFFFu;
  uint32_t want_source = collector.ff_valid ? SOURCE_VALID | static_cast<uint32_t>(collector.ff_source) : 0u;
  uint32_t want_info = collector.ff_valid ? collector.ff_info : 0u;
  uint32_t want_status = (collector.multiple ? 1u : 0u) | (collector.fail_safe ? 2u : 0u) |
                         (collector.reset_request ? 4u : 0u);
  bool same = source == want_source && info == want_info && (status & 7u) == want_status &&
              sticky == collector.sticky_word(0);
  run.part.expect(same, "FF_SOURCE " + hex(source) + ", FF_INFO " + hex(info) + ", FAULT_STATUS " + hex(status) +
                            ", SRC_INT " + hex(sticky) + ", model " + hex(want_source) + ", " + hex(want_info) + ", " +
                            hex(want_status) + ", " + hex(collector.sticky_word(0)));
  run.part.expect(collector.fail_safe, "the model takes no fail-safe from the pulses seen");
  run.part.expect(static_cast<int>(counted) == restores_counted(run.path),
                  "RB_STATUS counts " + text(counted) + " restores, expected " + text(restores_counted(run.path)));

  // fail_safe_o alternates up to the reaction and reads 00 from the cycle after it to the end
  const std::vector<uint8_t>& pins = run.seen->fail_safe;
  uint64_t first_zero = 0;
  for (uint64_t cycle = 10; cycle < pins.size(); cycle++) {
    uint8_t now = pins[cycle];
    if (now == 0) {
      if (!first_zero) first_zero = cycle;
      continue;
    }
    if (first_zero || (now != 1 && now != 2) || now == pins[cycle - 1]) {
      std::string why = first_zero ? " after 00 from " + text(first_zero) : std::string(" without alternating");
      run.part.failures.push_back("fail_safe_o reads " + text(now) + " in cycle " + text(cycle) + why);
      return;
    }
  }
  run.part.expect(first_zero == fail_safe_from, "fail_safe_o first reads 00 in cycle " + text(first_zero) +
                                                    ", the model's reaction gives " + text(fail_safe_from));
}

// Cores held in reset and halted from the escalation's core reset on, after the restores that resume
void check_cores(Run& run) {
  KslTripleHarness& harness = *run.harness;
  const std::vector<uint64_t>& falls = run.seen->reset_falls[0];
  int resumed = restores_resumed(run.path);
  run.part.expect(static_cast<int>(falls.size()) == resumed + 1,
                  "c0_rst_n_o fell " + text(falls.size()) + " times, expected " + text(resumed + 1));
  if (!falls.empty()) run.reset = falls.back();
  run.part.expect(run.reset > run.swept, "no core reset after the swept event in cycle " + text(run.swept));
  for (int copy = 1; copy < COPIES; copy++) {
    const std::vector<uint64_t>& later = run.seen->reset_falls[copy];
    uint64_t want = run.reset + static_cast<uint64_t>(copy);
    std::string fell = later.empty() ? std::string("none") : text(later.back());
    run.part.expect(!later.empty() && later.back() == want,
                    "c" + text(copy) + "_rst_n_o last fell in cycle " + fell + ", expected " + text(want));
  }
  run.part.expect(!harness.dut_core_reset_released(), "the cores are not held in reset after the escalation");
  Vksl_triple_top* top = harness.dut();
  run.part.expect(top->c0_halt_req_o && top->c1_halt_req_o && top->c2_halt_req_o,
                  "the halt requests are not all high after the escalation");

  int finished = 0;
  for (const RestoreSeen& restore : harness.restores()) finished += restore.resume != 0;
  run.part.expect(finished == resumed && !harness.restores().empty() && harness.restores().back().resume == 0,
                  text(finished) + " restores resumed, expected " + text(resumed) + " and none after the escalation");
  for (int copy = 0; copy < COPIES; copy++)
    run.part.expect(static_cast<int>(harness.core(copy).rewinds().size()) == resumed,
                    "core " + text(copy) + " resumed " + text(harness.core(copy).rewinds().size()) +
                        " times, expected " + text(resumed));
  run.part.expect(harness.system().max_read_latency_seen <= MEMORY_LATENCY &&
                      harness.system().max_write_latency_seen <= MEMORY_LATENCY,
                  "memory answered later than " + text(MEMORY_LATENCY) + " cycles");
}

void find_reached(Run& run) {
  if (run.reset < 3) return;
  const Observed& seen = *run.seen;
  run.reached[FETCH_BEAT] = contains(seen.fetch_beats, run.reset - 1);
  run.reached[READ_BEAT] = contains(seen.read_beats, run.reset - 1);
  run.reached[WRITE_RESPONSE] = contains(seen.writes_completed, run.reset - 3);
}

// ----------------------------------------------------------------------------
// Sweep
// ----------------------------------------------------------------------------
void triple_escalate_sweep(const std::string& dir, TestResult& result) {
  bool detail = std::getenv("KSL_TRIPLE_DETAIL") != nullptr;
  for (int path = 0; path < PATHS; path++) {
    int reached[KINDS] = {0, 0, 0};
    int runs = 0, failed = 0;
    uint64_t earliest = ~0ull, latest = 0;
    for (const Window& window : windows(static_cast<Path>(path))) {
      for (int offset = 0; offset < OFFSETS; offset++) {
        Run run;
        run.path = static_cast<Path>(path);
        run.window = window;
        run.swept = window.first + static_cast<uint64_t>(offset);
        run.part.name = std::string(PATH_NAMES[path]) + "/" + window.program + "/cycle" + text(run.swept);

        // Violations of this run's monitor move into its own report, named by path and swept cycle
        std::vector<std::string>& violations = ResponseMonitor::run_violations();
        size_t before = violations.size();
        bool ran = execute(dir, run);
        if (ran) {
          std::map<uint64_t, std::vector<ksl_model::SourceFire>> fired;
          check_sources(run, fired);
          check_collector(run, fired);
          check_cores(run);
          run.harness->check_run(run.part, false);
          find_reached(run);
        }
        for (size_t index = before; index < violations.size(); index++)
          run.part.failures.push_back("response channel: " + violations[index]);
        violations.resize(before);

        runs++;
        failed += !run.part.pass();
        if (run.reset) {
          earliest = std::min(earliest, run.reset);
          latest = std::max(latest, run.reset);
        }
        std::string kinds;
        for (int kind = 0; kind < KINDS; kind++)
          if (run.reached[kind]) {
            reached[kind]++;
            kinds += std::string(kinds.empty() ? "" : ", ") + KIND_NAMES[kind];
          }
        if (detail && run.reset) {
          uint8_t shown = run.seen->shown[run.reset];
          std::printf("DETAIL %s: core reset from %llu, placed %s, shown in %llu:%s%s%s\n", run.part.name.c_str(),
                      static_cast<unsigned long long>(run.reset), kinds.empty() ? "none" : kinds.c_str(),
                      static_cast<unsigned long long>(run.reset), (shown & 1) ? " instr_rvalid" : "",
                      (shown & 2) ? " data_rvalid" : "", (shown & 4) ? " data_bvalid" : "");
        }
        for (const auto& failure : run.part.failures) result.failures.push_back(run.part.name + ": " + failure);
      }
    }

    std::string counts;
    for (int kind = 0; kind < KINDS; kind++) counts += ", " + std::string(KIND_NAMES[kind]) + " " + text(reached[kind]);
    std::printf("NOTE %s/%s: %d runs, %d failed, core reset from cycle %llu to %llu%s\n", result.name.c_str(),
                PATH_NAMES[path], runs, failed, static_cast<unsigned long long>(latest ? earliest : 0),
                static_cast<unsigned long long>(latest), counts.c_str());
    for (int kind = 0; kind < KINDS; kind++)
      result.expect(reached[kind] > 0, std::string(PATH_NAMES[path]) + ": no run placed a " + KIND_NAMES[kind] +
                                           " in the first cycle of the core reset");
  }
}

}  // namespace

const std::vector<TripleTestCase>& triple_escalate_tests() {
  static const std::vector<TripleTestCase> tests = {
      {"triple_escalate_sweep", triple_escalate_sweep},
  };
  return tests;
}
