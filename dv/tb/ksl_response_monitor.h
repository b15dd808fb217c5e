// ============================================================================
// ksl_response_monitor.h : core-side responses held until their handshake
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "ksl_core.h"

// ----------------------------------------------------------------------------
// Monitor
// ----------------------------------------------------------------------------
// A read beat or write response shown to a core with its ready low must stay,
// with the same payload, until the handshake. Only rst_n or the core's own
// reset ends it. No response valid is shown to a core in a cycle in which its
// own cN_rst_n_o is low, the first cycle of that reset included. Every harness
// keeps one monitor for all its cores. The directed-test runners fail a test on
// any violation seen by any harness it built, and the random tests and
// campaigns fail a run on the violations of its own harness.
//
// A trailing copy sees core 0's responses a fixed number of cycles later, so
// its rule holds only while its ready equals core 0's of that earlier cycle.
// A copy whose ready differs has diverged, which the compare or the vote
// reports, and that cycle is not checked on the copy.
class ResponseMonitor {
 public:
  static constexpr size_t REPORT_LIMIT = 8;   // listed per harness

  // Violations of every harness in this process, one test per process
  static std::vector<std::string>& run_violations() {
    static std::vector<std::string> all;
    return all;
  }

  // Violations of this monitor alone, for runners that build several harnesses in one process
  const std::vector<std::string>& violations() const { return own_; }

  // Design outputs of this cycle toward one core and the readies driven to it, in.rst_n as sampled from
  // cN_rst_n_o, and the block's rst_n. Core 0 comes first in every cycle. A skew of 0 marks a core with ports
  // of its own (core 0, core 1 in split mode).
  void clock(uint64_t cycle, int core, int skew, bool block_reset, const CoreInputs& in, const CoreOutputs& out) {
    if (core < 0 || core >= MAX_CORES || skew < 0 || skew + 1 >= HISTORY) return;
    bool in_reset = block_reset || !in.rst_n;

    // The outputs are undefined at power-up until the first edge that samples rst_n low, so the reset rule
    // starts in the cycle after the first cycle with rst_n low.
    if (core == 0) {
      reset_sampled_ = reset_sampled_ || block_low_;
      block_low_ = block_reset;
    }
    Beat now[CHANNELS] = {{in.irvalid, out.irready, in.irid, in.irdata, in.irresp, in.irlast},
                          {in.rvalid, out.rready, in.rid, in.rdata, in.rresp, in.rlast},
                          {in.bvalid, out.bready, in.bid, 0, in.bresp, false}};
    if (core == 0)
      for (int channel = 0; channel < CHANNELS; channel++) {
        for (int age = HISTORY - 1; age > 0; age--) leading_[channel][age] = leading_[channel][age - 1];
        leading_[channel][0] = now[channel].ready;
      }
    for (int channel = 0; channel < CHANNELS; channel++) {
      if (reset_sampled_ && !in.rst_n && now[channel].valid) report_in_reset(cycle, core, channel, now[channel]);
      Beat& last = last_[core][channel];
      bool followed = skew == 0 || last.ready == leading_[channel][skew + 1];
      if (!in_reset && followed && last.valid && !last.ready && !now[channel].same(last))
        report(cycle, core, channel, last, now[channel]);
      last = in_reset ? Beat() : now[channel];
    }
  }

 private:
  static constexpr int CHANNELS = 3, MAX_CORES = 3, HISTORY = 4;

  struct Beat {
    bool valid = false, ready = false;
    uint8_t id = 0;
    uint32_t data = 0;
    uint8_t resp = 0;
    bool last = false;
    bool same(const Beat& other) const {
      return valid == other.valid && id == other.id && data == other.data && resp == other.resp && last == other.last;
    }
  };

  static std::string text(const Beat& beat, int channel) {
    char buffer[96];
    if (channel == 2)
      std::snprintf(buffer, sizeof buffer, "BVALID %d BREADY %d BID %u BRESP %u", beat.valid, beat.ready, beat.id,
                    beat.resp);
    else
      std::snprintf(buffer, sizeof buffer, "RVALID %d RREADY %d RID %u RDATA 0x%08x RRESP %u RLAST %d", beat.valid,
                    beat.ready, beat.id, beat.data, beat.resp, beat.last);
    return buffer;
  }

  static std::string port(int core, int channel) {
    static const char* const names[CHANNELS] = {"instr_r", "data_r", "data_b"};
    return "s_c" + std::to_string(core) + "_" + names[channel];
  }

  void report(uint64_t cycle, int core, int channel, const Beat& before, const Beat& after) {
    add(port(core, channel) + (after.valid ? " changed its payload" : " withdrawn") + " before the handshake in cycle " +
        std::to_string(cycle) + " (cycle " + std::to_string(cycle - 1) + ": " + text(before, channel) + "; cycle " +
        std::to_string(cycle) + ": " + text(after, channel) + ")");
  }

  void report_in_reset(uint64_t cycle, int core, int channel, const Beat& beat) {
    add(port(core, channel) + " shown with c" + std::to_string(core) + "_rst_n_o low in cycle " + std::to_string(cycle) +
        " (" + text(beat, channel) + ")");
  }

  void add(const std::string& message) {
    count_++;
    if (count_ == REPORT_LIMIT + 1) {
      run_violations().push_back("further violations follow, not listed");
      own_.push_back(run_violations().back());
    }
    if (count_ > REPORT_LIMIT) return;
    run_violations().push_back(message);
    own_.push_back(message);
  }

  Beat last_[MAX_CORES][CHANNELS];
  bool leading_[CHANNELS][HISTORY] = {};   // core 0's readies, this cycle first
  bool block_low_ = false, reset_sampled_ = false;
  uint64_t count_ = 0;
  std::vector<std::string> own_;
};
