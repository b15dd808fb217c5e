// ============================================================================
// ksl_traffic.cc : scripted data traffic at a core's ports
// ============================================================================
#include "ksl_traffic.h"

namespace {

constexpr int LIMIT = 4;            // data requests in flight, and fetch bursts kept outstanding at most
constexpr int FETCH_BURSTS = 2;
constexpr uint8_t FETCH_LEN = 15;
constexpr uint32_t FETCH_SPAN = 0x800;
constexpr uint32_t DATA_BASE_REGISTER = 10;

uint32_t load_word(int rd) { return (DATA_BASE_REGISTER << 15) | (2u << 12) | (static_cast<uint32_t>(rd) << 7) | 0x03u; }
uint32_t store_word() { return (5u << 20) | (DATA_BASE_REGISTER << 15) | (2u << 12) | 0x23u; }

}  // namespace

TrafficCore::TrafficCore(int id, const std::vector<TrafficOp>& script, uint32_t code_base)
    : id_(id), script_(script), ops_(script.size()), code_base_(code_base) {
  // A core may first be clocked after its reset has ended, so the readies start high as well
  out_.irready = out_.rready = out_.bready = true;
}

void TrafficCore::error(const std::string& text) {
  if (errors_.size() < 8) errors_.push_back("traffic core " + std::to_string(id_) + " " + text);
}

bool TrafficCore::room() const { return unretired_ < LIMIT && owed_ < LIMIT; }

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
void TrafficCore::clock(const CoreInputs& in, uint64_t cycle) {
  if (!in.rst_n) {
    if (out_of_reset_ && retired_ < static_cast<int>(script_.size())) error("was reset in mid-script");
    // The outputs of reset show in the first cycle after it, where the contract's readies already hold
    out_ = CoreOutputs();
    out_.irready = out_.rready = out_.bready = true;
    out_of_reset_ = false;
    fetched_ = false;
    return;
  }
  out_of_reset_ = true;
  if (in.halt_req && errors_.empty()) error("got a halt request in cycle " + std::to_string(cycle));

  // fetch
  if (out_.iarvalid && in.iarready) {
    out_.iarvalid = false;
    bursts_++;
  }
  if (in.irvalid && out_.irready) {
    fetched_ = true;
    since_beat_ = 0;
    if (in.irlast) bursts_--;
  }

  // request handshakes
  if (out_.arvalid && in.arready) {
    ops_[load_shown_].ar_taken = true;
    read_ids_[out_.arid & 3].push_back(load_shown_);
    out_.arvalid = false;
    load_shown_ = -1;
  }
  if (out_.awvalid && in.awready) {
    ops_[store_shown_].aw_taken = true;
    write_ids_[out_.awid & 3].push_back(store_shown_);
    out_.awvalid = false;
  }
  if (out_.wvalid && in.wready) {
    ops_[store_shown_].w_taken = true;
    out_.wvalid = false;
  }
  if (store_shown_ >= 0 && ops_[store_shown_].aw_taken && ops_[store_shown_].w_taken) store_shown_ = -1;

  // responses
  if (in.rvalid && out_.rready) {
    auto& queue = read_ids_[in.rid & 3];
    if (queue.empty()) {
      error("read data with ID " + std::to_string(in.rid) + " and no read outstanding in cycle " + std::to_string(cycle));
    } else {
      State& op = ops_[queue.front()];
      queue.pop_front();
      op.answered = true;
      op.answered_at = cycle;
      op.value = in.rdata;
      owed_--;
      if (in.rresp != 0 || !in.rlast) error("read answered with response " + std::to_string(in.rresp) + " or no RLAST");
    }
  }
  if (in.bvalid && out_.bready) {
    auto& queue = write_ids_[in.bid & 3];
    if (queue.empty()) {
      error("write response with ID " + std::to_string(in.bid) + " and no write outstanding");
    } else {
      queue.pop_front();
      owed_--;
      if (in.bresp != 0) error("write response " + std::to_string(in.bresp) + ", the posted response must be OKAY");
    }
  }

  // record, in program order, one per cycle
  out_.retire_valid = false;
  if (retired_ < static_cast<int>(script_.size()) && ops_[retired_].started) {
    const TrafficOp& op = script_[retired_];
    State& state = ops_[retired_];
    bool done = op.kind == TrafficOp::LOAD ? state.answered : state.aw_taken && state.w_taken;
    if (done && since_beat_ < ksl::RETIRE_AHEAD) {
      since_beat_++;
      out_.retire_valid = true;
      out_.retire_pc = code_base_ + 4u * static_cast<uint32_t>(retired_);
      out_.retire_trap = false;
      out_.retire_cause = 0;
      out_.retire_csr_we = false;
      out_.retire_csr_addr = 0;
      out_.retire_csr_data = 0;
      if (op.kind == TrafficOp::LOAD) {
        int rd = 5 + retired_ % 3;
        out_.retire_insn = load_word(rd);
        out_.retire_rd_addr = static_cast<uint8_t>(rd);
        out_.retire_rd_data = state.value;
      } else {
        out_.retire_insn = store_word();
        out_.retire_rd_addr = 0;
        out_.retire_rd_data = 0;
      }
      state.retired = cycle + 1;
      retired_++;
      unretired_--;
    }
  }

  // requests shown from the next cycle
  bool store_half_first = false;
  if (store_shown_ >= 0) {
    bool before = ops_[store_shown_].w_shown;
    show_store(store_shown_, cycle);
    store_half_first = !before && ops_[store_shown_].w_shown;
  }
  if (!store_half_first) start_requests(cycle);

  // fetch continuously, so that records are never short of instruction beats
  if (!out_.iarvalid && bursts_ < FETCH_BURSTS) {
    out_.iarvalid = true;
    out_.iarid = fetch_id_;
    out_.iaraddr = code_base_ + (fetch_offset_ % FETCH_SPAN);
    out_.iarlen = FETCH_LEN;
    out_.iarsize = 2;
    out_.iarburst = 1;
    out_.iarcache = 2;
    out_.iarprot = 4;
    fetch_id_ = (fetch_id_ + 1) & 3;
    fetch_offset_ += 4u * (FETCH_LEN + 1u);
  }
}

void TrafficCore::show_store(int index, uint64_t cycle) {
  const TrafficOp& op = script_[index];
  State& state = ops_[index];
  if (!state.aw_shown) {
    out_.awvalid = true;
    out_.awid = static_cast<uint8_t>(index & 3);
    out_.awaddr = op.address;
    out_.awlen = 0;
    out_.awsize = 2;
    out_.awburst = 1;
    out_.awcache = 2;
    out_.awprot = 0;
    state.aw_shown = true;
    state.aw_first = cycle + 1;
  }
  if (state.w_shown) return;
  if (cycle + 1 < state.aw_first + static_cast<uint64_t>(op.w_delay)) return;
  uint32_t data = op.data;
  if (op.w_from_load >= 0) {
    const State& source = ops_[op.w_from_load];
    if (!source.answered) return;
    data ^= source.value;
  }
  out_.wvalid = true;
  out_.wdata = data;
  out_.wstrb = op.strobe;
  out_.wlast = true;
  state.w_shown = true;
}

void TrafficCore::start_requests(uint64_t cycle) {
  int count = static_cast<int>(script_.size());
  if (!fetched_ || next_ >= count || load_shown_ >= 0 || !room()) return;
  const TrafficOp& op = script_[next_];
  if (store_shown_ >= 0) {
    // A younger load may follow a store whose AW has been shown, never a second store
    const TrafficOp& store = script_[store_shown_];
    if (op.kind != TrafficOp::LOAD || !store.next_after_aw || !ops_[store_shown_].aw_shown) return;
  }
  if (gap_left_ < 0) gap_left_ = op.gap;
  if (gap_left_ > 0) {
    gap_left_--;
    return;
  }
  gap_left_ = -1;
  State& state = ops_[next_];
  state.started = true;
  unretired_++;
  owed_++;
  if (op.kind == TrafficOp::LOAD) {
    out_.arvalid = true;
    out_.arid = next_id_;
    out_.araddr = op.address;
    out_.arlen = 0;
    out_.arsize = 2;
    out_.arburst = 1;
    out_.arcache = 2;
    out_.arprot = 0;
    next_id_ = (next_id_ + 1) & 3;
    load_shown_ = next_;
  } else {
    store_shown_ = next_;
    show_store(next_, cycle);
  }
  next_++;
}
