// =============================================================================
// tb_gate.cpp : commit gate testbench with reference model
// =============================================================================
#include "Vksl_commit_gate.h"
#include "ksl_unit.h"

#include <algorithm>
#include <deque>
#include <map>

// -----------------------------------------------------------------------------
// Address map of the bench
// -----------------------------------------------------------------------------
static const uint32_t kNormalBase = 0x80000000u;   // window 0, 64 KB
static const uint32_t kCodeBase   = 0x80008000u;   // fetch area inside window 0
static const uint32_t kDeviceBase = 0x40000000u;   // outside every window
static const uint32_t kErrorPage  = 0x0000F000u;   // offset of the error page in each region
static const unsigned kOkay = 0, kSlvErr = 2;
static const unsigned kLogDepth   = 5;            // I/O log entries (KSL_LOG_DEPTH)

static bool seq_older(unsigned a, unsigned b) {
    unsigned distance = (b - a) & 0xFF;
    return distance != 0 && distance < 128;
}

static uint8_t initial_byte(uint32_t address) {
    uint32_t x = address * 0x9E3779B1u;
    x ^= x >> 15;
    return static_cast<uint8_t>(x * 0x85EBCA77u >> 24);
}

static bool is_error_address(uint32_t address) { return (address & 0xFFFFF000u) == ((address & 0xFFFF0000u) | kErrorPage); }

// -----------------------------------------------------------------------------
// Program of data requests, in program order
// -----------------------------------------------------------------------------
struct DataRequest {
    bool     write = false;
    uint32_t addr  = 0;
    unsigned size  = 2;
    unsigned len   = 0;
    unsigned strb  = 0xF;
    uint32_t data  = 0;
    unsigned id    = 0;
    unsigned burst = 1;
    // presentation of a store: cycles from first presentation to AW and to W,
    // and a load whose data the W waits for
    unsigned aw_delay = 0, w_delay = 0;
    int      w_after_load = -1;
    // expected bytes of a load, from the program-order image
    uint8_t  expected[4] = {};
    bool     device  = false;
    bool     illegal = false;
    bool     error   = false;
    // presented in the same cycle as the store after it, outside the contract,
    // and that many cycles after the previous first presentation
    bool     with_next = false;
    unsigned pair_delay = 1;
    // a load that retires only with its data, also when early commits are enabled
    bool     retire_with_data = false;
};

struct Memory {
    std::map<uint32_t, uint8_t> bytes;
    uint8_t get(uint32_t address) const {
        auto found = bytes.find(address);
        return found == bytes.end() ? initial_byte(address) : found->second;
    }
    uint32_t word(uint32_t address) const {
        uint32_t base = address & ~3u, value = 0;
        for (unsigned i = 0; i < 4; i++) value |= uint32_t(get(base + i)) << (8 * i);
        return value;
    }
    void write(uint32_t address, uint32_t data, unsigned strb) {
        uint32_t base = address & ~3u;
        for (unsigned i = 0; i < 4; i++)
            if ((strb >> i) & 1) bytes[base + i] = static_cast<uint8_t>(data >> (8 * i));
    }
};

static unsigned lane_mask(uint32_t address, unsigned size) {
    unsigned bytes = 1u << size;
    return ((1u << bytes) - 1) << (address & 3);
}

// Fill in the expected load bytes and the final image, in program order.
static void annotate(std::vector<DataRequest>& program, Memory& image) {
    for (auto& r : program) {
        if (r.illegal || r.error) continue;
        if (r.write) {
            image.write(r.addr, r.data, r.strb);
        } else {
            for (unsigned i = 0; i < 4; i++) r.expected[i] = image.get((r.addr & ~3u) + i);
        }
    }
}

// -----------------------------------------------------------------------------
// Fetch requests
// -----------------------------------------------------------------------------
struct FetchRequest {
    uint32_t addr  = kCodeBase;
    unsigned len   = 0;
    unsigned size  = 2;
    unsigned burst = 1;
    unsigned id    = 0;
    bool     legal = true;
    bool     in_window = true;
};

static std::vector<uint32_t> burst_addresses(uint32_t addr, unsigned len, unsigned size, unsigned burst) {
    std::vector<uint32_t> out;
    unsigned bytes = 1u << size, beats = len + 1;
    uint32_t aligned = addr & ~(bytes - 1);
    uint32_t wrap_size = bytes * beats, wrap_base = addr & ~(wrap_size - 1);
    uint32_t current = addr;
    for (unsigned i = 0; i < beats; i++) {
        out.push_back(current);
        if (burst == 0) continue;
        current = (i == 0 ? aligned : current) + bytes;
        if (burst == 2 && current >= wrap_base + wrap_size) current = wrap_base;
    }
    return out;
}

// -----------------------------------------------------------------------------
// System side: memory and devices behind the data and instruction ports
// -----------------------------------------------------------------------------
struct ReadJob {
    std::vector<uint32_t> beats;
    unsigned id = 0, resp = kOkay;
    uint64_t due = 0;
    unsigned sent = 0;
    bool     device = false;           // a device read of the program, with its sequence number
    unsigned seq = 0;
};

struct WriteJob {
    uint32_t addr = 0;
    unsigned size = 0;
    uint32_t data = 0;
    unsigned strb = 0;
    uint64_t due = 0;
    unsigned resp = kOkay;
};

struct SystemConfig {
    unsigned ready_pct   = 100;
    unsigned latency_min = 1, latency_max = 1;
    unsigned reorder_pct = 0;
    unsigned write_latency = 0;        // when set, every write response takes this long
};

// -----------------------------------------------------------------------------
// I/O log model seen by the gate
// -----------------------------------------------------------------------------
struct LogEntry {
    unsigned seq = 0, index = 0;
    bool     write = false;
    uint32_t addr = 0, data = 0;
    unsigned size = 0, strb = 0;
    bool     done = false;
    uint32_t rdata = 0;
    unsigned rresp = 0;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
struct GateOptions {
    SystemConfig data_sys, instr_sys;
    unsigned core_ready_pct = 100;     // rready and bready toward the gate
    unsigned present_gap_pct = 0;      // chance of a gap before the next request
    unsigned overlap_pct = 0;          // chance of presenting the next request while one waits
    unsigned commit_pct = 60;          // chance per cycle that an eligible request commits
    unsigned checked_pct = 50;         // chance per cycle that the next store record is checked
    bool     fetch_enable = false;
    unsigned wq_high_pct = 0;
    bool     early_load_commit = false; // a load may commit before its read data arrives
    unsigned in_flight_limit = 4;      // data requests accepted and not retired (contract: 4)
    int      forced_core_ready = -1;   // 0 or 1: every response ready of a running or halted core
};

// Response channels toward the core in one cycle
struct ResponseSample {
    bool     mm_valid = false, freeze = false, core_flush = false;
    bool     r_valid = false, r_ready = false, b_valid = false, b_ready = false;
    bool     i_valid = false, i_ready = false;
    unsigned r_id = 0, r_resp = 0, r_last = 0, b_id = 0, b_resp = 0, i_id = 0, i_resp = 0, i_last = 0;
    uint32_t r_data = 0, i_data = 0;
};

// Request readies toward the core and request valids toward the system in one cycle
struct PortSample {
    bool i_ar_valid = false, i_ar_ready = false, ar_valid = false, ar_ready = false;
    bool aw_valid = false, aw_ready = false, w_valid = false, w_ready = false;
    bool m_instr_ar = false, m_data_ar = false, m_data_aw = false, m_data_w = false;
};

class GateBench {
public:
    GateBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_commit_gate(context)) {
        dut_->clk = 0;
        dut_->eval();
        set_window(0, kNormalBase, 0xFFFF0000u, true);
    }
    ~GateBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    Vksl_commit_gate& dut() { return *dut_; }
    GateOptions options;
    Memory system_memory;

    // statistics and observations
    uint64_t loads_checked = 0, fetch_beats_checked = 0, protocol_pulses = 0, buserr_pulses = 0;
    uint64_t system_writes = 0, system_device_reads = 0, replay_takes = 0, rollbacks = 0;
    // log records taken, logged read responses after their commit, and those
    // whose log index a newer access held
    uint64_t log_pushes = 0, late_log_drops = 0, late_index_reused = 0;
    std::vector<uint32_t> protocol_info, buserr_info;
    std::vector<uint64_t> protocol_cycle;
    // load_err_vec_o by cycle
    std::map<uint64_t, unsigned> err_vec_seen;
    // response channels by cycle, kept while record_responses is set
    bool record_responses = false;
    std::map<uint64_t, ResponseSample> response_seen;
    // request ports by cycle, kept while record_ports is set
    bool record_ports = false;
    std::map<uint64_t, PortSample> port_seen;

    // per program request: cycles of interest
    std::vector<int64_t> accept_cycle, checked_cycle, system_cycle, answer_cycle;
    // per program request: cycle in which its sequence number was given
    std::vector<int64_t> number_cycle;
    // committed loads answered with an error, each a load-access-fault record
    uint64_t load_faults_counted = 0;
    uint64_t stale_flags_seen = 0;
    int64_t  last_commit_cycle = -1;
    // per program request: cycle of first presentation and of each half's handshake
    std::vector<int64_t> present_cycle, aw_cycle, w_cycle, w_shown_cycle;
    // loads taken in the same cycle as a store's first half
    std::vector<bool> clashed;
    // cycles of the system's write responses, and per fetch its first presentation
    std::vector<uint64_t> b_cycles, ar_cycles;
    std::vector<int64_t> fetch_present, fetch_accept_cycle;

    uint64_t now() const { return check_.cycle; }
    size_t writes_delivered() const { return writes_delivered_; }

    void set_window(unsigned n, uint32_t base, uint32_t mask, bool enable) {
        base_[n] = (base & 0xFFFFF000u) | (enable ? 1 : 0);
        mask_[n] = mask & 0xFFFFF000u;
    }

    bool is_normal(uint32_t address) const {
        for (unsigned n = 0; n < 4; n++)
            if ((base_[n] & 1) && ((address & mask_[n]) == (base_[n] & mask_[n] & 0xFFFFF000u))) return true;
        return false;
    }

    void load_program(std::vector<DataRequest> program) {
        for (auto& r : program) {
            r.device  = !is_normal(r.addr);
            r.illegal = r.len != 0 || r.size > 2;
            r.error   = is_error_address(r.addr);
        }
        Memory image = system_memory;
        annotate(program, image);
        final_image_ = image;
        program_ = program;
        accept_cycle.assign(program_.size(), -1);
        checked_cycle.assign(program_.size(), -1);
        system_cycle.assign(program_.size(), -1);
        answer_cycle.assign(program_.size(), -1);
        number_cycle.assign(program_.size(), -1);
        present_cycle.assign(program_.size(), -1);
        aw_cycle.assign(program_.size(), -1);
        w_cycle.assign(program_.size(), -1);
        w_shown_cycle.assign(program_.size(), -1);
        clashed.assign(program_.size(), false);
        answered_.assign(program_.size(), false);
        first_present_.assign(program_.size(), 0);
        accepted_image_ = system_memory;
        writes_answered_ = 0;
        b_cycles.clear();
        ar_cycles.clear();
        last_first_present_ = UINT64_MAX;
        next_present_ = 0;
        commit_ptr_ = 0;
        checked_ptr_ = 0;
        next_system_write_ = 0;
        writes_delivered_ = 0;
        next_system_device_read_ = 0;
        run_base_ = 0;
        seq_base_ = next_seq_;
        check_.eq("previous program fully committed", commit_count_, next_seq_);
    }

    void load_fetches(std::vector<FetchRequest> fetches) {
        fetches_ = fetches;
        next_fetch_ = 0;
        fetch_answered_.assign(fetches_.size(), 0);
        fetch_accept_.assign(fetches_.size(), -1);
        fetch_present.assign(fetches_.size(), -1);
        fetch_accept_cycle.assign(fetches_.size(), -1);
        fetch_system_.assign(fetches_.size(), -1);
    }

    const std::vector<DataRequest>& program() const { return program_; }
    // sequence number of the program's first request
    unsigned seq_base() const { return seq_base_; }
    size_t commit_point() const { return commit_ptr_; }
    bool program_done() const {
        if (next_present_ < program_.size() || !outstanding_reads_.empty() || !outstanding_writes_.empty() ||
            ar_waiting_ >= 0 || aw_waiting_ >= 0)
            return false;
        if (options.fetch_enable && (next_fetch_ < fetches_.size() || !fetch_outstanding_.empty())) return false;
        return true;
    }

    // Compare status: a lead frame marked as different gives eq = 0 three cycles later.
    void mark_difference_from(uint64_t frame) { diff_from_ = frame; }

    // first cycle in which the readies may be high after the last reset
    int64_t ready_from = 0;

    void reset(unsigned cycles = 3) {
        in_reset_ = true;
        for (unsigned i = 0; i < cycles; i++) cycle();
        in_reset_ = false;
        ready_from = static_cast<int64_t>(now()) + 1;
        clear_core_side();
        sys_reads_.clear();
        instr_reads_.clear();
        aw_queue_.clear();
        w_queue_.clear();
        write_jobs_.clear();
        log_.clear();
        log_resp_expected_ = log_resp_pending_ = false;
        left_reads_.clear();
        replay_pos_ = replay_end_ = 0;
        expected_buserr_.clear();
        frozen_since_ = UINT64_MAX;
        last_response_ = ResponseSample();
        mm_valid_ = freeze_ = core_flush_ = resume_ = core_halted_ = false;
        next_seq_ = 0;
        commit_count_ = 0;
        stop_commit_ = false;
        frozen_seq_ = false;
        diff_from_ = UINT64_MAX;
    }

    // Run until the program (and fetches) are done and the system is quiet.
    void run_to_completion(uint64_t limit) {
        uint64_t start = now();
        while ((!program_done() || commit_ptr_ < program_.size()) && now() - start < limit) cycle();
        unsigned quiet = 0;
        while (quiet < 80 && now() - start < limit + 400) {
            cycle();
            quiet = (sys_reads_.empty() && write_jobs_.empty() && aw_queue_.empty() && instr_reads_.empty()) ? quiet + 1 : 0;
        }
        check_.expect(program_done(), "program completed");
    }

    void final_checks() {
        size_t legal_writes = 0;
        for (const auto& r : program_)
            if (r.write && !r.illegal) legal_writes++;
        check_.eq("every legal write reached the system once", writes_delivered_, legal_writes);
        for (const auto& entry : final_image_.bytes) {
            if (is_error_address(entry.first)) continue;
            if (system_memory.get(entry.first) != entry.second) {
                check_.fail("final memory byte 0x%08x seen 0x%02x expected 0x%02x", entry.first,
                            system_memory.get(entry.first), entry.second);
                break;
            }
        }
        check_.checks++;
    }

    // Rollback as the sequencer runs it: event, freeze, core reset, drain, resume.
    // After a rollback the core presents request 'index' at another address,
    // a departure from the logged access.
    void depart(size_t index, uint32_t address) { program_[index].addr = address; }

    void rollback(uint64_t diff_frame_offset = 0) {
        mismatch_next(diff_frame_offset);
        rollback_from_event();
    }

    // The next cycle carries the mismatch event.
    void mismatch_next(uint64_t diff_frame_offset = 0) {
        uint64_t frame = now() - 3 + diff_frame_offset;
        mark_difference_from(frame);
        stop_commit_ = true;          // diff_any in t+3 stops the shadow
        cycle();
        mm_valid_ = true;             // event in t+4
    }

    // An escalation after the event holds the gate frozen and the core
    // halted, with no core reset, until rst_n.
    void escalate_from_event() {
        cycle();
        mm_valid_ = false;
        freeze_ = true;
        core_halted_ = true;
    }

    void rollback_from_event() {
        drain_from_event();
        resume_ = true;
        cycle();
        resume_ = false;
        freeze_ = false;
        stop_commit_ = false;
        rollbacks++;
        restart_from_commit();
        core_halted_ = false;
    }

    // Freeze, core reset and drain after the event, up to the resume cycle
    void drain_from_event() {
        cycle();
        mm_valid_ = false;
        freeze_ = true;
        core_flush_ = true;
        core_halted_ = true;
        for (unsigned i = 0; i < 4; i++) cycle();
        core_flush_ = false;
        clear_core_side();
        diff_from_ = UINT64_MAX;
        unsigned guard = 0;
        for (unsigned i = 0; i < 40 || (!dut_->drain_done_o && guard < 2000); i++, guard++) cycle();
        check_.expect(dut_->drain_done_o, "drain completed");
        check_.expect(sys_reads_.empty() && !dut_->m_data_arvalid, "no system data read open after the drain");
    }

    // Resume cycle with freeze_i low, as the sequencers drive it, or high.
    // An escalation begun in the resume cycle raises freeze_i in the next
    // cycle with no core flush, and the core runs on until halt_core().
    void resume_after_drain(bool freeze_shown, bool escalate) {
        resume_ = true;
        freeze_ = freeze_shown;
        cycle();
        resume_ = false;
        freeze_ = escalate;
        stop_commit_ = escalate;
        rollbacks++;
        restart_from_commit();
        core_halted_ = false;
    }

    void halt_core() { core_halted_ = true; }

    void cycle();

private:
    void clear_core_side();
    void restart_from_commit();
    void drive_core();
    void drive_system();
    void drive_sequencer_and_shadow();
    void answer_log();
    void observe();
    void update_models();

    Checker&                          check_;
    Rng                               rng_;
    std::unique_ptr<Vksl_commit_gate> dut_;
    uint32_t base_[4] = {}, mask_[4] = {};
    bool trace_ = getenv("KSL_TRACE") != nullptr;

    // program and core driver
    std::vector<DataRequest> program_;
    Memory                   final_image_;
    std::vector<bool>        answered_;
    size_t next_present_ = 0;
    int    ar_waiting_ = -1, aw_waiting_ = -1;     // program index presented and not accepted
    uint64_t ar_first_ = 0, aw_first_ = 0;
    bool   aw_up_ = false, w_up_ = false;
    bool   aw_taken_ = false, w_taken_ = false;
    std::deque<int> outstanding_reads_;            // accepted, in acceptance order
    std::deque<int> outstanding_writes_;
    std::map<int, unsigned> read_beats_;
    uint64_t last_first_present_ = 0;
    std::vector<uint64_t> first_present_;
    bool rready_ = true, bready_ = true;
    size_t run_base_ = 0;
    unsigned seq_base_ = 0;

    // fetch driver
    std::vector<FetchRequest> fetches_;
    size_t next_fetch_ = 0;
    int    fetch_waiting_ = -1;
    std::deque<int> fetch_outstanding_;
    std::vector<unsigned> fetch_answered_;
    std::vector<int64_t> fetch_accept_, fetch_system_;
    bool   instr_rready_ = true;
    bool   wq_high_ = false;
    bool   instr_shown_ = false;

    // responses shown and not taken in the previous cycle
    ResponseSample last_response_;

    // sequence numbers, commit and store records
    unsigned next_seq_ = 0, commit_count_ = 0;
    size_t   commit_ptr_ = 0, checked_ptr_ = 0;
    bool     stop_commit_ = false, frozen_seq_ = false;
    bool     store_checked_ = false;
    uint64_t diff_from_ = UINT64_MAX;

    // sequencer
    bool mm_valid_ = false, freeze_ = false, core_flush_ = false, resume_ = false, in_reset_ = false;
    bool core_halted_ = false;

    // system data port
    std::deque<ReadJob>  sys_reads_;
    std::deque<std::pair<uint32_t, unsigned>> aw_queue_;   // address, size
    std::deque<std::pair<uint32_t, unsigned>> w_queue_;    // data, strobes
    std::deque<WriteJob> write_jobs_;
    bool sys_arready_ = true, sys_awready_ = true, sys_wready_ = true;
    bool sys_rvalid_ = false, sys_bvalid_ = false;
    int  sys_r_job_ = -1;
    size_t next_system_write_ = 0, next_system_device_read_ = 0, writes_delivered_ = 0;

    // system instruction port
    std::deque<ReadJob> instr_reads_;
    bool instr_arready_ = true;
    int  instr_r_job_ = -1;

    size_t writes_answered_ = 0;
    std::deque<uint32_t> expected_buserr_;
    Memory accepted_image_;
    std::map<int, std::vector<uint32_t>> fetch_snapshot_;
    uint64_t frozen_since_ = UINT64_MAX;

    // log model
    std::deque<LogEntry> log_;
    size_t   replay_pos_ = 0, replay_end_ = 0;
    unsigned log_next_index_ = 0;
    bool     log_ready_ = true;

    // Log write expected from a device read's system response, in the cycle
    // after the response. The entry is found by sequence number in the model.
    bool     log_resp_pending_ = false, log_resp_expected_ = false;
    unsigned log_resp_seq_ = 0, log_resp_rresp_ = 0;
    uint32_t log_resp_rdata_ = 0;
    unsigned log_expect_seq_ = 0, log_expect_index_ = 0, log_expect_rresp_ = 0;
    uint32_t log_expect_rdata_ = 0;
    std::map<unsigned, unsigned> left_reads_;      // logged reads that left before their response, by seq
};

// -----------------------------------------------------------------------------
// Core side
// -----------------------------------------------------------------------------
void GateBench::clear_core_side() {
    ar_waiting_ = aw_waiting_ = fetch_waiting_ = -1;
    aw_up_ = w_up_ = aw_taken_ = w_taken_ = false;
    outstanding_reads_.clear();
    outstanding_writes_.clear();
    read_beats_.clear();
    fetch_outstanding_.clear();
    instr_shown_ = false;
}

// After resume the core runs again from the first uncommitted request.
void GateBench::restart_from_commit() {
    next_present_ = commit_ptr_;
    // requests that never committed run again, with new store records
    checked_ptr_  = commit_ptr_;
    next_seq_     = commit_count_;
    for (size_t i = commit_ptr_; i < program_.size(); i++) {
        answered_[i]     = false;
        accept_cycle[i]  = -1;
        checked_cycle[i] = -1;
        number_cycle[i]  = -1;
        aw_cycle[i]      = -1;
        w_cycle[i]       = -1;
        w_shown_cycle[i] = -1;
    }
    if (!fetches_.empty()) {
        for (size_t i = 0; i < fetches_.size(); i++)
            if (fetch_answered_[i] <= fetches_[i].len) {
                next_fetch_ = i;
                for (size_t k = i; k < fetches_.size(); k++) {
                    fetch_answered_[k] = 0;
                    fetch_accept_[k] = -1;
                    fetch_system_[k] = -1;
                }
                break;
            }
    }
}

void GateBench::drive_core() {
    Vksl_commit_gate& d = *dut_;
    bool core_held = in_reset_ || core_flush_ || core_halted_;

    // a new request may be first presented one cycle after the previous one
    // a load and the store after it, first presented together
    if (!core_held && next_present_ + 1 < program_.size() && program_[next_present_].with_next &&
        ar_waiting_ < 0 && aw_waiting_ < 0 &&
        (last_first_present_ == UINT64_MAX || now() >= last_first_present_ + program_[next_present_].pair_delay)) {
        ar_waiting_ = static_cast<int>(next_present_);
        aw_waiting_ = static_cast<int>(next_present_ + 1);
        ar_first_ = aw_first_ = now();
        aw_up_ = aw_taken_ = w_taken_ = w_up_ = false;
        for (size_t i = next_present_; i < next_present_ + 2; i++) {
            first_present_[i] = now();
            present_cycle[i] = static_cast<int64_t>(now());
        }
        last_first_present_ = now();
        next_present_ += 2;
    }
    if (!core_held && next_present_ < program_.size() && !program_[next_present_].with_next &&
        (last_first_present_ == UINT64_MAX || now() > last_first_present_) &&
        !rng_.pct(options.present_gap_pct)) {
        const DataRequest& r = program_[next_present_];
        // at most four accepted and not yet retired (a load retires with its data, a store
        // with its checked record), plus the ones presented
        size_t in_flight = (ar_waiting_ >= 0) + (aw_waiting_ >= 0);
        for (size_t i = commit_ptr_; i < next_present_; i++)
            if (accept_cycle[i] >= 0 && !(program_[i].write ? checked_cycle[i] >= 0 : answered_[i])) in_flight++;
        bool other_waiting = ar_waiting_ >= 0 || aw_waiting_ >= 0;
        bool channel_free = r.write ? aw_waiting_ < 0 : ar_waiting_ < 0;
        if (channel_free && in_flight < options.in_flight_limit &&
            (!other_waiting || rng_.pct(options.overlap_pct))) {
            if (r.write) {
                aw_waiting_ = static_cast<int>(next_present_);
                aw_first_ = now();
                aw_up_ = aw_taken_ = w_taken_ = false;
                w_up_  = false;
            } else {
                ar_waiting_ = static_cast<int>(next_present_);
                ar_first_ = now();
            }
            first_present_[next_present_] = now();
            present_cycle[next_present_] = static_cast<int64_t>(now());
            last_first_present_ = now();
            next_present_++;
        }
    }
    if (aw_waiting_ >= 0) {
        const DataRequest& r = program_[aw_waiting_];
        if (now() - aw_first_ >= r.aw_delay) aw_up_ = true;
        if (now() - aw_first_ >= r.w_delay && (r.w_after_load < 0 || answered_[r.w_after_load])) {
            if (!w_up_) w_shown_cycle[aw_waiting_] = static_cast<int64_t>(now());
            w_up_ = true;
        }
    }

    // AR
    d.s_data_arvalid = ar_waiting_ >= 0 && !core_held;
    if (ar_waiting_ >= 0) {
        const DataRequest& r = program_[ar_waiting_];
        d.s_data_arid = r.id;
        d.s_data_araddr = r.addr;
        d.s_data_arlen = r.len;
        d.s_data_arsize = r.size;
        d.s_data_arburst = r.burst;
    } else {
        d.s_data_arid = rng_.below(4);
        d.s_data_araddr = rng_.u32();
        d.s_data_arlen = rng_.below(256);
        d.s_data_arsize = rng_.below(8);
        d.s_data_arburst = rng_.below(4);
    }
    d.s_data_arlock = 0;
    d.s_data_arcache = 3;
    d.s_data_arprot = 0;

    // AW and W
    d.s_data_awvalid = aw_waiting_ >= 0 && aw_up_ && !aw_taken_ && !core_held;
    d.s_data_wvalid  = aw_waiting_ >= 0 && w_up_ && !w_taken_ && !core_held;
    if (aw_waiting_ >= 0) {
        const DataRequest& r = program_[aw_waiting_];
        d.s_data_awid = r.id;
        d.s_data_awaddr = r.addr;
        d.s_data_awlen = r.len;
        d.s_data_awsize = r.size;
        d.s_data_awburst = r.burst;
        d.s_data_wdata = r.data;
        d.s_data_wstrb = r.strb;
        d.s_data_wlast = 1;
    } else {
        d.s_data_awid = rng_.below(4);
        d.s_data_awaddr = rng_.u32();
        d.s_data_awlen = rng_.below(256);
        d.s_data_awsize = rng_.below(8);
        d.s_data_awburst = rng_.below(4);
        d.s_data_wdata = rng_.u32();
        d.s_data_wstrb = rng_.below(16);
        d.s_data_wlast = rng_.below(2);
    }
    d.s_data_awlock = 0;
    d.s_data_awcache = 3;
    d.s_data_awprot = 0;

    bool forced = options.forced_core_ready >= 0 && !in_reset_ && !core_flush_;
    rready_ = forced ? options.forced_core_ready != 0 : core_held ? true : rng_.pct(options.core_ready_pct);
    bready_ = forced ? options.forced_core_ready != 0 : core_held ? true : rng_.pct(options.core_ready_pct);
    d.s_data_rready = rready_;
    d.s_data_bready = bready_;

    // instruction port
    if (!core_held && options.fetch_enable && fetch_waiting_ < 0 && next_fetch_ < fetches_.size() &&
        fetch_outstanding_.size() < 4 && !rng_.pct(options.present_gap_pct)) {
        fetch_waiting_ = static_cast<int>(next_fetch_++);
        fetch_present[fetch_waiting_] = static_cast<int64_t>(now());
    }
    d.s_instr_arvalid = fetch_waiting_ >= 0 && !core_held;
    if (fetch_waiting_ >= 0) {
        const FetchRequest& f = fetches_[fetch_waiting_];
        d.s_instr_arid = f.id;
        d.s_instr_araddr = f.addr;
        d.s_instr_arlen = f.len;
        d.s_instr_arsize = f.size;
        d.s_instr_arburst = f.burst;
    } else {
        d.s_instr_arid = rng_.below(4);
        d.s_instr_araddr = rng_.u32();
        d.s_instr_arlen = rng_.below(256);
        d.s_instr_arsize = rng_.below(8);
        d.s_instr_arburst = rng_.below(4);
    }
    d.s_instr_arlock = 0;
    d.s_instr_arcache = 3;
    d.s_instr_arprot = 4;
    instr_rready_ = forced ? options.forced_core_ready != 0 : core_held ? true : rng_.pct(options.core_ready_pct);
    d.s_instr_rready = instr_rready_;
}

// -----------------------------------------------------------------------------
// System side
// -----------------------------------------------------------------------------
void GateBench::drive_system() {
    Vksl_commit_gate& d = *dut_;
    const SystemConfig& ds = options.data_sys;
    const SystemConfig& is = options.instr_sys;
    sys_arready_ = rng_.pct(ds.ready_pct);
    sys_awready_ = rng_.pct(ds.ready_pct);
    sys_wready_  = rng_.pct(ds.ready_pct);
    d.m_data_arready = sys_arready_;
    d.m_data_awready = sys_awready_;
    d.m_data_wready  = sys_wready_;

    // read data: the oldest due job per ID, any ID first when reordering
    sys_r_job_ = -1;
    for (size_t i = 0; i < sys_reads_.size(); i++) {
        const ReadJob& job = sys_reads_[i];
        bool older_same_id = false;
        for (size_t k = 0; k < i; k++)
            if (sys_reads_[k].id == job.id) older_same_id = true;
        if (older_same_id || job.due > now()) continue;
        sys_r_job_ = static_cast<int>(i);
        if (!rng_.pct(ds.reorder_pct)) break;
    }
    if (sys_r_job_ >= 0 && sys_r_job_ != 0 && !rng_.pct(ds.reorder_pct)) sys_r_job_ = sys_reads_.front().due <= now() ? 0 : sys_r_job_;
    d.m_data_rvalid = sys_r_job_ >= 0;
    if (sys_r_job_ >= 0) {
        const ReadJob& job = sys_reads_[sys_r_job_];
        d.m_data_rid = job.id;
        d.m_data_rdata = job.beats[job.sent];
        d.m_data_rresp = job.resp;
        d.m_data_rlast = job.sent + 1 == job.beats.size();
    } else {
        d.m_data_rid = rng_.below(4);
        d.m_data_rdata = rng_.u32();
        d.m_data_rresp = rng_.below(4);
        d.m_data_rlast = rng_.below(2);
    }
    sys_bvalid_ = !write_jobs_.empty() && write_jobs_.front().due <= now();
    d.m_data_bvalid = sys_bvalid_;
    d.m_data_bid = 0;
    d.m_data_bresp = sys_bvalid_ ? write_jobs_.front().resp : rng_.below(4);

    instr_arready_ = rng_.pct(is.ready_pct);
    d.m_instr_arready = instr_arready_;
    instr_r_job_ = -1;
    for (size_t i = 0; i < instr_reads_.size(); i++) {
        const ReadJob& job = instr_reads_[i];
        bool older_same_id = false;
        for (size_t k = 0; k < i; k++)
            if (instr_reads_[k].id == job.id) older_same_id = true;
        if (older_same_id || job.due > now()) continue;
        instr_r_job_ = static_cast<int>(i);
        break;
    }
    d.m_instr_rvalid = instr_r_job_ >= 0;
    if (instr_r_job_ >= 0) {
        const ReadJob& job = instr_reads_[instr_r_job_];
        d.m_instr_rid = job.id;
        d.m_instr_rdata = job.beats[job.sent];
        d.m_instr_rresp = job.resp;
        d.m_instr_rlast = job.sent + 1 == job.beats.size();
    } else {
        d.m_instr_rid = rng_.below(4);
        d.m_instr_rdata = rng_.u32();
        d.m_instr_rresp = rng_.below(4);
        d.m_instr_rlast = rng_.below(2);
    }
}

// -----------------------------------------------------------------------------
// Compare status, shadow state and sequencer
// -----------------------------------------------------------------------------
void GateBench::drive_sequencer_and_shadow() {
    Vksl_commit_gate& d = *dut_;
    bool equal = !(now() >= 3 && now() - 3 >= diff_from_);
    d.cmp_eq_instr_ar_i = equal;
    d.cmp_eq_data_aw_i  = equal;
    d.cmp_eq_data_w_i   = equal;
    d.cmp_eq_data_ar_i  = equal;
    d.mm_valid_i   = mm_valid_;
    d.freeze_i     = freeze_;
    d.core_flush_i = core_flush_;
    d.resume_i     = resume_;
    for (unsigned n = 0; n < 4; n++) {
        d.win_base_i[n] = base_[n];
        d.win_mask_i[n] = mask_[n];
    }
    wq_high_ = rng_.pct(options.wq_high_pct);
    d.wq_high_i = wq_high_;

    // store records in program order: a store is checked once every older request has retired,
    // and a committed load has retired also without its data
    store_checked_ = false;
    if (!stop_commit_ && !in_reset_ && checked_ptr_ < next_present_) {
        while (checked_ptr_ < next_present_ && !program_[checked_ptr_].write) {
            if (!answered_[checked_ptr_] && checked_ptr_ >= commit_ptr_) break;
            checked_ptr_++;
        }
        if (checked_ptr_ < next_present_ && program_[checked_ptr_].write) {
            // a store retires no earlier than the cycle after its acceptance; the record
            // reaches the shadow state three cycles later
            int64_t accepted = accept_cycle[checked_ptr_];
            if (accepted >= 0 && (int64_t)now() >= accepted + 4 && rng_.pct(options.checked_pct)) {
                store_checked_ = true;
                checked_cycle[checked_ptr_] = static_cast<int64_t>(now());
                checked_ptr_++;
            }
        }
    }
    d.store_checked_i = store_checked_;

    // commits in program order, one per cycle at most
    if (!stop_commit_ && !in_reset_ && commit_ptr_ < program_.size()) {
        const DataRequest& r = program_[commit_ptr_];
        // the shadow commits a store one record after its own, a load once its record follows the data
        int64_t t = static_cast<int64_t>(now());
        // during replay a store at or after the replay entry waits for its match
        bool replay_hold = r.write && replay_pos_ < replay_end_ && !seq_older(commit_count_, log_[replay_pos_].seq);
        bool eligible = !replay_hold && accept_cycle[commit_ptr_] >= 0 && seq_older(commit_count_, next_seq_) &&
                        (r.write ? checked_cycle[commit_ptr_] >= 0 && t >= checked_cycle[commit_ptr_] + 2
                                 : (answered_[commit_ptr_] && t >= answer_cycle[commit_ptr_] + 5) ||
                                       (options.early_load_commit && !r.retire_with_data &&
                                        t >= accept_cycle[commit_ptr_] + 5));
        if (eligible && rng_.pct(options.commit_pct)) {
            // The flag of a number, read when it commits, is set exactly when the number
            // is a read answered with an error. Such a load retires as a load-access-fault
            // record, which the shadow state counts only with its flag set.
            bool fault = !r.write && answered_[commit_ptr_] && (r.illegal || r.error || clashed[commit_ptr_]);
            unsigned bit = (seq_base_ + commit_ptr_) & 15;
            check_.eq(fault ? "load_err_vec_o bit of a faulting load at its commit"
                            : "load_err_vec_o bit of a number without an error answer at its commit",
                      (d.load_err_vec_o >> bit) & 1, fault);
            if (fault) load_faults_counted++;
            last_commit_cycle = t;
            commit_ptr_++;
            commit_count_ = (commit_count_ + 1) & 0xFF;
        }
    }
    d.commit_mem_count_i = commit_count_;

    // log record side
    log_ready_ = log_.size() < kLogDepth;
    d.log_ready_i = log_ready_;
    d.log_push_idx_i = log_next_index_;
    d.replay_active_i = replay_pos_ < replay_end_;
    d.replay_seq_i = replay_pos_ < replay_end_ ? log_[replay_pos_].seq : 0;
}

void GateBench::answer_log() {
    Vksl_commit_gate& d = *dut_;
    bool hit = false, match = false, done = false;
    uint32_t rdata = 0;
    unsigned rresp = 0;
    if (d.rq_valid_o && replay_pos_ < replay_end_) {
        const LogEntry& e = log_[replay_pos_];
        hit = d.rq_seq_o == e.seq;
        match = hit && d.rq_kind_o == (unsigned)e.write && d.rq_addr_o == e.addr && d.rq_size_o == e.size &&
                d.rq_strb_o == e.strb && (!e.write || d.rq_data_o == e.data);
        done = e.write || e.done;
        rdata = e.rdata;
        rresp = e.rresp;
    }
    d.rq_hit_i = hit;
    d.rq_match_i = match;
    d.rq_done_i = done;
    d.rq_rdata_i = rdata;
    d.rq_rresp_i = rresp;
}

// -----------------------------------------------------------------------------
// One clock cycle
// -----------------------------------------------------------------------------
void GateBench::cycle() {
    dut_->rst_n = !in_reset_;
    drive_core();
    drive_system();
    drive_sequencer_and_shadow();
    dut_->eval();
    answer_log();
    dut_->eval();
    answer_log();
    dut_->eval();
    if (!in_reset_) observe();
    update_models();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    check_.tick();
}

void GateBench::observe() {
    Vksl_commit_gate& d = *dut_;
    bool frozen = freeze_ || mm_valid_;

    ResponseSample seen;
    seen.mm_valid = mm_valid_;
    seen.freeze = freeze_;
    seen.core_flush = core_flush_;
    seen.r_valid = d.s_data_rvalid;
    seen.r_ready = rready_;
    seen.r_id = d.s_data_rid;
    seen.r_data = d.s_data_rdata;
    seen.r_resp = d.s_data_rresp;
    seen.r_last = d.s_data_rlast;
    seen.b_valid = d.s_data_bvalid;
    seen.b_ready = bready_;
    seen.b_id = d.s_data_bid;
    seen.b_resp = d.s_data_bresp;
    seen.i_valid = d.s_instr_rvalid;
    seen.i_ready = instr_rready_;
    seen.i_id = d.s_instr_rid;
    seen.i_data = d.s_instr_rdata;
    seen.i_resp = d.s_instr_rresp;
    seen.i_last = d.s_instr_rlast;
    if (record_responses) response_seen[now()] = seen;

    if (record_ports) {
        PortSample port;
        port.i_ar_valid = d.s_instr_arvalid;
        port.i_ar_ready = d.s_instr_arready;
        port.ar_valid = d.s_data_arvalid;
        port.ar_ready = d.s_data_arready;
        port.aw_valid = d.s_data_awvalid;
        port.aw_ready = d.s_data_awready;
        port.w_valid = d.s_data_wvalid;
        port.w_ready = d.s_data_wready;
        port.m_instr_ar = d.m_instr_arvalid;
        port.m_data_ar = d.m_data_arvalid;
        port.m_data_aw = d.m_data_awvalid;
        port.m_data_w = d.m_data_wvalid;
        port_seen[now()] = port;
    }

    // frozen or core held: nothing accepted
    if (frozen || core_flush_) {
        if (d.s_data_arvalid && d.s_data_arready) check_.fail("read accepted while frozen");
        if (d.s_data_awvalid && d.s_data_awready) check_.fail("write accepted while frozen");
        if (d.s_instr_arvalid && d.s_instr_arready) check_.fail("fetch accepted while frozen");
        check_.checks++;
    }

    // AXI4 handshake rule: a response shown and not taken stays, with its
    // payload, until the core takes it or the core's reset starts. A freeze
    // shows no new response.
    const ResponseSample& last = last_response_;
    bool r_kept = last.r_valid && !last.r_ready && !core_flush_;
    bool b_kept = last.b_valid && !last.b_ready && !core_flush_;
    bool i_kept = last.i_valid && !last.i_ready && !core_flush_;
    if (r_kept && !(seen.r_valid && seen.r_id == last.r_id && seen.r_data == last.r_data &&
                    seen.r_resp == last.r_resp && seen.r_last == last.r_last))
        check_.fail("read beat withdrawn or changed before its handshake");
    if (b_kept && !(seen.b_valid && seen.b_id == last.b_id && seen.b_resp == last.b_resp))
        check_.fail("write response withdrawn or changed before its handshake");
    if (i_kept && !(seen.i_valid && seen.i_id == last.i_id && seen.i_data == last.i_data &&
                    seen.i_resp == last.i_resp && seen.i_last == last.i_last))
        check_.fail("fetch beat withdrawn or changed before its handshake");
    if (frozen || core_flush_) {
        if (seen.r_valid && !r_kept) check_.fail("read beat newly shown while frozen");
        if (seen.b_valid && !b_kept) check_.fail("write response newly shown while frozen");
        if (seen.i_valid && !i_kept) check_.fail("fetch beat newly shown while frozen");
    }
    check_.checks += 3;
    last_response_ = seen;

    // Acceptance in order of first presentation. A store counts as waiting
    // until both of its halves have been taken.
    bool aw_hs = d.s_data_awvalid && d.s_data_awready;
    bool w_hs  = d.s_data_wvalid && d.s_data_wready;
    bool ar_hs = d.s_data_arvalid && d.s_data_arready;
    if (ar_hs && aw_waiting_ >= 0 && aw_waiting_ < ar_waiting_)
        check_.fail("load accepted while an older store half waits or its entry is incomplete");
    if ((aw_hs || w_hs) && ar_waiting_ >= 0 && ar_waiting_ < aw_waiting_ && !(ar_hs && program_[ar_waiting_].with_next))
        check_.fail("store half accepted while an older load waits");
    if (ar_hs && (aw_hs || w_hs) && !(ar_waiting_ >= 0 && program_[ar_waiting_].with_next))
        check_.fail("load and store half accepted in one cycle");
    // the second half of a taken store is always taken
    if (!frozen && !core_flush_ && aw_waiting_ >= 0 && aw_taken_ != w_taken_) {
        if (d.s_data_awvalid && !d.s_data_awready) check_.fail("AW of a started store refused");
        if (d.s_data_wvalid && !d.s_data_wready) check_.fail("W of a started store refused");
    }
    check_.checks += 4;

    // system side rules
    if (d.m_data_awvalid) {
        check_.eq("m_data_awid", d.m_data_awid, 0);
        check_.eq("m_data_awlen", d.m_data_awlen, 0);
    }
    if (d.m_data_wvalid) check_.eq("m_data_wlast", d.m_data_wlast, 1);
    if (d.m_data_arvalid) check_.eq("m_data_arlen", d.m_data_arlen, 0);

    if (d.src_protocol_o) {
        protocol_pulses++;
        protocol_info.push_back(d.src_protocol_info_o);
        protocol_cycle.push_back(now());
    }
    err_vec_seen[now()] = d.load_err_vec_o;
    if (d.src_wr_buserr_o) {
        buserr_pulses++;
        buserr_info.push_back(d.src_wr_buserr_info_o);
    }
}

void GateBench::update_models() {
    Vksl_commit_gate& d = *dut_;
    if (in_reset_) return;
    if (trace_) {
        unsigned long long c = (unsigned long long)now();
        if (d.s_data_arvalid && d.s_data_arready) printf("%llu core AR idx %d seq %u addr %08x id %u\n", c, ar_waiting_, d.next_seq_o, d.s_data_araddr, d.s_data_arid);
        if (d.s_data_awvalid && d.s_data_awready) printf("%llu core AW idx %d seq %u addr %08x data %08x strb %x\n", c, aw_waiting_, d.next_seq_o, d.s_data_awaddr, d.s_data_wdata, d.s_data_wstrb);
        if (d.s_data_rvalid && d.s_data_rready) printf("%llu core R id %u data %08x resp %u\n", c, d.s_data_rid, d.s_data_rdata, d.s_data_rresp);
        if (d.s_data_bvalid && d.s_data_bready) printf("%llu core B id %u\n", c, d.s_data_bid);
        if (d.m_data_arvalid && sys_arready_) printf("%llu sys AR addr %08x id %u\n", c, d.m_data_araddr, d.m_data_arid);
        if (d.m_data_awvalid && sys_awready_) printf("%llu sys AW addr %08x\n", c, d.m_data_awaddr);
        if (d.m_data_wvalid && sys_wready_) printf("%llu sys W data %08x strb %x\n", c, d.m_data_wdata, d.m_data_wstrb);
        if (sys_r_job_ >= 0 && d.m_data_rready) printf("%llu sys R id %u data %08x\n", c, d.m_data_rid, d.m_data_rdata);
        if (sys_bvalid_ && d.m_data_bready) printf("%llu sys B\n", c);
        if (store_checked_) printf("%llu store_checked\n", c);
        if (mm_valid_ || resume_ || core_flush_) printf("%llu mm %d flush %d resume %d commit %u\n", c, mm_valid_, core_flush_, resume_, commit_count_);
        if (d.log_push_o) printf("%llu log push seq %u kind %u addr %08x size %u strb %x data %08x\n", c, d.log_seq_o, d.log_kind_o, d.log_addr_o, d.log_size_o, d.log_strb_o, d.log_data_o);
        if (d.rq_take_o) printf("%llu rq take seq %u\n", c, d.rq_seq_o);
        if (d.rq_valid_o) printf("%llu rq valid seq %u kind %u addr %08x size %u strb %x data %08x hit %u match %u done %u active %u\n", c, d.rq_seq_o, d.rq_kind_o, d.rq_addr_o, d.rq_size_o, d.rq_strb_o, d.rq_data_o, d.rq_hit_i, d.rq_match_i, d.rq_done_i, d.replay_active_i);
        if (d.log_resp_valid_o) printf("%llu log resp idx %u data %08x\n", c, d.log_resp_idx_o, d.log_resp_data_o);
        if (d.s_instr_arvalid && d.s_instr_arready) printf("%llu core fetch %d addr %08x len %u burst %u id %u\n", c, fetch_waiting_, d.s_instr_araddr, d.s_instr_arlen, d.s_instr_arburst, d.s_instr_arid);
        if (d.s_instr_rvalid && instr_rready_) printf("%llu core fetch R id %u data %08x last %u\n", c, d.s_instr_rid, d.s_instr_rdata, d.s_instr_rlast);
        if (d.m_instr_arvalid && instr_arready_) printf("%llu sys fetch addr %08x len %u\n", c, d.m_instr_araddr, d.m_instr_arlen);
    }
    bool core_held = core_flush_;

    // ----- core data port -----
    bool ar_hs = d.s_data_arvalid && d.s_data_arready;
    bool aw_hs = d.s_data_awvalid && d.s_data_awready;
    bool w_hs  = d.s_data_wvalid && d.s_data_wready;
    bool first_half = (aw_hs || w_hs) && !aw_taken_ && !w_taken_;

    // A load that faults without a request at the committed count reads the
    // flag of that number, which was never given, so it must be clear.
    if (commit_count_ == next_seq_) {
        bool flag = (d.load_err_vec_o >> (commit_count_ & 15)) & 1;
        check_.eq("load_err_vec_o bit of the committed count with no request open", flag, 0);
        if (flag) stale_flags_seen++;
    }

    if (ar_hs || first_half) {
        int index = ar_hs ? ar_waiting_ : aw_waiting_;
        check_.eq("next_seq_o at acceptance", d.next_seq_o, next_seq_);
        check_.eq("sequence number is the program position", next_seq_, (seq_base_ + index) & 0xFF);
        next_seq_ = (next_seq_ + (ar_hs && first_half ? 2 : 1)) & 0xFF;
        if (ar_hs && first_half) clashed[ar_waiting_] = true;
        if (ar_hs) number_cycle[ar_waiting_] = static_cast<int64_t>(now());
        if (first_half) number_cycle[aw_waiting_] = static_cast<int64_t>(now());
    }
    if (ar_hs) {
        accept_cycle[ar_waiting_] = static_cast<int64_t>(now());
        outstanding_reads_.push_back(ar_waiting_);
        read_beats_[ar_waiting_] = 0;
        ar_waiting_ = -1;
    }
    if (aw_hs || w_hs) {
        int index = aw_waiting_;
        if (aw_hs) {
            aw_taken_ = true;
            aw_cycle[index] = static_cast<int64_t>(now());
        }
        if (w_hs) {
            w_taken_ = true;
            w_cycle[index] = static_cast<int64_t>(now());
        }
        // a store is accepted, and its write response posted, once both halves are in
        if (aw_taken_ && w_taken_) {
            const DataRequest& r = program_[index];
            accept_cycle[index] = static_cast<int64_t>(now());
            if (!r.illegal && !r.error) accepted_image_.write(r.addr, r.data, r.strb);
            outstanding_writes_.push_back(index);
            aw_waiting_ = -1;
            aw_up_ = w_up_ = aw_taken_ = w_taken_ = false;
        }
    }
    if (!core_held && d.s_data_rvalid && rready_) {
        // same-ID order: the oldest outstanding read with this ID
        int index = -1;
        for (int candidate : outstanding_reads_)
            if (program_[candidate].id == d.s_data_rid) {
                index = candidate;
                break;
            }
        if (index < 0) {
            check_.fail("read data with ID %u and no outstanding read", d.s_data_rid);
        } else {
            const DataRequest& r = program_[index];
            unsigned beat = read_beats_[index]++;
            unsigned beats = r.illegal ? r.len + 1 : 1;
            check_.eq("rlast", d.s_data_rlast, beat + 1 == beats);
            if (r.illegal || clashed[index]) {
                check_.eq("illegal or clashing read answered with SLVERR", d.s_data_rresp, kSlvErr);
            } else if (r.error) {
                check_.eq("error read answered with SLVERR", d.s_data_rresp, kSlvErr);
            } else {
                check_.eq("read response", d.s_data_rresp, kOkay);
                unsigned lanes = lane_mask(r.addr, r.size);
                for (unsigned i = 0; i < 4; i++) {
                    if (!((lanes >> i) & 1)) continue;
                    unsigned seen = (d.s_data_rdata >> (8 * i)) & 0xFF;
                    if (seen != r.expected[i]) {
                        check_.fail("load %d from 0x%08x lane %u seen 0x%02x expected 0x%02x", index, r.addr, i, seen,
                                    r.expected[i]);
                    }
                }
                check_.checks++;
                loads_checked++;
            }
            if (beat + 1 == beats) {
                answered_[index] = true;
                answer_cycle[index] = static_cast<int64_t>(now());
                outstanding_reads_.erase(std::find(outstanding_reads_.begin(), outstanding_reads_.end(), index));
            }
        }
    }
    if (!core_held && d.s_data_bvalid && bready_) {
        if (outstanding_writes_.empty()) {
            check_.fail("write response with no outstanding write");
        } else {
            int index = outstanding_writes_.front();
            outstanding_writes_.pop_front();
            check_.eq("bid", d.s_data_bid, program_[index].id);
            check_.eq("posted bresp", d.s_data_bresp, kOkay);
            answered_[index] = true;
            answer_cycle[index] = static_cast<int64_t>(now());
        }
    }

    // ----- core instruction port -----
    if (d.s_instr_arvalid && d.s_instr_arready) {
        // a fetch held for its compare blocks every younger fetch
        for (int other : fetch_outstanding_) {
            const FetchRequest& o = fetches_[other];
            if ((!o.in_window || !o.legal) && now() < (uint64_t)fetch_accept_[other] + 3)
                check_.fail("fetch accepted while an older fetch is held");
        }
        check_.checks++;
        const FetchRequest& f = fetches_[fetch_waiting_];
        std::vector<uint32_t> words;
        for (uint32_t address : burst_addresses(f.addr, f.len, f.size, f.burst))
            words.push_back(accepted_image_.word(address));
        fetch_snapshot_[fetch_waiting_] = words;
        fetch_accept_[fetch_waiting_] = static_cast<int64_t>(now());
        fetch_accept_cycle[fetch_waiting_] = static_cast<int64_t>(now());
        fetch_outstanding_.push_back(fetch_waiting_);
        fetch_waiting_ = -1;
    }
    if (d.s_instr_rvalid && !instr_shown_ && wq_high_ && !core_held)
        check_.fail("fetch data newly shown while the write queue is high");
    instr_shown_ = d.s_instr_rvalid && !instr_rready_;
    if (!core_held && d.s_instr_rvalid && instr_rready_) {
        int index = -1;
        for (int candidate : fetch_outstanding_)
            if (fetches_[candidate].id == d.s_instr_rid) {
                index = candidate;
                break;
            }
        if (index < 0) {
            check_.fail("fetch data with ID %u and no outstanding fetch", d.s_instr_rid);
        } else {
            const FetchRequest& f = fetches_[index];
            unsigned beat = fetch_answered_[index]++;
            check_.eq("fetch rlast", d.s_instr_rlast, beat == f.len);
            if (!f.legal) {
                check_.eq("illegal fetch answered with SLVERR", d.s_instr_rresp, kSlvErr);
            } else {
                uint32_t address = burst_addresses(f.addr, f.len, f.size, f.burst)[std::min(beat, f.len)];
                check_.eq("fetch response", d.s_instr_rresp, kOkay);
                (void)address;
                uint32_t expected = fetch_snapshot_[index][std::min(beat, f.len)];
                check_.eq("fetch data", d.s_instr_rdata, expected);
                fetch_beats_checked++;
            }
            if (beat == f.len)
                fetch_outstanding_.erase(std::find(fetch_outstanding_.begin(), fetch_outstanding_.end(), index));
        }
    }

    // ----- system data port -----
    uint64_t t = now();
    const SystemConfig& ds = options.data_sys;
    if (d.m_data_arvalid && sys_arready_) {
        ar_cycles.push_back(t);
        uint32_t address = d.m_data_araddr;
        ReadJob job;
        job.id = d.m_data_arid;
        job.beats.push_back(system_memory.word(address));
        job.resp = is_error_address(address) ? kSlvErr : kOkay;
        job.due = t + rng_.range(ds.latency_min, ds.latency_max);
        if (!is_normal(address)) {
            // device reads reach the system once each, in program order
            while (next_system_device_read_ < program_.size() &&
                   (program_[next_system_device_read_].write || !program_[next_system_device_read_].device ||
                    program_[next_system_device_read_].illegal))
                next_system_device_read_++;
            if (next_system_device_read_ >= program_.size()) {
                check_.fail("device read 0x%08x beyond the program", address);
            } else {
                const DataRequest& r = program_[next_system_device_read_];
                check_.eq("device read address in program order", address, r.addr);
                system_cycle[next_system_device_read_] = static_cast<int64_t>(t);
                job.device = true;
                job.seq = (seq_base_ + next_system_device_read_) & 0xFF;
                check_.expect(accept_cycle[next_system_device_read_] >= 0 &&
                                  t >= (uint64_t)accept_cycle[next_system_device_read_] + 3,
                              "device read sent only after its compare");
                // every older write has its system response
                size_t older_writes = 0;
                for (size_t i = 0; i < next_system_device_read_; i++)
                    if (program_[i].write && !program_[i].illegal) older_writes++;
                check_.expect(writes_answered_ >= older_writes, "device read waits for older write responses");
                next_system_device_read_++;
                system_device_reads++;
            }
        }
        sys_reads_.push_back(job);
    }
    bool log_resp_seen = log_resp_pending_;
    log_resp_pending_ = false;
    if (sys_r_job_ >= 0 && d.m_data_rready) {
        ReadJob& job = sys_reads_[sys_r_job_];
        if (job.device) {
            log_resp_pending_ = true;
            log_resp_seq_ = job.seq;
            log_resp_rdata_ = job.beats[job.sent];
            log_resp_rresp_ = job.resp;
        }
        job.sent++;
        if (job.sent == job.beats.size()) sys_reads_.erase(sys_reads_.begin() + sys_r_job_);
    }
    if (d.m_data_awvalid && sys_awready_) aw_queue_.push_back({d.m_data_awaddr, d.m_data_awsize});
    if (d.m_data_wvalid && sys_wready_) w_queue_.push_back({d.m_data_wdata, d.m_data_wstrb});
    while (!aw_queue_.empty() && !w_queue_.empty()) {
        WriteJob job;
        job.addr = aw_queue_.front().first;
        job.size = aw_queue_.front().second;
        job.data = w_queue_.front().first;
        job.strb = w_queue_.front().second;
        aw_queue_.pop_front();
        w_queue_.pop_front();
        job.resp = is_error_address(job.addr) ? kSlvErr : kOkay;
        job.due = t + (ds.write_latency ? ds.write_latency : rng_.range(ds.latency_min, ds.latency_max));
        // writes reach the system once each, in program order
        while (next_system_write_ < program_.size() &&
               (!program_[next_system_write_].write || program_[next_system_write_].illegal))
            next_system_write_++;
        if (next_system_write_ >= program_.size()) {
            check_.fail("system write 0x%08x beyond the program", job.addr);
        } else {
            size_t index = next_system_write_;
            const DataRequest& r = program_[index];
            if (trace_) printf("%llu system write matched to program %zu\n", (unsigned long long)t, index);
            if (job.addr != r.addr || job.data != r.data || job.strb != r.strb) {
                check_.fail("system write %zu 0x%08x/0x%08x/%x, program order expects 0x%08x/0x%08x/%x", index,
                            job.addr, job.data, job.strb, r.addr, r.data, r.strb);
            }
            check_.checks++;
            system_cycle[index] = static_cast<int64_t>(t);
            check_.expect(accept_cycle[index] >= 0 && t >= (uint64_t)accept_cycle[index] + 3,
                          "write sent only after its compare");
            check_.expect(checked_cycle[index] >= 0 && t > (uint64_t)checked_cycle[index],
                          "write sent only after its store record was checked");
            if (r.device) {
                size_t older_writes = 0;
                for (size_t i = 0; i < index; i++)
                    if (program_[i].write && !program_[i].illegal) older_writes++;
                check_.expect(writes_answered_ >= older_writes, "device write waits for older write responses");
            }
            check_.expect(index <= commit_ptr_, "an uncommitted write leaves only as the next to commit");
            if (frozen_since_ != UINT64_MAX && t >= frozen_since_ + 3 && options.data_sys.ready_pct == 100)
                check_.expect(index < commit_ptr_, "only committed writes are released while frozen");
            next_system_write_++;
            writes_delivered_++;
            system_writes++;
        }
        if (job.resp == kOkay) system_memory.write(job.addr, job.data, job.strb);
        write_jobs_.push_back(job);
    }
    if (sys_bvalid_ && d.m_data_bready) {
        b_cycles.push_back(t);
        if (write_jobs_.front().resp != kOkay) expected_buserr_.push_back(write_jobs_.front().addr);
        write_jobs_.pop_front();
        writes_answered_++;
    }

    // ----- system instruction port -----
    const SystemConfig& is = options.instr_sys;
    if (d.m_instr_arvalid && instr_arready_) {
        ReadJob job;
        job.id = d.m_instr_arid;
        for (uint32_t address : burst_addresses(d.m_instr_araddr, d.m_instr_arlen, d.m_instr_arsize, d.m_instr_arburst))
            job.beats.push_back(system_memory.word(address));
        job.resp = kOkay;
        job.due = t + rng_.range(is.latency_min, is.latency_max);
        instr_reads_.push_back(job);
        // match against the oldest accepted fetch not yet sent
        for (size_t i = 0; i < fetches_.size(); i++) {
            if (fetch_accept_[i] >= 0 && fetch_system_[i] < 0 && fetches_[i].legal) {
                const FetchRequest& f = fetches_[i];
                check_.eq("fetch address", d.m_instr_araddr, f.addr);
                check_.eq("fetch length", d.m_instr_arlen, f.len);
                fetch_system_[i] = static_cast<int64_t>(t);
                if (!f.in_window)
                    check_.expect(t >= (uint64_t)fetch_accept_[i] + 3, "fetch outside the windows waits for its compare");
                break;
            }
        }
    }
    if (instr_r_job_ >= 0 && d.m_instr_rready) {
        ReadJob& job = instr_reads_[instr_r_job_];
        job.sent++;
        if (job.sent == job.beats.size()) instr_reads_.erase(instr_reads_.begin() + instr_r_job_);
    }

    // ----- log model -----
    // The gate's push is a request, and the log takes it only while ready.
    if (d.log_push_o && log_ready_) {
        LogEntry e;
        e.seq = d.log_seq_o;
        e.index = log_next_index_;
        e.write = d.log_kind_o;
        e.addr = d.log_addr_o;
        e.size = d.log_size_o;
        e.strb = d.log_strb_o;
        e.data = d.log_data_o;
        log_.push_back(e);
        log_next_index_ = (log_next_index_ + 1) % kLogDepth;
        log_pushes++;
    }
    // A device read's response is written to its own entry, and to none once
    // the entry has left the log, because a newer access may hold the index.
    bool log_resp_due = log_resp_seen && log_resp_expected_;
    if (log_resp_seen) {
        check_.eq("log response written", d.log_resp_valid_o, log_resp_expected_);
    } else {
        check_.expect(!d.log_resp_valid_o, "log response without a device read response");
    }
    if (d.log_resp_valid_o && log_resp_due) {
        check_.eq("log response index", d.log_resp_idx_o, log_expect_index_);
        check_.eq("log response data", d.log_resp_data_o, log_expect_rdata_);
        check_.eq("log response code", d.log_resp_resp_o, log_expect_rresp_);
    }
    if (d.log_resp_valid_o && !log_resp_due) {
        for (const auto& e : log_)
            if (e.index == d.log_resp_idx_o)
                check_.fail("log response to index %u overwrites the entry of sequence number %u", e.index, e.seq);
    }
    if (log_resp_due) {
        for (auto& e : log_)
            if (e.seq == log_expect_seq_ && !e.write) {
                e.done = true;
                e.rdata = log_expect_rdata_;
                e.rresp = log_expect_rresp_;
            }
    }
    if (d.rq_take_o) {
        check_.expect(d.rq_valid_o && d.rq_hit_i && d.rq_match_i && d.rq_done_i, "replay take only on hit, match, done");
        if (replay_pos_ < replay_end_) {
            // the access reached the system before the rollback and is not sent again
            replay_pos_++;
            replay_takes++;
        }
    }
    while (!log_.empty() && seq_older(log_.front().seq, commit_count_)) {
        if (!log_.front().write && !log_.front().done) left_reads_[log_.front().seq] = log_.front().index;
        log_.pop_front();
        if (replay_pos_ > 0) replay_pos_--;
        if (replay_end_ > 0) replay_end_--;
    }
    if (log_resp_pending_) {
        // the entry of the read, if it is still in the log after this cycle's commits
        log_resp_expected_ = false;
        log_expect_seq_ = log_resp_seq_;
        log_expect_rdata_ = log_resp_rdata_;
        log_expect_rresp_ = log_resp_rresp_;
        for (const auto& e : log_)
            if (e.seq == log_resp_seq_ && !e.write) {
                log_resp_expected_ = true;
                log_expect_index_ = e.index;
            }
        auto left = left_reads_.find(log_resp_seq_);
        if (!log_resp_expected_ && left != left_reads_.end()) {
            late_log_drops++;
            for (const auto& e : log_)
                if (e.index == left->second) late_index_reused++;
        }
        if (left != left_reads_.end()) left_reads_.erase(left);
    }
    if (resume_) {
        if (trace_) {
            printf("%llu log at resume:", (unsigned long long)now());
            for (const auto& e : log_) printf(" %u", e.seq);
            printf("\n");
        }
        replay_pos_ = 0;
        replay_end_ = log_.size();
    }

    if (mm_valid_ && frozen_since_ == UINT64_MAX) frozen_since_ = now();
    if (resume_) frozen_since_ = UINT64_MAX;

    // ----- collector sources -----
    if (d.src_wr_buserr_o) {
        if (expected_buserr_.empty()) check_.fail("write bus error without an error response");
        else {
            check_.eq("write bus error address", d.src_wr_buserr_info_o, expected_buserr_.front());
            expected_buserr_.pop_front();
        }
    }
    check_.expect(d.hold_occ_o <= 4, "hold occupancy within four");
}

// -----------------------------------------------------------------------------
// Program generators
// -----------------------------------------------------------------------------
struct GenConfig {
    unsigned write_pct    = 45;
    unsigned device_pct   = 20;
    unsigned illegal_pct  = 0;
    unsigned error_pct    = 0;
    unsigned normal_words = 12;
    unsigned device_words = 6;
    unsigned ids          = 4;
    unsigned split_pct    = 30;
};

static DataRequest make_access(Rng& rng, bool write, uint32_t word_address, unsigned size) {
    DataRequest r;
    r.write = write;
    r.size  = size;
    unsigned offset = size == 2 ? 0 : size == 1 ? 2 * rng.below(2) : rng.below(4);
    r.addr  = word_address + offset;
    r.strb  = lane_mask(r.addr, size);
    r.data  = rng.u32();
    r.id    = rng.below(4);
    return r;
}

static std::vector<DataRequest> generate(Rng& rng, size_t count, const GenConfig& config) {
    std::vector<DataRequest> program;
    for (size_t n = 0; n < count; n++) {
        bool write  = rng.pct(config.write_pct);
        bool device = rng.pct(config.device_pct);
        uint32_t base = device ? kDeviceBase : kNormalBase;
        uint32_t word = base + 4 * rng.below(device ? config.device_words : config.normal_words);
        if (rng.pct(config.error_pct)) word = base + kErrorPage + 4 * rng.below(4);
        DataRequest r = make_access(rng, write, word, rng.below(3));
        r.id = rng.below(config.ids);
        if (rng.pct(config.illegal_pct)) {
            r.addr &= ~3u;
            r.strb = 0xF;
            if (write || rng.pct(50)) r.size = 3 + rng.below(2) * (write ? 0 : 1);
            else r.len = rng.range(1, 3);
            if (write) r.len = 0;
        }
        if (write && rng.pct(config.split_pct)) {
            if (rng.pct(50)) r.aw_delay = rng.range(1, 4);
            else r.w_delay = rng.range(1, 4);
        }
        program.push_back(r);
    }
    return program;
}

static FetchRequest make_fetch(Rng& rng, bool in_window, bool legal) {
    FetchRequest f;
    uint32_t base = in_window ? kCodeBase : kDeviceBase + 0x8000u;
    f.id = rng.below(4);
    f.in_window = in_window;
    f.legal = legal;
    if (rng.pct(50)) {
        f.burst = 1;
        f.len = rng.below(16);
        f.addr = base + 4 * rng.below(64);
    } else {
        static const unsigned lens[] = {1, 3, 7, 15};
        f.burst = 2;
        f.len = lens[rng.below(4)];
        f.addr = base + 4 * rng.below(256);
    }
    if (!legal) {
        switch (rng.below(4)) {
        case 0: f.size = 1; break;
        case 1: f.burst = 1; f.len = 16 + rng.below(8); break;
        case 2: f.burst = 2; f.len = 2; break;
        default: f.burst = 0; break;
        }
    }
    return f;
}

static void expect_protocol(Checker& check, GateBench& bench, uint64_t before, uint64_t count, const char* what) {
    check.eq(what, bench.protocol_pulses - before, count);
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(gate_release_rules, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 4;
    bench.options.checked_pct = 100;
    bench.reset();
    bench.options.fetch_enable = true;

    for (unsigned round = 0; round < 40; round++) {
        // one request of each class, alone
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, false, kNormalBase + 4 * rng.below(8), 2));
        program.push_back(make_access(rng, false, kDeviceBase + 4 * rng.below(8), rng.below(3)));
        program.push_back(make_access(rng, true, kNormalBase + 4 * rng.below(8), rng.below(3)));
        program.push_back(make_access(rng, true, kDeviceBase + 4 * rng.below(8), rng.below(3)));
        DataRequest illegal = make_access(rng, false, kNormalBase, 2);
        illegal.len = rng.range(1, 3);
        program.push_back(illegal);
        DataRequest wide = make_access(rng, false, kNormalBase + 16, 2);
        wide.size = 3;
        program.push_back(wide);
        bench.options.present_gap_pct = 0;
        bench.load_program(program);
        std::vector<FetchRequest> fetches = {make_fetch(rng, true, true), make_fetch(rng, false, true),
                                             make_fetch(rng, true, false)};
        bench.load_fetches(fetches);
        uint64_t protocol = bench.protocol_pulses;
        // requests one at a time: wait for each to finish
        bench.run_to_completion(3000);
        bench.final_checks();
        expect_protocol(check, bench, protocol, 3, "protocol source for two illegal reads and one illegal fetch");

        const auto& a = bench.accept_cycle;
        const auto& s = bench.system_cycle;
        if (a[1] >= 0 && s[1] >= 0) check.expect(s[1] >= a[1] + 3, "device read waits for its compare");
        if (a[2] >= 0 && s[2] >= 0) {
            check.expect(s[2] >= a[2] + 3, "write waits for its compare");
            check.expect(s[2] > bench.checked_cycle[2], "write waits for its store record");
        }
        check.expect(s[4] < 0 && s[5] < 0, "illegal reads never reach the system");
    }

    // normal reads and fetches in a window leave at once
    for (unsigned round = 0; round < 30; round++) {
        std::vector<DataRequest> program = {make_access(rng, false, kNormalBase + 4 * rng.below(8), 2)};
        bench.load_program(program);
        bench.load_fetches({make_fetch(rng, true, true)});
        bench.run_to_completion(500);
    }
}

KSL_TEST(gate_r4_w_after_aw, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.overlap_pct = 100;
    bench.options.data_sys.latency_min = 8;
    bench.options.data_sys.latency_max = 32;
    bench.reset();
    for (unsigned round = 0; round < 200; round++) {
        uint32_t word = (rng.pct(70) ? kNormalBase : kDeviceBase) + 4 * rng.below(4);
        DataRequest store = make_access(rng, true, word, rng.below(3));
        if (round % 3 == 0) store.w_delay = rng.range(1, 4);       // W after AW
        else if (round % 3 == 1) store.aw_delay = rng.range(1, 4); // AW after W
        DataRequest load = make_access(rng, false, word, rng.below(3));
        bench.load_program({store, load});
        bench.run_to_completion(2000);
        bench.final_checks();
    }
    check.expect(bench.loads_checked >= 200, "loads checked");
}

KSL_TEST(gate_ld_st_order, 300000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.overlap_pct = 100;
    bench.options.core_ready_pct = 70;
    bench.options.data_sys.ready_pct = 40;
    bench.options.data_sys.latency_min = 1;
    bench.options.data_sys.latency_max = 32;
    bench.options.checked_pct = 30;
    bench.reset();
    GenConfig config;
    config.normal_words = 4;
    config.device_words = 3;
    config.split_pct = 60;
    for (unsigned round = 0; round < 10; round++) {
        bench.load_program(generate(rng, 150, config));
        bench.run_to_completion(20000);
        bench.final_checks();
    }
}

KSL_TEST(gate_forwarding, 300000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = 16;
    bench.options.data_sys.latency_max = 32;
    bench.options.checked_pct = 15;
    bench.options.present_gap_pct = 20;
    bench.reset();
    GenConfig config;
    config.device_pct = 0;
    config.normal_words = 3;
    config.write_pct = 55;
    for (unsigned round = 0; round < 12; round++) {
        bench.load_program(generate(rng, 150, config));
        bench.run_to_completion(20000);
        bench.final_checks();
    }
    check.expect(bench.loads_checked > 500, "loads checked");
}

KSL_TEST(gate_same_id_order, 300000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = 1;
    bench.options.data_sys.latency_max = 32;
    bench.options.data_sys.reorder_pct = 60;
    bench.options.core_ready_pct = 60;
    bench.reset();
    GenConfig config;
    config.write_pct = 15;
    config.device_pct = 35;
    config.illegal_pct = 12;
    config.error_pct = 8;
    config.ids = 2;
    for (unsigned round = 0; round < 12; round++) {
        uint64_t protocol = bench.protocol_pulses;
        auto program = generate(rng, 120, config);
        size_t illegal = 0;
        for (const auto& r : program) illegal += r.len != 0 || r.size > 2;
        bench.load_program(program);
        bench.run_to_completion(20000);
        bench.final_checks();
        expect_protocol(check, bench, protocol, illegal, "one protocol pulse per illegal request");
    }
}

KSL_TEST(gate_device_order, 300000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = 20;
    bench.options.data_sys.latency_max = 32;
    bench.options.checked_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 60; round++) {
        // descriptor writes to slow memory, then a doorbell write or a device read
        std::vector<DataRequest> program;
        unsigned writes = rng.range(1, 3);
        for (unsigned k = 0; k < writes; k++)
            program.push_back(make_access(rng, true, kNormalBase + 4 * rng.below(8), 2));
        program.push_back(make_access(rng, rng.pct(50), kDeviceBase + 4 * rng.below(4), 2));
        program.push_back(make_access(rng, false, kNormalBase + 4 * rng.below(8), 2));
        bench.load_program(program);
        bench.run_to_completion(3000);
        bench.final_checks();
    }
    check.expect(bench.system_device_reads > 10, "device reads seen");
}

KSL_TEST(gate_freeze_drain, 400000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = 4;
    bench.options.data_sys.latency_max = 32;
    bench.options.checked_pct = 40;
    bench.options.commit_pct = 40;
    bench.reset();
    GenConfig config;
    config.device_pct = 35;
    config.normal_words = 6;
    for (unsigned round = 0; round < 12; round++) {
        bench.load_program(generate(rng, 120, config));
        uint64_t start = bench.now();
        unsigned rollbacks = 0;
        while (!bench.program_done() && bench.now() - start < 30000) {
            bench.cycle();
            if (rollbacks < 4 && rng.pct(1) && bench.commit_point() + 2 < bench.program().size()) {
                bench.rollback();
                rollbacks++;
            }
        }
        bench.run_to_completion(10000);
        bench.final_checks();
    }
    check.expect(bench.rollbacks >= 10, "rollbacks exercised");
}

KSL_TEST(gate_fetch_window, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.fetch_enable = true;
    bench.options.instr_sys.latency_min = 1;
    bench.options.instr_sys.latency_max = 20;
    bench.options.instr_sys.ready_pct = 70;
    bench.options.core_ready_pct = 70;
    bench.reset();
    for (unsigned round = 0; round < 20; round++) {
        std::vector<FetchRequest> fetches;
        size_t illegal = 0;
        for (unsigned n = 0; n < 40; n++) {
            bool legal = !rng.pct(10);
            illegal += !legal;
            fetches.push_back(make_fetch(rng, rng.pct(60), legal));
        }
        uint64_t protocol = bench.protocol_pulses;
        bench.load_program({});
        bench.load_fetches(fetches);
        bench.run_to_completion(20000);
        expect_protocol(check, bench, protocol, illegal, "one protocol pulse per illegal fetch");
    }
    check.expect(bench.fetch_beats_checked > 1000, "fetch beats checked");

    // the first fetch after a reset is held or illegal, presented in the first cycle
    bench.options.present_gap_pct = 0;
    for (unsigned round = 0; round < 12; round++) {
        bench.reset(1 + round % 3);
        std::vector<FetchRequest> fetches = {make_fetch(rng, round % 2 == 0, round % 2 == 0 ? false : true)};
        for (unsigned n = 0; n < 4; n++) fetches.push_back(make_fetch(rng, rng.pct(50), !rng.pct(30)));
        size_t illegal = 0;
        for (const auto& f : fetches) illegal += !f.legal;
        uint64_t protocol = bench.protocol_pulses;
        bench.load_program({});
        bench.load_fetches(fetches);
        bench.run_to_completion(5000);
        expect_protocol(check, bench, protocol, illegal, "protocol pulses after reset");
    }
}

KSL_TEST(gate_fetch_overlap, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.fetch_enable = true;
    bench.options.checked_pct = 100;
    bench.options.data_sys.latency_min = 24;
    bench.options.data_sys.latency_max = 32;
    bench.reset();
    for (unsigned round = 0; round < 60; round++) {
        // code copied by stores, then fetched while the writes await their responses
        // the burst starts inside the page, so it never crosses 4 KB
        uint32_t target = kCodeBase + 32 + 4 * rng.below(64);
        std::vector<DataRequest> program;
        for (unsigned k = 0; k < 3; k++) program.push_back(make_access(rng, true, target + 4 * k, 2));
        FetchRequest fetch = make_fetch(rng, true, true);
        fetch.burst = 1;
        fetch.len = rng.below(8);
        fetch.addr = target - 4 * rng.below(fetch.len + 1);
        bench.load_program(program);
        bench.load_fetches({});
        // let the stores be accepted before the fetch is presented
        while (bench.accept_cycle[2] < 0) bench.cycle();
        bench.load_fetches({fetch});
        bench.run_to_completion(3000);
        bench.final_checks();
    }
    check.expect(bench.fetch_beats_checked > 60, "fetch beats checked");
}

KSL_TEST(gate_random, 2000000) {
    static const uint64_t seeds[] = {1, 2, 3, 4};
    for (uint64_t extra : seeds) {
        GateBench bench(context, check, seed * 131 + extra);
        Rng& rng = bench.rng();
        bench.options.fetch_enable = true;
        bench.options.data_sys.ready_pct = rng.range(40, 100);
        bench.options.data_sys.latency_min = 1;
        bench.options.data_sys.latency_max = 32;
        bench.options.data_sys.reorder_pct = 30;
        bench.options.instr_sys.ready_pct = rng.range(50, 100);
        bench.options.instr_sys.latency_max = 32;
        bench.options.core_ready_pct = rng.range(50, 100);
        bench.options.overlap_pct = 50;
        bench.options.present_gap_pct = 20;
        bench.options.checked_pct = 40;
        bench.options.wq_high_pct = 10;
        bench.reset();
        GenConfig config;
        config.illegal_pct = 3;
        config.error_pct = 4;
        config.device_pct = 30;
        for (unsigned round = 0; round < 6; round++) {
            auto program = generate(rng, 200, config);
            std::vector<FetchRequest> fetches;
            for (unsigned n = 0; n < 40; n++) fetches.push_back(make_fetch(rng, rng.pct(80), !rng.pct(5)));
            bench.load_program(program);
            bench.load_fetches(fetches);
            uint64_t start = bench.now();
            unsigned rollbacks = 0;
            bool reset_now = false;
            uint64_t reset_at = start + rng.range(50, 400);
            while (!bench.program_done() && bench.now() - start < 60000) {
                bench.cycle();
                if (rollbacks < 3 && rng.pct(1) && rng.pct(30) && bench.commit_point() + 2 < bench.program().size()) {
                    bench.rollback();
                    rollbacks++;
                }
                // reset in mid-traffic; the next program starts in the first cycle after it
                if (round == 3 && bench.now() >= reset_at) {
                    reset_now = true;
                    break;
                }
            }
            if (reset_now) {
                bench.reset(rng.range(1, 3));
                continue;
            }
            bench.run_to_completion(20000);
            bench.final_checks();
        }
    }
}

// A committed device write waits behind an older write whose response the
// system holds back for 900 cycles, while normal loads keep coming. The gate
// must take no request 127 or more numbers after the oldest held one, and the
// rollback that follows must keep the committed write.
KSL_TEST(gate_seq_window, 400000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.write_latency = 900;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 2; round++) {
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, true, kNormalBase + 0x40, 2));
        program.push_back(make_access(rng, true, kDeviceBase + 4 * rng.below(4), 2));
        for (unsigned n = 0; n < 200; n++)
            program.push_back(make_access(rng, false, kNormalBase + 4 * rng.below(32), rng.below(3)));
        bench.load_program(program);
        uint64_t start = bench.now();
        while (bench.commit_point() < 140 && bench.now() - start < 600) bench.cycle();
        size_t accepted = 0;
        for (int64_t cycle : bench.accept_cycle)
            if (cycle >= 0) accepted++;
        check.eq("requests accepted up to the sequence window", accepted, size_t(127));
        bench.rollback();
        bench.run_to_completion(8000);
        bench.final_checks();
    }
}

// A device read that the core retires before its data commits while it waits
// behind an older device write. The rollback must release it and drain its
// system response before the resume.
KSL_TEST(gate_committed_held_read, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 300;
    bench.options.early_load_commit = true;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 4; round++) {
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, true, kDeviceBase + 4 * rng.below(4), 2));
        program.push_back(make_access(rng, false, kDeviceBase + 0x20 + 4 * rng.below(4), 2));
        for (unsigned n = 0; n < 6; n++)
            program.push_back(make_access(rng, rng.pct(50), kNormalBase + 4 * rng.below(8), 2));
        bench.load_program(program);
        uint64_t start = bench.now();
        while (bench.commit_point() < 2 && bench.now() - start < 200) bench.cycle();
        check.expect(bench.commit_point() >= 2 && bench.system_cycle[1] < 0,
                     "device read committed while still held");
        bench.rollback();
        bench.run_to_completion(5000);
        bench.final_checks();
    }
}

// A device load that retires before its data commits while its read is out.
// Newer logged accesses take the read's log index before the response
// arrives, and the response must then reach no log entry. The shadow side
// commits each access only after its log record, so that every one is logged.
// The access on the read's index is a write held uncommitted in even rounds,
// and a device read that retires with its data in odd rounds.
KSL_TEST(gate_committed_read_log, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 200;
    bench.options.data_sys.write_latency = 2;
    bench.options.early_load_commit = true;
    bench.options.checked_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 6; round++) {
        bool read_on_index = round & 1;
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, false, kDeviceBase + 0x20 + 4 * rng.below(4), 2));
        for (unsigned n = 1; n <= 10; n++) {
            if (read_on_index && n == kLogDepth) {
                program.push_back(make_access(rng, false, kDeviceBase + 0x40 + 4 * rng.below(4), 2));
                program.back().retire_with_data = true;
            } else {
                program.push_back(make_access(rng, true, kNormalBase + 4 * n, 2));
            }
        }
        bench.load_program(program);
        uint64_t drops = bench.late_log_drops, reused = bench.late_index_reused;
        uint64_t pushes = bench.log_pushes, start = bench.now();
        while ((bench.commit_point() < kLogDepth || bench.log_pushes - pushes <= kLogDepth) &&
               bench.now() - start < 600) {
            bool logged = bench.log_pushes - pushes > bench.commit_point();
            bench.options.commit_pct = logged && bench.commit_point() < kLogDepth ? 100 : 0;
            bench.cycle();
        }
        check.eq("accesses logged before the read's response", bench.log_pushes - pushes, uint64_t(kLogDepth + 1));
        bench.options.commit_pct = 0;
        while (bench.answer_cycle[0] < 0 && bench.now() - start < 600) bench.cycle();
        check.expect(bench.answer_cycle[0] >= 0, "device read answered while the access on its log index is logged");
        bench.options.commit_pct = 100;
        bench.run_to_completion(5000);
        bench.final_checks();
        check.eq("logged read responses after their commit", bench.late_log_drops - drops, uint64_t(1));
        check.eq("of those, with the index held by a newer access", bench.late_index_reused - reused, uint64_t(1));
    }
}

// -----------------------------------------------------------------------------
// Port timing: rates and refusals
// -----------------------------------------------------------------------------
// The expected cycles below follow the port timing rules of the interface
// specification, applied to what the bench presented and to the system's
// answers, never to the gate's own state.

// a request can be taken from the second cycle after reset on
static int64_t earliest(const GateBench& bench, int64_t cycle) { return std::max(cycle, bench.ready_from); }

// cycle of the first handshake of store i, or -1
static int64_t first_half(const GateBench& bench, size_t i) {
    int64_t aw = bench.aw_cycle[i], w = bench.w_cycle[i];
    if (aw < 0) return w;
    if (w < 0) return aw;
    return std::min(aw, w);
}

// Hold-buffer entries that the readies of a cycle see, for programs whose
// only held requests are writes: an entry counts from the cycle after its
// first half, and is free again two cycles after the system's write response.
static unsigned hold_entries_seen(const GateBench& bench, uint64_t cycle) {
    unsigned allocated = 0, freed = 0;
    for (size_t i = 0; i < bench.program().size(); i++) {
        int64_t first = bench.program()[i].write ? first_half(bench, i) : -1;
        if (first >= 0 && (uint64_t)first < cycle) allocated++;
    }
    for (uint64_t b : bench.b_cycles)
        if (b + 2 <= cycle) freed++;
    return allocated - freed;
}

// first cycle from 'from' on in which the hold buffer has room
static int64_t first_room(const GateBench& bench, int64_t from) {
    uint64_t cycle = static_cast<uint64_t>(earliest(bench, from));
    while (hold_entries_seen(bench, cycle) >= 4 && cycle < static_cast<uint64_t>(from) + 100000) cycle++;
    return static_cast<int64_t>(cycle);
}

static DataRequest normal_store(Rng& rng, unsigned word) {
    return make_access(rng, true, kNormalBase + 4 * word, rng.below(3));
}

static DataRequest normal_load(Rng& rng, unsigned word) {
    return make_access(rng, false, kNormalBase + 4 * word, rng.below(3));
}

// Loads to normal memory are taken in the cycle they are first presented, up
// to the contract's four in flight, so the load rate is set by the latency.
KSL_TEST(gate_load_rate, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 6;
    bench.reset();
    unsigned runs_of_four = 0;
    for (unsigned round = 0; round < 20; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 40; n++) program.push_back(normal_load(rng, rng.below(64)));
        bench.load_program(program);
        bench.run_to_completion(3000);
        bench.final_checks();
        unsigned run = 1;
        for (size_t i = 0; i < program.size(); i++) {
            check.eq("load taken in its first cycle", bench.accept_cycle[i], earliest(bench, bench.present_cycle[i]));
            if (i > 0) run = bench.accept_cycle[i] == bench.accept_cycle[i - 1] + 1 ? run + 1 : 1;
            if (run == 4) runs_of_four++;
        }
    }
    check.expect(runs_of_four >= 20, "four loads taken in consecutive cycles");
}

// A store whose AW and W come together is taken in that cycle whenever the
// hold buffer has room.
KSL_TEST(gate_store_rate, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 2;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    unsigned at_once = 0, refused = 0;
    for (unsigned round = 0; round < 20; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 40; n++) program.push_back(normal_store(rng, rng.below(16)));
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        for (size_t i = 0; i < program.size(); i++) {
            int64_t expected = first_room(bench, bench.present_cycle[i]);
            check.eq("store AW taken in the first cycle with room", bench.aw_cycle[i], expected);
            check.eq("store W taken with its AW", bench.w_cycle[i], expected);
            if (expected == bench.present_cycle[i]) at_once++;
            else refused++;
        }
    }
    check.expect(at_once >= 100, "stores taken in the cycle they came");
    check.expect(refused >= 10, "stores refused while the hold buffer was full");
}

// AW and W in different cycles: the first half allocates the entry, the
// second is taken in the cycle it comes, and a load behind the store waits
// until the entry is complete and then sees the store's bytes.
KSL_TEST(gate_split_store, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 3;
    bench.options.overlap_pct = 100;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 150; round++) {
        unsigned word = rng.below(8);
        DataRequest store = normal_store(rng, word);
        if (round % 2 == 0) store.w_delay = rng.range(1, 5);
        else store.aw_delay = rng.range(1, 5);
        std::vector<DataRequest> program = {store, normal_load(rng, word), normal_load(rng, 8 + rng.below(8))};
        bench.load_program(program);
        bench.run_to_completion(2000);
        bench.final_checks();
        int64_t present = bench.present_cycle[0];
        int64_t aw_shown = present + store.aw_delay;
        int64_t w_shown = bench.w_shown_cycle[0];
        int64_t first = std::min(aw_shown, w_shown);
        check.eq("first half taken in its first cycle", first_half(bench, 0), first_room(bench, first));
        check.eq("AW taken in the cycle it came", bench.aw_cycle[0], earliest(bench, aw_shown));
        check.eq("W taken in the cycle it came", bench.w_cycle[0], earliest(bench, w_shown));
        check.expect(bench.present_cycle[1] <= bench.accept_cycle[0], "load presented behind the incomplete store");
        check.eq("load taken in the cycle after the store is complete", bench.accept_cycle[1],
                 std::max(bench.present_cycle[1], bench.accept_cycle[0] + 1));
    }
    check.expect(bench.loads_checked >= 300, "loads checked");
}

// R27, first case: an AW waits at a full hold buffer with a load to the same
// address behind it. The freed entry takes the AW alone, and the load waits
// for the W and returns the store's bytes.
KSL_TEST(gate_r27_aw_full, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 4;
    bench.options.data_sys.write_latency = 40;
    bench.options.overlap_pct = 100;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 40; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 4; n++) program.push_back(normal_store(rng, 8 + n));
        unsigned word = rng.below(8);
        DataRequest store = normal_store(rng, word);
        store.w_delay = 70;
        program.push_back(store);
        program.push_back(normal_load(rng, word));
        program.push_back(normal_load(rng, word));
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        int64_t room = first_room(bench, bench.present_cycle[4]);
        check.expect(room > bench.present_cycle[4], "the AW waited for room");
        check.eq("AW taken in the first cycle with room", bench.aw_cycle[4], room);
        check.expect(bench.aw_cycle[4] < bench.w_shown_cycle[4], "AW taken before its W came");
        check.eq("W taken in the cycle it came", bench.w_cycle[4], bench.w_shown_cycle[4]);
        check.expect(bench.present_cycle[5] < bench.aw_cycle[4], "load presented behind the waiting AW");
        check.eq("load taken in the cycle after the store is complete", bench.accept_cycle[5],
                 bench.accept_cycle[4] + 1);
    }
    check.expect(bench.loads_checked >= 80, "loads checked");
}

// R27, second case: lw then sw whose W waits for the load's data. The AW is
// taken once the load has been taken, and the W when it comes.
KSL_TEST(gate_r27_lw_sw, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 20;
    bench.options.data_sys.write_latency = 30;
    bench.options.overlap_pct = 100;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 40; round++) {
        // in odd rounds four slow writes fill the hold buffer, so the load waits
        bool full = round % 2 == 1;
        std::vector<DataRequest> program;
        if (full)
            for (unsigned n = 0; n < 4; n++) program.push_back(normal_store(rng, 8 + n));
        size_t load = program.size();
        program.push_back(normal_load(rng, rng.below(8)));
        DataRequest store = normal_store(rng, rng.below(8));
        store.w_after_load = static_cast<int>(load);
        program.push_back(store);
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        size_t st = load + 1;
        check.eq("load taken in the first cycle with room", bench.accept_cycle[load],
                 first_room(bench, bench.present_cycle[load]));
        if (full) check.expect(bench.accept_cycle[load] > bench.present_cycle[st], "AW presented while the load waited");
        check.eq("AW taken in the cycle after the load", bench.aw_cycle[st],
                 std::max(bench.present_cycle[st], bench.accept_cycle[load] + 1));
        check.expect(bench.aw_cycle[st] < bench.answer_cycle[load], "AW taken before the load's data");
        check.eq("W taken in the cycle it came", bench.w_cycle[st], bench.w_shown_cycle[st]);
    }
}

// Refusal: a load waits while any read is held, whatever its ID, and is taken
// from the cycle in which the held read is issued to the system.
KSL_TEST(gate_refuse_held_read, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 6;
    bench.options.overlap_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 60; round++) {
        DataRequest device = make_access(rng, false, kDeviceBase + 4 * rng.below(4), 2);
        device.id = 1;
        DataRequest other = normal_load(rng, rng.below(16));
        other.id = 2;
        bench.load_program({device, other, normal_load(rng, rng.below(16))});
        bench.run_to_completion(2000);
        bench.final_checks();
        check.eq("load with another ID taken when the held read is issued", bench.accept_cycle[1],
                 std::max(bench.present_cycle[1], bench.system_cycle[0]));
    }
}

// Refusal: no load is taken while the hold buffer is full.
KSL_TEST(gate_refuse_hold_full, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 4;
    bench.options.data_sys.write_latency = 40;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 40; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 4; n++) program.push_back(normal_store(rng, n));
        for (unsigned n = 0; n < 3; n++) program.push_back(normal_load(rng, 8 + rng.below(8)));
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        int64_t room = first_room(bench, bench.present_cycle[4]);
        check.expect(room > bench.present_cycle[4], "the load met a full hold buffer");
        check.eq("load taken in the first cycle with room", bench.accept_cycle[4], room);
    }
}

// Refusal: a fifth read waits for a free slot in the read table, which the
// core's handshake on the oldest read's data frees for the next cycle. The
// core breaks the contract's limit of four here on purpose.
KSL_TEST(gate_refuse_reads_full, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 30;
    bench.options.in_flight_limit = 5;
    bench.reset();
    for (unsigned round = 0; round < 30; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 5; n++) program.push_back(normal_load(rng, rng.below(16)));
        bench.load_program(program);
        bench.run_to_completion(2000);
        bench.final_checks();
        for (size_t i = 0; i < 4; i++)
            check.eq("load taken in its first cycle", bench.accept_cycle[i], earliest(bench, bench.present_cycle[i]));
        check.eq("fifth load taken after the first one's data", bench.accept_cycle[4], bench.answer_cycle[0] + 1);
    }
}

// The instruction port takes a burst request in every cycle while fewer than
// four fetches are outstanding.
KSL_TEST(gate_fetch_rate, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.instr_sys.latency_min = bench.options.instr_sys.latency_max = 5;
    bench.options.fetch_enable = true;
    bench.reset();
    unsigned consecutive = 0;
    for (unsigned round = 0; round < 20; round++) {
        std::vector<FetchRequest> fetches;
        for (unsigned n = 0; n < 30; n++) fetches.push_back(make_fetch(rng, true, true));
        bench.load_program({});
        bench.load_fetches(fetches);
        bench.run_to_completion(4000);
        for (size_t i = 0; i < fetches.size(); i++) {
            check.eq("fetch taken in its first cycle", bench.fetch_accept_cycle[i], earliest(bench, bench.fetch_present[i]));
            if (i > 0 && bench.fetch_accept_cycle[i] == bench.fetch_accept_cycle[i - 1] + 1) consecutive++;
        }
    }
    printf("fetches taken in the cycle after the previous one: %u\n", consecutive);
    check.expect(consecutive >= 50, "bursts taken in consecutive cycles");
}

// Protocol reports of one clash round, against the Port timing rule: a load
// and a store taken in one cycle raise the protocol source in the next cycle
// with the load's address, unless the hold buffer's local answer of an
// illegal request takes that cycle, and then in the cycle after. Both numbers
// are given with their load-error flags clear, and the load's SLVERR sets its
// flag. Returns whether the report met the hold buffer's.
static bool check_clash_reports(Checker& check, GateBench& bench, size_t first_pulse, size_t at, int illegal) {
    const std::vector<DataRequest>& program = bench.program();
    bool clashed = bench.clashed[at];
    int64_t taken = bench.accept_cycle[at];
    int64_t hold_report = -1, clash_report = -1;
    unsigned hold_reports = 0, clash_reports = 0;
    for (size_t k = first_pulse; k < bench.protocol_cycle.size(); k++) {
        if (illegal >= 0 && bench.protocol_info[k] == program[illegal].addr) {
            hold_reports++;
            hold_report = static_cast<int64_t>(bench.protocol_cycle[k]);
        } else if (clashed && bench.protocol_info[k] == program[at].addr) {
            clash_reports++;
            clash_report = static_cast<int64_t>(bench.protocol_cycle[k]);
        } else {
            check.fail("protocol report 0x%08x in cycle %llu matches no request", bench.protocol_info[k],
                       (unsigned long long)bench.protocol_cycle[k]);
        }
    }
    check.eq("one report of the illegal store", hold_reports, illegal >= 0 ? 1 : 0);
    check.eq("one report of the clash", clash_reports, clashed ? 1 : 0);
    if (!clashed) return false;
    bool met = hold_report == taken + 1;
    check.eq("clash reported in the cycle after the handshake, or after the hold buffer's report", clash_report,
             taken + (met ? 2 : 1));

    unsigned load_bit = (bench.seq_base() + at) & 15, store_bit = (bench.seq_base() + at + 1) & 15;
    unsigned given = bench.err_vec_seen[taken + 1];
    check.eq("load-error flag of the clashing load's number once given", (given >> load_bit) & 1, 0);
    check.eq("load-error flag of the store's number once given", (given >> store_bit) & 1, 0);
    if (check.expect(bench.answer_cycle[at] >= 0, "clashing load answered")) {
        unsigned answered = bench.err_vec_seen[bench.answer_cycle[at] + 1];
        check.eq("load-error flag of the clashing load after its SLVERR", (answered >> load_bit) & 1, 1);
    }
    return met;
}

// Outside the contract: a load and a store first presented in the same cycle
// are both taken. The load is ordered first and answered with SLVERR, the
// protocol source is raised, and the store reaches memory.
KSL_TEST(gate_clash, 300000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 4;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    unsigned both = 0;
    for (unsigned round = 0; round < 60; round++) {
        unsigned word = rng.below(8);
        bool device = round % 3 == 1;
        DataRequest load = make_access(rng, false, (device ? kDeviceBase : kNormalBase) + 4 * word, 2);
        load.with_next = true;
        DataRequest store = normal_store(rng, word);
        if (round % 3 == 2) store.aw_delay = 2;
        size_t first_pulse = bench.protocol_cycle.size();
        bench.load_program({load, store, normal_load(rng, word)});
        bench.run_to_completion(2000);
        bench.final_checks();
        // Presented before the readies rise after reset, both wait, and the
        // load is taken first as the older of the two.
        bool at_once = bench.present_cycle[0] >= bench.ready_from;
        check.eq("load taken in its first cycle", bench.accept_cycle[0], earliest(bench, bench.present_cycle[0]));
        check.eq("store taken with the load only when both rose together", first_half(bench, 1) == bench.accept_cycle[0],
                 at_once);
        check.eq("the load is answered locally when it clashes", bench.clashed[0], at_once);
        check_clash_reports(check, bench, first_pulse, 0, -1);
        if (at_once) both++;
        if (device) check.expect(bench.system_cycle[0] < 0, "clashing device load never reaches the system");
    }
    check.expect(both >= 59, "load and store taken in one cycle");

    // An illegal store ahead of the pair, presented 1 to 12 cycles earlier,
    // so that its local drop meets the clash report in some rounds.
    unsigned clashes = 0, met = 0;
    for (unsigned round = 0; round < 60; round++) {
        std::vector<DataRequest> program;
        DataRequest illegal = make_access(rng, true, kDeviceBase + 0x100 + 4 * rng.below(8), 2);
        illegal.size = 3;
        program.push_back(illegal);
        unsigned word = rng.below(8);
        DataRequest load = make_access(rng, false, (rng.below(2) ? kDeviceBase : kNormalBase) + 4 * word, 2);
        load.with_next = true;
        load.pair_delay = 1 + round % 12;
        size_t at = program.size();
        program.push_back(load);
        program.push_back(normal_store(rng, word));
        size_t first_pulse = bench.protocol_cycle.size();
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        if (bench.clashed[at]) clashes++;
        if (check_clash_reports(check, bench, first_pulse, at, 0)) met++;
    }
    printf("clashes behind an illegal store %u, reports that met its local drop %u\n", clashes, met);
    check.expect(clashes >= 55, "clashes behind an illegal store");
    check.expect(met >= 1, "a clash report met a local answer of the hold buffer");
}

// Refusal: a load waits while two normal reads wait for the system's
// ARREADY in the two-entry read queue, or while four reads are unanswered.
KSL_TEST(gate_refuse_read_queue, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.ready_pct = 25;
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 2;
    bench.reset();
    unsigned refused = 0;
    for (unsigned round = 0; round < 20; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 30; n++) program.push_back(normal_load(rng, rng.below(64)));
        bench.load_program(program);
        bench.run_to_completion(4000);
        bench.final_checks();
        for (size_t i = 0; i < program.size(); i++) {
            int64_t cycle = earliest(bench, bench.present_cycle[i]);
            for (;; cycle++) {
                int64_t taken = 0, sent = 0, answered = 0;
                for (size_t k = 0; k < i; k++) {
                    if (bench.accept_cycle[k] < cycle) taken++;
                    if (bench.answer_cycle[k] >= 0 && bench.answer_cycle[k] < cycle) answered++;
                }
                for (uint64_t a : bench.ar_cycles)
                    if ((int64_t)a < cycle) sent++;
                if (taken - sent < 2 && taken - answered < 4) break;
            }
            check.eq("load taken in the first cycle with room in both queues", bench.accept_cycle[i], cycle);
            if (cycle > earliest(bench, bench.present_cycle[i])) refused++;
        }
    }
    check.expect(refused >= 20, "loads refused by a full queue");
}

// Refusal: no store starts while four posted write responses wait for the
// core's BREADY.
KSL_TEST(gate_refuse_bresp_full, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 1;
    bench.options.core_ready_pct = 10;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    unsigned refused = 0;
    for (unsigned round = 0; round < 20; round++) {
        std::vector<DataRequest> program;
        for (unsigned n = 0; n < 20; n++) program.push_back(normal_store(rng, rng.below(16)));
        bench.load_program(program);
        bench.run_to_completion(6000);
        bench.final_checks();
        for (size_t i = 0; i < program.size(); i++) {
            int64_t cycle = earliest(bench, bench.present_cycle[i]);
            for (;; cycle++) {
                int64_t posted = 0, taken = 0;
                for (size_t k = 0; k < i; k++) {
                    if (bench.accept_cycle[k] < cycle) posted++;
                    if (bench.answer_cycle[k] >= 0 && bench.answer_cycle[k] < cycle) taken++;
                }
                if (posted - taken < 4 && hold_entries_seen(bench, cycle) < 4) break;
            }
            check.eq("store taken in the first cycle with room for its response", bench.aw_cycle[i], cycle);
            bool room_in_hold = hold_entries_seen(bench, earliest(bench, bench.present_cycle[i])) < 4;
            if (cycle > earliest(bench, bench.present_cycle[i]) && room_in_hold) refused++;
        }
    }
    check.expect(refused >= 10, "stores refused by the response queue alone");
}

// Replay: a logged write is taken, and the logged device read right behind it
// departs (another address). The read is never taken, also not with the
// answer the log gave for the write in the cycle before.
KSL_TEST(gate_replay_departure, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 4;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 0;
    bench.reset();
    for (unsigned round = 0; round < 10; round++) {
        DataRequest write = make_access(rng, true, kDeviceBase + 4 * rng.below(4), 2);
        DataRequest read = make_access(rng, false, kDeviceBase + 0x40 + 4 * rng.below(4), 2);
        bench.load_program({write, read});
        uint64_t start = bench.now();
        while (bench.system_cycle[1] < 0 && bench.now() - start < 400) bench.cycle();
        check.expect(bench.system_cycle[0] >= 0 && bench.system_cycle[1] >= 0, "write and read released before commit");
        for (unsigned i = 0; i < 40; i++) bench.cycle();
        uint64_t takes = bench.replay_takes;
        bench.rollback();
        bench.depart(1, read.addr + 0x100);
        for (unsigned i = 0; i < 60; i++) bench.cycle();
        check.eq("only the logged write is taken by replay", bench.replay_takes - takes, uint64_t(1));
        check.expect(bench.accept_cycle[1] >= 0, "departing read accepted");
        // leave the departure: reset, as the collector's fail-safe reaction would
        bench.reset();
    }
}

// A load to the error page retires before its data, and its read stays out
// while fifteen stores complete, so number 16 shares its error flag bit. The
// late SLVERR of the committed read then lands on that bit. Request 16 is a
// load answered OKAY in even rounds and a store in odd ones, and request 32,
// on the same bit again, is a load answered with SLVERR that retires with
// its data and must be counted at its commit. Rounds 2 and 3 roll back while
// the first read is out, so its answer is dropped and the numbers restart at
// the committed count.
KSL_TEST(gate_load_err_reuse, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 150;
    bench.options.data_sys.write_latency = 2;
    bench.options.early_load_commit = true;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 4; round++) {
        bool store_on_bit = round & 1;
        bool roll_back = round >= 2;
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, false, kNormalBase + kErrorPage + 4 * rng.below(4), 2));
        for (unsigned n = 1; n < 16; n++) program.push_back(normal_store(rng, n));
        if (store_on_bit) {
            program.push_back(normal_store(rng, 16));
        } else {
            program.push_back(normal_load(rng, rng.below(16)));
            program.back().retire_with_data = true;
        }
        for (unsigned n = 17; n < 32; n++) program.push_back(normal_store(rng, n & 15));
        program.push_back(make_access(rng, false, kNormalBase + kErrorPage + 4 * rng.below(4), 2));
        program.back().retire_with_data = true;
        bench.load_program(program);

        uint64_t faults = bench.load_faults_counted, start = bench.now();
        while (bench.number_cycle[16] < 0 && bench.now() - start < 400) bench.cycle();
        check.expect(bench.number_cycle[16] >= 0 && bench.answer_cycle[0] < 0 && bench.commit_point() > 0,
                     "number 16 given while the committed read 0 is still out");
        if (roll_back) {
            bench.rollback();
            check.expect(bench.answer_cycle[0] < 0, "answer of read 0 dropped by the rollback");
        }
        bench.run_to_completion(8000);
        bench.final_checks();
        if (!roll_back) {
            check.expect(bench.answer_cycle[0] > bench.number_cycle[16], "read 0 answered after number 16 was given");
        }
        check.eq("faulting load 32 counted", bench.load_faults_counted - faults, uint64_t(1));
    }
}

// A load answered with SLVERR retires as a fault record, and fifteen stores
// follow, so the committed count reaches number 16 with no request open. A
// load that faults there without a request reads the flag bit of number 0,
// which must be clear. The bench checks the bit in every cycle with the count
// at the next number, and here once the program has committed.
KSL_TEST(gate_load_err_early_fault, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 8; round++) {
        std::vector<DataRequest> program;
        uint32_t base = (round & 1) ? kDeviceBase : kNormalBase;
        program.push_back(make_access(rng, false, base + kErrorPage + 4 * rng.below(4), 2));
        program.back().retire_with_data = true;
        for (unsigned n = 1; n < 16; n++) program.push_back(normal_store(rng, n));
        bench.load_program(program);
        uint64_t faults = bench.load_faults_counted;
        bench.run_to_completion(4000);
        bench.final_checks();
        check.eq("error load counted as a fault", bench.load_faults_counted - faults, uint64_t(1));
        check.eq("flag bit of number 16 clear before it is given", (bench.dut().load_err_vec_o >> (bench.dut().next_seq_o & 15)) & 1, 0);
    }
    check.eq("stale flag bits seen at the committed count", bench.stale_flags_seen, uint64_t(0));
}

// A load is answered with SLVERR and rolled back before it commits. After the
// resume the committed count is its number again, and no request is open, so
// a load that faults there without a request must read a clear flag bit.
KSL_TEST(gate_load_err_rollback, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 0;
    bench.reset();
    for (unsigned round = 0; round < 8; round++) {
        bench.options.commit_pct = 0;
        std::vector<DataRequest> program;
        uint32_t base = (round & 1) ? kDeviceBase : kNormalBase;
        program.push_back(make_access(rng, false, base + kErrorPage + 4 * rng.below(4), 2));
        program.back().retire_with_data = true;
        program.push_back(normal_store(rng, 1));
        bench.load_program(program);
        uint64_t start = bench.now();
        while (bench.answer_cycle[0] < 0 && bench.now() - start < 400) bench.cycle();
        check.expect(bench.answer_cycle[0] >= 0 && bench.commit_point() == 0, "error load answered and not committed");
        bench.cycle();
        check.eq("flag bit of the answered load set", (bench.dut().load_err_vec_o >> (bench.dut().commit_mem_count_i & 15)) & 1, 1);
        bench.rollback();
        check.eq("flag bit of the discarded load clear after the resume", (bench.dut().load_err_vec_o >> (bench.dut().commit_mem_count_i & 15)) & 1, 0);
        bench.options.commit_pct = 100;
        bench.run_to_completion(4000);
        bench.final_checks();
    }
    check.eq("stale flag bits seen at the committed count", bench.stale_flags_seen, uint64_t(0));
}

// A load to the error page retires before its data, and its SLVERR arrives
// after the fifteen stores behind it have committed, so number 16 is not
// given yet. The late answer of a committed read must set no flag bit.
KSL_TEST(gate_load_err_late, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 150;
    bench.options.data_sys.write_latency = 2;
    bench.options.early_load_commit = true;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    for (unsigned round = 0; round < 4; round++) {
        std::vector<DataRequest> program;
        program.push_back(make_access(rng, false, kNormalBase + kErrorPage + 4 * rng.below(4), 2));
        for (unsigned n = 1; n < 16; n++) program.push_back(normal_store(rng, n));
        bench.load_program(program);
        uint64_t faults = bench.load_faults_counted;
        bench.run_to_completion(4000);
        bench.final_checks();
        check.expect(bench.answer_cycle[0] > bench.last_commit_cycle, "read 0 answered after the program committed");
        check.eq("committed read counted as a load, not a fault", bench.load_faults_counted - faults, uint64_t(0));
        check.eq("flag bit of number 16 clear before it is given", (bench.dut().load_err_vec_o >> (bench.dut().next_seq_o & 15)) & 1, 0);
    }
    check.eq("stale flag bits seen at the committed count", bench.stale_flags_seen, uint64_t(0));
}

// A load to the error page retires before its data, and 140 stores behind it
// commit before its SLVERR arrives, so the committed count lies more than half
// the sequence range past the read at its answer. The slot's committed flag
// keeps the read committed, and its answer must set no flag bit.
KSL_TEST(gate_load_err_late_half_range, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.data_sys.latency_min = bench.options.data_sys.latency_max = 1200;
    bench.options.data_sys.write_latency = 2;
    bench.options.early_load_commit = true;
    bench.options.checked_pct = 100;
    bench.options.commit_pct = 100;
    bench.reset();
    std::vector<DataRequest> program;
    program.push_back(make_access(rng, false, kNormalBase + kErrorPage + 4 * rng.below(4), 2));
    for (unsigned n = 1; n <= 140; n++) program.push_back(normal_store(rng, n & 15));
    bench.load_program(program);
    uint64_t faults = bench.load_faults_counted;
    bench.run_to_completion(6000);
    bench.final_checks();
    check.expect(bench.answer_cycle[0] > bench.last_commit_cycle, "read 0 answered after the program committed");
    check.eq("committed read counted as a load, not a fault", bench.load_faults_counted - faults, uint64_t(0));
    check.eq("flag bits after the late answer", bench.dut().load_err_vec_o, 0u);
    check.eq("stale flag bits seen at the committed count", bench.stale_flags_seen, uint64_t(0));
}

// Core 0 holds its response readies low while a read beat, a posted write
// response and a fetch beat are shown, and a mismatch event follows. Each
// stays shown with its payload through the event cycle and falls in the
// first cycle of the core reset, or, in odd rounds, is taken by the core in
// the event cycle. The fetch's ready is high by contract, but the handshake
// rule is the same. After the resume the program completes.
static void wait_for_shown_responses(Checker& check, GateBench& bench) {
    uint64_t start = bench.now();
    auto shown = [&]() {
        auto found = bench.response_seen.find(bench.now() - 1);
        if (found == bench.response_seen.end()) return false;
        const ResponseSample& s = found->second;
        for (int64_t cycle : bench.accept_cycle)
            if (cycle < 0) return false;
        return s.r_valid && !s.r_ready && s.b_valid && !s.b_ready && s.i_valid && !s.i_ready;
    };
    while (!shown() && bench.now() - start < 400) bench.cycle();
    check.expect(shown(), "read beat, write response and fetch beat shown and not taken");
    for (unsigned i = 0; i < 8; i++) bench.cycle();
}

static bool same_payload(const ResponseSample& a, const ResponseSample& b) {
    return a.r_id == b.r_id && a.r_data == b.r_data && a.r_resp == b.r_resp && a.r_last == b.r_last &&
           a.b_id == b.b_id && a.b_resp == b.b_resp && a.i_id == b.i_id && a.i_data == b.i_data &&
           a.i_resp == b.i_resp && a.i_last == b.i_last;
}

static std::vector<DataRequest> shown_response_program(Rng& rng, bool error_load) {
    std::vector<DataRequest> program;
    program.push_back(make_access(rng, true, kNormalBase + 4 * rng.below(8), 2));
    program.push_back(make_access(rng, false, kNormalBase + (error_load ? kErrorPage : 0x100) + 4 * rng.below(4), 2));
    program.push_back(make_access(rng, false, kNormalBase + 0x200 + 4 * rng.below(4), 2));
    program.push_back(make_access(rng, true, kNormalBase + 0x300 + 4 * rng.below(8), 2));
    return program;
}

static std::vector<FetchRequest> shown_response_fetch(Rng& rng) {
    FetchRequest f;
    f.addr = kCodeBase + 4 * rng.below(16);
    f.len = 1;
    f.burst = 1;
    f.id = rng.below(4);
    return {f};
}

KSL_TEST(gate_freeze_shown_response, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.fetch_enable = true;
    bench.record_responses = true;
    bench.reset();
    for (unsigned round = 0; round < 8; round++) {
        bool take = round & 1;
        bench.load_program(shown_response_program(rng, false));
        bench.load_fetches(shown_response_fetch(rng));
        bench.options.forced_core_ready = 0;
        wait_for_shown_responses(check, bench);
        bench.mismatch_next();
        uint64_t event = bench.now();
        if (take) bench.options.forced_core_ready = 1;
        bench.rollback_from_event();
        bench.options.forced_core_ready = -1;

        const ResponseSample& before = bench.response_seen[event - 1];
        const ResponseSample& at = bench.response_seen[event];
        const ResponseSample& reset = bench.response_seen[event + 1];
        check.expect(at.mm_valid && reset.core_flush, "event cycle followed by the core reset");
        check.expect(before.r_valid && before.b_valid && before.i_valid, "responses shown before the event");
        check.expect(at.r_valid && at.b_valid && at.i_valid, "responses still shown in the event cycle");
        check.expect(same_payload(before, at), "payloads unchanged in the event cycle");
        check.eq("read beat taken in the event cycle", at.r_valid && at.r_ready, take);
        check.eq("write response taken in the event cycle", at.b_valid && at.b_ready, take);
        check.eq("fetch beat taken in the event cycle", at.i_valid && at.i_ready, take);
        check.expect(!reset.r_valid && !reset.b_valid && !reset.i_valid, "responses withdrawn once the core reset starts");

        bench.run_to_completion(4000);
        bench.final_checks();
        bench.response_seen.clear();
    }

    // An escalation halts the core without a reset. The responses stay shown
    // until the halted core takes them, the SLVERR of the uncommitted load
    // sets its flag bit in the next cycle as it would before a freeze, no
    // other response is shown and the drain completes.
    for (unsigned round = 0; round < 4; round++) {
        bench.load_program(shown_response_program(rng, true));
        bench.load_fetches(shown_response_fetch(rng));
        unsigned error_bit = (bench.seq_base() + 1) & 15;
        bench.options.forced_core_ready = 0;
        wait_for_shown_responses(check, bench);
        bench.mismatch_next();
        uint64_t event = bench.now();
        bench.escalate_from_event();
        for (unsigned i = 0; i < 20 + 10 * round; i++) bench.cycle();
        bench.options.forced_core_ready = 1;
        uint64_t taken = bench.now();
        for (unsigned i = 0; i < 200 && !bench.dut().drain_done_o; i++) bench.cycle();
        check.expect(bench.dut().drain_done_o, "drain completed after the halted core took the responses");
        for (unsigned i = 0; i < 20; i++) bench.cycle();

        const ResponseSample& before = bench.response_seen[event - 1];
        for (uint64_t c = event; c <= taken; c++) {
            const ResponseSample& s = bench.response_seen[c];
            if (!(s.r_valid && s.b_valid && s.i_valid && same_payload(before, s))) {
                check.fail("responses not held with their payload in frozen cycle %llu", (unsigned long long)c);
                break;
            }
        }
        check.checks++;
        const ResponseSample& at = bench.response_seen[taken];
        check.expect(at.r_ready && at.b_ready && at.i_ready, "halted core takes the shown responses");
        check.eq("shown read beat is the load's SLVERR", at.r_resp, kSlvErr);
        for (uint64_t c = taken + 1; c < bench.now(); c++) {
            const ResponseSample& s = bench.response_seen[c];
            if (s.r_valid || s.b_valid || s.i_valid) {
                check.fail("response shown in frozen cycle %llu after the handshake", (unsigned long long)c);
                break;
            }
        }
        check.checks++;
        check.eq("flag bit of the uncommitted load before its handshake", (bench.err_vec_seen[taken] >> error_bit) & 1, 0);
        check.eq("flag bit of the uncommitted load after its handshake", (bench.err_vec_seen[taken + 1] >> error_bit) & 1, 1);

        // fail-safe ends only with rst_n
        bench.options.forced_core_ready = -1;
        bench.reset();
        bench.response_seen.clear();
    }
}

// A rollback drains and resumes, with freeze_i low in the resume cycle as
// the sequencers drive it, or high. In half the rounds an escalation begun in
// the resume cycle raises freeze_i in the next cycle with no core flush, and
// core 0 presents requests until its halt takes effect. Every ready toward
// the core must then be low from that cycle on, and no request may reach the
// system. Otherwise the resume alone ends the freeze, so every ready is high
// in the next cycle, and the program completes.
KSL_TEST(gate_freeze_after_resume, 200000) {
    GateBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.options.fetch_enable = true;
    bench.options.overlap_pct = 100;
    bench.options.data_sys.latency_min = 1;
    bench.options.data_sys.latency_max = 16;
    bench.options.checked_pct = 60;
    bench.record_ports = true;
    bench.reset();
    GenConfig config;
    config.device_pct = 30;
    unsigned fetch_rounds = 0;
    for (unsigned round = 0; round < 24; round++) {
        bool freeze_shown = round & 1;
        bool escalate = round & 2;
        Memory start_image = bench.system_memory;
        bench.load_program(generate(rng, 40, config));
        std::vector<FetchRequest> fetches;
        for (unsigned n = 0; n < 24; n++) fetches.push_back(make_fetch(rng, true, true));
        bench.load_fetches(fetches);

        uint64_t start = bench.now(), run = rng.range(20, 120);
        while (bench.now() - start < run && bench.commit_point() + 4 < bench.program().size()) bench.cycle();
        bench.mismatch_next();
        bench.drain_from_event();
        uint64_t resume = bench.now();
        bench.resume_after_drain(freeze_shown, escalate);

        // The drain left the gate empty and the core presented nothing in the
        // resume cycle, so only a freeze can hold a ready low in the next one.
        if (!escalate) {
            bench.run_to_completion(8000);
            bench.final_checks();
            check.expect(bench.port_seen.count(resume + 1), "cycle after the resume recorded");
            const PortSample& next = bench.port_seen[resume + 1];
            check.expect(next.i_ar_ready && next.ar_ready && next.aw_ready && next.w_ready,
                         "every ready toward the core high in the cycle after the resume");
            bench.port_seen.clear();
            continue;
        }

        // escalated core runs on, then halts
        size_t committed = bench.commit_point();
        unsigned running = rng.range(2, 12);
        for (unsigned i = 0; i < running; i++) bench.cycle();
        bench.halt_core();
        for (unsigned i = 0; i < 40; i++) bench.cycle();
        uint64_t end = bench.now();
        check.expect(bench.dut().drain_done_o, "gate empty in the escalation");
        check.eq("no commit in the escalation", bench.commit_point(), committed);
        check.eq("escalation cycles recorded", bench.port_seen.count(resume) + bench.port_seen.count(end - 1), size_t(2));

        const PortSample& next = bench.port_seen[resume + 1];
        check.expect(next.ar_valid || next.aw_valid || next.w_valid,
                     "data request presented in the cycle after the resume");
        if (next.i_ar_valid) fetch_rounds++;
        for (uint64_t c = resume + 1; c < end; c++) {
            const PortSample& p = bench.port_seen[c];
            if (p.i_ar_ready || p.ar_ready || p.aw_ready || p.w_ready) {
                check.fail("ready toward the core high %llu cycles after the resume (fetch AR %d, AR %d, AW %d, W %d)",
                           (unsigned long long)(c - resume), p.i_ar_ready, p.ar_ready, p.aw_ready, p.w_ready);
                break;
            }
        }
        check.checks++;

        // The drain emptied the gate before the resume, so any system request
        // from the resume on comes from a request taken after it.
        for (uint64_t c = resume; c < end; c++) {
            const PortSample& p = bench.port_seen[c];
            if (p.m_instr_ar || p.m_data_ar || p.m_data_aw || p.m_data_w) {
                check.fail("system request %llu cycles after the resume (fetch AR %d, AR %d, AW %d, W %d)",
                           (unsigned long long)(c - resume), p.m_instr_ar, p.m_data_ar, p.m_data_aw, p.m_data_w);
                break;
            }
        }
        check.checks++;

        // Writes reach the system once each and in program order, which the
        // bench checks as they arrive. Every committed write has arrived, and
        // at most the next one besides, released before the event as the next
        // to commit.
        const std::vector<DataRequest>& program = bench.program();
        size_t committed_writes = 0;
        for (size_t i = 0; i < committed; i++)
            if (program[i].write && !program[i].illegal) committed_writes++;
        size_t next_write = committed < program.size() && program[committed].write && !program[committed].illegal;
        size_t delivered = bench.writes_delivered();
        check.expect(delivered >= committed_writes && delivered <= committed_writes + next_write,
                     "committed writes reach the system, and nothing younger than the next to commit");
        Memory image = start_image;
        size_t applied = 0;
        for (const auto& r : program) {
            if (applied == delivered) break;
            if (!r.write || r.illegal) continue;
            if (!r.error) image.write(r.addr, r.data, r.strb);
            applied++;
        }
        std::map<uint32_t, uint8_t> touched = image.bytes;
        touched.insert(bench.system_memory.bytes.begin(), bench.system_memory.bytes.end());
        for (const auto& entry : touched) {
            if (bench.system_memory.get(entry.first) != image.get(entry.first)) {
                check.fail("memory byte 0x%08x seen 0x%02x expected 0x%02x after the escalation", entry.first,
                           bench.system_memory.get(entry.first), image.get(entry.first));
                break;
            }
        }
        check.checks++;

        // fail-safe ends only with rst_n
        bench.reset();
        bench.port_seen.clear();
    }
    check.expect(fetch_rounds >= 8, "fetches presented in the cycle after the resume");
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
