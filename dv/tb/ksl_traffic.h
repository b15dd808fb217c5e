// ============================================================================
// ksl_traffic.h : scripted data traffic at a core's ports
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "ksl_core.h"

// ----------------------------------------------------------------------------
// Script
// ----------------------------------------------------------------------------
struct TrafficOp {
  enum Kind { LOAD, STORE };
  Kind     kind = LOAD;
  uint32_t address = 0;        // word aligned, normal memory
  uint32_t data = 0;           // store data
  uint8_t  strobe = 0xF;
  int      w_delay = 0;        // store: W first shown this many cycles after AW (0: together)
  int      w_from_load = -1;   // store: W carries this earlier load's data, shown once it has arrived
  bool     next_after_aw = false;  // store: a younger load may start once AW has been shown
  int      gap = 0;            // idle cycles before this request starts
};

// ----------------------------------------------------------------------------
// Core
// ----------------------------------------------------------------------------
// Presents the script in program order, as a core keeping the contract would:
// at most four data requests accepted and not retired and four owed a
// response, a load and a store never first shown in the same cycle, one
// record per cycle in program order, and no more than RETIRE_AHEAD records
// after the last instruction beat. Fetch runs continuously in 16-beat bursts,
// and data requests start after the first instruction beat.
// Its outputs depend only on its inputs, so both copies behave alike.
class TrafficCore {
 public:
  TrafficCore(int id, const std::vector<TrafficOp>& script, uint32_t code_base);

  const CoreOutputs& outputs() const { return out_; }
  void clock(const CoreInputs& in, uint64_t cycle);
  bool finished() const { return retired_ == static_cast<int>(script_.size()) && owed_ == 0; }
  const std::vector<std::string>& errors() const { return errors_; }
  uint32_t load_data(int index) const { return ops_[index].value; }
  bool load_answered(int index) const { return ops_[index].answered; }
  uint64_t retire_cycle(int index) const { return ops_[index].retired; }   // cycle its record was shown
  int retired() const { return retired_; }

 private:
  struct State {
    bool started = false, ar_taken = false, aw_taken = false, w_taken = false;
    bool aw_shown = false, w_shown = false, answered = false;
    uint64_t aw_first = 0, answered_at = 0, retired = 0;
    uint32_t value = 0;
  };

  void error(const std::string& text);
  void start_requests(uint64_t cycle);
  void show_store(int index, uint64_t cycle);
  bool room() const;

  int id_;
  std::vector<TrafficOp> script_;
  std::vector<State> ops_;
  uint32_t code_base_;
  CoreOutputs out_;
  bool out_of_reset_ = false;

  int next_ = 0;         // next script entry to start
  int retired_ = 0;      // records shown
  int unretired_ = 0;    // started and not retired
  int owed_ = 0;         // started and owed a response
  int gap_left_ = -1;
  int load_shown_ = -1, store_shown_ = -1;   // entries whose requests are on the ports
  std::deque<int> read_ids_[4], write_ids_[4];
  uint8_t next_id_ = 0;

  bool fetched_ = false;   // data requests wait for the first instruction beat
  int since_beat_ = 0;
  int bursts_ = 0;
  uint32_t fetch_offset_ = 0;
  uint8_t fetch_id_ = 0;
  std::vector<std::string> errors_;
};
