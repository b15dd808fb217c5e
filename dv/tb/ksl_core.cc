// ============================================================================
// ksl_core.cc : core stand-in replaying a Spike commit log
// ============================================================================
#include "ksl_core.h"

#include <algorithm>
#include <cstdio>

namespace {

constexpr uint8_t BURST_INCR = 1;
constexpr uint8_t BURST_WRAP = 2;
constexpr uint8_t CACHE_FETCH = 0x2;
constexpr uint8_t PROT_FETCH = 0x4;
constexpr uint8_t CACHE_DATA = 0x2;
constexpr int MAX_OUTSTANDING = 4;

// Buffered words are fetched again from this many records after a beat, so that
// a loop running from the buffer seldom meets the fetch-ahead bound. The
// value must not exceed the bound, or a core with every word buffered stalls for
// good. Some directed tests depend on the stand-in timing to the cycle:
// triple_late_device_read misses its case with 4 or 6 and
// top_model_store_after_load with 5.
constexpr int REFETCH_AT = 3;
static_assert(REFETCH_AT <= ksl::RETIRE_AHEAD, "a refetch must come before the bound");

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint8_t size_code(uint8_t bytes) { return bytes == 1 ? 0 : bytes == 2 ? 1 : 2; }

bool is_multiply(uint32_t insn) { return (insn & 0x7F) == 0x33 && ((insn >> 25) & 0x7F) == 1; }

}  // namespace

const char* upset_target_name(UpsetTarget target) {
  switch (target) {
    case UpsetTarget::REGISTER:        return "register";
    case UpsetTarget::PC:              return "pc";
    case UpsetTarget::FETCH_ARADDR:    return "fetch araddr";
    case UpsetTarget::FETCH_ARLEN:     return "fetch arlen";
    case UpsetTarget::FETCH_ARSIZE:    return "fetch arsize";
    case UpsetTarget::FETCH_ARBURST:   return "fetch arburst";
    case UpsetTarget::FETCH_ARID:      return "fetch arid";
    case UpsetTarget::DATA_ARADDR:     return "data araddr";
    case UpsetTarget::DATA_AWADDR:     return "data awaddr";
    case UpsetTarget::DATA_WDATA:      return "data wdata";
    case UpsetTarget::DATA_WSTRB:      return "data wstrb";
    case UpsetTarget::RETIRE_PC:       return "retire pc";
    case UpsetTarget::RETIRE_INSN:     return "retire insn";
    case UpsetTarget::RETIRE_RD_ADDR:  return "retire rd_addr";
    case UpsetTarget::RETIRE_RD_DATA:  return "retire rd_data";
    case UpsetTarget::RETIRE_CSR_DATA: return "retire csr_data";
    case UpsetTarget::RETIRE_TRAP:     return "retire trap";
    case UpsetTarget::RETIRE_CAUSE:    return "retire cause";
    case UpsetTarget::FETCH_RREADY:    return "fetch rready";
    case UpsetTarget::DATA_RREADY:     return "data rready";
    case UpsetTarget::DATA_BREADY:     return "data bready";
    case UpsetTarget::HALT_PC:         return "halt record pc";
  }
  return "?";
}

int upset_target_bits(UpsetTarget target) {
  switch (target) {
    case UpsetTarget::REGISTER: case UpsetTarget::PC: case UpsetTarget::FETCH_ARADDR: case UpsetTarget::DATA_ARADDR:
    case UpsetTarget::DATA_AWADDR: case UpsetTarget::DATA_WDATA: case UpsetTarget::RETIRE_PC:
    case UpsetTarget::RETIRE_INSN: case UpsetTarget::RETIRE_RD_DATA: case UpsetTarget::RETIRE_CSR_DATA:
    case UpsetTarget::HALT_PC:
      return 32;
    case UpsetTarget::FETCH_ARLEN: case UpsetTarget::RETIRE_CAUSE: return 8;
    case UpsetTarget::FETCH_ARSIZE: return 3;
    case UpsetTarget::FETCH_ARBURST: case UpsetTarget::FETCH_ARID: return 2;
    case UpsetTarget::DATA_WSTRB: return 4;
    case UpsetTarget::RETIRE_RD_ADDR: return 5;
    case UpsetTarget::RETIRE_TRAP: case UpsetTarget::FETCH_RREADY: case UpsetTarget::DATA_RREADY:
    case UpsetTarget::DATA_BREADY:
      return 1;
  }
  return 0;
}

CoreStandIn::CoreStandIn(int id, const Trace* trace, const CoreConfig& config)
    : id_(id), trace_(trace), config_(config) {
  reset_state();
}

uint32_t CoreStandIn::random() {
  // xorshift32, reseeded at every core reset so that both copies agree
  prng_ ^= prng_ << 13;
  prng_ ^= prng_ >> 17;
  prng_ ^= prng_ << 5;
  return prng_;
}

void CoreStandIn::reset_state() {
  prng_ = config_.seed ? config_.seed : 1;
  out_ = CoreOutputs();
  // The outputs of reset show in the first cycle after it, where the contract's readies already hold
  out_.irready = true;
  out_.rready = out_.bready = config_.ready_percent >= 100;
  state_ = State::RESET;
  pos_ = 0;
  phase_ = Phase::START;
  delay_ = 0;
  resume_delay_ = 0;
  record_pending_ = false;
  pc_count_.clear();
  fetch_buffer_.clear();
  fetch_inflight_.clear();
  for (auto& queue : fetch_queue_) queue.clear();
  fetch_outstanding_ = 0;
  next_fetch_id_ = 0;
  since_fetch_ = 0;
  stores_.clear();
  write_ids_.clear();
  load_outstanding_ = 0;
  early_load_pos_ = -1;
  load_answered_ = false;
  next_data_id_ = 0;
  writes_accepted_ = 0;
  writes_issued_ = 0;
  requests_.clear();
  owed_reads_.clear();
  restore_writes_ = 0;
  restored_x_mask_ = 0;
  restored_csr_mask_ = 0;
  restored_pc_valid_ = false;
  for (auto& value : register_xor_) value = 0;
  pc_xor_ = 0;
  diverged_ = false;
  if (upset_state_ == UpsetState::ACTIVE && upset_.target != UpsetTarget::HALT_PC) upset_state_ = UpsetState::APPLIED;
  ready_countdown_ = -1;
  rready_low_ = 0;
  hold_response_readies = false;
}

// The log ends in the jump to itself that follows the HTIF write, repeated until Spike stopped
bool CoreStandIn::ends_in_loop() const {
  const auto& entries = trace_->entries;
  return entries.size() >= 2 && entries.back().kind == TraceEntry::INSN &&
         entries.back().pc == entries[entries.size() - 2].pc;
}

void CoreStandIn::error(const std::string& text) {
  errors_.push_back({pos_, "core " + std::to_string(id_) + ": " + text});
}

void CoreStandIn::fail(const std::string& text) {
  fatal_.push_back("core " + std::to_string(id_) + ": " + text);
  state_ = State::DONE;
}

void CoreStandIn::arm_upset(const Upset& upset) {
  upset_ = upset;
  upset_state_ = UpsetState::ARMED;
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
void CoreStandIn::clock(const CoreInputs& in, uint64_t cycle) {
  cycle_ = cycle;
  if (!in.rst_n) {
    bool keep_halt = in.halt_req;
    reset_state();
    halt_after_reset_ = keep_halt;
    return;
  }
  if (state_ == State::RESET) {
    state_ = (halt_after_reset_ || in.halt_req) ? State::HALT_RECORD : State::RUN;
    halt_seen_low_ = !in.halt_req;
  }
  if (!in.halt_req) halt_seen_low_ = true;

  handle_responses(in);
  check_upset_arm(cycle);

  if (record_pending_) {
    record_pending_ = false;
    out_.retire_valid = false;
    if (state_ == State::HALT_RECORD) {
      state_ = State::HALTED;
      out_.halt_ack = true;
    } else {
      finish_entry();
    }
  }

  if (state_ == State::HALTED || state_ == State::HALT_RECORD) {
    restore_writes_ += in.restore_reg_we + in.restore_csr_we + in.restore_pc_we;
    if (drop_halt_ack_after > 0 && restore_writes_ >= drop_halt_ack_after) out_.halt_ack = false;
    if (in.restore_reg_we && in.restore_reg_addr) {
      restored_x_[in.restore_reg_addr] = in.restore_reg_data;
      restored_x_mask_ |= 1u << in.restore_reg_addr;
    }
    if (in.restore_csr_we) {
      int index = ksl::shadow_csr_index(in.restore_csr_addr);
      if (index < 0) {
        error("restore of CSR " + hex(in.restore_csr_addr) + " outside the shadow table");
      } else {
        restored_csr_[index] = in.restore_csr_data;
        restored_csr_mask_ |= 1u << index;
      }
    }
    if (in.restore_pc_we) {
      restored_pc_ = in.restore_pc;
      restored_pc_valid_ = true;
    }
    if (in.resume && state_ == State::HALTED) resume(in);
  }

  // Past the end of its log the program spins in its final loop, where a real core still takes a halt
  bool spinning = state_ == State::DONE && fatal_.empty() && ends_in_loop();
  if (spinning && in.halt_req && halt_seen_low_ && stores_.empty() && write_ids_.empty() && load_outstanding_ == 0 &&
      !out_.arvalid)
    state_ = State::HALT_RECORD;

  if (state_ == State::HALT_RECORD && !record_pending_ && retire_allowed()) {
    int entries = static_cast<int>(trace_->entries.size());
    out_.retire_valid = true;
    out_.retire_pc = pos_ >= entries && ends_in_loop() ? trace_->entries.back().pc
                     : pos_ < entries && pos_ > 0      ? trace_->entries[pos_].pc
                                                       : ksl::RESET_PC;
    out_.retire_insn = 0;
    out_.retire_rd_addr = 0;
    out_.retire_rd_data = 0;
    out_.retire_csr_we = false;
    out_.retire_csr_addr = 0;
    out_.retire_csr_data = 0;
    out_.retire_trap = true;
    out_.retire_cause = ksl::CAUSE_HALT;
    apply_halt_upset();
    record_pending_ = true;
  }

  if (state_ == State::RUN || state_ == State::HALTING) step_execution(in);
  if (pipelined()) issue_ahead(in);
  present_store();
  plan_fetch();
  max_fetch_in_flight_ = std::max(max_fetch_in_flight_, fetch_outstanding_);
  max_data_in_flight_ = std::max(max_data_in_flight_, static_cast<int>(requests_.size()));

  // Instruction RREADY is high by contract. The draw stays so that the other
  // random choices keep their sequence.
  (void)random_below(100);
  out_.irready = true;
  out_.rready = random_below(100) < config_.ready_percent;
  out_.bready = random_below(100) < config_.ready_percent;
  if (rready_low_ > 0) {
    out_.rready = false;
    rready_low_--;
  }
  if (hold_response_readies) out_.rready = out_.bready = false;
  apply_ready_upset();
}

// ----------------------------------------------------------------------------
// Responses and acceptances of this cycle
// ----------------------------------------------------------------------------
void CoreStandIn::handle_responses(const CoreInputs& in) {
  // fetch address
  if (out_.iarvalid && in.iarready) {
    FetchBurst burst{out_.iarid, out_.iaraddr, out_.iarlen, out_.iarsize, out_.iarburst, 0, false};
    fetch_queue_[out_.iarid & 3].push_back(burst);
    fetch_outstanding_++;
    out_.iarvalid = false;
  }

  // fetch data
  if (in.irvalid && out_.irready) {
    since_fetch_ = 0;
    auto& queue = fetch_queue_[in.irid & 3];
    if (queue.empty()) {
      error("fetch data with ID " + std::to_string(in.irid) + " and no burst outstanding");
    } else {
      FetchBurst& burst = queue.front();
      uint32_t bytes = 1u << burst.size;
      uint32_t address = burst.addr + burst.beat * bytes;
      if (burst.burst == BURST_WRAP) {
        uint32_t span = bytes * (burst.len + 1u);
        uint32_t start = burst.addr & ~(span - 1);
        address = start + ((burst.addr - start + burst.beat * bytes) % span);
      }
      address &= ~3u;
      if (!burst.stale && in.irresp == 0 && burst.size == 2) fetch_buffer_[address] = in.irdata;
      fetch_inflight_.erase(address);
      bool last_expected = burst.beat == burst.len;
      if (in.irlast != last_expected && burst.size == 2 && pc_xor_ == 0 && upset_state_ != UpsetState::APPLIED)
        error("fetch RLAST " + std::to_string(in.irlast) + " at beat " + std::to_string(burst.beat) +
              " of a burst of " + std::to_string(burst.len + 1));
      burst.beat++;
      if (in.irlast) {
        queue.pop_front();
        fetch_outstanding_--;
      }
    }
  }

  // write address and data
  if (!stores_.empty()) {
    StoreRequest& store = stores_.front();
    if (out_.awvalid && in.awready) {
      store.aw_done = true;
      out_.awvalid = false;
    }
    if (out_.wvalid && in.wready) {
      store.w_done = true;
      out_.wvalid = false;
    }
    if (store.aw_done && store.w_done) {
      write_ids_.push_back(store.id);
      writes_accepted_++;
      stores_.pop_front();
    }
  }

  // write response. A copy that has diverged since its upset drops a response to an access it never made, as a
  // real core may, and the restore replaces its state.
  if (in.bvalid && out_.bready) {
    bool found = false;
    for (auto it = write_ids_.begin(); it != write_ids_.end(); ++it) {
      if (*it == in.bid) {
        write_ids_.erase(it);
        found = true;
        break;
      }
    }
    if (!found && !diverged_) error("write response with ID " + std::to_string(in.bid) + " and no write outstanding");
    if (in.bresp != 0) error("write response " + std::to_string(in.bresp) + ", the posted response must be OKAY");
  }

  // read address and data
  if (out_.arvalid && in.arready) {
    out_.arvalid = false;
    load_outstanding_++;
    for (auto& request : requests_)
      if (!request.store && !request.accepted) {
        request.accepted = true;
        break;
      }
  }
  // A load that retired before its data is older than every load still waiting, so it takes the answer first
  auto owed = std::find(owed_reads_.begin(), owed_reads_.end(), in.rid);
  if (in.rvalid && out_.rready && owed != owed_reads_.end()) {
    owed_reads_.erase(owed);
    load_outstanding_--;
    if (!in.rlast) error("single-beat load answered without RLAST");
    if (in.rresp != 0) {
      late_errors_++;
      if (!late_errors_allowed) error("load retired before its data was answered with an error");
    }
  } else if (in.rvalid && out_.rready && pipelined()) {
    // Same-ID answers come in acceptance order, other IDs in any order
    DataRequest* hit = nullptr;
    for (auto& request : requests_)
      if (!request.store && request.accepted && !request.answered && request.id == in.rid) {
        hit = &request;
        break;
      }
    if (!hit) {
      if (!diverged_) error("read data ID " + std::to_string(in.rid) + " with no load of that ID outstanding");
    } else {
      if (!in.rlast) error("single-beat load answered without RLAST");
      load_outstanding_--;
      hit->answered = true;
      hit->value = in.rdata;
      hit->error = in.rresp != 0;
      if (hit->pos == pos_ && phase_ == Phase::LOAD_WAIT) {
        take_answer(*hit);
        phase_ = Phase::RETIRE;
      }
    }
  } else if (in.rvalid && out_.rready) {
    if (load_outstanding_ == 0) {
      if (!diverged_) error("read data with no load outstanding");
    } else {
      if (in.rid != out_.arid) error("read data ID " + std::to_string(in.rid) + ", load used " + std::to_string(out_.arid));
      if (!in.rlast) error("single-beat load answered without RLAST");
      load_outstanding_--;
      load_value_ = in.rdata;
      load_error_ = in.rresp != 0;
      load_answered_ = true;
      if (phase_ == Phase::LOAD_WAIT) phase_ = Phase::RETIRE;
    }
  }
}

// ----------------------------------------------------------------------------
// Upsets
// ----------------------------------------------------------------------------
void CoreStandIn::check_upset_arm(uint64_t cycle) {
  if (upset_state_ != UpsetState::ARMED || upset_.at_pc != 0 || cycle < upset_.cycle) return;
  activate_upset();
}

void CoreStandIn::activate_upset() {
  upset_state_ = UpsetState::ACTIVE;
  diverged_ = true;
  if (upset_.target == UpsetTarget::REGISTER) register_xor_[upset_.index & 31] ^= 1u << upset_.bit;
  if (upset_.target == UpsetTarget::PC) pc_xor_ ^= 1u << upset_.bit;
  if (upset_.target == UpsetTarget::FETCH_RREADY || upset_.target == UpsetTarget::DATA_RREADY ||
      upset_.target == UpsetTarget::DATA_BREADY)
    ready_countdown_ = upset_.delay;
}

void CoreStandIn::apply_ready_upset() {
  if (upset_state_ != UpsetState::ACTIVE || ready_countdown_ < 0) return;
  if (ready_countdown_-- > 0) return;
  if (upset_.target == UpsetTarget::FETCH_RREADY) out_.irready = !out_.irready;
  if (upset_.target == UpsetTarget::DATA_RREADY) out_.rready = !out_.rready;
  if (upset_.target == UpsetTarget::DATA_BREADY) out_.bready = !out_.bready;
  upset_state_ = UpsetState::APPLIED;
  if (!upset_presented_) upset_presented_ = cycle_ + 1;
}

void CoreStandIn::apply_upset_to_request(UpsetTarget channel) {
  if (upset_state_ != UpsetState::ACTIVE || upset_.target != channel) return;
  uint32_t flip = 1u << upset_.bit;
  switch (channel) {
    case UpsetTarget::FETCH_ARADDR:  out_.iaraddr ^= flip; break;
    case UpsetTarget::FETCH_ARLEN:   out_.iarlen ^= static_cast<uint8_t>(flip); break;
    case UpsetTarget::FETCH_ARSIZE:  out_.iarsize ^= static_cast<uint8_t>(flip & 7); break;
    case UpsetTarget::FETCH_ARBURST: out_.iarburst ^= static_cast<uint8_t>(flip & 3); break;
    case UpsetTarget::FETCH_ARID:    out_.iarid ^= static_cast<uint8_t>(flip & 3); break;
    case UpsetTarget::DATA_ARADDR:   out_.araddr ^= flip; break;
    case UpsetTarget::DATA_AWADDR:   stores_.back().addr ^= flip; break;
    case UpsetTarget::DATA_WDATA:    stores_.back().data ^= flip; break;
    case UpsetTarget::DATA_WSTRB:    stores_.back().strb ^= static_cast<uint8_t>(flip & 15); break;
    default: break;
  }
  upset_state_ = UpsetState::APPLIED;
  if (!upset_presented_) upset_presented_ = cycle_ + 1;
}

void CoreStandIn::apply_halt_upset() {
  if (upset_.target != UpsetTarget::HALT_PC) return;
  if (upset_state_ != UpsetState::ARMED && upset_state_ != UpsetState::ACTIVE) return;
  if (upset_.at_pc == 0 && cycle_ < upset_.cycle) return;
  out_.retire_pc ^= 1u << upset_.bit;
  upset_state_ = UpsetState::APPLIED;
  if (!upset_presented_) upset_presented_ = cycle_ + 1;
}

void CoreStandIn::apply_upset_to_record() {
  if (upset_state_ != UpsetState::ACTIVE) return;
  uint32_t flip = 1u << upset_.bit;
  switch (upset_.target) {
    case UpsetTarget::RETIRE_PC:       out_.retire_pc ^= flip; break;
    case UpsetTarget::RETIRE_INSN:     out_.retire_insn ^= flip; break;
    case UpsetTarget::RETIRE_RD_ADDR:  out_.retire_rd_addr ^= static_cast<uint8_t>(flip & 31); break;
    case UpsetTarget::RETIRE_RD_DATA:  out_.retire_rd_data ^= flip; break;
    case UpsetTarget::RETIRE_CSR_DATA: out_.retire_csr_data ^= flip; break;
    case UpsetTarget::RETIRE_TRAP:     out_.retire_trap = !out_.retire_trap; break;
    case UpsetTarget::RETIRE_CAUSE:    out_.retire_cause ^= static_cast<uint8_t>(flip); break;
    default: return;
  }
  upset_state_ = UpsetState::APPLIED;
  if (!upset_presented_) upset_presented_ = cycle_ + 1;
}

// ----------------------------------------------------------------------------
// Fetch
// ----------------------------------------------------------------------------
bool CoreStandIn::words_ready(const TraceEntry& entry, uint32_t& bits) const {
  uint32_t pc = fetch_pc(entry);
  uint32_t first = pc & ~3u;
  auto low = fetch_buffer_.find(first);
  if (low == fetch_buffer_.end()) return false;
  uint32_t value = low->second >> ((pc & 2) * 8);
  if (entry.length == 4 && (pc & 2)) {
    auto high = fetch_buffer_.find(first + 4);
    if (high == fetch_buffer_.end()) return false;
    value = (value & 0xFFFF) | (high->second << 16);
  }
  bits = entry.length == 4 ? value : (value & 0xFFFF);
  return true;
}

// A halting core at the fetch-ahead bound fetches its next word again, so that its halt record can follow
void CoreStandIn::plan_fetch() {
  bool halting = state_ == State::HALTING && since_fetch_ >= ksl::RETIRE_AHEAD;
  if ((state_ != State::RUN && !halting) || out_.iarvalid || fetch_outstanding_ >= MAX_OUTSTANDING) return;

  std::vector<uint32_t> needed;
  int last = std::min<int>(pos_ + config_.lookahead, static_cast<int>(trace_->entries.size()));
  for (int index = pos_; index < last; index++) {
    const TraceEntry& entry = trace_->entries[index];
    if (entry.kind != TraceEntry::INSN && entry.kind != TraceEntry::EXCEPTION) continue;
    uint32_t pc = fetch_pc(entry);
    needed.push_back(pc & ~3u);
    if (entry.length == 4 && (pc & 2)) needed.push_back((pc & ~3u) + 4);
    if (entry.fence_i && !coherent_fetch) break;
  }

  if (fetch_buffer_.size() > static_cast<size_t>(config_.buffer_words)) {
    std::set<uint32_t> keep(needed.begin(), needed.end());
    for (auto it = fetch_buffer_.begin(); it != fetch_buffer_.end();)
      it = keep.count(it->first) ? std::next(it) : fetch_buffer_.erase(it);
  }

  uint32_t start = 0;
  bool found = false;
  for (uint32_t word : needed) {
    if (!halting && !fetch_buffer_.count(word) && !fetch_inflight_.count(word)) {
      start = word;
      found = true;
      break;
    }
  }
  if (!found) {
    // refetch of buffered words
    if (since_fetch_ < REFETCH_AT || fetch_outstanding_ > 0 || needed.empty()) return;
    start = needed.front();
    refetches_++;
  }

  uint32_t to_boundary = (0x1000 - (start & 0xFFF)) / 4;
  uint8_t burst = BURST_INCR;
  uint32_t beats = 1;
  switch (config_.fetch_shape) {
    case CoreConfig::FETCH_SINGLE: beats = 1; break;
    case CoreConfig::FETCH_INCR16: beats = 16; break;
    case CoreConfig::FETCH_WRAP: burst = BURST_WRAP; beats = 4u << random_below(3); break;
    case CoreConfig::FETCH_RANDOM:
      switch (random_below(4)) {
        case 0: beats = 1 + random_below(16); break;
        case 1: burst = BURST_WRAP; beats = 2u << random_below(4); break;
        case 2: beats = 4; break;
        default: beats = 8; break;
      }
      break;
  }
  if (burst == BURST_INCR && beats > to_boundary) beats = to_boundary;

  if (pc_xor_ && !upset_presented_) upset_presented_ = cycle_ + 1;
  out_.iarvalid = true;
  out_.iarid = next_fetch_id_;
  next_fetch_id_ = (next_fetch_id_ + 1) & 3;
  out_.iaraddr = start;
  out_.iarlen = static_cast<uint8_t>(beats - 1);
  out_.iarsize = 2;
  out_.iarburst = burst;
  out_.iarlock = 0;
  out_.iarcache = CACHE_FETCH;
  out_.iarprot = PROT_FETCH;
  apply_upset_to_request(UpsetTarget::FETCH_ARADDR);
  apply_upset_to_request(UpsetTarget::FETCH_ARLEN);
  apply_upset_to_request(UpsetTarget::FETCH_ARSIZE);
  apply_upset_to_request(UpsetTarget::FETCH_ARBURST);
  apply_upset_to_request(UpsetTarget::FETCH_ARID);

  // Words covered, as presented
  uint32_t bytes = 1u << (out_.iarsize & 7);
  uint32_t count = out_.iarlen + 1u;
  uint32_t span = bytes * count;
  uint32_t wrap_start = out_.iarburst == BURST_WRAP && span ? (out_.iaraddr & ~(span - 1)) : 0;
  for (uint32_t beat = 0; beat < count && bytes == 4; beat++) {
    uint32_t address = out_.iaraddr + beat * 4;
    if (out_.iarburst == BURST_WRAP) address = wrap_start + ((out_.iaraddr - wrap_start + beat * 4) % span);
    fetch_inflight_.insert(address & ~3u);
  }
}

// ----------------------------------------------------------------------------
// Execution
// ----------------------------------------------------------------------------
void CoreStandIn::step_execution(const CoreInputs& in) {
  const auto& entries = trace_->entries;
  for (int guard = 0; guard < 8; guard++) {
    if (record_pending_) return;
    if (pos_ >= static_cast<int>(entries.size())) {
      state_ = State::DONE;
      return;
    }
    const TraceEntry& entry = entries[pos_];
    switch (phase_) {
      case Phase::START: {
        // A request already sent must retire, because the contract allows no speculative requests
        bool ahead = pipelined() ? !requests_.empty() : early_load_pos_ == pos_;
        if (state_ == State::RUN && in.halt_req && halt_seen_low_ && !ahead) state_ = State::HALTING;
        if (state_ == State::HALTING && !ahead) {
          if (stores_.empty() && write_ids_.empty() && load_outstanding_ == 0 && !out_.arvalid && retire_allowed()) {
            state_ = State::HALT_RECORD;
            out_.retire_valid = true;
            out_.retire_pc = entry.pc ^ pc_xor_;
            out_.retire_insn = 0;
            out_.retire_rd_addr = 0;
            out_.retire_rd_data = 0;
            out_.retire_csr_we = false;
            out_.retire_csr_addr = 0;
            out_.retire_csr_data = 0;
            out_.retire_trap = true;
            out_.retire_cause = ksl::CAUSE_HALT;
            apply_halt_upset();
            record_pending_ = true;
          }
          return;
        }
        start_entry();
        continue;
      }

      case Phase::DELAY: {
        if (entry.kind == TraceEntry::INSN || entry.kind == TraceEntry::EXCEPTION) {
          uint32_t bits = 0;
          if (!words_ready(entry, bits)) return;
          uint32_t expected = entry.length == 4 ? entry.insn : (entry.insn & 0xFFFF);
          if (bits != expected && pc_xor_ == 0 && !checked_fetch_)
            error("fetched " + hex(bits) + " at pc " + hex(entry.pc) + ", Spike executed " + hex(expected));
          checked_fetch_ = true;
        }
        if (delay_ > 0) {
          delay_--;
          return;
        }
        bool fault_first = entry.kind == TraceEntry::EXCEPTION &&
                           std::find(config_.faults_before_access.begin(), config_.faults_before_access.end(),
                                     entry.pc) != config_.faults_before_access.end();
        if (entry.access == TraceEntry::LOAD && fault_first) {
          load_error_ = true;
          phase_ = Phase::RETIRE;
        } else if (entry.access == TraceEntry::LOAD) {
          phase_ = Phase::LOAD;
        } else if (entry.access == TraceEntry::STORE && entry.kind == TraceEntry::INSN) {
          phase_ = Phase::STORE;
        } else if (entry.kind == TraceEntry::INTERRUPT || entry.kind == TraceEntry::NMI || entry.wfi) {
          phase_ = Phase::WAIT_EVENT;
        } else {
          phase_ = Phase::RETIRE;
        }
        continue;
      }

      case Phase::LOAD: {
        if (pipelined()) {
          DataRequest* request = find_request(pos_);
          if (!request) {
            if (!can_present_load()) return;
            present_load(entry, pos_);
            phase_ = Phase::LOAD_WAIT;
            return;
          }
          if (!request->answered) {
            if (retire_before_data(entry)) {
              phase_ = Phase::RETIRE;
              continue;
            }
            phase_ = Phase::LOAD_WAIT;
            return;
          }
          take_answer(*request);
          phase_ = Phase::RETIRE;
          continue;
        }
        if (early_load_pos_ == pos_) {
          // Request already out while the store before it waited
          early_load_pos_ = -1;
          phase_ = load_answered_ ? Phase::RETIRE : Phase::LOAD_WAIT;
          continue;
        }
        if (!can_present_load()) return;
        present_load(entry, pos_);
        phase_ = Phase::LOAD_WAIT;
        return;
      }

      case Phase::LOAD_WAIT:
        if (!retire_before_data(entry)) return;
        phase_ = Phase::RETIRE;
        continue;

      case Phase::STORE: {
        DataRequest* request = pipelined() ? find_request(pos_) : nullptr;
        if (request) {
          store_accept_target_ = request->serial;
        } else {
          if (!can_issue_store()) return;
          issue_store(entry, pos_);
          store_accept_target_ = writes_issued_;
        }
        CoreConfig::StoreRetire policy = config_.store_retire;
        if (policy == CoreConfig::STORE_RANDOM)
          policy = static_cast<CoreConfig::StoreRetire>(1 + random_below(3));
        store_policy_ = policy;
        store_wait_ = 1 + random_below(3);
        phase_ = Phase::RETIRE;
        return;
      }

      case Phase::WAIT_EVENT: {
        bool ready = false;
        if (entry.kind == TraceEntry::INTERRUPT) ready = entry.line >= 0 && ((in.irq >> entry.line) & 1);
        else if (entry.kind == TraceEntry::NMI) ready = in.nmi;
        else ready = in.irq != 0 || in.nmi;
        if (!ready) return;
        phase_ = Phase::RETIRE;
        continue;
      }

      case Phase::RETIRE:
        if (entry.access == TraceEntry::STORE && entry.kind == TraceEntry::INSN) {
          if (writes_accepted_ < store_accept_target_) {
            if (!pipelined()) try_early_load();
            return;
          }
          if (store_policy_ == CoreConfig::STORE_AFTER_ACCEPT && store_wait_-- > 0) return;
          if (store_policy_ == CoreConfig::STORE_AFTER_RESPONSE && !write_ids_.empty()) return;
        }
        if (!retire_allowed()) return;
        make_record(entry);
        return;
    }
  }
}

bool CoreStandIn::retire_allowed() {
  if (since_fetch_ >= ksl::RETIRE_AHEAD) {
    retire_stalls_++;
    return false;
  }
  since_fetch_++;
  max_since_fetch_ = std::max(max_since_fetch_, since_fetch_);
  return true;
}

bool CoreStandIn::can_present_load() const {
  int busy = load_outstanding_ + static_cast<int>(write_ids_.size() + stores_.size());
  bool stores_shown = stores_.empty() || (stores_.front().aw_shown && stores_.front().w_shown);
  if (pipelined()) return !out_.arvalid && stores_shown && request_room();
  return !out_.arvalid && !load_outstanding_ && busy < MAX_OUTSTANDING && stores_shown;
}

bool CoreStandIn::can_issue_store() const {
  if (pipelined()) return stores_.empty() && !out_.arvalid && request_room();
  int busy = load_outstanding_ + static_cast<int>(write_ids_.size() + stores_.size());
  return stores_.empty() && busy < MAX_OUTSTANDING && !out_.arvalid;
}

// Both limits of the contract and the port: issued and not retired, and issued and still owed a response
bool CoreStandIn::request_room() const {
  int owed = static_cast<int>(stores_.size() + write_ids_.size() + owed_reads_.size());
  for (const auto& request : requests_)
    if (!request.store && !request.answered) owed++;
  return static_cast<int>(requests_.size()) < config_.data_depth && owed < config_.data_depth;
}

CoreStandIn::DataRequest* CoreStandIn::find_request(int pos) {
  for (auto& request : requests_)
    if (request.pos == pos) return &request;
  return nullptr;
}

// A load to x0 needs no data to retire, so with early_x0_loads it retires once its AR has been accepted
bool CoreStandIn::retire_before_data(const TraceEntry& entry) {
  if (!early_x0_loads || entry.kind != TraceEntry::INSN || entry.access != TraceEntry::LOAD || entry.rd != 0) return false;
  if (pipelined()) {
    DataRequest* request = find_request(pos_);
    if (!request || !request->accepted || request->answered) return false;
    request->answered = true;
    owed_reads_.push_back(request->id);
    load_address_ = request->address;
  } else {
    if (out_.arvalid || load_answered_ || load_outstanding_ == 0) return false;
    owed_reads_.push_back(out_.arid);
  }
  load_value_ = 0;
  load_error_ = false;
  early_retired_++;
  return true;
}

void CoreStandIn::snoop_store(const TraceEntry& entry) {
  uint32_t word = entry.address & ~3u;
  fetch_buffer_.erase(word);
  fetch_inflight_.erase(word);
  for (auto& queue : fetch_queue_)
    for (auto& burst : queue) {
      uint32_t bytes = 1u << burst.size;
      uint32_t span = bytes * (burst.len + 1u);
      uint32_t start = burst.burst == BURST_WRAP ? burst.addr & ~(span - 1) : burst.addr;
      if (word >= (start & ~3u) && word < start + span) burst.stale = true;
    }
}

void CoreStandIn::take_answer(const DataRequest& request) {
  load_value_ = request.value;
  load_error_ = request.error;
  load_address_ = request.address;
  load_answered_ = true;
}

void CoreStandIn::issue_store(const TraceEntry& entry, int pos) {
  StoreRequest store{};
  uint32_t shift = (entry.address & 3) * 8;
  store.addr = entry.address;
  store.data = entry.store_data << shift;
  store.size = entry.size;
  store.strb = static_cast<uint8_t>(((1u << entry.size) - 1) << (entry.address & 3));
  store.id = config_.rotate_data_ids ? next_data_id_ : 0;
  next_data_id_ = (next_data_id_ + 1) & 3;
  int split_roll = random_below(100);
  store.split = split_roll < config_.split_write_percent ? 1 + (split_roll & 1) : 0;
  uint32_t sources = ksl::source_registers(entry.insn);
  uint32_t rs1 = (entry.insn & 3) == 3 ? (entry.insn >> 15) & 31 : 0;
  for (int reg = 1; reg < 32; reg++) {
    if (!(sources & (1u << reg)) || !register_xor_[reg]) continue;
    if (reg == static_cast<int>(rs1) || (entry.insn & 3) != 3) store.addr ^= register_xor_[reg];
    else store.data ^= register_xor_[reg];
    if (!upset_presented_) upset_presented_ = cycle_ + 1;
  }
  stores_.push_back(store);
  apply_upset_to_request(UpsetTarget::DATA_AWADDR);
  apply_upset_to_request(UpsetTarget::DATA_WDATA);
  apply_upset_to_request(UpsetTarget::DATA_WSTRB);
  writes_issued_++;
  if (pipelined())
    requests_.push_back({pos, true, store.id, stores_.back().addr, writes_issued_, false, false, 0, false});
}

// ----------------------------------------------------------------------------
// Issue ahead of retirement
// ----------------------------------------------------------------------------
// The front end runs ahead through plain instructions whose words are fetched. The first data access without a
// request gets one when its source registers are written by no older unretired entry and the limits allow;
// a blocked access stops the scan, so requests keep program order. One new request per cycle at most.
void CoreStandIn::issue_ahead(const CoreInputs& in) {
  if (state_ != State::RUN || in.halt_req || out_.arvalid) return;
  const auto& entries = trace_->entries;
  uint32_t pending_writes = 0;
  int last = std::min<int>(pos_ + 2 * MAX_OUTSTANDING + 8, static_cast<int>(entries.size()));
  for (int index = pos_; index < last; index++) {
    const TraceEntry& entry = entries[index];
    if (entry.kind != TraceEntry::INSN) return;
    uint32_t opcode = entry.insn & 0x7F;
    bool system = (entry.insn & 3) == 3 && (opcode == 0x73 || opcode == 0x0F);
    uint32_t bits = 0;
    if (!words_ready(entry, bits)) return;
    if (entry.access != TraceEntry::NONE && !find_request(index)) {
      if (index == pos_ && phase_ != Phase::START && phase_ != Phase::DELAY) return;
      if (ksl::source_registers(entry.insn) & pending_writes) return;
      if (entry.access == TraceEntry::LOAD) {
        if (!can_present_load()) return;
        present_load(entry, index);
      } else {
        if (!can_issue_store()) return;
        issue_store(entry, index);
      }
      return;
    }
    if (system) return;
    if (entry.rd) pending_writes |= 1u << entry.rd;
  }
}

void CoreStandIn::present_load(const TraceEntry& entry, int pos) {
  uint32_t address = entry.address;
  uint32_t sources = ksl::source_registers(entry.insn);
  for (int reg = 1; reg < 32; reg++)
    if ((sources & (1u << reg)) && register_xor_[reg]) {
      address ^= register_xor_[reg];
      if (!upset_presented_) upset_presented_ = cycle_ + 1;
    }
  if (departure.armed && entry.pc == departure.at_pc) {
    address ^= departure.address_xor;
    departure.armed = false;
  }
  out_.arvalid = true;
  out_.arid = config_.rotate_data_ids ? next_data_id_ : 0;
  next_data_id_ = (next_data_id_ + 1) & 3;
  out_.araddr = address;
  out_.arlen = 0;
  out_.arsize = size_code(entry.size);
  if (reshape.armed && entry.pc == reshape.at_pc) {
    out_.arsize = reshape.arsize;
    rready_low_ = reshape.rready_low;
    reshape.armed = false;
  }
  out_.arburst = BURST_INCR;
  out_.arlock = 0;
  out_.arcache = CACHE_DATA;
  out_.arprot = 0;
  apply_upset_to_request(UpsetTarget::DATA_ARADDR);
  load_address_ = out_.araddr;
  load_answered_ = false;
  if (pipelined()) requests_.push_back({pos, false, out_.arid, out_.araddr, 0, false, false, 0, false});
}

void CoreStandIn::try_early_load() {
  // A pipelined core sends the next load while the store before it still waits for acceptance
  int next = pos_ + 1;
  if (early_load_pos_ >= 0 || next >= static_cast<int>(trace_->entries.size())) return;
  const TraceEntry& load = trace_->entries[next];
  uint32_t bits = 0;
  if (load.kind != TraceEntry::INSN || load.access != TraceEntry::LOAD || !words_ready(load, bits)) return;
  if (!can_present_load() || random_below(100) >= config_.early_load_percent) return;
  present_load(load, next);
  early_load_pos_ = next;
}

void CoreStandIn::start_entry() {
  const TraceEntry& entry = trace_->entries[pos_];
  int seen = pc_count_[entry.pc]++;
  if (upset_state_ == UpsetState::ARMED && upset_.at_pc != 0 && upset_.at_pc == entry.pc && seen == upset_.occurrence)
    activate_upset();
  checked_fetch_ = false;
  delay_ = random_below(config_.max_delay + 1) + resume_delay_;
  resume_delay_ = 0;
  if (is_multiply(entry.insn)) delay_ += 2;
  phase_ = Phase::DELAY;
}

void CoreStandIn::make_record(const TraceEntry& entry) {
  out_.retire_valid = true;
  out_.retire_pc = entry.pc ^ pc_xor_;
  if (pc_xor_ && !upset_presented_) upset_presented_ = cycle_ + 1;
  out_.retire_insn = (entry.kind == TraceEntry::INSN || entry.kind == TraceEntry::EXCEPTION) ? entry.insn : 0;
  out_.retire_rd_addr = 0;
  out_.retire_rd_data = 0;
  out_.retire_csr_we = false;
  out_.retire_csr_addr = 0;
  out_.retire_csr_data = 0;
  out_.retire_trap = entry.kind != TraceEntry::INSN;
  out_.retire_cause = entry.kind != TraceEntry::INSN ? entry.cause : 0;

  if (entry.kind == TraceEntry::INSN) {
    uint32_t rd_value = entry.rd_value;
    if (entry.access == TraceEntry::LOAD) {
      uint32_t shift = (entry.address & 3) * 8;
      uint32_t value = load_value_ >> shift;
      if (entry.size == 1) value = entry.load_signed ? static_cast<uint32_t>(static_cast<int8_t>(value)) : (value & 0xFF);
      if (entry.size == 2) value = entry.load_signed ? static_cast<uint32_t>(static_cast<int16_t>(value)) : (value & 0xFFFF);
      if (load_error_) error("load at pc " + hex(entry.pc) + " from " + hex(entry.address) + " answered with an error");
      else if (entry.rd && value != entry.rd_value && load_address_ == entry.address)
        error("load at pc " + hex(entry.pc) + " from " + hex(entry.address) + " returned " + hex(value) +
              ", Spike " + hex(entry.rd_value));
      rd_value = value;
    }
    uint32_t sources = ksl::source_registers(entry.insn);
    for (int reg = 1; reg < 32; reg++) {
      if (!(sources & (1u << reg)) || !register_xor_[reg]) continue;
      if (entry.access == TraceEntry::NONE && entry.rd) rd_value ^= register_xor_[reg];
      if (ksl::is_control_transfer(entry.insn)) pc_xor_ |= 4;
      if (!upset_presented_) upset_presented_ = cycle_ + 1;
    }
    if (entry.rd) {
      out_.retire_rd_addr = entry.rd;
      out_.retire_rd_data = rd_value;
      if (!(sources & (1u << entry.rd))) register_xor_[entry.rd] = 0;
    }
    if (entry.csr_we) {
      out_.retire_csr_we = true;
      out_.retire_csr_addr = entry.csr_addr;
      out_.retire_csr_data = entry.csr_value;
    }
  } else {
    out_.retire_csr_data = entry.tval;
    if (entry.access == TraceEntry::LOAD && !load_error_)
      error("load at pc " + hex(entry.pc) + " from " + hex(entry.address) + " answered OKAY, Spike took an access fault");
  }
  if (coherent_fetch && entry.kind == TraceEntry::INSN && entry.access == TraceEntry::STORE) snoop_store(entry);
  apply_upset_to_record();
  record_pending_ = true;
}

void CoreStandIn::present_store() {
  if (stores_.empty()) return;
  StoreRequest& store = stores_.front();
  bool show_aw = !store.aw_done && (store.split != 2 || store.w_shown);
  bool show_w = !store.w_done && (store.split != 1 || store.aw_shown);
  if (show_aw && !out_.awvalid) {
    out_.awvalid = true;
    out_.awid = store.id;
    out_.awaddr = store.addr;
    out_.awlen = 0;
    out_.awsize = size_code(store.size);
    out_.awburst = BURST_INCR;
    out_.awlock = 0;
    out_.awcache = CACHE_DATA;
    out_.awprot = 0;
  }
  if (show_w && !out_.wvalid) {
    out_.wvalid = true;
    out_.wdata = store.data;
    out_.wstrb = store.strb;
    out_.wlast = true;
  }
  store.aw_shown = store.aw_shown || out_.awvalid;
  store.w_shown = store.w_shown || out_.wvalid;
}

void CoreStandIn::finish_entry() {
  const TraceEntry& entry = trace_->entries[pos_];
  if (entry.fence_i && !coherent_fetch) {
    fetch_buffer_.clear();
    fetch_inflight_.clear();
    for (auto& queue : fetch_queue_)
      for (auto& burst : queue) burst.stale = true;
  }
  retired_++;
  if (entry.kind == TraceEntry::INTERRUPT) irq_taken_++;
  while (!requests_.empty() && requests_.front().pos <= pos_) requests_.pop_front();
  pos_++;
  if (pos_ > furthest_) furthest_ = pos_;
  phase_ = Phase::START;
}

// ----------------------------------------------------------------------------
// Resume and rewind
// ----------------------------------------------------------------------------
void CoreStandIn::resume(const CoreInputs&) {
  out_.halt_ack = false;
  state_ = State::RUN;
  halt_seen_low_ = false;
  phase_ = Phase::START;
  if (!restored_pc_valid_) return;

  const auto& before = trace_->before;
  int limit = rewind_limit_ >= 0 ? rewind_limit_ : furthest_;
  int start = std::min<int>(limit, static_cast<int>(trace_->entries.size()) - 1);
  std::string nearest;
  for (int index = start; index >= 0; index--) {
    if (trace_->entries[index].pc != restored_pc_) continue;
    const ArchState& state = before[index];
    std::string difference;
    for (int reg = 1; reg < 32 && difference.empty(); reg++) {
      if (!(state.defined_x & (1u << reg))) continue;
      if (!(restored_x_mask_ & (1u << reg))) difference = "x" + std::to_string(reg) + " not restored";
      else if (restored_x_[reg] != state.x[reg])
        difference = "x" + std::to_string(reg) + " restored " + hex(restored_x_[reg]) + ", Spike " + hex(state.x[reg]);
    }
    for (int csr = 0; csr < ksl::SHADOW_CSRS && difference.empty(); csr++) {
      if (!(state.defined_csr & (1u << csr))) continue;
      uint32_t mask = csr == ksl::CSR_MSTATUS ? ksl::MSTATUS_MASK : 0xFFFFFFFFu;
      if (!(restored_csr_mask_ & (1u << csr))) difference = "CSR " + hex(ksl::SHADOW_CSR_ADDR[csr]) + " not restored";
      else if ((restored_csr_[csr] ^ state.csr[csr]) & mask)
        difference = "CSR " + hex(ksl::SHADOW_CSR_ADDR[csr]) + " restored " + hex(restored_csr_[csr]) + ", Spike " +
                     hex(state.csr[csr]);
    }
    if (difference.empty()) {
      pos_ = index;
      rewinds_.push_back(index);
      resume_delay_ = resume_hold;
      for (auto it = errors_.begin(); it != errors_.end();)
        it = it->position >= index ? errors_.erase(it) : std::next(it);
      pc_count_.clear();
      for (int earlier = 0; earlier < index; earlier++) pc_count_[trace_->entries[earlier].pc]++;
      return;
    }
    if (nearest.empty()) nearest = " (entry " + std::to_string(index) + ": " + difference + ")";
  }
  fail("restored state at pc " + hex(restored_pc_) + " matches no point of the Spike run" + nearest);
}

// ----------------------------------------------------------------------------
// Contract check
// ----------------------------------------------------------------------------
bool record_has_request(const CoreOutputs& out) {
  uint32_t insn = out.retire_insn;
  bool load = false, store = false;
  if ((insn & 3) == 3) {
    load = (insn & 0x7F) == 0x03;
    store = (insn & 0x7F) == 0x23;
  } else {
    uint32_t funct3 = (insn >> 13) & 7;
    bool quadrant_memory = (insn & 3) == 0 || (insn & 3) == 2;
    load = quadrant_memory && funct3 == 2;    // c.lw, c.lwsp
    store = quadrant_memory && funct3 == 6;   // c.sw, c.swsp
  }
  if (!out.retire_trap) return load || store;
  return load && out.retire_cause == ksl::CAUSE_LOAD_ACCESS;
}

void ContractMonitor::report(const std::string& text) {
  if (errors_.size() < 8) errors_.push_back("core " + std::to_string(core_) + " " + text);
}

void ContractMonitor::clock(const CoreOutputs& out, const CoreInputs& in, bool core_reset, bool upset, uint64_t cycle) {
  if (core_reset) {
    records_ = unretired_ = 0;
    write_addresses_ = write_data_ = 0;
    data_ar_ = data_aw_ = data_w_ = Channel();
    fetch_outstanding_ = data_outstanding_ = 0;
    write_shapes_.clear();
    write_strobes_.clear();
    halt_requested_ = left_reset_halted_ = in.halt_req;
    halt_record_ = halt_acked_ = halt_ack_last_ = false;
    return;
  }

  // fetch ahead
  if (out.retire_valid) {
    records_++;
    max_records_ = std::max(max_records_, records_);
    if (records_ > ksl::RETIRE_AHEAD)
      report("presented record " + std::to_string(records_) + " after its last accepted instruction-read beat in cycle " +
             std::to_string(cycle) + " (limit " + std::to_string(ksl::RETIRE_AHEAD) + ")");
  }
  if (in.irvalid && out.irready) records_ = 0;

  // data requests accepted and not yet retired
  if (upset) return;
  if (port_rules_) clock_ports(out, in, cycle);
  bool no_request = std::find(no_request_pcs_.begin(), no_request_pcs_.end(), out.retire_pc) != no_request_pcs_.end();
  if (out.retire_valid && record_has_request(out) && !(out.retire_trap && no_request)) unretired_--;
  if (unretired_ < 0) {
    report("retired a load or store in cycle " + std::to_string(cycle) + " before its request was accepted");
    unretired_ = 0;
  }
  if (out.arvalid && in.arready) unretired_++;
  uint64_t stores = std::min(write_addresses_, write_data_);
  write_addresses_ += out.awvalid && in.awready;
  write_data_ += out.wvalid && in.wready;
  unretired_ += static_cast<int>(std::min(write_addresses_, write_data_) - stores);
  max_unretired_ = std::max(max_unretired_, unretired_);
  if (unretired_ > ksl::DATA_AHEAD)
    report("has " + std::to_string(unretired_) + " data requests accepted and not retired in cycle " +
           std::to_string(cycle) + " (limit " + std::to_string(ksl::DATA_AHEAD) + ")");
}

void ContractMonitor::clock_ports(const CoreOutputs& out, const CoreInputs& in, uint64_t cycle) {
  std::string at = " in cycle " + std::to_string(cycle);

  // fetch shape
  if (out.iarvalid) {
    bool incr = out.iarburst == 1 && out.iarlen <= 15 && (out.iaraddr & 0xFFFu) + (out.iarlen + 1u) * 4u <= 0x1000u;
    bool wrap = out.iarburst == 2 && (out.iarlen == 1 || out.iarlen == 3 || out.iarlen == 7 || out.iarlen == 15) &&
                (out.iaraddr & 3u) == 0;
    if (out.iarsize != 2 || !(incr || wrap))
      report("presented a fetch of size " + std::to_string(out.iarsize) + ", burst " + std::to_string(out.iarburst) +
             " and length " + std::to_string(out.iarlen + 1) + " at " + std::to_string(out.iaraddr) + at);
  }

  // data request shapes
  auto aligned = [](uint32_t address, uint8_t size) { return size <= 2 && (address & ((1u << size) - 1u)) == 0; };
  if (out.arvalid && (out.arlen != 0 || !aligned(out.araddr, out.arsize)))
    report("presented a data read of length " + std::to_string(out.arlen + 1) + " and size " +
           std::to_string(out.arsize) + " at " + std::to_string(out.araddr) + at);
  if (out.awvalid && (out.awlen != 0 || !aligned(out.awaddr, out.awsize)))
    report("presented a write of length " + std::to_string(out.awlen + 1) + " and size " + std::to_string(out.awsize) +
           " at " + std::to_string(out.awaddr) + at);
  if (out.wvalid && !out.wlast) report("presented a W beat without WLAST" + at);

  // a load and a store never first presented together
  auto first = [](bool valid, const Channel& before) { return valid && (!before.valid || before.ready); };
  bool new_load = first(out.arvalid, data_ar_);
  if (new_load && (first(out.awvalid, data_aw_) || first(out.wvalid, data_w_)))
    report("presented a load and a store first in the same cycle" + at);
  data_ar_ = {out.arvalid, in.arready};
  data_aw_ = {out.awvalid, in.awready};
  data_w_ = {out.wvalid, in.wready};

  // strobes inside the lanes of their own write
  if (out.awvalid && in.awready) write_shapes_.push_back({out.awaddr, out.awsize});
  if (out.wvalid && in.wready) write_strobes_.push_back(out.wstrb);
  while (!write_shapes_.empty() && !write_strobes_.empty()) {
    uint32_t address = write_shapes_.front().first;
    uint8_t size = write_shapes_.front().second;
    uint32_t lanes = size <= 2 ? ((1u << (1u << size)) - 1u) << (address & 3u) : 0xFu;
    if ((write_strobes_.front() & ~lanes & 0xFu) != 0)
      report("wrote strobes " + std::to_string(write_strobes_.front()) + " outside its write of size " +
             std::to_string(size) + " at " + std::to_string(address) + at);
    write_shapes_.pop_front();
    write_strobes_.pop_front();
  }

  // four requests per port
  if (out.iarvalid && in.iarready) fetch_outstanding_++;
  if (in.irvalid && out.irready && in.irlast) fetch_outstanding_--;
  if (out.arvalid && in.arready) data_outstanding_++;
  if (out.awvalid && in.awready) data_outstanding_++;
  if (in.rvalid && out.rready) data_outstanding_--;
  if (in.bvalid && out.bready) data_outstanding_--;
  if (fetch_outstanding_ > 4 || data_outstanding_ > 4)
    report("has more than four requests outstanding on one port" + at);

  // response readies, the data port's in the triple build only
  if (!out.irready || (readies_high_ && (!out.rready || !out.bready)))
    report("held a response ready low" + at + " (instruction RREADY " + std::to_string(out.irready) +
           ", data RREADY " + std::to_string(out.rready) + ", BREADY " + std::to_string(out.bready) + ")");

  // halt
  // Only the first acknowledge after a halt request needs its halt record. Tests that drop the acknowledge on
  // purpose, to reach the design's time-outs, expect this report.
  if (in.halt_req) halt_requested_ = true;
  if (out.retire_valid && out.retire_trap && out.retire_cause == ksl::CAUSE_HALT) {
    if (!halt_requested_) report("presented a halt record without a halt request" + at);
    halt_record_ = true;
  }
  if (out.halt_ack && !halt_ack_last_ && !halt_acked_) {
    if (!halt_requested_) report("raised halt acknowledge without a halt request" + at);
    else if (!halt_record_ && !left_reset_halted_) report("raised halt acknowledge before its halt record" + at);
    halt_acked_ = true;
  }
  if (!out.halt_ack && halt_ack_last_ && halt_acked_) report("dropped its halt acknowledge before resume" + at);
  if (out.halt_ack && halt_ack_last_ && out.retire_valid) report("presented a record while halted" + at);
  if (out.halt_ack && halt_ack_last_ && new_load) report("presented a data read while halted" + at);
  halt_ack_last_ = out.halt_ack;
  if (in.resume) halt_requested_ = halt_record_ = halt_acked_ = left_reset_halted_ = false;
}
