// ============================================================================
// ksl_core.h : core stand-in replaying a Spike commit log
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "ksl_trace.h"

namespace ksl {
constexpr int RETIRE_AHEAD = 4;   // records after the last accepted instruction-read beat
constexpr int DATA_AHEAD   = 4;   // data requests accepted and not yet retired
}  // namespace ksl

// ----------------------------------------------------------------------------
// Port values
// ----------------------------------------------------------------------------
struct CoreOutputs {
  // instruction read
  bool     iarvalid = false;
  uint8_t  iarid = 0;
  uint32_t iaraddr = 0;
  uint8_t  iarlen = 0, iarsize = 0, iarburst = 0, iarlock = 0, iarcache = 0, iarprot = 0;
  bool     irready = false;

  // data write
  bool     awvalid = false;
  uint8_t  awid = 0;
  uint32_t awaddr = 0;
  uint8_t  awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0;
  bool     wvalid = false;
  uint32_t wdata = 0;
  uint8_t  wstrb = 0;
  bool     wlast = false;
  bool     bready = false;

  // data read
  bool     arvalid = false;
  uint8_t  arid = 0;
  uint32_t araddr = 0;
  uint8_t  arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0;
  bool     rready = false;

  // retire
  bool     retire_valid = false;
  uint32_t retire_pc = 0, retire_insn = 0;
  uint8_t  retire_rd_addr = 0;
  uint32_t retire_rd_data = 0;
  bool     retire_csr_we = false;
  uint16_t retire_csr_addr = 0;
  uint32_t retire_csr_data = 0;
  bool     retire_trap = false;
  uint8_t  retire_cause = 0;

  bool     halt_ack = false;
};

struct CoreInputs {
  bool     iarready = false, irvalid = false, irlast = false;
  uint8_t  irid = 0, irresp = 0;
  uint32_t irdata = 0;

  bool     awready = false, wready = false, bvalid = false;
  uint8_t  bid = 0, bresp = 0;
  bool     arready = false, rvalid = false, rlast = false;
  uint8_t  rid = 0, rresp = 0;
  uint32_t rdata = 0;

  uint64_t irq = 0;
  bool     nmi = false;
  bool     rst_n = false;
  bool     halt_req = false;
  bool     restore_reg_we = false;
  uint8_t  restore_reg_addr = 0;
  uint32_t restore_reg_data = 0;
  bool     restore_csr_we = false;
  uint16_t restore_csr_addr = 0;
  uint32_t restore_csr_data = 0;
  bool     restore_pc_we = false;
  uint32_t restore_pc = 0;
  bool     resume = false;
};

// ----------------------------------------------------------------------------
// Behaviour choices, identical for both copies
// ----------------------------------------------------------------------------
struct CoreConfig {
  enum FetchShape { FETCH_RANDOM, FETCH_INCR16, FETCH_SINGLE, FETCH_WRAP };
  // A store retires no earlier than the cycle after both its AW and W handshakes: EARLY in exactly that
  // cycle, AFTER_ACCEPT one to three cycles later, AFTER_RESPONSE once its posted response has arrived.
  enum StoreRetire { STORE_RANDOM, STORE_EARLY, STORE_AFTER_ACCEPT, STORE_AFTER_RESPONSE };

  uint32_t    seed = 1;
  FetchShape  fetch_shape = FETCH_RANDOM;
  StoreRetire store_retire = STORE_RANDOM;
  bool        rotate_data_ids = true;   // false: every data request uses ID 0
  int         lookahead = 4;            // entries fetched ahead
  int         buffer_words = 8;         // fetched words kept beyond the lookahead
  int         max_delay = 2;            // extra cycles per instruction
  int         ready_percent = 85;       // data RREADY and BREADY
  int         split_write_percent = 25; // AW and W presented in different cycles
  int         early_load_percent = 50;  // next load sent while a store waits for acceptance

  // Data requests accepted and not yet retired (or still owed a response). Above 1 the stand-in issues
  // independent loads and stores ahead of retirement, in program order, as far as the contract allows.
  int         data_depth = 1;

  // Loads at these pcs that trap in the Spike run take their access fault before the access, as a core with its
  // own protection check can, so they present no request
  std::vector<uint32_t> faults_before_access;
};

// ----------------------------------------------------------------------------
// Upsets
// ----------------------------------------------------------------------------
enum class UpsetTarget {
  REGISTER,      // index = register, affects the next reader
  PC,            // every later pc and fetch address
  FETCH_ARADDR, FETCH_ARLEN, FETCH_ARSIZE, FETCH_ARBURST, FETCH_ARID,
  DATA_ARADDR, DATA_AWADDR, DATA_WDATA, DATA_WSTRB,
  RETIRE_PC, RETIRE_INSN, RETIRE_RD_ADDR, RETIRE_RD_DATA, RETIRE_CSR_DATA, RETIRE_TRAP, RETIRE_CAUSE,
  FETCH_RREADY, DATA_RREADY, DATA_BREADY,   // inverted for one cycle
  HALT_PC                                   // pc of the next halt record
};

int upset_target_bits(UpsetTarget target);

struct Upset {
  int         core = 1;
  UpsetTarget target = UpsetTarget::RETIRE_RD_DATA;
  int         index = 0;
  int         bit = 0;
  uint64_t    cycle = 0;      // armed from this cycle of the harness
  uint32_t    at_pc = 0;      // or when the core starts the entry at this pc (0 = unused)
  int         occurrence = 0; // which execution of at_pc
  int         delay = 0;      // cycles from arming to a ready inversion
};

const char* upset_target_name(UpsetTarget target);

struct CoreError {
  int         position;       // log entry the error belongs to
  std::string text;
};

// ----------------------------------------------------------------------------
// Contract check at the ports of one core
// ----------------------------------------------------------------------------
// The fetch-ahead rule and data requests accepted and not yet retired, from the
// handshakes and records alone. A record counts against the beat before its
// own cycle, so a beat in the cycle of a record restarts the count after it.
// Both counts restart at a core reset, because the halt record that follows
// it comes before any fetch.
class ContractMonitor {
 public:
  explicit ContractMonitor(int core) : core_(core) {}

  // Port rules: request shapes, write pairing, outstanding requests, instruction RREADY, halt acknowledge
  // held until resume and, in the triple build, the data port's response readies. Both harnesses turn them
  // on. Tests that drop the acknowledge on purpose name the break as planted.
  void check_ports(bool on, bool readies_high) {
    port_rules_ = on;
    readies_high_ = readies_high;
  }

  // Access faults taken before the access retire no request
  void faults_before_access(const std::vector<uint32_t>& pcs) { no_request_pcs_ = pcs; }

  void clock(const CoreOutputs& out, const CoreInputs& in, bool core_reset, bool upset, uint64_t cycle);
  const std::vector<std::string>& errors() const { return errors_; }
  int max_records_after_fetch() const { return max_records_; }
  int max_unretired() const { return max_unretired_; }

 private:
  struct Channel {
    bool valid = false;
    bool ready = false;
  };

  void report(const std::string& text);
  void clock_ports(const CoreOutputs& out, const CoreInputs& in, uint64_t cycle);

  int core_;
  std::vector<uint32_t> no_request_pcs_;
  int records_ = 0;
  int unretired_ = 0;
  uint64_t write_addresses_ = 0, write_data_ = 0;
  int max_records_ = 0;
  int max_unretired_ = 0;
  std::vector<std::string> errors_;

  // port rules
  bool port_rules_ = false;
  bool readies_high_ = false;
  Channel data_ar_, data_aw_, data_w_;
  int fetch_outstanding_ = 0, data_outstanding_ = 0;
  std::deque<std::pair<uint32_t, uint8_t>> write_shapes_;   // accepted AW address and size
  std::deque<uint8_t> write_strobes_;                       // accepted W strobes
  bool halt_requested_ = false, halt_record_ = false, halt_acked_ = false, halt_ack_last_ = false;
  bool left_reset_halted_ = false;
};

// Whether a record retires a data request: a load or store, or a load's access fault
bool record_has_request(const CoreOutputs& out);

// ----------------------------------------------------------------------------
// Stand-in
// ----------------------------------------------------------------------------
class CoreStandIn {
 public:
  CoreStandIn(int id, const Trace* trace, const CoreConfig& config);

  const CoreOutputs& outputs() const { return out_; }
  void clock(const CoreInputs& in, uint64_t cycle);

  void arm_upset(const Upset& upset);

  // Latest log entry a rewind may pick. Both copies get the same limit, so that a state that repeats (a spin
  // loop) resolves to the same entry in both; -1 uses the copy's own furthest entry.
  void set_rewind_limit(int limit) { rewind_limit_ = limit; }

  // Hooks for tests that need re-execution to differ from the log
  struct Departure {
    bool     armed = false;
    uint32_t at_pc = 0;
    uint32_t address_xor = 0;
  };
  Departure departure;

  // Both copies drop halt acknowledge after this many restore writes (0 = never)
  int drop_halt_ack_after = 0;

  // Both copies present the load at at_pc with another ARSIZE and then keep RREADY low for some cycles
  struct Reshape {
    bool     armed = false;
    uint32_t at_pc = 0;
    uint8_t  arsize = 0;
    int      rready_low = 0;
  };
  Reshape reshape;

  // Data RREADY and BREADY held low while set, until the copy's next reset. A test sets it on core 1 two cycles
  // after core 0, so that the copies stay equal.
  bool hold_response_readies = false;

  // Both copies retire a load to x0 in the cycle after its AR handshake, before its data arrives
  bool early_x0_loads = false;

  // Both copies take an error answer to a load that retired before its data without a report, as a core
  // that has retired the load can do nothing else with it, and count it
  bool late_errors_allowed = false;

  // Both copies hold the first record after each resume for this many cycles, while fetch and data requests run
  // ahead of it
  int resume_hold = 0;

  // Both copies keep fetched words coherent with their own stores. A store record drops the word that it writes
  // from the fetch buffer and from accepted fetches, and fence.i discards nothing. The dropped word is fetched
  // again from the record's cycle on.
  bool coherent_fetch = false;

  // Observation
  int id() const { return id_; }
  int position() const { return pos_; }
  int furthest() const { return furthest_; }
  bool finished() const { return state_ == State::DONE; }
  bool halted() const { return state_ == State::HALTED; }
  uint64_t retired() const { return retired_; }
  uint64_t upset_presented() const { return upset_presented_; }
  bool upset_done() const { return upset_state_ == UpsetState::APPLIED; }
  const std::vector<CoreError>& errors() const { return errors_; }
  const std::vector<std::string>& fatal() const { return fatal_; }
  const std::vector<int>& rewinds() const { return rewinds_; }
  int data_in_flight() const { return static_cast<int>(requests_.size()); }
  uint64_t early_retired_loads() const { return early_retired_; }
  uint64_t late_errors() const { return late_errors_; }
  int max_data_in_flight() const { return max_data_in_flight_; }
  int fetch_in_flight() const { return fetch_outstanding_; }
  int max_fetch_in_flight() const { return max_fetch_in_flight_; }
  int max_records_after_fetch() const { return max_since_fetch_; }
  uint64_t retire_stalls() const { return retire_stalls_; }
  uint64_t refetches() const { return refetches_; }
  uint64_t irq_entries_taken() const { return irq_taken_; }

 private:
  enum class State { RESET, RUN, HALTING, HALT_RECORD, HALTED, DONE };
  enum class Phase { START, DELAY, LOAD, LOAD_WAIT, STORE, WAIT_EVENT, RETIRE };
  enum class UpsetState { NONE, ARMED, ACTIVE, APPLIED };

  struct FetchBurst {
    uint8_t  id;
    uint32_t addr;
    uint8_t  len, size, burst;
    int      beat;
    bool     stale;
  };

  // A data request issued for a log entry that has not retired yet
  struct DataRequest {
    int      pos;
    bool     store;
    uint8_t  id;
    uint32_t address;
    uint64_t serial;     // store number, accepted once writes_accepted_ reaches it
    bool     accepted;
    bool     answered;
    uint32_t value;
    bool     error;
  };

  struct StoreRequest {
    uint32_t addr, data;
    uint8_t  size, strb, id;
    bool     aw_done, w_done, aw_shown, w_shown;
    int      split;  // 0 together, 1 AW first, 2 W first
  };

  uint32_t random();
  int random_below(int limit) { return static_cast<int>(random() % static_cast<uint32_t>(limit)); }
  void reset_state();
  bool ends_in_loop() const;
  void error(const std::string& text);
  void fail(const std::string& text);

  void handle_responses(const CoreInputs& in);
  void plan_fetch();
  bool words_ready(const TraceEntry& entry, uint32_t& bits) const;
  uint32_t fetch_pc(const TraceEntry& entry) const { return entry.pc ^ pc_xor_; }
  void step_execution(const CoreInputs& in);
  void start_entry();
  void make_record(const TraceEntry& entry);
  void present_store();
  void finish_entry();
  void resume(const CoreInputs& in);
  void apply_upset_to_request(UpsetTarget channel);
  void apply_upset_to_record();
  void check_upset_arm(uint64_t cycle);
  void activate_upset();
  void apply_ready_upset();
  void apply_halt_upset();
  bool retire_allowed();
  bool can_present_load() const;
  void present_load(const TraceEntry& entry, int pos);
  void try_early_load();
  bool pipelined() const { return config_.data_depth > 1; }
  DataRequest* find_request(int pos);
  bool request_room() const;
  bool can_issue_store() const;
  void issue_store(const TraceEntry& entry, int pos);
  void issue_ahead(const CoreInputs& in);
  void take_answer(const DataRequest& request);
  bool retire_before_data(const TraceEntry& entry);
  void snoop_store(const TraceEntry& entry);

  int id_;
  const Trace* trace_;
  CoreConfig config_;
  uint32_t prng_ = 1;
  uint64_t cycle_ = 0;

  CoreOutputs out_;
  State state_ = State::RESET;
  bool halt_after_reset_ = false;
  bool halt_seen_low_ = true;

  // execution
  int pos_ = 0;
  int furthest_ = 0;
  Phase phase_ = Phase::START;
  int delay_ = 0;
  int resume_delay_ = 0;
  uint32_t load_value_ = 0;
  bool load_error_ = false;
  bool record_pending_ = false;
  bool checked_fetch_ = false;
  uint32_t load_address_ = 0;
  CoreConfig::StoreRetire store_policy_ = CoreConfig::STORE_EARLY;
  int store_wait_ = 0;
  int early_load_pos_ = -1;     // entry whose load went out while the store before it waited
  bool load_answered_ = false;
  uint64_t retired_ = 0;
  std::map<uint32_t, int> pc_count_;

  // fetch
  std::map<uint32_t, uint32_t> fetch_buffer_;
  std::set<uint32_t> fetch_inflight_;
  std::deque<FetchBurst> fetch_queue_[4];
  int fetch_outstanding_ = 0;
  uint8_t next_fetch_id_ = 0;
  int since_fetch_ = 0;          // records presented since the last accepted fetch beat
  int max_since_fetch_ = 0;
  uint64_t retire_stalls_ = 0;
  uint64_t refetches_ = 0;

  // data
  std::deque<StoreRequest> stores_;      // presented or waiting to be presented
  std::deque<uint8_t> write_ids_;        // accepted, waiting for B
  int load_outstanding_ = 0;
  uint8_t next_data_id_ = 0;
  uint64_t writes_accepted_ = 0;
  uint64_t writes_issued_ = 0;
  uint64_t store_accept_target_ = 0;
  std::deque<DataRequest> requests_;     // issued, oldest first, pipelined mode only
  std::deque<uint8_t> owed_reads_;       // IDs of loads retired before their data, oldest first
  uint64_t early_retired_ = 0;
  uint64_t late_errors_ = 0;
  int max_data_in_flight_ = 0;
  int max_fetch_in_flight_ = 0;
  uint64_t irq_taken_ = 0;
  int restore_writes_ = 0;

  // restore
  uint32_t restored_x_[32] = {};
  uint32_t restored_x_mask_ = 0;
  uint32_t restored_csr_[ksl::SHADOW_CSRS] = {};
  uint32_t restored_csr_mask_ = 0;
  bool restored_pc_valid_ = false;
  uint32_t restored_pc_ = 0;
  std::vector<int> rewinds_;
  int rewind_limit_ = -1;

  // upsets
  Upset upset_;
  UpsetState upset_state_ = UpsetState::NONE;
  uint64_t upset_presented_ = 0;
  bool diverged_ = false;
  uint32_t register_xor_[32] = {};
  uint32_t pc_xor_ = 0;
  int ready_countdown_ = -1;
  int rready_low_ = 0;

  std::vector<CoreError> errors_;
  std::vector<std::string> fatal_;
};
