// =============================================================================
// ksl_model_check.cc : reference-model check of a dual-build run
// =============================================================================
#include "ksl_model_check.h"

#include <cstdio>

#include "ksl_scoreboard.h"
#include "ksl_system_observe.h"

namespace ksl_check {

namespace {

constexpr uint32_t ERROR_WORD = ksl_dev::BASE + ksl_dev::ERROR_FIRST;
constexpr uint32_t PAGE_MASK = 0xFFFFF000u;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// Prediction from the Spike run, with the rollbacks that the tracked output differences start
bool predict(const HarnessConfig& config, const std::vector<ksl_model::FaultEvent>& plan, ModelRun& run) {
  ksl_model::ElfImage elf;
  ksl_model::Trace trace;
  std::string base = config.program_dir + "/" + config.program;
  if (!ksl_model::load_elf(base + ".elf", elf, run.error)) return false;
  if (!ksl_model::parse_spike_log(base + ".log", elf.entry, trace, run.error)) return false;
  run.config = model_config(config);
  ksl_model::RefModel model(run.config);
  model.set_initial_memory(elf.memory);
  model.add_error_rule({ERROR_WORD, ksl_dev::BASE + ksl_dev::SIZE, true, true});
  for (const auto& range : config.system.error_ranges) model.add_error_rule({range.low, range.high, true, true});
  for (uint32_t pc : config.core.faults_before_access) model.add_fault_before_access(pc);
  if (!model.predict(trace, run.prediction, run.error)) return false;
  model.predict_collector(plan, run.prediction);
  return true;
}

}  // namespace

uint32_t read_register(KslHarness& harness, uint16_t address, TestResult& result) {
  uint32_t value = 0;
  if (!harness.apb_read(address, value))
    result.failures.push_back("APB read of register " + hex(address) + " answered PSLVERR");
  return value;
}

void read_collector(KslHarness& harness, ksl_model::Observation& observation, TestResult& result) {
  ksl_model::CollectorReadback& registers = observation.registers;
  registers.mm_status = read_register(harness, ksl_reg::MM_STATUS, result);
  registers.rb_status = read_register(harness, ksl_reg::RB_STATUS, result);
  registers.occ_status = read_register(harness, ksl_reg::OCC_STATUS, result);
  registers.ff_source = read_register(harness, ksl_reg::FF_SOURCE, result);
  registers.ff_info = read_register(harness, ksl_reg::FF_INFO, result);
  registers.fault_status = read_register(harness, ksl_reg::FAULT_STATUS, result);
  registers.src_int = read_register(harness, ksl_reg::SRC_INT, result);
  registers.valid = true;
  observation.fail_safe = harness.fail_safe_history();
  observation.irq_fault = harness.irq_fault();
  observation.reset_request = harness.reset_request();
}

ksl_model::Config model_config(const HarnessConfig& config) {
  ksl_model::Config model;
  model.windows[0] = {ksl::RAM_BASE, ~(ksl::RAM_SIZE - 1u), true};
  for (const auto& write : config.setup_writes) {
    if (write.first < ksl_reg::WIN_BASE0 || write.first >= ksl_reg::WIN_BASE0 + 8 * ksl_model::kWindowCount) continue;
    ksl_model::Window& window = model.windows[(write.first - ksl_reg::WIN_BASE0) / 8];
    if ((write.first & 4u) == 0) {
      window.base = write.second & PAGE_MASK;
      window.enable = write.second & 1u;
    } else {
      window.mask = write.second & PAGE_MASK;
    }
  }
  model.nmi_vector = ksl::NMI_VECTOR;
  return model;
}

void DifferenceTracker::sample(KslHarness& harness) {
  leading.push_back(harness.core(0).outputs());
  if (leading.size() > 3) leading.pop_front();
  if (leading.size() < 3) return;
  if (open && harness.resets_seen(1) > resets_at_open) open = false;
  if (open) return;
  int field = ksl_model::first_differing_field(leading.front(), harness.core(1).outputs());
  if (field < 0) return;
  ksl_model::FaultEvent event;
  event.kind = ksl_model::FaultEvent::Kind::kUpset;
  event.cycle = harness.cycle();
  event.first_code = ksl_model::field_code(field);
  plan.push_back(event);
  open = true;
  resets_at_open = harness.resets_seen(1);
}

bool check_with_model(KslHarness& harness, const std::vector<ksl_model::FaultEvent>& plan, TestResult& part,
                      ModelRun& run) {
  if (!predict(harness.config(), plan, run)) {
    part.failures.push_back("reference model: " + run.error);
    return false;
  }
  ksl_model::Observation observation;
  observation.traffic = ksl_model::observed_traffic(harness.system(), 0);
  read_collector(harness, observation, part);
  // Rollback time is checked by the harness in every run
  observation.timing_bounded = false;

  for (const auto& check : {ksl_model::check_traffic(run.prediction, run.config, observation),
                            ksl_model::check_collector(run.prediction, observation)})
    for (const auto& text : check.failures) part.failures.push_back("model: " + text);
  for (const auto& note : run.prediction.notes) part.failures.push_back("model: " + note);
  return true;
}

}  // namespace ksl_check
