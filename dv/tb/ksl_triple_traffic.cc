// ============================================================================
// ksl_triple_traffic.cc : traffic stand-ins on the triple harness
// ============================================================================
#include "ksl_triple_traffic.h"

#include <algorithm>

#include "Vksl_triple_top.h"

using namespace ksl_triple;

bool TripleTraffic::finished() const {
  for (const auto& core : cores)
    if (!core->finished()) return false;
  return true;
}

HarnessConfig parked_system(const std::string& dir, uint32_t seed) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = "ldst";
  config.seed = seed;
  config.park_cores = true;
  config.system.ready_percent = 100;
  config.system.valid_percent = 100;
  config.system.reorder = false;
  return config;
}

// ----------------------------------------------------------------------------
// Attachment
// ----------------------------------------------------------------------------
void attach_traffic(KslTripleHarness& harness, const std::shared_ptr<TripleTraffic>& bench, std::vector<MemoryOp> ops,
                    int start_delay, bool traps) {
  bench->ops = std::move(ops);
  op_values(bench->ops, harness.trace().image, bench->values);
  for (int index = 0; index < COPIES; index++) {
    bench->cores[index] = std::make_unique<TrafficCore>(&bench->ops, &bench->values, start_delay, traps);
    bench->contract[index].check_ports(true, true);
  }
  harness.drive_override = [bench](KslTripleHarness& h, int index, CoreOutputs& out) {
    out = bench->cores[index]->outputs();
    if (bench->also_drive) bench->also_drive(h, index, out);
    bench->driven[index] = out;
  };
  harness.on_inputs = [bench](KslTripleHarness& h, const CoreInputs* in) {
    bool block_reset = !h.dut()->rst_n;
    for (int index = 0; index < COPIES; index++) {
      CoreInputs inputs = in[index];
      if (block_reset) inputs.rst_n = inputs.halt_req = false;
      const CoreOutputs& out = bench->driven[index];
      bench->contract[index].clock(out, inputs, !inputs.rst_n, false, h.cycle());
      if (!inputs.rst_n && ((out.arvalid && inputs.arready) || (out.awvalid && inputs.awready) ||
                            (out.wvalid && inputs.wready) || (out.iarvalid && inputs.iarready)) &&
          bench->reset_takes.size() < 8)
        bench->reset_takes.push_back("core " + std::to_string(index) + " had a request taken in its reset in cycle " +
                                     std::to_string(h.cycle()));
      if (bench->watch_copy) bench->watch_copy(h, index, out, inputs);
      bench->cores[index]->clock(inputs, h.cycle());
    }
    if (bench->also_watch) bench->also_watch(h, in);
  };
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void check_traffic_run(KslTripleHarness& harness, TripleTraffic& bench, TestResult& part) {
  harness.check_run(part, false);
  for (int index = 0; index < COPIES; index++) {
    for (const auto& text : bench.cores[index]->errors()) part.failures.push_back("core " + std::to_string(index) + ": " + text);
    for (const auto& text : bench.contract[index].errors()) part.failures.push_back("core contract: " + text);
    part.expect(bench.cores[index]->finished(), "core " + std::to_string(index) + " retired " +
                                                    std::to_string(bench.cores[index]->retired()) + " of " +
                                                    std::to_string(bench.ops.size()) + " accesses");
  }
  for (const auto& text : bench.reset_takes) part.failures.push_back(text);
  part.expect(harness.frames().empty(), "the traffic stand-ins differed");
  part.expect(!harness.fail_safe_seen(), "fail-safe entered");
}

void check_last_stores(KslTripleHarness& harness, const TripleTraffic& bench, TestResult& part) {
  std::vector<uint32_t> seen;
  for (size_t index = bench.ops.size(); index-- > 0;) {
    const MemoryOp& op = bench.ops[index];
    if (!op.store || op.address - ksl::RAM_BASE >= ksl::RAM_SIZE) continue;
    uint32_t word = op.address & ~3u;
    if (std::find(seen.begin(), seen.end(), word) != seen.end()) continue;
    seen.push_back(word);
    uint32_t memory = ksl::read_image_word(harness.system().ram, word);
    part.expect(memory == bench.values[index], "memory at " + hex(word) + " holds " + hex(memory) +
                                                   ", the last store wrote " + hex(bench.values[index]));
  }
}

// ----------------------------------------------------------------------------
// Requests of the reset tests
// ----------------------------------------------------------------------------
void present_read(CoreOutputs& out, uint8_t id, uint32_t address) {
  out.arvalid = true;
  out.arid = id;
  out.araddr = address;
  out.arsize = 2;
  out.arburst = 1;
  out.arcache = 2;
}

void present_fetch(CoreOutputs& out, uint8_t id, uint32_t address, int beats) {
  out.iarvalid = true;
  out.iarid = id;
  out.iaraddr = address;
  out.iarlen = static_cast<uint8_t>(beats - 1);
  out.iarsize = 2;
  out.iarburst = 1;
  out.iarcache = 2;
  out.iarprot = 4;
}
