// ============================================================================
// ksl_reset_watch.h : core-side responses around core resets, by cycle
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vksl_dual_top.h"
#include "ksl_harness.h"

namespace ksl_reset {

// ----------------------------------------------------------------------------
// Samples
// ----------------------------------------------------------------------------
enum Channel { INSTR_R = 0, DATA_R = 1, DATA_B = 2, CHANNELS = 3 };
const char* const CHANNEL_NAMES[CHANNELS] = {"instr_r", "data_r", "data_b"};
constexpr size_t LISTED = 6;   // cycles listed per finding

struct Beat {
  bool valid = false, ready = false;
  uint8_t id = 0, resp = 0;
  uint32_t data = 0;
  bool last = false;

  bool taken() const { return valid && ready; }
  bool operator==(const Beat& other) const {
    return valid == other.valid && ready == other.ready && id == other.id && resp == other.resp &&
           data == other.data && last == other.last;
  }
  std::string text(int channel) const {
    char buffer[96];
    if (channel == DATA_B)
      std::snprintf(buffer, sizeof buffer, "BVALID %d BREADY %d BID %u BRESP %u", valid, ready, id, resp);
    else
      std::snprintf(buffer, sizeof buffer, "RVALID %d RREADY %d RID %u RDATA 0x%08x RRESP %u RLAST %d", valid, ready,
                    id, data, resp, last);
    return buffer;
  }
};

struct CoreSample {
  Beat channel[CHANNELS];
  bool rst_n = false, halt_req = false, resume = false;
  bool aw_taken = false, w_taken = false, ar_taken = false, fetch_taken = false;
  bool requests = false;  // any request valid from the core
  bool readies = false;   // any request ready toward the core

  bool operator==(const CoreSample& other) const {
    for (int channel = 0; channel < CHANNELS; channel++)
      if (!(this->channel[channel] == other.channel[channel])) return false;
    return rst_n == other.rst_n && halt_req == other.halt_req && resume == other.resume &&
           aw_taken == other.aw_taken && w_taken == other.w_taken && ar_taken == other.ar_taken &&
           fetch_taken == other.fetch_taken && requests == other.requests && readies == other.readies;
  }
};

struct Sample {
  bool rst_n = false;          // block reset
  CoreSample core[2];
  bool system_read_taken = false, system_fetch_taken = false, system_write_answered = false;
#ifdef KSL_SPLIT_LOCK
  bool split_read_taken = false, split_fetch_taken = false, split_write_answered = false;
#endif
  uint8_t fail_safe = 0;
};

// One sample per cycle from cycle 0, taken in on_inputs, before the edge
class Recording {
 public:
  void sample(KslHarness& h, const CoreInputs* in) {
    uint64_t cycle = h.cycle();
    if (samples_.size() <= cycle) samples_.resize(cycle + 1);
    Sample& now = samples_[cycle];
    Vksl_dual_top* top = h.dut();
    now.rst_n = top->rst_n;
    for (int core = 0; core < 2; core++) {
      const CoreInputs& port = in[core];
      const CoreOutputs& out = h.driven(core);
      CoreSample& side = now.core[core];
      side.channel[INSTR_R] = {port.irvalid, out.irready, port.irid, port.irresp, port.irdata, port.irlast};
      side.channel[DATA_R] = {port.rvalid, out.rready, port.rid, port.rresp, port.rdata, port.rlast};
      side.channel[DATA_B] = {port.bvalid, out.bready, port.bid, port.bresp, 0, false};
      side.rst_n = port.rst_n;
      side.halt_req = port.halt_req;
      side.resume = port.resume;
      side.aw_taken = out.awvalid && port.awready;
      side.w_taken = out.wvalid && port.wready;
      side.ar_taken = out.arvalid && port.arready;
      side.fetch_taken = out.iarvalid && port.iarready;
      side.requests = out.iarvalid || out.arvalid || out.awvalid || out.wvalid;
      side.readies = port.iarready || port.arready || port.awready || port.wready;
    }
    now.system_read_taken = top->m_data_rvalid && top->m_data_rready;
    now.system_fetch_taken = top->m_instr_rvalid && top->m_instr_rready;
    now.system_write_answered = top->m_data_bvalid && top->m_data_bready;
#ifdef KSL_SPLIT_LOCK
    now.split_read_taken = top->m1_data_rvalid && top->m1_data_rready;
    now.split_fetch_taken = top->m1_instr_rvalid && top->m1_instr_rready;
    now.split_write_answered = top->m1_data_bvalid && top->m1_data_bready;
#endif
    now.fail_safe = top->fail_safe_o;
  }

  size_t size() const { return samples_.size(); }
  const Sample& at(uint64_t cycle) const { return samples_.at(cycle); }
  const CoreSample& core(uint64_t cycle, int index) const { return samples_.at(cycle).core[index]; }

  // A beat first shown in this cycle: valid, and not the same beat still waiting from the cycle before
  bool new_beat(uint64_t cycle, int index, int channel) const {
    if (cycle >= samples_.size() || !core(cycle, index).channel[channel].valid) return false;
    if (cycle == 0) return true;
    const Beat& before = core(cycle - 1, index).channel[channel];
    return !before.valid || before.ready;
  }

  // First cycle from "from" on in which the core's reset output falls, 0 for none
  uint64_t reset_fall(int index, uint64_t from) const {
    for (uint64_t cycle = from < 1 ? 1 : from; cycle < samples_.size(); cycle++)
      if (!core(cycle, index).rst_n && core(cycle - 1, index).rst_n) return cycle;
    return 0;
  }

  // First cycle from "from" on in which the core's halt request rises, 0 for none
  uint64_t halt_rise(int index, uint64_t from) const {
    for (uint64_t cycle = from < 1 ? 1 : from; cycle < samples_.size(); cycle++)
      if (core(cycle, index).halt_req && !core(cycle - 1, index).halt_req) return cycle;
    return 0;
  }

  uint64_t resume(int index, uint64_t from) const {
    for (uint64_t cycle = from; cycle < samples_.size(); cycle++)
      if (core(cycle, index).resume) return cycle;
    return 0;
  }

  // Cycles with the core's reset output low, cycle 0 left out: it comes before the first edge, so the
  // design's registers still hold their random start values
  std::vector<uint64_t> reset_cycles(int index) const {
    std::vector<uint64_t> cycles;
    for (uint64_t cycle = 1; cycle < samples_.size(); cycle++)
      if (!core(cycle, index).rst_n) cycles.push_back(cycle);
    return cycles;
  }

  // First cycle below "limit" in which the core-side samples of the two runs differ, or limit
  uint64_t first_difference(const Recording& other, uint64_t limit) const {
    for (uint64_t cycle = 0; cycle < limit; cycle++) {
      if (cycle >= samples_.size() || cycle >= other.samples_.size()) return cycle;
      for (int index = 0; index < 2; index++)
        if (!(core(cycle, index) == other.core(cycle, index))) return cycle;
    }
    return limit;
  }

 private:
  std::vector<Sample> samples_;
};

// ----------------------------------------------------------------------------
// Rules
// ----------------------------------------------------------------------------
// No response valid toward a core in a cycle in which its own reset output is low, the first cycle included
inline void check_reset_rule(const Recording& recording, int index, TestResult& part, uint64_t* checked = nullptr) {
  std::vector<std::string> seen;
  int count = 0;
  std::vector<uint64_t> cycles = recording.reset_cycles(index);
  for (uint64_t cycle : cycles) {
    const CoreSample& side = recording.core(cycle, index);
    bool first = cycle > 0 && recording.core(cycle - 1, index).rst_n;
    for (int channel = 0; channel < CHANNELS; channel++) {
      if (!side.channel[channel].valid) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back("s_c" + std::to_string(index) + "_" + CHANNEL_NAMES[channel] + " in cycle " +
                       std::to_string(cycle) + (first ? " (first reset cycle)" : "") + ": " +
                       side.channel[channel].text(channel));
    }
  }
  if (checked) *checked = cycles.size();
  if (!count) return;
  std::string text = "response valid high toward core " + std::to_string(index) + " with c" + std::to_string(index) +
                     "_rst_n_o low in " + std::to_string(count) + " cases:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

// No beat first shown to a core in a cycle in which its halt request was already high in the cycle before,
// because the freeze and the halt request come from one register and the freeze shows no new response
inline void check_freeze_rule(const Recording& recording, int index, TestResult& part) {
  std::vector<std::string> seen;
  int count = 0;
  for (uint64_t cycle = 2; cycle < recording.size(); cycle++) {
    const CoreSample& side = recording.core(cycle, index);
    if (!side.halt_req || !recording.core(cycle - 1, index).halt_req || !recording.at(cycle).rst_n) continue;
    for (int channel = 0; channel < CHANNELS; channel++) {
      if (!recording.new_beat(cycle, index, channel)) continue;
      count++;
      if (seen.size() < LISTED)
        seen.push_back("s_c" + std::to_string(index) + "_" + CHANNEL_NAMES[channel] + " in cycle " +
                       std::to_string(cycle) + ": " + side.channel[channel].text(channel));
    }
  }
  if (!count) return;
  std::string text = "new response shown to core " + std::to_string(index) + " while its halt request was high in " +
                     std::to_string(count) + " cases:";
  for (const auto& item : seen) text += " " + item;
  part.failures.push_back(text);
}

}  // namespace ksl_reset
