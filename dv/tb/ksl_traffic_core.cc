// ============================================================================
// ksl_traffic_core.cc : core stand-in issuing a fixed list of accesses
// ============================================================================
#include "ksl_traffic_core.h"

#include <algorithm>
#include <cstdio>
#include <map>

namespace {

constexpr uint32_t INSN_LW = (10u << 15) | (2u << 12) | (5u << 7) | 0x03u;   // lw x5, 0(x10)
constexpr uint32_t INSN_SW = (6u << 20) | (10u << 15) | (2u << 12) | 0x23u;  // sw x6, 0(x10)
constexpr uint32_t INSN_LW_X0 = (10u << 15) | (2u << 12) | 0x03u;                // lw x0, 0(x10)
constexpr uint32_t INSN_CSRW_MTVEC = 0x30529073u;                               // csrw mtvec, t0
constexpr uint32_t INSN_CSRW_MEPC = 0x34129073u;                                // csrw mepc, t0
constexpr uint16_t CSR_MTVEC = 0x305, CSR_MEPC = 0x341;
constexpr uint8_t LOAD_RD = 5;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

void op_values(const std::vector<MemoryOp>& ops, const std::vector<uint8_t>& image, std::vector<uint32_t>& values) {
  std::map<uint32_t, uint32_t> memory;
  values.assign(ops.size(), 0);
  for (size_t index = 0; index < ops.size(); index++) {
    const MemoryOp& op = ops[index];
    uint32_t word = op.address & ~3u;
    if (!op.store && op.fault) continue;
    if (!op.store) {
      auto found = memory.find(word);
      values[index] = found != memory.end() ? found->second : ksl::read_image_word(image, word);
      continue;
    }
    values[index] = op.source >= 0 ? values[op.source] + op.data : op.data;
    memory[word] = values[index];
  }
}

// ----------------------------------------------------------------------------
// Stand-in
// ----------------------------------------------------------------------------
TrafficCore::TrafficCore(const std::vector<MemoryOp>* ops, const std::vector<uint32_t>* values, int start_delay,
                         bool traps)
    : ops_(ops), values_(values), start_delay_(start_delay), traps_enabled_(traps), prologue_done_(!traps) {
  timing_.resize(ops->size());
  loaded_.assign(ops->size(), 0);
  out_.irready = out_.rready = out_.bready = true;
}

void TrafficCore::error(const std::string& text) {
  if (errors_.size() < 8) errors_.push_back(text);
}

void TrafficCore::clock(const CoreInputs& in, uint64_t cycle) {
  // Synchronous reset: the outputs of reset show in the first cycle after it, readies high
  if (!in.rst_n) {
    bool restart = state_ != State::RESET;
    state_ = State::RESET;
    halt_after_reset_ = in.halt_req;
    out_ = CoreOutputs();
    out_.irready = out_.rready = out_.bready = true;
    if (restart) {
      // a load that retired before its data may lose its answer to the reset
      bool owed = std::any_of(reads_.begin(), reads_.end(), [this](const Pending& read) { return !(*ops_)[read.op].early; });
      if (current_ >= 0 || owed || !writes_.empty() || retire_ != next_)
        error("reset in cycle " + std::to_string(cycle) + " with accesses not retired or not answered");
      dropped_reads_ += static_cast<int>(reads_.size());
      trap_ = Trap::NONE;
      current_ = -1;
      aw_done_ = w_done_ = false;
      reads_.clear();
      writes_.clear();
      next_ = retire_;
    }
    fetch_outstanding_ = 0;
    since_beat_ = 0;
    restored_pc_valid_ = false;
    return;
  }
  if (state_ == State::RESET) {
    state_ = halt_after_reset_ || in.halt_req ? State::HALT_RECORD : State::RUN;
    out_of_reset_ = cycle;
    cycles_run_ = 0;
  }
  cycles_run_++;

  take_responses(in, cycle);
  next_outputs(in, cycle);
}

void TrafficCore::take_responses(const CoreInputs& in, uint64_t cycle) {
  // request handshakes
  if (current_ >= 0) {
    const MemoryOp& op = (*ops_)[current_];
    uint8_t id = static_cast<uint8_t>(current_ & 3);
    if (!op.store && out_.arvalid && in.arready) {
      timing_[current_].taken = cycle;
      reads_.push_back({current_, id});
      current_ = -1;
    } else if (op.store) {
      aw_done_ = aw_done_ || (out_.awvalid && in.awready);
      w_done_ = w_done_ || (out_.wvalid && in.wready);
      if (aw_done_ && w_done_) {
        timing_[current_].taken = cycle;
        writes_.push_back({current_, id});
        current_ = -1;
      }
    }
  }
  if (out_.iarvalid && in.iarready) fetch_outstanding_++;

  // responses, oldest of their ID first
  auto answer = [&](std::deque<Pending>& waiting, uint8_t id, const char* what) -> int {
    for (auto entry = waiting.begin(); entry != waiting.end(); ++entry) {
      if (entry->id != id) continue;
      int op = entry->op;
      waiting.erase(entry);
      timing_[op].answered = cycle;
      return op;
    }
    error(std::string(what) + " with ID " + std::to_string(id) + " and nothing waiting in cycle " + std::to_string(cycle));
    return -1;
  };
  if (in.rvalid && out_.rready) {
    int op = answer(reads_, in.rid, "read data");
    if (op >= 0) {
      loaded_[op] = in.rdata;
      timing_[op].resp = in.rresp;
      const MemoryOp& access = (*ops_)[op];
      if (access.fault && in.rresp == 0)
        error("load " + std::to_string(op) + " at " + hex(access.address) + " answered OKAY, an error was predicted");
      else if (!in.rlast || (!access.fault && (in.rresp != 0 || in.rdata != (*values_)[op])))
        error("load " + std::to_string(op) + " at " + hex(access.address) + " returned " + hex(in.rdata) +
              " with response " + std::to_string(in.rresp) + ", expected " + hex((*values_)[op]));
    }
  }
  if (in.bvalid && out_.bready) {
    int op = answer(writes_, in.bid, "write response");
    if (op >= 0 && in.bresp != 0) error("store " + std::to_string(op) + " answered with " + std::to_string(in.bresp));
  }
  if (in.irvalid && out_.irready && in.irlast) fetch_outstanding_--;

  // records of this cycle; one shown in the cycle of a beat counts against the beat before it
  if (out_.retire_valid) {
    since_beat_++;
    if (out_.retire_trap && out_.retire_cause == ksl::CAUSE_HALT) {
      state_ = State::HALTED;
    } else if (!prologue_done_) {
      prologue_done_ = true;
    } else if (out_.retire_trap) {
      timing_[retire_].retired = cycle;
      trap_ = Trap::ENTRY;
      traps_++;
    } else if (trap_ == Trap::ENTRY) {
      trap_ = Trap::SET_MEPC;
    } else if (trap_ == Trap::SET_MEPC) {
      trap_ = Trap::NONE;
      retire_++;
    } else {
      timing_[retire_].retired = cycle;
      retire_++;
    }
  }
  if (in.irvalid && out_.irready) since_beat_ = 0;

  // restore port
  if (in.restore_csr_we) restored_csrs_[in.restore_csr_addr] = in.restore_csr_data;
  if (in.restore_pc_we) {
    restored_pc_ = in.restore_pc;
    restored_pc_valid_ = true;
  }
}

bool TrafficCore::record_due(uint64_t cycle) const {
  if (retire_ >= next_ || since_beat_ >= ksl::RETIRE_AHEAD) return false;
  if (retire_ == current_) return false;
  const MemoryOp& op = (*ops_)[retire_];
  const OpTiming& timing = timing_[retire_];
  if (op.store || op.early) return timing.taken != 0 && timing.taken <= cycle;
  if (traps_enabled_ && timing.resp != 0) return false;
  return timing.answered != 0 && timing.answered <= cycle;
}

bool TrafficCore::fault_due(uint64_t cycle) const {
  if (!traps_enabled_ || retire_ >= next_ || retire_ == current_ || since_beat_ >= ksl::RETIRE_AHEAD) return false;
  const MemoryOp& op = (*ops_)[retire_];
  const OpTiming& timing = timing_[retire_];
  return !op.store && !op.early && timing.answered != 0 && timing.answered <= cycle && timing.resp != 0;
}

bool TrafficCore::fault_unanswered() const {
  for (int index = retire_; index < next_; index++)
    if ((*ops_)[index].fault && !(*ops_)[index].early) return true;
  return false;
}

// Prologue, load access fault and handler records; the handler's mret returns to the next access
void TrafficCore::present_trap_step() {
  out_.retire_valid = true;
  out_.retire_rd_addr = 0;
  out_.retire_rd_data = 0;
  if (!prologue_done_) {
    out_.retire_pc = ksl_traffic::BASE_PC - 4u;
    out_.retire_insn = INSN_CSRW_MTVEC;
    out_.retire_csr_we = true;
    out_.retire_csr_addr = CSR_MTVEC;
    out_.retire_csr_data = ksl_traffic::HANDLER_PC;
  } else if (trap_ == Trap::NONE) {
    out_.retire_pc = ksl_traffic::op_pc(retire_);
    out_.retire_insn = INSN_LW;
    out_.retire_csr_data = (*ops_)[retire_].address;
    out_.retire_trap = true;
    out_.retire_cause = ksl::CAUSE_LOAD_ACCESS;
  } else if (trap_ == Trap::ENTRY) {
    out_.retire_pc = ksl_traffic::HANDLER_PC;
    out_.retire_insn = INSN_CSRW_MEPC;
    out_.retire_csr_we = true;
    out_.retire_csr_addr = CSR_MEPC;
    out_.retire_csr_data = ksl_traffic::op_pc(retire_ + 1);
  } else {
    out_.retire_pc = ksl_traffic::HANDLER_PC + 4u;
    out_.retire_insn = ksl::INSN_MRET;
  }
}

void TrafficCore::present_record(int index) {
  const MemoryOp& op = (*ops_)[index];
  out_.retire_valid = true;
  out_.retire_pc = ksl_traffic::op_pc(index);
  out_.retire_insn = op.store ? INSN_SW : op.early ? INSN_LW_X0 : INSN_LW;
  out_.retire_rd_addr = op.store || op.early ? 0 : LOAD_RD;
  out_.retire_rd_data = op.store || op.early ? 0 : loaded_[index];
}

void TrafficCore::present_request(int index, uint64_t cycle) {
  const MemoryOp& op = (*ops_)[index];
  uint8_t id = static_cast<uint8_t>(index & 3);
  current_ = index;
  timing_[index].presented = cycle + 1;
  if (!op.store) {
    out_.arvalid = true;
    out_.arid = id;
    out_.araddr = op.address;
    out_.arsize = 2;
    out_.arburst = 1;
    out_.arcache = 2;
    return;
  }
  aw_done_ = w_done_ = false;
  out_.awvalid = true;
  out_.awid = id;
  out_.awaddr = op.address;
  out_.awsize = 2;
  out_.awburst = 1;
  out_.awcache = 2;
}

void TrafficCore::next_outputs(const CoreInputs& in, uint64_t cycle) {
  // channels whose handshake happened drop their valid
  if (out_.arvalid && in.arready) out_.arvalid = false;
  if (out_.awvalid && in.awready) out_.awvalid = false;
  if (out_.wvalid && in.wready) out_.wvalid = false;
  if (out_.iarvalid && in.iarready) out_.iarvalid = false;
  out_.retire_valid = false;
  out_.retire_trap = false;
  out_.retire_cause = 0;
  out_.retire_csr_we = false;
  out_.retire_csr_addr = 0;
  out_.retire_csr_data = 0;

  if (state_ == State::RUN && in.halt_req) state_ = State::HALTING;

  // halt at an access boundary, once every access has retired and been answered
  bool owed = std::any_of(reads_.begin(), reads_.end(), [this](const Pending& read) { return !(*ops_)[read.op].early; });
  bool idle = current_ < 0 && retire_ == next_ && !owed && writes_.empty() && prologue_done_;
  if (state_ == State::HALTING && idle) state_ = State::HALT_RECORD;
  if (state_ == State::HALT_RECORD && idle && since_beat_ < ksl::RETIRE_AHEAD) {
    out_.retire_valid = true;
    out_.retire_pc = ksl_traffic::op_pc(retire_);
    out_.retire_insn = 0;
    out_.retire_rd_addr = 0;
    out_.retire_rd_data = 0;
    out_.retire_trap = true;
    out_.retire_cause = ksl::CAUSE_HALT;
    return;
  }
  if (state_ == State::HALTED) {
    out_.halt_ack = true;
    if (!in.resume) return;
    int index = static_cast<int>((restored_pc_ - ksl_traffic::BASE_PC) / 4u);
    if (!restored_pc_valid_ || index != retire_)
      error("resumed in cycle " + std::to_string(cycle) + " at " + hex(restored_pc_) + ", the halt was at " +
            hex(ksl_traffic::op_pc(retire_)));
    out_.halt_ack = false;
    state_ = State::RUN;
    resumes_++;
  }
  if (state_ != State::RUN && state_ != State::HALTING) return;

  if (!started_ && cycles_run_ >= static_cast<uint64_t>(start_delay_)) started_ = true;
  bool record = false;
  bool trap_step = since_beat_ < ksl::RETIRE_AHEAD && ((!prologue_done_ && started_) || trap_ != Trap::NONE);
  if (trap_step || (prologue_done_ && fault_due(cycle))) {
    present_trap_step();
  } else if (prologue_done_ && record_due(cycle)) {
    record = true;
    present_record(retire_);
  }

  // a dependent store's W follows its load's data
  if (current_ >= 0 && (*ops_)[current_].store && !w_done_ && !out_.wvalid) {
    const MemoryOp& op = (*ops_)[current_];
    if (op.source < 0 || (timing_[op.source].answered && timing_[op.source].answered <= cycle)) {
      out_.wvalid = true;
      out_.wdata = op.source >= 0 ? loaded_[op.source] + op.data : op.data;
      out_.wstrb = 0xF;
      out_.wlast = true;
    }
  }

  if (!started_ || (state_ != State::RUN && state_ != State::HALTING)) return;

  // fetch
  if (!out_.iarvalid && fetch_outstanding_ < ksl_traffic::FETCH_BURSTS) {
    out_.iarvalid = true;
    out_.iarid = 0;
    out_.iaraddr = fetch_address_;
    out_.iarlen = ksl_traffic::FETCH_BEATS - 1;
    out_.iarsize = 2;
    out_.iarburst = 1;
    out_.iarcache = 2;
    out_.iarprot = 4;
    fetch_address_ = ksl_traffic::FETCH_BASE + ((fetch_address_ + 4u * ksl_traffic::FETCH_BEATS) & 0xFFFu);
  }

  // next access: four accepted and not retired, four without a response
  if (state_ != State::RUN || current_ >= 0 || next_ >= static_cast<int>(ops_->size()) || fault_unanswered()) return;
  int unretired = next_ - retire_ - (record ? 1 : 0);
  int unanswered = static_cast<int>(reads_.size() + writes_.size());
  if (unretired >= ksl::DATA_AHEAD || unanswered >= 4) return;
  present_request(next_, cycle);
  next_++;
  if ((*ops_)[current_].store && (*ops_)[current_].source < 0) {
    out_.wvalid = true;
    out_.wdata = (*values_)[current_];
    out_.wstrb = 0xF;
    out_.wlast = true;
  }
}

// ----------------------------------------------------------------------------
// Port timing of the triple build with every queue empty
// ----------------------------------------------------------------------------
int record_words(const CoreOutputs& out) {
  if (!out.retire_valid) return 0;
  if (out.retire_trap) return out.retire_cause == ksl::CAUSE_HALT ? 0 : 3;
  int words = out.retire_rd_addr != 0;
  if (out.retire_csr_we && ksl::shadow_csr_index(out.retire_csr_addr) >= 0) words++;
  return words;
}

IdealPorts::IdealPorts(int read_round_trip, int write_round_trip, int fetch_round_trip,
                       const std::vector<uint32_t>* values, const std::vector<MemoryOp>* ops, const ResetFill& fill)
    : read_(read_round_trip), write_(write_round_trip), fetch_(fetch_round_trip), fill_(fill), values_(values), ops_(ops) {
  for (size_t index = 0; index < ops->size(); index++)
    if (!(*ops)[index].store) load_index_.push_back(static_cast<int>(index));
}

// The words of the records ahead of the first beat are written one per cycle after the fill, and a record
// without a word behind one with words leaves a cycle after it. The youngest stays until it is confirmed.
uint64_t reset_fill_bound(const std::vector<int>& words_ahead, const ResetFill& fill) {
  int words = 0;
  bool older_words = false;
  for (size_t index = 0; index + 1 < words_ahead.size(); index++) {
    words += words_ahead[index];
    if (!words_ahead[index] && older_words) words++;
    older_words = older_words || words_ahead[index];
  }
  int bound = std::max(fill.earliest_beat, fill.last_word + 1 + words);
  return static_cast<uint64_t>(bound - fill.core_out_of_reset);
}

CoreInputs IdealPorts::inputs(const CoreOutputs& out, uint64_t cycle) {
  CoreInputs in;
  in.rst_n = true;
  in.iarready = in.arready = in.awready = in.wready = true;

  if (out.arvalid) {
    uint32_t data = loads_seen_ < static_cast<int>(load_index_.size()) ? (*values_)[load_index_[loads_seen_]] : 0;
    loads_seen_++;
    reads_.push_back({cycle + static_cast<uint64_t>(read_), out.arid, data, true});
  }
  aw_taken_ = aw_taken_ || out.awvalid;
  w_taken_ = w_taken_ || out.wvalid;
  if (out.awvalid) aw_id_ = out.awid;
  if (aw_taken_ && w_taken_) {
    writes_.push_back({cycle + static_cast<uint64_t>(write_), aw_id_, 0, true});
    aw_taken_ = w_taken_ = false;
  }
  if (out.iarvalid) {
    uint64_t first = cycle + static_cast<uint64_t>(fetch_);
    if (!beats_.empty() && beats_.back().cycle + 1 > first) first = beats_.back().cycle + 1;
    for (int beat = 0; beat <= out.iarlen; beat++)
      beats_.push_back({first + static_cast<uint64_t>(beat), out.iarid, 0, beat == out.iarlen});
  }

  auto due = [cycle](std::deque<Due>& queue) { return !queue.empty() && queue.front().cycle <= cycle; };
  if (due(reads_)) {
    in.rvalid = in.rlast = true;
    in.rid = reads_.front().id;
    in.rdata = reads_.front().data;
    reads_.pop_front();
  }
  if (due(writes_)) {
    in.bvalid = true;
    in.bid = writes_.front().id;
    writes_.pop_front();
  }
  if (due(beats_) && (first_beat_ || cycle >= reset_fill_bound(words_ahead_, fill_))) {
    if (!first_beat_) {
      first_beat_ = cycle;
      bounded_ = !late_record_;
    }
    in.irvalid = true;
    in.irid = beats_.front().id;
    in.irlast = beats_.front().last;
    beats_.pop_front();
  }

  // records ahead of the first beat; one shown in the beat's own cycle reaches the shadow state after it
  if (out.retire_valid && !first_beat_) {
    words_ahead_.push_back(record_words(out));
    uint64_t arrival = cycle + static_cast<uint64_t>(fill_.core_out_of_reset + fill_.record_arrival);
    if (arrival > static_cast<uint64_t>(fill_.last_word)) late_record_ = true;
  }
  return in;
}
