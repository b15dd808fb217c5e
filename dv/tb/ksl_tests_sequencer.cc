// ============================================================================
// ksl_tests_sequencer.cc : write bursts, sequencer time-outs and escalation
// ============================================================================
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <stdexcept>
#include <utility>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"
#include "ksl_model_check.h"

namespace {

using ksl_check::read_register;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
constexpr uint32_t SOURCE_VALID = 0x80000000u;
constexpr uint32_t SOURCE_MISMATCH = 0, SOURCE_ESCALATION = 1, SOURCE_SHADOW_UE = 4, SOURCE_PROTOCOL = 8;
constexpr uint32_t SOURCE_DRAIN_TMO = 10, SOURCE_HALT_TMO = 11;
constexpr uint32_t CAUSE_RESTORE_UE = 2, CAUSE_DRAIN_TMO = 3;
constexpr uint32_t STATUS_MULTIPLE = 1u << 0, STATUS_FAIL_SAFE = 1u << 1;

// Software injection into the retire rd data field (index 38), reported as port 5, field 4
constexpr uint32_t INJECT_RD_DATA = 0x80000000u | 38u;
constexpr uint32_t RD_DATA_CODE = 0x54;

const AddressRange RAM_RANGE{ksl::RAM_BASE, ksl::RAM_BASE + ksl::RAM_SIZE};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t bit(uint32_t source) { return 1u << source; }

HarnessConfig program_config(const std::string& dir, const char* program, uint32_t seed) {
  HarnessConfig config;
  config.program_dir = dir;
  config.program = program;
  config.seed = seed;
  return config;
}

// Collector registers read at the end of a case and compared whole
struct CollectorExpect {
  uint32_t sources;
  uint32_t first_source;
  uint32_t first_info;
  uint32_t status;
};

void expect_collector(KslHarness& harness, const CollectorExpect& want, TestResult& part) {
  const struct {
    const char* name;
    uint16_t address;
    uint32_t value;
  } registers[] = {{"SRC_INT", ksl_reg::SRC_INT, want.sources},
                   {"FF_SOURCE", ksl_reg::FF_SOURCE, want.first_source},
                   {"FF_INFO", ksl_reg::FF_INFO, want.first_info},
                   {"FAULT_STATUS", ksl_reg::FAULT_STATUS, want.status}};
  for (const auto& entry : registers) {
    uint32_t seen = read_register(harness, entry.address, part);
    part.expect(seen == entry.value, std::string(entry.name) + " reads " + hex(seen) + ", expected " + hex(entry.value));
  }
}

// Sequencer steps as core 0's ports show them
struct SequenceWatch {
  std::vector<uint64_t> reset_fall, reset_rise, pc_writes, resumes;
  uint64_t fail_safe = 0;
  int readies_after_fail_safe = 0;
  int system_requests_after_fail_safe = 0;
  bool running = false;

  void sample(KslHarness& h, const CoreInputs* in) {
    Vksl_dual_top* top = h.dut();
    // Core resets by the sequencer, not the one that follows rst_n
    bool reset_low = !in[0].rst_n;
    if (reset_low && running) reset_fall.push_back(h.cycle());
    if (!reset_low && !running && !reset_fall.empty()) reset_rise.push_back(h.cycle());
    running = !reset_low;
    if (in[0].restore_pc_we) pc_writes.push_back(h.cycle());
    if (in[0].resume) resumes.push_back(h.cycle());
    if (!fail_safe && h.fail_safe_seen()) fail_safe = h.cycle();
    if (!fail_safe || h.cycle() == fail_safe) return;
    if (in[0].iarready || in[0].arready || in[0].awready || in[0].wready) readies_after_fail_safe++;
    if ((top->m_instr_arvalid && top->m_instr_arready) || (top->m_data_arvalid && top->m_data_arready) ||
        (top->m_data_awvalid && top->m_data_awready))
      system_requests_after_fail_safe++;
  }
};

// A data read of normal memory that the system has taken and not answered
bool read_held(KslHarness& harness, uint64_t from) {
  for (const auto& access : harness.system().data_log)
    if (!access.write && access.cycle >= from && RAM_RANGE.contains(access.addr) && !access.resp_seen) return true;
  return false;
}

struct Case {
  Case(std::string name, HarnessConfig settings) : label(std::move(name)), config(std::move(settings)) {}

  std::string label;
  HarnessConfig config;
  std::function<void(KslHarness&, SequenceWatch&)> prepare;
  std::function<void(KslHarness&, const SequenceWatch&, TestResult&)> verify;
  bool complete = true;
};

void run_case(const std::string& dir, TestResult& result, Case item) {
  item.config.program_dir = dir;
  KslHarness harness(item.config);
  TestResult part;
  part.name = result.name + "/" + item.label;
  if (!harness.loaded()) {
    result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
    return;
  }
  auto watch = std::make_shared<SequenceWatch>();
  harness.reset();
  try {
    item.prepare(harness, *watch);
  } catch (const std::exception& error) {
    result.failures.push_back(part.name + ": " + error.what());
    return;
  }
  harness.on_inputs = [watch](KslHarness& h, const CoreInputs* in) { watch->sample(h, in); };
  uint64_t cycles = harness.run();
  harness.on_inputs = nullptr;
  harness.on_cycle = nullptr;
  harness.drive_override = nullptr;
  // The rollback time limit holds for one rollback without restarts, so check_timing is not applied here
  harness.check_run(part, item.complete);
  harness.report_measurements(part.name);
  item.verify(harness, *watch, part);

  std::printf("NOTE %s: %llu cycles, %llu records, %zu mismatch events, %zu core 0 resets, %zu resumes\n",
              part.name.c_str(), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(harness.core(0).retired()), harness.mismatches().size(),
              watch->reset_fall.size(), watch->resumes.size());
  for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
  for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
}

// RB_STATUS: the count, and the duration from the trigger to core 0's resume, restarts included
void expect_rollbacks(KslHarness& harness, int count, uint64_t trigger, uint64_t resume, TestResult& part) {
  uint32_t status = read_register(harness, ksl_reg::RB_STATUS, part);
  part.expect(static_cast<int>(status & 0xFFFFu) == count,
              "RB_STATUS counts " + std::to_string(status & 0xFFFFu) + " rollbacks, expected " + std::to_string(count));
  if (!resume) return;
  uint64_t duration = resume - trigger;
  part.expect((status >> 16) == duration, "RB_STATUS duration " + std::to_string(status >> 16) + ", expected " +
                                              std::to_string(duration) + " (trigger in cycle " + std::to_string(trigger) +
                                              ", resume in cycle " + std::to_string(resume) + ")");
}

// Escalated: no resume, no core-side ready and no new system request once fail-safe is taken
void expect_escalated(const KslHarness& harness, const SequenceWatch& watch, TestResult& part) {
  part.expect(harness.fail_safe_seen(), "fail-safe never taken");
  part.expect(watch.resumes.empty(), "core 0 resumed " + std::to_string(watch.resumes.size()) + " times after escalation");
  part.expect(watch.readies_after_fail_safe == 0,
              "a core 0 ready was high in " + std::to_string(watch.readies_after_fail_safe) + " cycles after fail-safe");
  part.expect(watch.system_requests_after_fail_safe == 0,
              std::to_string(watch.system_requests_after_fail_safe) + " system requests were taken after fail-safe");
}

// ----------------------------------------------------------------------------
// Data write burst
// ----------------------------------------------------------------------------
// The stand-ins are parked and each core port is driven by its own copy of a
// small script, so core 1 behaves exactly as core 0 does, two cycles later.
// The script presents an AW with AWLEN above 0 together with its first W
// beat, the other beats back to back, and a normal read in the cycle after
// the last beat. It retires the store in that cycle, the load in the cycle
// after its data and a nop after it, which commits both.
struct BurstCase {
  const char* label;
  uint8_t awlen;
  int beats;       // beats that the gate takes: up to WLAST or AWLEN+1
  int wlast;       // beat that carries WLAST, -1 for none
};

constexpr uint32_t STORE_INSN = 0x0063A023u;   // sw x6, 0(x7)
constexpr uint32_t LOAD_INSN = 0x00042283u;    // lw x5, 0(x8)
constexpr uint32_t NOP_INSN = 0x00000013u;

struct BurstScript {
  uint64_t start = 0;
  bool aw_done = false, read_done = false;
  int beat = 0;
  int records = 0;
  uint64_t aw_cycle = 0, read_cycle = 0;
  std::vector<uint64_t> beat_cycles;
  std::vector<ResponseBeat> responses, reads;
  int refused_during_beats = 0;   // cycles with AWREADY or ARREADY high between the first and the last beat
};

void top_write_burst(const std::string& dir, TestResult& result) {
  constexpr uint64_t START = 60;
  constexpr uint32_t WRITE_ADDRESS = ksl::RAM_BASE + 0x300, READ_ADDRESS = ksl::RAM_BASE + 0x40;
  constexpr uint8_t WRITE_ID = 2, READ_ID = 1;
  const BurstCase cases[] = {{"wlast", 3, 4, 3}, {"early_wlast", 3, 2, 1}, {"no_wlast", 1, 2, -1}};
  for (const auto& item : cases) {
    HarnessConfig config = program_config(dir, "ldst", 91);
    config.park_cores = true;
    config.planted_breaks = {"presented a write of length " + std::to_string(item.awlen + 1),
                             "presented a W beat without WLAST"};
    KslHarness harness(config);
    TestResult part;
    part.name = result.name + "/" + item.label;
    if (!harness.loaded()) {
      result.failures.push_back(part.name + ": program not loaded: " + harness.load_error());
      continue;
    }
    auto scripts = std::make_shared<std::array<BurstScript, 2>>();
    (*scripts)[0].start = START;
    (*scripts)[1].start = START + 2;
    auto system_writes_shown = std::make_shared<int>(0);
    BurstCase shape = item;

    harness.check_parked_ports(true);
    harness.drive_override = [scripts, shape](KslHarness& h, int core, CoreOutputs& out) {
      BurstScript& script = (*scripts)[core];
      clear_requests(out);
      if (h.cycle() < script.start) return;
      if (!script.aw_done) {
        request_write_address(out, WRITE_ID, WRITE_ADDRESS);
        out.awlen = shape.awlen;
      }
      if (script.beat < shape.beats) {
        request_write_data(out, 0xC0DE0000u + static_cast<uint32_t>(script.beat));
        out.wlast = script.beat == shape.wlast;
      }
      bool burst_over = script.aw_done && script.beat == shape.beats && h.cycle() > script.beat_cycles.back();
      if (burst_over && !script.read_done) request_read(out, READ_ID, READ_ADDRESS);

      // Store, then load and nop records, one per cycle
      bool loaded = !script.reads.empty() && h.cycle() > script.reads.front().cycle;
      if (burst_over && script.records == 0) {
        out.retire_valid = true;
        out.retire_pc = ksl::RESET_PC;
        out.retire_insn = STORE_INSN;
      } else if (loaded && script.records == 1) {
        out.retire_valid = true;
        out.retire_pc = ksl::RESET_PC + 4;
        out.retire_insn = LOAD_INSN;
        out.retire_rd_addr = 5;
        out.retire_rd_data = script.reads.front().data;
      } else if (loaded && script.records == 2) {
        out.retire_valid = true;
        out.retire_pc = ksl::RESET_PC + 8;
        out.retire_insn = NOP_INSN;
      }
    };
    harness.on_inputs = [scripts, shape, system_writes_shown](KslHarness& h, const CoreInputs* in) {
      Vksl_dual_top* top = h.dut();
      if (top->rst_n && (top->m_data_awvalid || top->m_data_wvalid)) (*system_writes_shown)++;
      for (int core = 0; core < 2; core++) {
        BurstScript& script = (*scripts)[core];
        const CoreOutputs& out = h.driven(core);
        if (h.cycle() < script.start) continue;
        bool extra_beat = !script.beat_cycles.empty() && script.beat < shape.beats;
        if (extra_beat && (in[core].awready || in[core].arready)) script.refused_during_beats++;
        if (out.awvalid && in[core].awready) {
          script.aw_done = true;
          script.aw_cycle = h.cycle();
        }
        if (out.wvalid && in[core].wready) {
          script.beat++;
          script.beat_cycles.push_back(h.cycle());
        }
        if (out.arvalid && in[core].arready) {
          script.read_done = true;
          script.read_cycle = h.cycle();
        }
        if (out.retire_valid) script.records++;
        if (in[core].bvalid && out.bready) script.responses.push_back({h.cycle(), in[core].bid, in[core].bresp, 0, true});
        if (in[core].rvalid && out.rready)
          script.reads.push_back({h.cycle(), in[core].rid, in[core].rresp, in[core].rdata, in[core].rlast});
      }
    };
    // Both copies see the same port values from reset on, so the compare stays quiet
    harness.reset();
    harness.step(START + 300 - harness.cycle());
    harness.on_inputs = nullptr;

    // Core 0: AW with the first beat, the other beats back to back, AWREADY and ARREADY low up to the last beat
    const BurstScript& lead = (*scripts)[0];
    part.expect(lead.aw_cycle == START && !lead.beat_cycles.empty() && lead.beat_cycles[0] == START,
                "AW and the first W beat were not accepted together in cycle " + std::to_string(START));
    part.expect(static_cast<int>(lead.beat_cycles.size()) == item.beats,
                "core 0 had " + std::to_string(lead.beat_cycles.size()) + " W beats accepted, expected " +
                    std::to_string(item.beats));
    for (size_t index = 1; index < lead.beat_cycles.size(); index++)
      part.expect(lead.beat_cycles[index] == START + index,
                  "W beat " + std::to_string(index) + " accepted in cycle " + std::to_string(lead.beat_cycles[index]) +
                      ", expected " + std::to_string(START + index));
    part.expect(lead.refused_during_beats == 0, "AWREADY or ARREADY high in " +
                                                    std::to_string(lead.refused_during_beats) +
                                                    " cycles during the extra W beats");
    uint64_t last = lead.beat_cycles.empty() ? 0 : lead.beat_cycles.back();
    part.expect(lead.read_done && lead.read_cycle == last + 1,
                "the read presented after the last beat was accepted in cycle " + std::to_string(lead.read_cycle) +
                    ", expected " + std::to_string(last + 1));

    // One posted OKAY for the burst after its last beat, and the read answered from memory
    part.expect(lead.responses.size() == 1, "core 0 got " + std::to_string(lead.responses.size()) +
                                                " write responses, expected 1");
    if (lead.responses.size() == 1)
      part.expect(lead.responses[0].id == WRITE_ID && lead.responses[0].resp == 0 && lead.responses[0].cycle > last,
                  "write response has BID " + std::to_string(lead.responses[0].id) + ", BRESP " +
                      std::to_string(lead.responses[0].resp) + " in cycle " + std::to_string(lead.responses[0].cycle) +
                      ", expected BID " + std::to_string(WRITE_ID) + ", OKAY after cycle " + std::to_string(last));
    expect_read_answer(part, "core 0 ", lead.reads, READ_ID, ksl::read_image_word(harness.trace().image, READ_ADDRESS));

    // Core 1 sees the same handshakes and answers two cycles later
    const BurstScript& trail = (*scripts)[1];
    bool same = trail.aw_cycle == lead.aw_cycle + 2 && trail.read_cycle == lead.read_cycle + 2 &&
                trail.beat_cycles.size() == lead.beat_cycles.size() && trail.responses.size() == lead.responses.size() &&
                trail.reads.size() == lead.reads.size();
    for (size_t index = 0; same && index < lead.beat_cycles.size(); index++)
      same = trail.beat_cycles[index] == lead.beat_cycles[index] + 2;
    for (size_t index = 0; same && index < lead.responses.size(); index++)
      same = trail.responses[index].cycle == lead.responses[index].cycle + 2 &&
             trail.responses[index].id == lead.responses[index].id && trail.responses[index].resp == lead.responses[index].resp;
    for (size_t index = 0; same && index < lead.reads.size(); index++)
      same = trail.reads[index].cycle == lead.reads[index].cycle + 2 && trail.reads[index].data == lead.reads[index].data;
    part.expect(same, "core 1 did not see core 0's handshakes and answers two cycles later");

    // The burst never reaches the system, the read does once
    int reads = 0;
    for (const auto& access : harness.system().data_log) {
      if (access.write) continue;
      reads++;
      part.expect(access.addr == READ_ADDRESS, "system read of " + hex(access.addr) + ", expected " + hex(READ_ADDRESS));
    }
    part.expect(*system_writes_shown == 0,
                "m_data AWVALID or WVALID was high in " + std::to_string(*system_writes_shown) + " cycles");
    part.expect(reads == 1, std::to_string(reads) + " system reads, expected 1");
    uint32_t word = ksl::read_image_word(harness.system().ram, WRITE_ADDRESS);
    part.expect(word == ksl::read_image_word(harness.trace().image, WRITE_ADDRESS),
                "memory at the burst's address changed to " + hex(word));

    // Protocol source alone, with the write address, reacting with an interrupt
    expect_collector(harness, {bit(SOURCE_PROTOCOL), SOURCE_VALID | SOURCE_PROTOCOL, WRITE_ADDRESS, 0}, part);
    part.expect(harness.irq_fault(), "irq_fault_o low although the protocol source reacts with an interrupt");
    part.expect(!harness.fail_safe_seen(), "fail-safe taken");
    uint32_t mismatches = read_register(harness, ksl_reg::MM_STATUS, part);
    uint32_t rollbacks = read_register(harness, ksl_reg::RB_STATUS, part);
    uint32_t occupancy = read_register(harness, ksl_reg::OCC_STATUS, part);
    part.expect(mismatches == 0 && rollbacks == 0,
                "MM_STATUS " + hex(mismatches) + " and RB_STATUS " + hex(rollbacks) + ", expected 0 and 0");
    part.expect((occupancy & 0x7u) == 0, "hold buffer still holds " + std::to_string(occupancy & 0x7u) + " entries");
    // The script drives both copies through the register reads as well
    harness.drive_override = nullptr;
    harness.check_run(part, false);

    std::printf("NOTE %s: beats accepted in cycles", part.name.c_str());
    for (uint64_t cycle : lead.beat_cycles) std::printf(" %llu", static_cast<unsigned long long>(cycle));
    std::printf(", read accepted %llu, write response %llu\n", static_cast<unsigned long long>(lead.read_cycle),
                static_cast<unsigned long long>(lead.responses.empty() ? 0 : lead.responses[0].cycle));
    for (const auto& note : part.notes) result.notes.push_back(part.name + ": " + note);
    for (const auto& failure : part.failures) result.failures.push_back(part.name + ": " + failure);
  }
}

// ----------------------------------------------------------------------------
// Mismatch while the sequencer waits for the drain
// ----------------------------------------------------------------------------
// Data reads of normal memory are held by the system once the program runs,
// so the first rollback (a software injection) has a read to drain. A second
// injection after the pc write, with that read still held, lands in the drain
// wait and restarts the sequence. The read is answered after the restart.
void top_restart_in_drain(const std::string& dir, TestResult& result) {
  Case item{"drain_wait", program_config(dir, "ldst", 92)};
  struct Steps {
    int phase = 0;
    uint64_t hold_from = 0, second_injection = 0, pc_write = 0;
    bool read_held_at_second = false;
  };
  auto steps = std::make_shared<Steps>();
  item.prepare = [steps](KslHarness& harness, SequenceWatch& watch) {
    harness.unlock();
    SequenceWatch* seen = &watch;
    harness.on_cycle = [steps, seen](KslHarness& h) {
      switch (steps->phase) {
        case 0:
          if (h.core(0).retired() < 60) return;
          h.system().held_reads = {RAM_RANGE};
          steps->hold_from = h.cycle();
          steps->phase = 1;
          return;
        case 1:
          if (!read_held(h, steps->hold_from)) return;
          h.queue_write(ksl_reg::INJ_CMP, INJECT_RD_DATA);
          steps->phase = 2;
          return;
        case 2:
          if (seen->pc_writes.empty() || h.cycle() < seen->pc_writes.front() + 4) return;
          steps->pc_write = seen->pc_writes.front();
          steps->read_held_at_second = read_held(h, steps->hold_from);
          h.queue_write(ksl_reg::INJ_CMP, INJECT_RD_DATA);
          steps->second_injection = h.cycle();
          steps->phase = 3;
          return;
        case 3:
          if (h.resets_seen(0) < 2) return;
          h.system().held_reads.clear();
          steps->phase = 4;
          return;
        default:
          return;
      }
    };
  };
  item.verify = [steps](KslHarness& harness, const SequenceWatch& watch, TestResult& part) {
    part.expect(steps->phase == 4, "the case stopped in step " + std::to_string(steps->phase));
    part.expect(steps->read_held_at_second, "no data read was held when the second injection was made");
    const auto& events = harness.mismatches();
    part.expect(events.size() == 2, std::to_string(events.size()) + " mismatch events, expected 2");
    if (events.size() == 2) {
      bool in_drain = events[1].cycle > steps->pc_write && (watch.resumes.empty() || watch.resumes.front() > events[1].cycle);
      part.expect(in_drain, "the second mismatch event in cycle " + std::to_string(events[1].cycle) +
                                " did not fall between the pc write and the resume");
    }
    part.expect(watch.reset_fall.size() == 2 && harness.resets_seen(1) == 2,
                "cores reset " + std::to_string(watch.reset_fall.size()) + " and " +
                    std::to_string(harness.resets_seen(1)) + " times, expected 2 each");
    part.expect(watch.resumes.size() == 1, "core 0 resumed " + std::to_string(watch.resumes.size()) + " times, expected once");
    if (!events.empty() && watch.resumes.size() == 1)
      expect_rollbacks(harness, 2, events.front().cycle, watch.resumes.front(), part);
    uint32_t status = read_register(harness, ksl_reg::MM_STATUS, part);
    part.expect(status == ((2u << 16) | RD_DATA_CODE), "MM_STATUS reads " + hex(status) + ", expected " +
                                                           hex((2u << 16) | RD_DATA_CODE));
    expect_collector(harness, {bit(SOURCE_MISMATCH), SOURCE_VALID | SOURCE_MISMATCH, RD_DATA_CODE, STATUS_MULTIPLE}, part);
  };
  run_case(dir, result, item);
}

// ----------------------------------------------------------------------------
// Halt time-out
// ----------------------------------------------------------------------------
// Both copies keep halt acknowledge low after the first core reset, so the
// halt wait times out and the sequence restarts. They acknowledge after the
// second reset and the rollback completes.
void top_halt_timeout(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint32_t timeout;
    bool write;
  } cases[] = {{"reset_value", 0x40, false}, {"short", 0x20, true}};
  for (const auto& entry : cases) {
    Case item{entry.label, program_config(dir, "arith", 93)};
    if (entry.write) item.config.setup_writes = {{ksl_reg::HALT_TMO, entry.timeout}};
    uint32_t timeout = entry.timeout;
    auto cleared = std::make_shared<bool>(false);
    item.prepare = [cleared](KslHarness& harness, SequenceWatch&) {
      harness.unlock();
      if (!harness.trace().has_symbol("straight_line")) throw std::runtime_error("symbol missing: straight_line");
      uint32_t pc = harness.trace().symbol("straight_line");
      harness.apb_write_at_retire(pc, 0, ksl_reg::INJ_CMP, INJECT_RD_DATA);
      // The mismatch is cleared from the first-fault register, so that the time-out is captured
      harness.on_cycle = [cleared](KslHarness& h) {
        if (*cleared || h.mismatches().empty()) return;
        h.queue_write(ksl_reg::FAULT_CLEAR, 1);
        *cleared = true;
      };
      harness.drive_override = [](KslHarness& h, int core, CoreOutputs& out) {
        if (h.resets_seen(core) < 2) out.halt_ack = false;
      };
    };
    item.verify = [timeout](KslHarness& harness, const SequenceWatch& watch, TestResult& part) {
      part.expect(harness.mismatches().size() == 1,
                  std::to_string(harness.mismatches().size()) + " mismatch events, expected 1");
      part.expect(watch.reset_fall.size() == 2 && watch.reset_rise.size() == 2,
                  "core 0 reset " + std::to_string(watch.reset_fall.size()) + " times, expected 2");
      if (watch.reset_fall.size() == 2 && !watch.reset_rise.empty()) {
        long wait = static_cast<long>(watch.reset_fall[1]) - static_cast<long>(watch.reset_rise[0]);
        std::printf("MEASURE %s halt_timeout second core reset %ld cycles after the first release (HALT_TMO %u)\n",
                    part.name.c_str(), wait, timeout);
        part.expect(wait >= static_cast<long>(timeout) && wait <= static_cast<long>(timeout) + 1,
                    "second core reset " + std::to_string(wait) + " cycles after the halt wait began, HALT_TMO is " +
                        std::to_string(timeout));
      }
      part.expect(watch.resumes.size() == 1, "core 0 resumed " + std::to_string(watch.resumes.size()) + " times, expected once");
      if (!harness.mismatches().empty() && watch.resumes.size() == 1)
        expect_rollbacks(harness, 2, harness.mismatches().front().cycle, watch.resumes.front(), part);
      uint32_t setting = read_register(harness, ksl_reg::HALT_TMO, part);
      part.expect(setting == timeout, "HALT_TMO reads " + hex(setting) + ", expected " + hex(timeout));
      expect_collector(harness,
                       {bit(SOURCE_MISMATCH) | bit(SOURCE_HALT_TMO), SOURCE_VALID | SOURCE_HALT_TMO, 0, 0}, part);
      part.expect(harness.irq_fault(), "irq_fault_o low although the halt time-out reacts with an interrupt");
    };
    run_case(dir, result, item);
  }
}

// ----------------------------------------------------------------------------
// Drain time-out, escalation cause 3
// ----------------------------------------------------------------------------
// A software rollback request while the system holds a data read, which it
// never answers.
void top_drain_timeout(const std::string& dir, TestResult& result) {
  const struct {
    const char* label;
    uint32_t timeout;
    bool write;
  } cases[] = {{"reset_value", 0x100, false}, {"short", 0x40, true}};
  for (const auto& entry : cases) {
    Case item{entry.label, program_config(dir, "ldst", 94)};
    if (entry.write) item.config.setup_writes = {{ksl_reg::DRAIN_TMO, entry.timeout}};
    item.config.watchdog = 20000;
    item.complete = false;
    uint32_t timeout = entry.timeout;
    auto phase = std::make_shared<int>(0);
    auto hold_from = std::make_shared<uint64_t>(0);
    item.prepare = [phase, hold_from](KslHarness& harness, SequenceWatch&) {
      harness.on_cycle = [phase, hold_from](KslHarness& h) {
        if (*phase == 0 && h.core(0).retired() >= 60) {
          h.system().held_reads = {RAM_RANGE};
          *hold_from = h.cycle();
          *phase = 1;
        } else if (*phase == 1 && read_held(h, *hold_from)) {
          h.queue_write(ksl_reg::SW_CMD, 1);
          *phase = 2;
        }
      };
    };
    item.verify = [timeout, phase](KslHarness& harness, const SequenceWatch& watch, TestResult& part) {
      part.expect(*phase == 2, "no data read was held, so the rollback was never requested");
      part.expect(harness.mismatches().empty(), std::to_string(harness.mismatches().size()) + " mismatch events, expected 0");
      part.expect(!watch.reset_fall.empty() && !watch.pc_writes.empty(),
                  "the rollback never reset core 0 or never wrote its pc");
      expect_escalated(harness, watch, part);
      if (!watch.reset_fall.empty() && watch.fail_safe) {
        // Core 0's reset is asserted in the cycle after the trigger
        long after = static_cast<long>(watch.fail_safe) - static_cast<long>(watch.reset_fall.front() - 1);
        std::printf("MEASURE %s drain_timeout fail_safe %ld cycles after the trigger (DRAIN_TMO %u)\n", part.name.c_str(),
                    after, timeout);
        part.expect(after > static_cast<long>(timeout) && after <= static_cast<long>(timeout) + 8,
                    "fail-safe " + std::to_string(after) + " cycles after the trigger, DRAIN_TMO is " +
                        std::to_string(timeout));
      }
      expect_rollbacks(harness, 1, 0, 0, part);
      uint32_t setting = read_register(harness, ksl_reg::DRAIN_TMO, part);
      part.expect(setting == timeout, "DRAIN_TMO reads " + hex(setting) + ", expected " + hex(timeout));
      // The escalation and the drain time-out pulse together, so the lower source is captured with both flagged
      expect_collector(harness,
                       {bit(SOURCE_ESCALATION) | bit(SOURCE_DRAIN_TMO), SOURCE_VALID | SOURCE_ESCALATION,
                        (1u << 16) | CAUSE_DRAIN_TMO, STATUS_MULTIPLE | STATUS_FAIL_SAFE},
                       part);
    };
    run_case(dir, result, item);
  }
}

// ----------------------------------------------------------------------------
// Uncorrectable word in the restore stream, escalation cause 2
// ----------------------------------------------------------------------------
// A double flip in mscratch's shadow word, which no instruction after the
// start code writes, and a software rollback request. Scrub is off and the
// shadow uncorrectable source is disabled, so the escalation is the only
// fault captured.
void top_restore_ue(const std::string& dir, TestResult& result) {
  constexpr uint32_t MSCRATCH_WORD = 35;
  constexpr uint32_t INJECT_DOUBLE = 0x80000000u | (1u << 30) | (9u << 16) | (3u << 8) | MSCRATCH_WORD;
  constexpr uint32_t REACT_INT0_SHADOW_UE_OFF = 0x11501553u;
  Case item{"mscratch", program_config(dir, "arith", 95)};
  item.config.setup_writes = {{ksl_reg::CTRL, 1}, {ksl_reg::REACT_INT0, REACT_INT0_SHADOW_UE_OFF}};
  item.config.watchdog = 20000;
  item.complete = false;
  auto queued = std::make_shared<bool>(false);
  item.prepare = [queued](KslHarness& harness, SequenceWatch&) {
    harness.on_cycle = [queued](KslHarness& h) {
      if (*queued || h.core(0).retired() < 60) return;
      h.queue_write(ksl_reg::INJ_ECC, INJECT_DOUBLE);
      h.queue_write(ksl_reg::SW_CMD, 1);
      *queued = true;
    };
  };
  item.verify = [](KslHarness& harness, const SequenceWatch& watch, TestResult& part) {
    part.expect(harness.mismatches().empty(), std::to_string(harness.mismatches().size()) + " mismatch events, expected 0");
    part.expect(watch.reset_fall.size() == 1, "core 0 reset " + std::to_string(watch.reset_fall.size()) + " times, expected once");
    expect_escalated(harness, watch, part);
    part.expect(watch.pc_writes.empty(), "the pc was written although the restore stream held an uncorrectable word");
    expect_rollbacks(harness, 1, 0, 0, part);
    expect_collector(harness,
                     {bit(SOURCE_ESCALATION) | bit(SOURCE_SHADOW_UE), SOURCE_VALID | SOURCE_ESCALATION,
                      (1u << 16) | CAUSE_RESTORE_UE, STATUS_FAIL_SAFE},
                     part);
    uint32_t ecc = read_register(harness, ksl_reg::ECC_STATUS, part);
    std::printf("NOTE %s: ECC_STATUS %s\n", part.name.c_str(), hex(ecc).c_str());
    part.expect((ecc & 0xFFFFu) == 0 && (ecc >> 16) >= 1,
                "ECC_STATUS reads " + hex(ecc) + ", expected no corrected and at least one uncorrectable word");
  };
  run_case(dir, result, item);
}

}  // namespace

const std::vector<TestCase>& sequencer_tests() {
  static const std::vector<TestCase> tests = {
      {"top_write_burst", top_write_burst},
      {"top_restart_in_drain", top_restart_in_drain},
      {"top_halt_timeout", top_halt_timeout},
      {"top_drain_timeout", top_drain_timeout},
      {"top_restore_ue", top_restore_ue},
  };
  return tests;
}
