// ============================================================================
// ksl_tests_split.cc : top-level tests of the split-lock configuration
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>

#include "Vksl_dual_top.h"
#include "Vksl_dual_top___024root.h"
#include "ksl_harness.h"
#include "ksl_probe.h"
#include "ksl_ref_model.h"
#include "ksl_reset_watch.h"
#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"
#include "ksl_traffic.h"

namespace {

// ----------------------------------------------------------------------------
// Registers and programs
// ----------------------------------------------------------------------------
constexpr uint16_t ST_STATUS = 0x0B0, MODE_STATUS = 0x0B8, REACT_INT1 = 0x104, REACT_INT2 = 0x108;
constexpr uint16_t SELFTEST_CFG = 0x024, HB_PERIOD = 0x038;
constexpr uint32_t ST_SPLIT_SKIPPED = 1u << 29;
constexpr int SOURCE_MODE = 21, SOURCE_SELFTEST = 14;
constexpr int IN_FLIGHT = 4;
constexpr int COMPARATOR_CYCLES = 90;   // comparator checks that a split-mode round skips
constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;
const char* const CORE1_PROGRAM = "split_core1";
const char* const ORDER_PROGRAM = "split_order";

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string cycles(uint64_t value) { return std::to_string(value); }

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& part) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value)) part.failures.push_back("APB read of " + hex(address) + " answered PSLVERR");
  return value;
}

HarnessConfig split_config(const std::string& dir, const std::string& program0, const std::string& program1,
                           uint32_t seed, bool split) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = program0;
  config.program1 = program1;
  config.seed = seed;
  config.split_strap = split;
  return config;
}

// Mode registers of ksl_split_mode, one bit per copy. A netlist keeps no
// hierarchy to reach them by, so a netlist run of a test that upsets them fails.
#ifdef KSL_GLS
uint8_t& mode_registers(KslHarness&) {
  throw std::runtime_error("the mode registers cannot be reached in a netlist");
}
#else
uint8_t& mode_registers(KslHarness& harness) {
  return harness.dut()->rootp->ksl_dual_top__DOT__g_split__DOT__u_split_mode__DOT__copy_reg;
}
#endif

// ----------------------------------------------------------------------------
// Reference model of a split-lock run
// ----------------------------------------------------------------------------
ksl_model::Config model_config(const KslHarness& harness) {
  ksl_model::Config config = ksl_model::Config::split_lock(harness.split_mode());
  if (harness.config().set_window) config.windows[0] = {ksl::RAM_BASE, ~(ksl::RAM_SIZE - 1u), true};
  for (const auto& write : harness.config().setup_writes) {
    uint16_t address = write.first;
    if (address == ksl_model::kRegCtrl) config.ctrl = write.second;
    if (address == ksl_model::kRegRbWindow) config.rb_window = write.second;
    if (address >= ksl_model::kRegWinBase0 && address < ksl_model::kRegWinBase0 + 8 * ksl_model::kWindowCount) {
      ksl_model::Window& window = config.windows[(address - ksl_model::kRegWinBase0) / 8];
      if ((address & 4u) == 0) {
        window.base = write.second & 0xFFFFF000u;
        window.enable = write.second & 1u;
      } else {
        window.mask = write.second & 0xFFFFF000u;
      }
    }
    if (address >= ksl_model::kRegReactInt0 && address < ksl_model::kRegReactInt0 + 16)
      config.react_int[(address - ksl_model::kRegReactInt0) / 4] =
          ksl_model::Config::react_int_stored((address - ksl_model::kRegReactInt0) / 4, write.second, true);
  }
  config.nmi_vector = ksl::NMI_VECTOR;
  return config;
}

bool predict_program(const std::string& dir, const std::string& program, const ksl_model::Config& config,
                     const std::vector<ksl_model::FaultEvent>& plan, ksl_model::Prediction& prediction,
                     ksl_model::MemoryImage& initial, std::string& error) {
  ksl_model::ElfImage elf;
  ksl_model::Trace trace;
  if (!ksl_model::load_elf(dir + "/" + program + ".elf", elf, error)) return false;
  if (!ksl_model::parse_spike_log(dir + "/" + program + ".log", elf.entry, trace, error)) return false;
  ksl_model::RefModel model(config);
  model.set_initial_memory(elf.memory);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  if (!model.predict(trace, prediction, error)) return false;
  model.predict_collector(plan, prediction);
  initial = elf.memory;
  return true;
}

// Memory image and ordered traffic of each core on its own manager pair, and the collector and MODE_STATUS
// against the model. Traffic is taken from from_cycle, the last release of rst_n.
void check_model(KslHarness& harness, const std::vector<ksl_model::FaultEvent>& plan, uint64_t from_cycle,
                 TestResult& part) {
  ksl_model::Config config = model_config(harness);
  const HarnessConfig& run = harness.config();
  struct Side {
    const char* label;
    std::string program;
    SystemModel* system;
  };
  std::vector<Side> sides = {{"m", run.program, &harness.system()}};
  if (harness.split_mode()) sides.push_back({"m1", run.program1, &harness.system1()});
  ksl_model::Prediction core0;
  for (size_t index = 0; index < sides.size(); index++) {
    ksl_model::Prediction prediction;
    ksl_model::MemoryImage initial;
    std::string error;
    if (!predict_program(run.program_dir, sides[index].program, config, index == 0 ? plan : std::vector<ksl_model::FaultEvent>{},
                         prediction, initial, error)) {
      part.failures.push_back(std::string("model of ") + sides[index].label + ": " + error);
      return;
    }
    ksl_model::Observation observation = ksl_model::observe_system(*sides[index].system, from_cycle);
    size_t writes = 0;
    for (const auto& access : observation.traffic) writes += access.write;
    for (const auto& check : {ksl_model::check_traffic(prediction, config, observation),
                              ksl_model::check_memory(prediction, initial, observation, writes)})
      for (const auto& text : check.failures) part.failures.push_back(std::string("model, ") + sides[index].label + ": " + text);
    for (const auto& note : prediction.notes) part.failures.push_back("model: " + note);
    if (index == 0) core0 = prediction;
  }

  ksl_model::Observation observation;
  ksl_model::CollectorReadback& registers = observation.registers;
  registers.mm_status = read_register(harness, ksl_reg::MM_STATUS, part);
  registers.rb_status = read_register(harness, ksl_reg::RB_STATUS, part);
  registers.occ_status = read_register(harness, ksl_reg::OCC_STATUS, part);
  registers.ff_source = read_register(harness, ksl_reg::FF_SOURCE, part);
  registers.ff_info = read_register(harness, ksl_reg::FF_INFO, part);
  registers.fault_status = read_register(harness, ksl_reg::FAULT_STATUS, part);
  registers.src_int = read_register(harness, ksl_reg::SRC_INT, part);
  registers.mode_status = read_register(harness, MODE_STATUS, part);
  registers.mode_read = true;
  registers.valid = true;
  observation.fail_safe = harness.fail_safe_history();
  observation.irq_fault = harness.irq_fault();
  observation.reset_request = harness.reset_request();
  observation.timing_bounded = false;
  for (const auto& text : ksl_model::check_collector(core0, observation).failures) part.failures.push_back("model: " + text);

  uint32_t build = read_register(harness, ksl_reg::BUILD, part);
  part.expect(build == config.build_value(), "BUILD reads " + hex(build) + ", the model gives " + hex(config.build_value()));
  uint32_t status = read_register(harness, ST_STATUS, part);
  part.expect(((status & ST_SPLIT_SKIPPED) != 0) == harness.split_mode(),
              "ST_STATUS bit 29 reads " + std::to_string((status >> 29) & 1u) + " in " +
                  (harness.split_mode() ? "split" : "lock") + " mode");
}

// ----------------------------------------------------------------------------
// Order rules of the split port, at m1_data
// ----------------------------------------------------------------------------
// Every request that leaves is checked against the accesses still unanswered in its first cycle: a normal
// read against overlapping writes and four reads, a normal write against overlapping reads and four writes,
// a device access against any. Requests must leave in program order, which is the order in which core 1
// first presented them (a store from the first of its AW and W).
struct OrderWatch {
  struct Access {
    bool write;
    uint32_t word;
    uint8_t bytes;
    bool device;
    uint64_t left;
    uint64_t answered = 0;   // cycle of the response handshake, 0 while unanswered
    uint8_t id;
    uint64_t accepted = 0;   // cycle in which core 1's port took the whole request
  };
  struct Presented {
    bool write;
    uint32_t address;        // a store's is known once its AW is shown
    bool address_known;
  };
  std::vector<Access> accesses;
  std::deque<Presented> presented;
  std::deque<uint64_t> loads_taken, stores_taken;   // acceptance cycles, oldest first
  std::vector<std::string> errors;
  uint64_t reads_while_write_held = 0;
  uint64_t writes_while_read_held = 0;
  ksl_model::Config windows;

  // core 1's port
  bool core_ar_last = false, core_aw_last = false, core_w_last = false;
  bool core_ar_done = false, core_aw_done = false, core_w_done = false;
  uint64_t aw_shown = 0, w_shown = 0, stores_shown = 0;
  uint64_t aw_count = 0, w_count = 0;

  // m1_data
  bool ar_last = false, aw_last = false, w_last = false;
  bool ar_done = false, aw_done = false, w_done = false;

  void error(const std::string& text) {
    if (errors.size() < 8) errors.push_back(text);
  }

  static uint8_t read_bytes(uint32_t address, uint8_t size) {
    if (size >= 2) return 0xF;
    return static_cast<uint8_t>(((1u << (1u << size)) - 1u) << (address & 3u));
  }

  void leave(Access access, uint64_t cycle) {
    int reads = 0, writes = 0;
    for (const Access& older : accesses) {
      if (older.answered && older.answered < cycle) continue;
      (older.write ? writes : reads)++;
      bool overlap = older.word == access.word && (older.bytes & access.bytes);
      std::string what = std::string(access.write ? "write" : "read") + " of " + hex(access.word) + " left in cycle " +
                         cycles(cycle) + " while an older " + (older.write ? "write" : "read") + " of " +
                         hex(older.word) + " (left in cycle " + cycles(older.left) + ") was unanswered";
      if (access.device) error("device " + what);
      else if (!older.device && overlap && older.write != access.write) error(what + " on the same bytes");
    }
    if (!access.device && !access.write && reads >= IN_FLIGHT)
      error("read of " + hex(access.word) + " left in cycle " + cycles(cycle) + " with four reads unanswered");
    if (!access.device && access.write && writes >= IN_FLIGHT)
      error("write of " + hex(access.word) + " left in cycle " + cycles(cycle) + " with four writes unanswered");

    std::string kind = access.write ? "write" : "read";
    if (presented.empty() || !presented.front().address_known) {
      error(kind + " of " + hex(access.word) + " left in cycle " + cycles(cycle) + " before core 1 presented it");
    } else {
      const Presented& first = presented.front();
      if (first.write != access.write || (first.address & ~3u) != access.word)
        error("m1_data request in cycle " + cycles(cycle) + " is a " + kind + " of " + hex(access.word) +
              ", program order wants a " + (first.write ? "write" : "read") + " of " + hex(first.address & ~3u));
      presented.pop_front();
    }
    std::deque<uint64_t>& taken = access.write ? stores_taken : loads_taken;
    if (taken.empty()) {
      error(kind + " of " + hex(access.word) + " left in cycle " + cycles(cycle) + " before core 1's port took it");
    } else {
      access.accepted = taken.front();
      taken.pop_front();
    }
    access.left = cycle;
    accesses.push_back(access);
  }

  void answer(bool write, uint8_t id, uint64_t cycle) {
    // m1 writes carry AWID 0 and are answered in order. Reads are answered per ID in order.
    for (Access& access : accesses)
      if (!access.answered && access.write == write && (write || access.id == id)) {
        access.answered = cycle;
        return;
      }
    error(std::string("m1_data ") + (write ? "write response" : "read data") + " in cycle " + cycles(cycle) +
          " with nothing outstanding");
  }

  void watch_core(const CoreOutputs& out, const CoreInputs& in, uint64_t cycle) {
    if (!in.rst_n) {
      core_ar_last = core_aw_last = core_w_last = false;
      return;
    }
    bool ar_first = out.arvalid && (!core_ar_last || core_ar_done);
    bool aw_first = out.awvalid && (!core_aw_last || core_aw_done);
    bool w_first = out.wvalid && (!core_w_last || core_w_done);
    // A store and a load first shown together, which the contract excludes, are ordered store first
    if (aw_first) aw_shown++;
    if (w_first) w_shown++;
    while (std::max(aw_shown, w_shown) > stores_shown) {
      stores_shown++;
      presented.push_back({true, 0, false});
    }
    if (ar_first) presented.push_back({false, out.araddr, true});
    if (aw_first) {
      // The AW shown now belongs to the oldest store without one
      for (Presented& entry : presented)
        if (entry.write && !entry.address_known) {
          entry.address = out.awaddr;
          entry.address_known = true;
          break;
        }
    }
    if (out.arvalid && in.arready) loads_taken.push_back(cycle);
    aw_count += out.awvalid && in.awready;
    w_count += out.wvalid && in.wready;
    while (std::min(aw_count, w_count) > 0) {
      stores_taken.push_back(cycle);
      aw_count--;
      w_count--;
    }
    core_ar_done = out.arvalid && in.arready;
    core_aw_done = out.awvalid && in.awready;
    core_w_done = out.wvalid && in.wready;
    core_ar_last = out.arvalid;
    core_aw_last = out.awvalid;
    core_w_last = out.wvalid;
  }

  void sample(KslHarness& h, const CoreInputs* in) {
    if (!h.split_mode()) return;
    Vksl_dual_top* top = h.dut();
    const SystemOutputs& sys = h.system1().outputs();
    uint64_t cycle = h.cycle();
    watch_core(h.driven(1), in[1], cycle);

    // m1 requests, in their first cycle
    bool ar = top->m1_data_arvalid, aw = top->m1_data_awvalid, w = top->m1_data_wvalid;
    if (ar && (!ar_last || ar_done)) {
      uint32_t address = top->m1_data_araddr;
      Access access{false, address & ~3u, read_bytes(address, top->m1_data_arsize), !windows.is_normal(address), 0, 0,
                    static_cast<uint8_t>(top->m1_data_arid)};
      leave(access, cycle);
    }
    bool aw_first = aw && (!aw_last || aw_done), w_first = w && (!w_last || w_done);
    if (aw_first != w_first) error("m1_data AWVALID and WVALID did not rise together in cycle " + cycles(cycle));
    if (aw_first) {
      uint32_t address = top->m1_data_awaddr;
      leave({true, address & ~3u, static_cast<uint8_t>(top->m1_data_wstrb), !windows.is_normal(address), 0, 0, 0}, cycle);
    }
    ar_done = ar && sys.data_arready;
    aw_done = aw && sys.awready;
    w_done = w && sys.wready;
    ar_last = ar;
    aw_last = aw;
    w_last = w;

    // responses
    bool write_held = false, read_held = false;
    for (const Access& access : accesses)
      if (!access.answered) (access.write ? write_held : read_held) = true;
    if (sys.data_r.valid && top->m1_data_rready && sys.data_r.last) {
      if (write_held) reads_while_write_held++;
      answer(false, sys.data_r.id, cycle);
    }
    if (sys.bvalid && top->m1_data_bready) {
      if (read_held) writes_while_read_held++;
      answer(true, 0, cycle);
    }
  }

  void restart() {
    ksl_model::Config kept = windows;
    *this = OrderWatch();
    windows = kept;
  }

  const Access* find(bool write, uint32_t word, int occurrence) const {
    for (const Access& access : accesses)
      if (access.write == write && access.word == word && occurrence-- == 0) return &access;
    return nullptr;
  }
};

// ----------------------------------------------------------------------------
// Runner
// ----------------------------------------------------------------------------
struct SplitScenario {
  SplitScenario(std::string name, HarnessConfig settings) : label(std::move(name)), config(std::move(settings)) {}

  std::string label;
  HarnessConfig config;
  std::function<void(KslHarness&)> prepare;
  std::function<void(KslHarness&, TestResult&)> verify;
  std::shared_ptr<std::vector<ksl_model::FaultEvent>> plan = std::make_shared<std::vector<ksl_model::FaultEvent>>();
};

struct RunState {
  OrderWatch order;
};

void run_split(const std::string& dir, TestResult& result, SplitScenario scenario,
               std::shared_ptr<RunState> state = std::make_shared<RunState>()) {
  scenario.config.program_dir = dir;
  KslHarness harness(scenario.config);
  TestResult part;
  part.name = result.name + (scenario.label.empty() ? "" : "/" + scenario.label);
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  probe_events().clear();
  state->order.windows = model_config(harness);
  harness.reset();
  if (scenario.prepare) scenario.prepare(harness);
  auto user_inputs = harness.on_inputs;
  harness.on_inputs = [state, user_inputs](KslHarness& h, const CoreInputs* in) {
    if (h.reset_release_cycle() && h.cycle() == h.reset_release_cycle()) state->order.restart();
    state->order.sample(h, in);
    if (user_inputs) user_inputs(h, in);
  };
  uint64_t ran = harness.run();
  harness.on_inputs = user_inputs;
  harness.check_run(part);
  for (const auto& text : state->order.errors) part.failures.push_back("split port order: " + text);
  part.expect(harness.mismatches().empty() || !harness.split_mode(), "mismatch event in split mode");
  check_model(harness, *scenario.plan, harness.reset_release_cycle(), part);
  if (scenario.verify) scenario.verify(harness, part);
  std::printf("NOTE %s: %s mode, %llu cycles, %llu and %llu records, %zu m1_data accesses\n", part.name.c_str(),
              harness.split_mode() ? "split" : "lock", static_cast<unsigned long long>(ran),
              static_cast<unsigned long long>(harness.core(0).retired()),
              static_cast<unsigned long long>(harness.core(1).retired()), state->order.accesses.size());
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// MODE_STATUS read mid-run, from the capture of queued reads
void expect_mode_reads(KslHarness& harness, TestResult& part, bool split, size_t at_least) {
  size_t reads = 0;
  for (const auto& read : harness.captured_reads()) {
    if (read.data == ksl_reg::ID_VALUE) continue;
    reads++;
    part.expect(!read.slverr && (read.data & 3u) == (split ? 3u : 2u),
                "MODE_STATUS set up in cycle " + cycles(read.setup_cycle) + " read " + hex(read.data));
  }
  part.expect(reads >= at_least, "only " + std::to_string(reads) + " MODE_STATUS reads during the run");
}

// ----------------------------------------------------------------------------
// Mode after reset
// ----------------------------------------------------------------------------
void split_mode_after_reset(const std::string& dir, TestResult& result) {
  {
    SplitScenario scenario{"lock", split_config(dir, "ldst", CORE1_PROGRAM, 81, false)};
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      part.expect(harness.system1().data_log.empty() && harness.system1().fetch_outside.empty(),
                  "m1 took requests in lock mode");
    };
    run_split(dir, result, scenario);
  }
  const struct {
    const char* label;
    const char* program;
    uint32_t seed;
    int latency;
  } cases[] = {{"split_ldst", "ldst", 82, 8}, {"split_trap", "trap", 83, 24}};
  for (const auto& item : cases) {
    SplitScenario scenario{item.label, split_config(dir, item.program, CORE1_PROGRAM, item.seed, true)};
    scenario.config.system.read_max = scenario.config.system.write_max = item.latency;
    scenario.config.system1.read_max = scenario.config.system1.write_max = 32 - item.latency;
    scenario.verify = [](KslHarness& harness, TestResult& part) {
      part.expect(harness.core(1).finished() || harness.system1().tohost_cycle != 0, "core 1's program did not end");
      part.expect(!harness.system1().data_log.empty(), "no request reached m1_data");
      part.expect(harness.rollbacks().empty(), "rollback in split mode");
      size_t device = harness.system1().device_log.size();
      part.expect(device > 0, "core 1 made no device access on m1");
    };
    run_split(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// Strap
// ----------------------------------------------------------------------------
void split_strap_mid_traffic(const std::string& dir, TestResult& result) {
  for (bool split : {true, false}) {
    SplitScenario scenario{split ? "split" : "lock", split_config(dir, "ldst", CORE1_PROGRAM, split ? 84 : 85, split)};
    scenario.config.system.read_max = scenario.config.system1.read_max = 16;
    scenario.prepare = [split](KslHarness& harness) {
      // The strap toggles every 37 cycles from cycle 200 to 1200, and MODE_STATUS is read every 100 cycles
      harness.on_cycle = [split](KslHarness& h) {
        uint64_t cycle = h.cycle();
        if (cycle >= 200 && cycle < 1200 && cycle % 37 == 0) h.set_split_strap(!h.split_strap());
        if (cycle == 1200) h.set_split_strap(!split);
        if (cycle >= 100 && cycle <= 1200 && cycle % 100 == 0) h.queue_read(MODE_STATUS);
      };
    };
    scenario.verify = [split](KslHarness& harness, TestResult& part) {
      expect_mode_reads(harness, part, split, 5);
      part.expect(harness.split_mode() == split, "the harness saw the strap sampled out of reset");
      if (split) part.expect(!harness.system1().data_log.empty(), "no request reached m1_data");
    };
    run_split(dir, result, scenario);
  }
}

void split_strap_across_reset(const std::string& dir, TestResult& result) {
  for (bool to_split : {true, false}) {
    SplitScenario scenario{to_split ? "lock_to_split" : "split_to_lock",
                           split_config(dir, "ldst", CORE1_PROGRAM, to_split ? 86 : 87, !to_split)};
    scenario.config.system.read_min = scenario.config.system1.read_min = 8;
    scenario.config.system.read_max = scenario.config.system1.read_max = 32;
    scenario.config.system.write_max = scenario.config.system1.write_max = 32;
    const uint64_t at = 600;
    scenario.prepare = [to_split, at](KslHarness& harness) {
      harness.schedule_reset(at, 3);
      harness.on_cycle = [to_split, at](KslHarness& h) {
        if (h.cycle() == at - 5) h.set_split_strap(to_split);
        if (h.cycle() == at + 60) h.queue_read(MODE_STATUS);
      };
    };
    scenario.verify = [to_split, at](KslHarness& harness, TestResult& part) {
      part.expect(harness.reset_release_cycle() == at + 3, "rst_n pulse not applied");
      part.expect(harness.split_mode() == to_split, "mode after the reset is not the new strap");
      for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
      expect_mode_reads(harness, part, to_split, 1);
      bool owed = false;
      for (const auto& access : harness.system().data_log)
        if (access.cycle < at) owed = true;
      part.expect(owed, "no system traffic before the reset, so the reset was not in mid-traffic");
      if (!to_split) {
        size_t after = 0;
        for (const auto& access : harness.system1().data_log) after += access.cycle >= at;
        part.expect(after == 0, "m1_data took requests after the reset into lock mode");
      }
    };
    run_split(dir, result, scenario);
  }
}

// ----------------------------------------------------------------------------
// rst_n in split mode, with an access on every port in the first cycle after it
// ----------------------------------------------------------------------------
constexpr uint32_t PROBE_OFFSET = 0x40;   // word of each program's image read by the probe
constexpr uint8_t PROBE_FETCH_ID = 2, PROBE_DATA_ID = 1, PROBE_WRITE_ID = 3;
constexpr int PROBE_BEATS = 4;

struct PortProbe {
  bool read = true;
  uint64_t from[2] = {0, 0};
  bool data_pending[2] = {true, true}, fetch_pending[2] = {true, true};
  uint64_t data_taken[2] = {0, 0}, fetch_taken[2] = {0, 0};
  std::vector<ResponseBeat> fetch[2], data[2], response[2];
  uint64_t m1_fetch = 0, m1_data = 0;   // first cycle of each request on m1
};

void present_probe(PortProbe& probe, int core, CoreOutputs& out) {
  clear_requests(out);
  uint32_t probe_address = ksl::RAM_BASE + PROBE_OFFSET;
  if (probe.fetch_pending[core]) request_fetch(out, PROBE_FETCH_ID, ksl::RESET_PC, PROBE_BEATS);
  if (!probe.data_pending[core]) return;
  if (probe.read) {
    request_read(out, PROBE_DATA_ID, probe_address);
  } else {
    request_write_address(out, PROBE_WRITE_ID, probe_address + 0x3000);
    request_write_data(out, 0x5917D00Du + static_cast<uint32_t>(core));
  }
}

void split_reset_mid_traffic(const std::string& dir, TestResult& result) {
  for (bool read : {true, false}) {
    HarnessConfig config = split_config(dir, "ldst", CORE1_PROGRAM, read ? 88 : 89, true);
    config.system.read_min = config.system1.read_min = 4;
    config.system.read_max = config.system1.read_max = 32;
    config.system.write_max = config.system1.write_max = 32;
    const uint64_t at = 700;
    config.watchdog = at + 600;
    KslHarness harness(config);
    TestResult part;
    part.name = result.name + (read ? "/read" : "/store");
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }
    auto probe = std::make_shared<PortProbe>();
    probe->read = read;
    auto owed = std::make_shared<int>(-1);
    auto apb_done = std::make_shared<uint64_t>(0);
    harness.reset();
    harness.check_parked_ports(true);
    harness.schedule_reset(at, 3);
    harness.drive_override = [probe, owed, at](KslHarness& h, int core, CoreOutputs& out) {
      // Counted in the last cycle before rst_n falls, because the system side drops its transactions with it
      if (*owed < 0 && h.cycle() == at - 1) *owed = h.system().outstanding() + h.system1().outstanding();
      uint64_t release = h.reset_release_cycle();
      if (!release) return;
      h.park_cores(true);
      if (!probe->from[core]) probe->from[core] = release + 1 + 2u * static_cast<uint64_t>(core);
      if (h.cycle() < probe->from[core]) {
        clear_requests(out);
        return;
      }
      present_probe(*probe, core, out);
    };
    harness.on_inputs = [probe, apb_done](KslHarness& h, const CoreInputs* in) {
      uint64_t release = h.reset_release_cycle();
      if (!release) return;
      Vksl_dual_top* top = h.dut();
      if (!*apb_done && top->s_apb_psel && top->s_apb_penable && top->s_apb_pready) *apb_done = h.cycle();
      if (!probe->m1_fetch && top->m1_instr_arvalid) probe->m1_fetch = h.cycle();
      if (!probe->m1_data && (probe->read ? top->m1_data_arvalid : top->m1_data_awvalid && top->m1_data_wvalid))
        probe->m1_data = h.cycle();
      for (int core = 0; core < 2; core++) {
        if (!probe->from[core] || h.cycle() < probe->from[core]) continue;
        const CoreOutputs& out = h.driven(core);
        bool data_ready = probe->read ? in[core].arready : in[core].awready && in[core].wready;
        if (probe->data_pending[core] && (out.arvalid || out.awvalid) && data_ready) {
          probe->data_pending[core] = false;
          probe->data_taken[core] = h.cycle();
        }
        if (probe->fetch_pending[core] && out.iarvalid && in[core].iarready) {
          probe->fetch_pending[core] = false;
          probe->fetch_taken[core] = h.cycle();
        }
        if (in[core].rvalid) probe->data[core].push_back({h.cycle(), in[core].rid, in[core].rresp, in[core].rdata, in[core].rlast});
        if (in[core].irvalid)
          probe->fetch[core].push_back({h.cycle(), in[core].irid, in[core].irresp, in[core].irdata, in[core].irlast});
        if (in[core].bvalid) probe->response[core].push_back({h.cycle(), in[core].bid, in[core].bresp, 0, true});
      }
    };
    harness.run();
    harness.drive_override = nullptr;
    harness.on_inputs = nullptr;
    harness.check_run(part, false);

    uint64_t release = harness.reset_release_cycle();
    part.expect(release == at + 3, "rst_n rose in cycle " + cycles(release));
    part.expect(*owed > 0, "no system transaction was outstanding when rst_n fell, so the reset was not in mid-traffic");
    part.expect(harness.split_mode(), "the strap was not sampled high in reset");
    const auto& reads = harness.captured_reads();
    part.expect(!reads.empty() && reads[0].setup_cycle == release && reads[0].data == ksl_reg::ID_VALUE,
                "APB read of ID not set up in the first cycle with rst_n high");
    part.expect(*apb_done == release + 1, "APB read set up in cycle 0 completed in cycle " +
                                              cycles(*apb_done > release ? *apb_done - release : 0) + " (rule: 1)");
    for (int core = 0; core < 2; core++) {
      std::string name = "core " + std::to_string(core) + " ";
      const std::vector<uint8_t>& image = core ? harness.trace1().image : harness.trace().image;
      std::printf("NOTE %s: %spresented from cycle %llu, data taken in %llu, fetch taken in %llu\n", part.name.c_str(),
                  name.c_str(), static_cast<unsigned long long>(probe->from[core]),
                  static_cast<unsigned long long>(probe->data_taken[core]),
                  static_cast<unsigned long long>(probe->fetch_taken[core]));
      part.expect(probe->data_taken[core] == probe->from[core],
                  name + "data request presented in cycle " + cycles(probe->from[core]) + " taken in cycle " +
                      cycles(probe->data_taken[core]) + " (rule: the cycle it is presented)");
      part.expect(probe->fetch_taken[core] == probe->from[core],
                  name + "fetch presented in cycle " + cycles(probe->from[core]) + " taken in cycle " +
                      cycles(probe->fetch_taken[core]) + " (rule: the cycle it is presented)");
      if (read)
        expect_read_answer(part, name, probe->data[core], PROBE_DATA_ID,
                           ksl::read_image_word(image, ksl::RAM_BASE + PROBE_OFFSET));
      else
        part.expect(probe->response[core].size() == 1 && probe->response[core][0].id == PROBE_WRITE_ID &&
                        probe->response[core][0].resp == 0,
                    name + "store not answered once with OKAY and its ID (" +
                        std::to_string(probe->response[core].size()) + " responses)");
      expect_fetch_answer(part, name, probe->fetch[core], PROBE_FETCH_ID, PROBE_BEATS, image);
    }
    // Core 1's requests leave on m1 one cycle after its port takes them (Split port latency table)
    part.expect(probe->m1_fetch == probe->fetch_taken[1] + 1,
                "core 1's fetch taken in cycle " + cycles(probe->fetch_taken[1]) + " reached m1_instr in cycle " +
                    cycles(probe->m1_fetch) + " (rule: one cycle later)");
    part.expect(probe->m1_data == probe->data_taken[1] + 1,
                "core 1's data request taken in cycle " + cycles(probe->data_taken[1]) + " reached m1_data in cycle " +
                    cycles(probe->m1_data) + " (rule: one cycle later)");
    // Core 1's store leaves unchecked and needs no retire record, unlike core 0's
    if (!read) {
      uint32_t offset = PROBE_OFFSET + 0x3000;
      const std::vector<uint8_t>& ram = harness.system1().ram;
      uint32_t seen = ram[offset] | (ram[offset + 1] << 8) | (ram[offset + 2] << 16) | (uint32_t(ram[offset + 3]) << 24);
      part.expect(seen == 0x5917D00Eu, "core 1's store reached its memory as " + hex(seen));
    }
    uint32_t mode = read_register(harness, MODE_STATUS, part);
    part.expect((mode & 3u) == 3u, "MODE_STATUS reads " + hex(mode) + " after the reset with the strap high");
    for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Split port responses toward core 1 in its reset
// ----------------------------------------------------------------------------
// A reference run finds the cycle in which the split port first shows core 1
// a write response, read beat or fetch beat that it took from m1 in the cycle
// before. The probe run repeats it with rst_n low in that earlier cycle, so
// the beat falls in the first cycle of core 1's reset. In the held cases core
// 1 holds its data RREADY and BREADY low from its next store or load, and
// rst_n is low in the cycle after the response is first shown.
constexpr uint64_t RESPONSE_SEARCH_FROM = 300;
constexpr int RESPONSE_RESET_LENGTH = 3;

struct ResponseCase {
  const char* label;
  int channel;
  bool held;
  uint32_t seed;
};

HarnessConfig response_config(const std::string& dir, uint32_t seed) {
  HarnessConfig config = split_config(dir, "stream", CORE1_PROGRAM, seed, true);
  config.core.data_depth = 4;
  config.core.ready_percent = 100;
  for (SystemConfig* system : {&config.system, &config.system1}) {
    system->read_min = system->write_min = 1;
    system->read_max = system->write_max = 2;
    system->ready_percent = system->valid_percent = 100;
  }
  return config;
}

struct ResponseRun {
  ksl_reset::Recording recording;
  uint64_t hold_from = 0, target = 0;
};

// The reference run stops once it has found its target, the probe run goes to the end of both programs
void run_response(KslHarness& harness, ResponseRun& run, const ResponseCase& item, bool reference, uint64_t reset_at) {
  ResponseRun* state = &run;
  ResponseCase shape = item;
  harness.on_inputs = [state, shape, reference](KslHarness& h, const CoreInputs* in) {
    state->recording.sample(h, in);
    uint64_t cycle = h.cycle();
    const ksl_reset::CoreSample& now = state->recording.core(cycle, 1);
    if (shape.held && !state->hold_from && cycle > RESPONSE_SEARCH_FROM &&
        (shape.channel == ksl_reset::DATA_B ? now.aw_taken && now.w_taken : now.ar_taken)) {
      h.core(1).hold_response_readies = true;
      state->hold_from = cycle + 1;
    }
    if (!reference || state->target || cycle < RESPONSE_SEARCH_FROM) return;
    if (shape.held && (!state->hold_from || cycle < state->hold_from)) return;
    if (!state->recording.new_beat(cycle, 1, shape.channel)) return;
    if (shape.held && now.channel[shape.channel].ready) return;
    state->target = cycle;
  };
  if (reference) {
    while (!run.target && harness.cycle() < 8000) harness.step();
    harness.step(4);
  } else {
    harness.schedule_reset(reset_at, RESPONSE_RESET_LENGTH);
    // Memory and devices restart with the system, so that both programs run again from their start
    harness.on_cycle = [reset_at](KslHarness& h) {
      if (h.cycle() == reset_at + 1) h.reload_memory();
    };
    harness.run();
  }
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
}

void split_reset_response(const std::string& dir, TestResult& result) {
  const ResponseCase cases[] = {{"write_response", ksl_reset::DATA_B, false, 91},
                                {"read_beat", ksl_reset::DATA_R, false, 92},
                                {"fetch_beat", ksl_reset::INSTR_R, false, 93},
                                {"held_write_response", ksl_reset::DATA_B, true, 94},
                                {"held_read_beat", ksl_reset::DATA_R, true, 95}};
  for (const auto& item : cases) {
    TestResult part;
    part.name = result.name + "/" + item.label;
    ResponseRun reference, probe;
    {
      KslHarness harness(response_config(dir, item.seed));
      if (!harness.loaded()) {
        result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
        continue;
      }
      harness.reset();
      run_response(harness, reference, item, true, 0);
    }
    if (!reference.target) {
      result.failures.push_back(part.name + ": the reference run showed core 1 no such beat by cycle 8000");
      continue;
    }
    uint64_t first = reference.target + (item.held ? 2 : 0);
    uint64_t reset_at = first - 1;

    KslHarness harness(response_config(dir, item.seed));
    harness.reset();
    run_response(harness, probe, item, false, reset_at);
    harness.check_run(part);
    const ksl_reset::Recording& run = probe.recording;

    // Timing reached
    part.expect(harness.split_mode(), "the strap was not sampled high in reset");
    part.expect(run.reset_fall(1, reset_at) == first, "core 1's reset began in cycle " +
                                                          cycles(run.reset_fall(1, reset_at)) + ", the probe places it in " +
                                                          cycles(first));
    uint64_t differs = run.first_difference(reference.recording, first);
    part.expect(differs == first, "the core ports left the reference run's values in cycle " + cycles(differs) +
                                      ", before cycle " + cycles(first));
    if (item.held) {
      const ksl_reset::Beat& beat = run.core(first - 1, 1).channel[item.channel];
      part.expect(beat.valid && !beat.ready, std::string("core 1 was not waiting on a ") +
                                                 ksl_reset::CHANNEL_NAMES[item.channel] + " response in cycle " +
                                                 cycles(first - 1) + " (" + beat.text(item.channel) + ")");
    } else {
      const ksl_reset::Sample& before = reference.recording.at(first - 1);
      bool taken = item.channel == ksl_reset::DATA_B ? before.split_write_answered
                   : item.channel == ksl_reset::DATA_R ? before.split_read_taken
                                                       : before.split_fetch_taken;
      part.expect(taken, std::string("the reference run took no m1 ") + ksl_reset::CHANNEL_NAMES[item.channel] +
                             " beat in cycle " + cycles(first - 1) + ", so the beat of cycle " + cycles(first) +
                             " did not come through the split port");
    }

    // The rule, and the block back in split mode with a clean collector
    for (int core = 0; core < 2; core++) ksl_reset::check_reset_rule(run, core, part);
    for (const auto& text : harness.reset_errors()) part.failures.push_back(text);
    uint32_t mode = read_register(harness, MODE_STATUS, part);
    part.expect((mode & 3u) == 3u, "MODE_STATUS reads " + hex(mode) + " after the reset with the strap high");
    uint32_t sources = read_register(harness, ksl_reg::SRC_INT, part);
    uint32_t first_fault = read_register(harness, ksl_reg::FF_SOURCE, part);
    part.expect(sources == 0 && first_fault == 0, "SRC_INT " + hex(sources) + " and FF_SOURCE " + hex(first_fault) +
                                                      " after the reset, expected 0 and 0");
    const ksl_reset::CoreSample& shown = run.core(first, 1);
    std::printf("NOTE %s: target %llu, core 1 reset from %llu, core 1 in %llu: instr_r %d, data_r %d, data_b %d\n",
                part.name.c_str(), static_cast<unsigned long long>(reference.target),
                static_cast<unsigned long long>(run.reset_fall(1, reset_at)), static_cast<unsigned long long>(first),
                shown.channel[ksl_reset::INSTR_R].valid, shown.channel[ksl_reset::DATA_R].valid,
                shown.channel[ksl_reset::DATA_B].valid);
    for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Split port order against a system that answers out of order across channels
// ----------------------------------------------------------------------------
enum class OrderCase { STORE_LOAD, LOAD_STORE, STORE_STORE, DEVICE };

void split_order(const std::string& dir, TestResult& result, OrderCase which) {
  SplitScenario scenario{"", split_config(dir, "arith", ORDER_PROGRAM, 90 + static_cast<uint32_t>(which), true)};
  SystemConfig& system = scenario.config.system1;
  system.valid_percent = 100;
  system.reorder = true;
  LatencyRule device;
  device.range = {ksl_dev::BASE, ksl_dev::BASE + ksl_dev::SIZE};
  switch (which) {
    case OrderCase::STORE_LOAD:    // writes and their responses held, reads answered at once
      system.read_min = system.read_max = 1;
      system.write_min = system.write_max = 24;
      system.write_ready_percent = 25;
      break;
    case OrderCase::LOAD_STORE:    // reads held, writes taken and answered at once
      system.read_min = system.read_max = 24;
      system.write_min = system.write_max = 1;
      system.ready_percent = 100;
      break;
    case OrderCase::STORE_STORE:   // writes of random latency, AWREADY often low
      system.write_min = 1;
      system.write_max = 24;
      system.write_ready_percent = 40;
      break;
    case OrderCase::DEVICE:        // device writes held, device reads answered at once
      device.read_min = device.read_max = 1;
      device.write_min = device.write_max = 24;
      system.latency_rules = {device};
      system.read_min = system.read_max = 1;
      break;
  }
  // Both stand-ins issue up to four data requests ahead of retirement, so the younger access of a pair reaches
  // core 1's port while the older one is still unanswered
  scenario.config.core.data_depth = IN_FLIGHT;
  scenario.config.core.lookahead = 4;
  scenario.config.core.buffer_words = 8;
  auto state = std::make_shared<RunState>();
  scenario.verify = [state, which](KslHarness& harness, TestResult& part) {
    const OrderWatch& order = state->order;
    uint32_t words = harness.trace1().symbol("words");
    uint32_t scratch = ksl_dev::BASE + ksl_dev::SCRATCH;
    int checked = 0, held = 0;
    for (int pass = 0; pass < 8; pass++) {
      uint32_t base = words + 16u * static_cast<uint32_t>(pass);
      std::string at = " (pass " + std::to_string(pass) + ")";
      const OrderWatch::Access* older = nullptr;
      const OrderWatch::Access* younger = nullptr;
      const char* rule = "";
      switch (which) {
        case OrderCase::STORE_LOAD:
          older = order.find(true, base, 0);
          younger = order.find(false, base, 0);
          rule = "a load leaves after the write response of the store before it";
          break;
        case OrderCase::LOAD_STORE:
          older = order.find(false, base + 4, 0);
          younger = order.find(true, base + 4, 0);
          rule = "a store leaves after the answer of the load before it";
          break;
        case OrderCase::STORE_STORE:
          older = order.find(true, base + 8, 0);
          younger = order.find(true, base + 8, 1);
          rule = "two stores to one address leave in program order";
          break;
        case OrderCase::DEVICE:
          older = order.find(true, scratch, pass);
          younger = order.find(false, scratch, pass);
          rule = "a device read leaves after the response of the device write before it";
          break;
      }
      if (!older || !younger) continue;
      checked++;
      // The pair is a case only when the younger access reached core 1's port before the older was answered
      if (older->answered == 0 || younger->accepted <= older->answered) held++;
      bool kept = which == OrderCase::STORE_STORE ? older->left < younger->left
                                                   : older->answered && younger->left > older->answered;
      part.expect(kept, "older access left in cycle " + cycles(older->left) + " and was answered in " +
                            cycles(older->answered) + ", the younger was taken from core 1 in " +
                            cycles(younger->accepted) + " and left in " + cycles(younger->left) + at + " (rule: " +
                            rule + ")");
    }
    part.expect(checked == 8, "found " + std::to_string(checked) + " of the 8 pairs on m1_data");
    part.expect(held > 0, "in no pair did the younger access reach core 1's port before the older one was answered, "
                          "so the order case was not exercised");
    std::printf("NOTE %s: %d of %d pairs with the younger access taken from core 1 before the older was answered, "
                "%llu reads answered while a write was held, %llu writes answered while a read was held\n",
                part.name.c_str(), held, checked, static_cast<unsigned long long>(order.reads_while_write_held),
                static_cast<unsigned long long>(order.writes_while_read_held));

    // The two stores of a pass reach memory in program order
    if (which == OrderCase::STORE_STORE) {
      for (uint32_t pass = 0; pass < 8; pass++) {
        uint32_t word = words + 16u * pass + 8;
        std::vector<uint32_t> strobes;
        for (const auto& access : harness.system1().data_log)
          if (access.write && (access.addr & ~3u) == word) strobes.push_back(access.strb);
        part.expect(strobes.size() == 2 && strobes[0] == 0xF && strobes[1] == 0x2,
                    "stores to " + hex(word) + " reached memory out of program order");
      }
    }
  };
  run_split(dir, result, scenario, state);
}

void split_order_store_load(const std::string& dir, TestResult& result) { split_order(dir, result, OrderCase::STORE_LOAD); }
void split_order_load_store(const std::string& dir, TestResult& result) { split_order(dir, result, OrderCase::LOAD_STORE); }
void split_order_store_store(const std::string& dir, TestResult& result) { split_order(dir, result, OrderCase::STORE_STORE); }
void split_order_device(const std::string& dir, TestResult& result) { split_order(dir, result, OrderCase::DEVICE); }

// ----------------------------------------------------------------------------
// Rate and latency of core 1's path
// ----------------------------------------------------------------------------
constexpr uint32_t RATE_DATA = ksl::RAM_BASE + 0xC000;
constexpr uint32_t RATE_CODE = ksl::RAM_BASE + 0x2000;

// First cycles of successive transfers on one channel, and the handshakes
struct Channel {
  std::vector<uint64_t> shown, taken;
  bool last_valid = false, last_taken = false;
  uint64_t refused = 0;
  void clock(bool valid, bool ready, uint64_t cycle) {
    if (valid && (!last_valid || last_taken)) shown.push_back(cycle);
    if (valid && ready) taken.push_back(cycle);
    if (valid && !ready) refused++;
    last_valid = valid;
    last_taken = valid && ready;
  }
  int longest_run() const {
    int best = 0, run = 0;
    for (size_t index = 0; index < taken.size(); index++) {
      run = index && taken[index] == taken[index - 1] + 1 ? run + 1 : 1;
      best = std::max(best, run);
    }
    return best;
  }
};

struct RateWatch {
  Channel fetch, fetch_beat, load, store_aw, store_w, data_beat, response;      // core 1's port
  Channel m1_fetch, m1_fetch_beat, m1_load, m1_store, m1_data_beat, m1_response;   // m1
  std::vector<uint64_t> store_complete;
  int halves = 0;
};

void rate_sample(KslHarness& h, const CoreInputs* in, RateWatch& watch) {
  if (!in[1].rst_n) return;
  uint64_t cycle = h.cycle();
  const CoreOutputs& out = h.driven(1);
  Vksl_dual_top* top = h.dut();
  const SystemOutputs& sys = h.system1().outputs();
  watch.fetch.clock(out.iarvalid, in[1].iarready, cycle);
  watch.fetch_beat.clock(in[1].irvalid, out.irready, cycle);
  watch.load.clock(out.arvalid, in[1].arready, cycle);
  watch.store_aw.clock(out.awvalid, in[1].awready, cycle);
  watch.store_w.clock(out.wvalid, in[1].wready, cycle);
  watch.data_beat.clock(in[1].rvalid, out.rready, cycle);
  watch.response.clock(in[1].bvalid, out.bready, cycle);
  watch.halves += (out.awvalid && in[1].awready) + (out.wvalid && in[1].wready);
  if (watch.halves >= 2) {
    watch.store_complete.push_back(cycle);
    watch.halves -= 2;
  }
  watch.m1_fetch.clock(top->m1_instr_arvalid, sys.instr_arready, cycle);
  watch.m1_fetch_beat.clock(sys.instr_r.valid, top->m1_instr_rready, cycle);
  watch.m1_load.clock(top->m1_data_arvalid, sys.data_arready, cycle);
  watch.m1_store.clock(top->m1_data_awvalid && top->m1_data_wvalid, sys.awready && sys.wready, cycle);
  watch.m1_data_beat.clock(sys.data_r.valid, top->m1_data_rready, cycle);
  watch.m1_response.clock(sys.bvalid, top->m1_data_bready, cycle);
}

// Each transfer of "to" must come exactly one cycle after the same transfer of "from". Transfers in the last
// cycles of the run may not have reached the other side yet.
void expect_latency(TestResult& part, const char* path, const std::vector<uint64_t>& from, const std::vector<uint64_t>& to,
                    uint64_t until) {
  size_t sent = 0;
  while (sent < from.size() && from[sent] < until) sent++;
  size_t count = std::min(sent, to.size());
  int lowest = 1 << 30, highest = -1, wrong = 0;
  for (size_t index = 0; index < count; index++) {
    int latency = static_cast<int>(to[index]) - static_cast<int>(from[index]);
    lowest = std::min(lowest, latency);
    highest = std::max(highest, latency);
    if (latency != 1 && wrong++ < 2)
      part.failures.push_back(std::string(path) + ": transfer " + std::to_string(index) + " in cycle " + cycles(from[index]) +
                              " seen in cycle " + cycles(to[index]) + " (rule: one cycle later)");
  }
  part.expect(count > 0 && to.size() >= sent, std::string(path) + ": " + std::to_string(sent) + " transfers in, " +
                                                  std::to_string(to.size()) + " out");
  std::printf("MEASURE split_rate_core1 %s latency %d to %d cycles over %zu transfers (target 1)\n", path,
              count ? lowest : -1, highest, count);
}

std::vector<TrafficOp> rate_script() {
  std::vector<TrafficOp> script;
  auto load = [](uint32_t offset) {
    TrafficOp op;
    op.kind = TrafficOp::LOAD;
    op.address = RATE_DATA + offset;
    return op;
  };
  auto store = [](uint32_t offset, uint32_t data) {
    TrafficOp op;
    op.kind = TrafficOp::STORE;
    op.address = RATE_DATA + offset;
    op.data = data;
    return op;
  };
  for (uint32_t index = 0; index < 32; index++) script.push_back(load(4 * index));
  for (uint32_t index = 0; index < 32; index++) script.push_back(store(0x800 + 4 * index, 0x3A7E0000u + index));
  for (uint32_t index = 0; index < 32; index++)
    script.push_back(index % 2 ? store(0xA00 + 4 * index, index) : load(0x100 + 4 * index));
  return script;
}

void split_rate_core1(const std::string& dir, TestResult& result) {
  HarnessConfig config = split_config(dir, "ldst", CORE1_PROGRAM, 95, true);
  config.park_cores = true;
  config.watchdog = 20000;
  for (SystemConfig* system : {&config.system, &config.system1}) {
    system->read_min = system->read_max = 1;
    system->write_min = system->write_max = 1;
    system->ready_percent = 100;
    system->valid_percent = 100;
    system->reorder = false;
  }
  KslHarness harness(config);
  TestResult part;
  part.name = result.name;
  if (!harness.loaded()) {
    result.failures.push_back("program not loaded: " + harness.load_error());
    return;
  }
  std::vector<TrafficOp> script = rate_script();
  auto core = std::make_shared<TrafficCore>(1, script, RATE_CODE);
  auto watch = std::make_shared<RateWatch>();
  harness.reset();
  harness.check_parked_ports(true);
  harness.drive_override = [core](KslHarness&, int index, CoreOutputs& out) {
    if (index == 1) out = core->outputs();
    else clear_requests(out);
  };
  harness.on_inputs = [core, watch](KslHarness& h, const CoreInputs* in) {
    rate_sample(h, in, *watch);
    core->clock(in[1], h.cycle());
  };
  uint64_t start = harness.cycle();
  while (!core->finished() && harness.cycle() - start < config.watchdog) harness.step();
  harness.step(40);
  harness.drive_override = nullptr;
  harness.on_inputs = nullptr;
  harness.check_run(part, false);
  part.expect(core->finished(), "core 1's script did not finish (" + std::to_string(core->retired()) + " of " +
                                    std::to_string(script.size()) + " records)");
  for (const auto& text : core->errors()) part.failures.push_back(text);

  // Latency of each path from the Split port table
  uint64_t until = harness.cycle() - 4;
  expect_latency(part, "fetch_to_m1_instr", watch->fetch.taken, watch->m1_fetch.shown, until);
  expect_latency(part, "m1_instr_beat_to_core1", watch->m1_fetch_beat.taken, watch->fetch_beat.shown, until);
  expect_latency(part, "load_to_m1_data", watch->load.taken, watch->m1_load.shown, until);
  expect_latency(part, "store_to_m1_data", watch->store_complete, watch->m1_store.shown, until);
  expect_latency(part, "m1_data_beat_to_core1", watch->m1_data_beat.taken, watch->data_beat.shown, until);
  expect_latency(part, "m1_response_to_core1", watch->m1_response.taken, watch->response.shown, until);
  part.expect(watch->m1_store.shown.size() == watch->store_complete.size(), "m1 AWVALID and WVALID not raised together");

  // One transfer per cycle on every channel, and no refusal by an always-ready path
  const struct {
    const char* name;
    const Channel* channel;
    int run;
  } runs[] = {{"core 1 instruction beats", &watch->fetch_beat, 16}, {"m1_instr beats", &watch->m1_fetch_beat, 16},
              {"core 1 loads", &watch->load, IN_FLIGHT},           {"m1_data reads", &watch->m1_load, IN_FLIGHT},
              {"core 1 stores", &watch->store_aw, IN_FLIGHT},      {"m1_data writes", &watch->m1_store, IN_FLIGHT},
              {"core 1 read beats", &watch->data_beat, IN_FLIGHT},  {"core 1 write responses", &watch->response, IN_FLIGHT}};
  for (const auto& item : runs) {
    std::printf("MEASURE split_rate_core1 %s longest run of consecutive transfers %d (target at least %d)\n", item.name,
                item.channel->longest_run(), item.run);
    part.expect(item.channel->longest_run() >= item.run,
                std::string(item.name) + ": longest run of transfers in consecutive cycles " +
                    std::to_string(item.channel->longest_run()) + ", expected at least " + std::to_string(item.run));
  }
  const struct {
    const char* name;
    const Channel* channel;
  } readies[] = {{"core 1 fetch ARREADY", &watch->fetch}, {"core 1 data ARREADY", &watch->load},
                 {"core 1 AWREADY", &watch->store_aw},    {"core 1 WREADY", &watch->store_w}};
  for (const auto& item : readies) {
    std::printf("MEASURE split_rate_core1 %s low with a request shown in %llu cycles (target 0)\n", item.name,
                static_cast<unsigned long long>(item.channel->refused));
    part.expect(item.channel->refused == 0, std::string(item.name) + " low in " + std::to_string(item.channel->refused) +
                                                " cycles with a request shown and an always-ready system");
  }

  // Loads return memory as the script's older stores left it
  ksl_model::MemoryImage memory;
  for (const auto& op : script) memory.write_lanes(op.address & ~3u, ksl::read_image_word(harness.trace1().image, op.address), 0xF);
  int wrong = 0;
  for (size_t index = 0; index < script.size(); index++) {
    const TrafficOp& op = script[index];
    if (op.kind == TrafficOp::STORE) {
      memory.write_lanes(op.address & ~3u, op.data, op.strobe);
      continue;
    }
    uint32_t want = memory.read_word(op.address & ~3u);
    if (core->load_data(static_cast<int>(index)) != want && wrong++ < 4)
      part.failures.push_back("load " + std::to_string(index) + " of " + hex(op.address) + " returned " +
                              hex(core->load_data(static_cast<int>(index))) + ", the model gives " + hex(want));
  }
  for (const auto& failure : part.failures) result.failures.push_back(failure);
}

// ----------------------------------------------------------------------------
// Core contract on core 1: instruction RREADY held high outside reset
// ----------------------------------------------------------------------------
void split_contract_rready(const std::string& dir, TestResult& result) {
  const uint64_t low_from = 40, low_cycles = 4;
  for (bool broken : {true, false}) {
    HarnessConfig config = split_config(dir, "ldst", CORE1_PROGRAM, 96, true);
    config.park_cores = true;
    if (broken) config.planted_breaks = {"core 1 held a response ready low"};
    KslHarness harness(config);
    TestResult part;
    part.name = result.name + (broken ? "/rready_low" : "/rready_high");
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }
    harness.check_parked_ports(true);
    // RREADY is also low in every cycle of rst_n and of core 1's own reset, where the contract allows it
    harness.drive_override = [broken, low_from, low_cycles](KslHarness& h, int core, CoreOutputs& out) {
      clear_requests(out);
      if (core == 0) return;
      uint64_t cycle = h.cycle();
      bool in_reset = cycle < 8 || !h.dut()->c1_rst_n_o;
      if (in_reset || (broken && cycle >= low_from && cycle < low_from + low_cycles)) out.irready = false;
    };
    harness.reset();
    harness.step(200);
    harness.drive_override = nullptr;
    harness.check_run(part, false);
    const auto& errors = harness.contract(1).errors();
    part.expect(harness.contract(0).errors().empty(), "core 0's contract check reported a break");
    if (broken) {
      part.expect(errors.size() == low_cycles, "core 1's contract check reported " + std::to_string(errors.size()) +
                                                   " breaks for " + std::to_string(low_cycles) + " cycles of RREADY low");
      part.expect(!errors.empty() && errors[0].find("in cycle " + cycles(low_from) + " ") != std::string::npos,
                  "core 1's first reported break is not the first cycle of RREADY low: " +
                      (errors.empty() ? std::string("none") : errors[0]));
    } else {
      part.expect(errors.empty(), "core 1's contract check reported a break with RREADY high outside reset");
    }
    for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Lock mode of the split-lock configuration: tests of the dual build
// ----------------------------------------------------------------------------
void run_dual_test(const char* name, const std::string& dir, TestResult& result) {
  for (const auto& test : top_tests())
    if (std::string(test.name) == name) {
      test.body(dir, result);
      return;
    }
  result.failures.push_back(std::string("no test ") + name);
}

void split_lock_smoke(const std::string& dir, TestResult& result) { run_dual_test("top_smoke", dir, result); }
void split_lock_rollback(const std::string& dir, TestResult& result) {
  run_dual_test("top_r10_rollback_time", dir, result);
}

// ----------------------------------------------------------------------------
// Upset of one mode register with traffic in flight on both manager pairs
// ----------------------------------------------------------------------------
void split_mode_upset(const std::string& dir, TestResult& result, bool split) {
  for (int copy = 0; copy < 3; copy++) {
    SplitScenario scenario{"copy" + std::to_string(copy),
                           split_config(dir, "ldst", CORE1_PROGRAM, 100 + 3 * split + copy, split)};
    // Source 21 takes the interrupt reaction, so the run goes on after it
    scenario.config.setup_writes = {{REACT_INT2, 0x00155153u}};
    for (SystemConfig* system : {&scenario.config.system, &scenario.config.system1}) {
      system->read_min = 4;
      system->read_max = 24;
      system->write_max = 24;
    }
    uint8_t flipped = static_cast<uint8_t>((split ? 7u : 0u) ^ (1u << copy));
    struct Seen {
      uint64_t at = 0;
      uint8_t after = 0xFF;
    };
    auto seen = std::make_shared<Seen>();
    auto plan = scenario.plan;
    // The upset falls in the first cycle from 400 on with a transaction owed on each manager pair in use
    scenario.prepare = [copy, flipped, split, seen, plan](KslHarness& harness) {
      harness.on_cycle = [copy, flipped, split, seen, plan](KslHarness& h) {
        if (seen->at && h.cycle() == seen->at + 1) seen->after = mode_registers(h) & 7u;
        bool owed = h.system().outstanding() > 0 && (!split || h.system1().outstanding() > 0);
        if (seen->at || h.cycle() < 400 + 7 * static_cast<uint64_t>(copy) || !owed) return;
        seen->at = h.cycle();
        mode_registers(h) ^= static_cast<uint8_t>(1u << copy);
        ksl_model::FaultEvent upset;
        upset.kind = ksl_model::FaultEvent::Kind::kModeUpset;
        upset.cycle = seen->at;
        upset.info = flipped;
        plan->push_back(upset);
      };
    };
    scenario.verify = [flipped, split, seen](KslHarness& harness, TestResult& part) {
      part.expect(seen->at != 0, "no cycle with traffic in flight on the manager pairs, upset not applied");
      part.expect(seen->after == (split ? 7u : 0u), "mode registers read " + std::to_string(seen->after) +
                                                        " one cycle after the upset");
      std::vector<ProbeEvent> raised;
      for (const ProbeEvent& event : probe_events())
        if (event.kind == ProbeKind::Source && event.value == SOURCE_MODE) raised.push_back(event);
      part.expect(raised.size() == 1, "source 21 raised " + std::to_string(raised.size()) + " times for one upset");
      if (!raised.empty()) {
        std::printf("NOTE %s: mode registers differ in cycle %llu, source 21 raised in cycle %llu with %s\n",
                    part.name.c_str(), static_cast<unsigned long long>(seen->at),
                    static_cast<unsigned long long>(raised[0].cycle), hex(raised[0].info).c_str());
        part.expect(raised[0].cycle == seen->at + 1, "source 21 raised in cycle " + cycles(raised[0].cycle) +
                                                         " for registers that differ in cycle " + cycles(seen->at) +
                                                         " (rule: the cycle after)");
        part.expect(raised[0].info == flipped, "source 21's information word " + hex(raised[0].info) + ", expected " +
                                                   hex(flipped));
      }
      part.expect(harness.split_mode() == split && (split || harness.system1().data_log.empty()),
                  "the mode changed after the upset");
    };
    run_split(dir, result, scenario);
  }
}

void split_mode_upset_lock(const std::string& dir, TestResult& result) { split_mode_upset(dir, result, false); }
void split_mode_upset_split(const std::string& dir, TestResult& result) { split_mode_upset(dir, result, true); }

// ----------------------------------------------------------------------------
// Requests that need a partner
// ----------------------------------------------------------------------------
void split_rollback_refused(const std::string& dir, TestResult& result) {
  for (bool split : {true, false}) {
    HarnessConfig config = split_config(dir, "arith", CORE1_PROGRAM, split ? 97 : 98, split);
    // The software alarm takes the rollback reaction, and rollbacks 400 cycles apart never escalate
    config.setup_writes = {{REACT_INT1, 0x31141551u}, {ksl_reg::RB_WINDOW, 0x100u}};
    KslHarness harness(config);
    TestResult part;
    part.name = result.name + (split ? "/split" : "/lock");
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }
    probe_events().clear();
    harness.reset();
    harness.step(300);
    ksl_model::Config model = model_config(harness);
    const struct {
      uint16_t address;
      uint32_t data;
      const char* name;
    } writes[] = {{ksl_reg::SW_CMD, 1u, "SW_CMD bit 0"}, {ksl_reg::INJ_CMP, 0x80000022u, "INJ_CMP"}};
    std::vector<ksl_model::FaultEvent> plan;
    for (const auto& write : writes) {
      uint32_t before = read_register(harness, ksl_reg::RB_STATUS, part);
      uint32_t events = read_register(harness, ksl_reg::MM_STATUS, part) >> 16;
      harness.unlock();
      bool answered = harness.apb_write(write.address, write.data);
      ksl_model::FaultEvent event;
      event.cycle = harness.cycle();
      event.kind = write.address == ksl_reg::SW_CMD ? ksl_model::FaultEvent::Kind::kSoftwareRollback
                                                    : ksl_model::FaultEvent::Kind::kInjectCompare;
      event.first_code = ksl_model::field_code(0x22);
      if (!model.apb_refused(write.address, write.data)) plan.push_back(event);
      part.expect(answered == !model.apb_refused(write.address, write.data),
                  std::string(write.name) + " write answered " + (answered ? "OKAY" : "PSLVERR") + " in " +
                      (split ? "split" : "lock") + " mode");
      harness.step(400);
      uint32_t after = read_register(harness, ksl_reg::RB_STATUS, part);
      part.expect(split ? after == before : (after & 0xFFFF) == (before & 0xFFFF) + 1,
                  std::string(write.name) + ": RB_STATUS from " + hex(before) + " to " + hex(after));
      uint32_t events_after = read_register(harness, ksl_reg::MM_STATUS, part) >> 16;
      bool injected = write.address == ksl_reg::INJ_CMP && !split;
      part.expect(events_after == events + (injected ? 1u : 0u),
                  std::string(write.name) + ": MM_STATUS count from " + std::to_string(events) + " to " +
                      std::to_string(events_after));
    }
    // Software alarm with the rollback reaction: a reset request in split mode, a rollback in lock mode
    uint32_t before = read_register(harness, ksl_reg::RB_STATUS, part);
    uint64_t resets = harness.resets_seen(0);
    part.expect(harness.apb_write(ksl_reg::SW_CMD, 4u), "SW_CMD bit 2 refused");
    ksl_model::FaultEvent alarm;
    alarm.kind = ksl_model::FaultEvent::Kind::kSoftwareAlarm;
    alarm.cycle = harness.cycle();
    plan.push_back(alarm);
    harness.step(400);
    uint32_t after = read_register(harness, ksl_reg::RB_STATUS, part);
    ksl_model::Prediction prediction;
    ksl_model::RefModel(model).predict_collector(plan, prediction);
    bool reset_expected = prediction.collector.reset_request == ksl_model::Tri::kYes;
    part.expect(reset_expected == split, "the model predicts a reset request " + std::string(reset_expected ? "" : "not ") +
                                             "in " + (split ? "split" : "lock") + " mode");
    part.expect(harness.reset_request() == reset_expected,
                "reset_req_o " + std::to_string(harness.reset_request()) + " after the software alarm");
    uint32_t status = read_register(harness, ksl_reg::FAULT_STATUS, part);
    part.expect(((status >> 2) & 1u) == reset_expected, "FAULT_STATUS reads " + hex(status));
    part.expect(split ? after == before && harness.resets_seen(0) == resets : (after & 0xFFFF) == (before & 0xFFFF) + 1,
                "software alarm: RB_STATUS from " + hex(before) + " to " + hex(after) + ", core 0 resets " +
                    std::to_string(harness.resets_seen(0) - resets));
    harness.check_run(part, false);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Self-test in split mode
// ----------------------------------------------------------------------------
struct RoundTimes {
  uint64_t first = 0, last = 0;
  unsigned loopbacks = 0;
  uint32_t status = 0;
  unsigned failures = 0;
};

RoundTimes selftest_round(const std::string& dir, TestResult& part, bool split) {
  RoundTimes times;
  HarnessConfig config = split_config(dir, "arith", CORE1_PROGRAM, 99, split);
  config.park_cores = true;
  KslHarness harness(config);
  if (!harness.loaded()) {
    part.failures.push_back("program not loaded: " + harness.load_error());
    return times;
  }
  probe_events().clear();
  harness.reset();
  // No heartbeat slot falls in the round, and the first round waits for no period
  harness.apb_write(HB_PERIOD, 0xFFFF);
  harness.apb_write(SELFTEST_CFG, 0x100);
  harness.step(300 - harness.cycle());
  harness.unlock();
  harness.step(2);
  uint64_t enabled = harness.cycle();
  harness.apb_write(ksl_reg::CTRL, 0x7);
  harness.step(3000);
  for (const ProbeEvent& event : probe_events()) {
    if (event.kind == ProbeKind::Loopback && event.cycle > enabled && times.loopbacks < 128) {
      if (!times.first) times.first = event.cycle - enabled;
      times.last = event.cycle - enabled;
      times.loopbacks++;
    }
    if (event.kind == ProbeKind::Source && event.value == SOURCE_SELFTEST) times.failures++;
  }
  times.status = read_register(harness, ST_STATUS, part);
  harness.check_run(part, false);
  return times;
}

void split_selftest(const std::string& dir, TestResult& result) {
  TestResult part;
  RoundTimes lock = selftest_round(dir, part, false);
  RoundTimes split = selftest_round(dir, part, true);
  std::printf("MEASURE split_selftest first and last loopback %llu and %llu cycles after the enable in lock mode, "
              "%llu and %llu in split mode (target %d fewer)\n",
              static_cast<unsigned long long>(lock.first), static_cast<unsigned long long>(lock.last),
              static_cast<unsigned long long>(split.first), static_cast<unsigned long long>(split.last),
              COMPARATOR_CYCLES);
  for (const RoundTimes* times : {&lock, &split}) {
    const char* mode = times == &split ? "split" : "lock";
    part.expect(times->failures == 0, std::string(mode) + " mode: source 14 raised " + std::to_string(times->failures) + " times");
    part.expect(times->loopbacks == 128, std::string(mode) + " mode: " + std::to_string(times->loopbacks) +
                                             " loopbacks in the first round");
    part.expect((times->status & 0xFFFF) >= 1, std::string(mode) + " mode: ST_STATUS " + hex(times->status));
  }
  part.expect((split.status & ST_SPLIT_SKIPPED) && !(lock.status & ST_SPLIT_SKIPPED),
              "ST_STATUS bit 29 reads " + std::to_string((lock.status >> 29) & 1u) + " in lock mode and " +
                  std::to_string((split.status >> 29) & 1u) + " in split mode");
  part.expect(lock.first == split.first + COMPARATOR_CYCLES && lock.last == split.last + COMPARATOR_CYCLES,
              "split-mode round not " + std::to_string(COMPARATOR_CYCLES) + " cycles shorter than the lock-mode round");
  for (const auto& failure : part.failures) result.failures.push_back(failure);
}

// ----------------------------------------------------------------------------
// NMI taken by the two cores at different instructions
// ----------------------------------------------------------------------------
constexpr uint32_t NMI_RECORD_PC = ksl::RAM_BASE + 0x200;

void present_nmi_entry(CoreOutputs& out) {
  out.retire_valid = true;
  out.retire_pc = NMI_RECORD_PC;
  out.retire_insn = 0x00000013u;
  out.retire_trap = true;
  out.retire_cause = ksl::CAUSE_NMI;
}

void split_nmi(const std::string& dir, TestResult& result) {
  HarnessConfig config = split_config(dir, "arith", CORE1_PROGRAM, 104, true);
  config.park_cores = true;
  // The software alarm takes the NMI reaction
  config.setup_writes = {{REACT_INT1, 0x21141551u}};
  KslHarness harness(config);
  TestResult part;
  part.name = result.name;
  if (!harness.loaded()) {
    result.failures.push_back("program not loaded: " + harness.load_error());
    return;
  }
  struct Watch {
    uint64_t rise[2] = {0, 0}, fall[2] = {0, 0}, entry[2] = {0, 0};
    bool last[2] = {false, false};
  };
  auto watch = std::make_shared<Watch>();
  const uint64_t core1_after = 20, core0_after = 35;   // cycles after c1_nmi_o rises
  harness.check_parked_ports(true);
  harness.drive_override = [watch, core1_after, core0_after](KslHarness& h, int core, CoreOutputs& out) {
    clear_requests(out);
    if (!watch->rise[1]) return;
    uint64_t at = watch->rise[1] + (core ? core1_after : core0_after);
    if (h.cycle() == at) {
      present_nmi_entry(out);
      watch->entry[core] = at;
    }
  };
  harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) {
    for (int core = 0; core < 2; core++) {
      if (!in[core].rst_n) continue;
      if (in[core].nmi && !watch->last[core] && !watch->rise[core]) watch->rise[core] = h.cycle();
      if (!in[core].nmi && watch->last[core] && watch->rise[core] && !watch->fall[core]) watch->fall[core] = h.cycle();
      watch->last[core] = in[core].nmi;
    }
  };
  harness.reset();
  harness.step(60);
  part.expect(harness.apb_write(ksl_reg::SW_CMD, 4u), "SW_CMD bit 2 refused");
  harness.step(120);
  harness.drive_override = nullptr;
  harness.on_inputs = nullptr;
  harness.check_run(part, false);

  std::printf("NOTE %s: NMI rose in cycles %llu and %llu, entries presented in %llu (core 1) and %llu (core 0), "
              "fell in %llu and %llu\n",
              part.name.c_str(), static_cast<unsigned long long>(watch->rise[0]),
              static_cast<unsigned long long>(watch->rise[1]), static_cast<unsigned long long>(watch->entry[1]),
              static_cast<unsigned long long>(watch->entry[0]), static_cast<unsigned long long>(watch->fall[0]),
              static_cast<unsigned long long>(watch->fall[1]));
  part.expect(watch->rise[0] != 0 && watch->rise[1] == watch->rise[0] + 2,
              "c1_nmi_o rose in cycle " + cycles(watch->rise[1]) + ", c0_nmi_o in " + cycles(watch->rise[0]) +
                  " (rule: two cycles later)");
  part.expect(watch->entry[1] != 0 && watch->fall[1] == watch->entry[1] + 3,
              "c1_nmi_o fell in cycle " + cycles(watch->fall[1]) + " for core 1's entry in " + cycles(watch->entry[1]) +
                  " (rule: three cycles later)");
  part.expect(watch->entry[0] != 0 && watch->fall[0] > watch->entry[0],
              "c0_nmi_o fell in cycle " + cycles(watch->fall[0]) + ", before core 0's own entry in " +
                  cycles(watch->entry[0]));
  part.expect(watch->fall[0] != 0, "c0_nmi_o never fell after core 0's entry");
  for (const auto& failure : part.failures) result.failures.push_back(failure);
}

}  // namespace

const std::vector<TestCase>& split_tests() {
  static const std::vector<TestCase> tests = {
      {"split_mode_after_reset", split_mode_after_reset},
      {"split_strap_mid_traffic", split_strap_mid_traffic},
      {"split_strap_across_reset", split_strap_across_reset},
      {"split_reset_mid_traffic", split_reset_mid_traffic},
      {"split_reset_response", split_reset_response},
      {"split_order_store_load", split_order_store_load},
      {"split_order_load_store", split_order_load_store},
      {"split_order_store_store", split_order_store_store},
      {"split_order_device", split_order_device},
      {"split_rate_core1", split_rate_core1},
      {"split_contract_rready", split_contract_rready},
      {"split_lock_smoke", split_lock_smoke},
      {"split_lock_rollback", split_lock_rollback},
      {"split_mode_upset_lock", split_mode_upset_lock},
      {"split_mode_upset_split", split_mode_upset_split},
      {"split_rollback_refused", split_rollback_refused},
      {"split_selftest", split_selftest},
      {"split_nmi", split_nmi},
  };
  return tests;
}
