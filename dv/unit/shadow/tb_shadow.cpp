// =============================================================================
// tb_shadow.cpp : shadow state testbench with reference model
// =============================================================================
#include "Vksl_shadow.h"
#include "Vksl_shadow__Dpi.h"
#include "ksl_unit.h"

#include <deque>

// -----------------------------------------------------------------------------
// Constants of the specification
// -----------------------------------------------------------------------------
static const uint32_t kNmiVector   = 0x00000100u;
static const unsigned kCauseHalt   = 0x3F;
static const unsigned kCauseNmi    = 0xFF;
static const unsigned kCauseLoadAf = 0x05;
static const uint32_t kInsnWfi     = 0x10500073u;
static const uint32_t kInsnMret    = 0x30200073u;
static const uint32_t kMstatusMask = (1u << 3) | (1u << 7) | (3u << 11);
static const uint16_t kCsrTable[9] = {0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x7C0, 0x7C1};
static const unsigned kRsGpr = 0, kRsCsr = 1, kRsPc = 2;

static const uint32_t kStPattern   = 0xA5C30F96u;
static const unsigned kStWord      = 62;

// Record queue: RETIRE_AHEAD of the core contract, the three records retired
// by core 0 before the throttle reaches it, and the watermark of 2 records.
static const unsigned kRetireAhead      = 4;
static const unsigned kRecordPipe       = 3;
static const unsigned kRecordMark       = 2;
static const unsigned kRecordQueueDepth = kRecordMark + kRecordPipe + kRetireAhead;

// -----------------------------------------------------------------------------
// SECDED model, from the check-matrix rows of the specification
// -----------------------------------------------------------------------------
static const uint32_t kEccRows[7] = {0x00001FFFu, 0x007FE00Fu, 0x1F81E0F0u, 0x638E2311u,
                                     0xACB24D22u, 0xD5549644u, 0xFA691888u};

static uint64_t ecc_encode(uint32_t data) {
    uint64_t code = data;
    for (unsigned row = 0; row < 7; row++)
        code |= (uint64_t)(__builtin_popcount(data & kEccRows[row]) & 1) << (32 + row);
    return code;
}

struct EccResult {
    uint32_t data;
    bool     ce, ue;
};

static EccResult ecc_decode(uint64_t code) {
    uint32_t data = (uint32_t)code;
    unsigned syndrome = 0;
    for (unsigned row = 0; row < 7; row++) {
        unsigned parity = (__builtin_popcount(data & kEccRows[row]) + ((code >> (32 + row)) & 1)) & 1;
        syndrome |= parity << row;
    }
    if (syndrome == 0) return {data, false, false};
    for (unsigned row = 0; row < 7; row++)
        if (syndrome == (1u << row)) return {data, true, false};
    for (unsigned bit = 0; bit < 32; bit++) {
        unsigned column = 0;
        for (unsigned row = 0; row < 7; row++) column |= ((kEccRows[row] >> bit) & 1) << row;
        if (syndrome == column) return {data ^ (1u << bit), true, false};
    }
    return {data, false, true};
}

// -----------------------------------------------------------------------------
// Upsets of the protected flops, applied by ksl_shadow_upset.sv
// -----------------------------------------------------------------------------
static uint64_t g_upset_mask[4] = {};

extern "C" long long ksl_shadow_upset_mask(int word) {
    uint64_t mask = g_upset_mask[word & 3];
    g_upset_mask[word & 3] = 0;
    return (long long)mask;
}

static bool seq_older(unsigned a, unsigned b) {
    unsigned distance = (b - a) & 0xFF;
    return distance != 0 && distance < 128;
}

static int csr_index(unsigned address) {
    for (int i = 0; i < 9; i++)
        if (kCsrTable[i] == address) return i;
    return -1;
}

// -----------------------------------------------------------------------------
// Retire records
// -----------------------------------------------------------------------------
struct Record {
    uint32_t pc = 0, insn = 0x13;
    unsigned rd = 0;
    uint32_t rd_data = 0;
    bool     csr_we = false;
    unsigned csr_addr = 0;
    uint32_t csr_data = 0;
    bool     trap = false;
    unsigned cause = 0;

    bool is_halt() const { return trap && cause == kCauseHalt; }
    bool is_trap_entry() const { return trap && cause != kCauseHalt; }
    bool compressed() const { return (insn & 3) != 3; }
    bool is_load() const {
        if (trap) return false;
        if (!compressed()) return (insn & 0x7F) == 0x03;
        unsigned quadrant = insn & 3, funct3 = (insn >> 13) & 7;
        return funct3 == 2 && (quadrant == 0 || quadrant == 2);
    }
    bool is_store() const {
        if (trap) return false;
        if (!compressed()) return (insn & 0x7F) == 0x23;
        unsigned quadrant = insn & 3, funct3 = (insn >> 13) & 7;
        return funct3 == 6 && (quadrant == 0 || quadrant == 2);
    }
};

struct Pending {
    Record   record;
    bool     confirmed = false;
    uint32_t next_pc   = 0;
};

// -----------------------------------------------------------------------------
// Reference model of the commit rules and the architectural state
// -----------------------------------------------------------------------------
struct ShadowModel {
    uint32_t gpr[32] = {};
    uint32_t csr[9]  = {};
    uint32_t pc      = 0;
    unsigned mem_count = 0;
    std::deque<Pending> pending;
    bool     stopped = false;
    uint64_t nmi_commits = 0;
    uint64_t unshadowed_commits = 0;
    std::vector<unsigned> unshadowed_addresses;

    uint32_t mstatus() const { return csr[0] & kMstatusMask; }

    void commit(const Pending& p, uint16_t load_err_vec) {
        const Record& r = p.record;
        if (r.is_trap_entry()) {
            uint32_t status = csr[0];
            bool mie = (status >> 3) & 1;
            status &= ~kMstatusMask;
            status |= (mie << 7) | (3u << 11);
            csr[0] = status;
            csr[4] = r.pc;
            csr[5] = ((r.cause >> 7) << 31) | (r.cause & 0x7F);
            csr[6] = r.csr_data;
            if (r.cause == kCauseNmi) nmi_commits++;
            if (r.cause == kCauseLoadAf && ((load_err_vec >> (mem_count & 15)) & 1))
                mem_count = (mem_count + 1) & 0xFF;
        } else {
            if (r.rd) gpr[r.rd] = r.rd_data;
            if (r.csr_we) {
                int index = csr_index(r.csr_addr);
                if (index < 0) {
                    unshadowed_commits++;
                    unshadowed_addresses.push_back(r.csr_addr);
                } else {
                    csr[index] = index == 0 ? (r.csr_data & kMstatusMask) : r.csr_data;
                }
            }
            if (r.insn == kInsnMret && !r.compressed()) {
                uint32_t status = csr[0];
                bool mpie = (status >> 7) & 1;
                status &= ~kMstatusMask;
                status |= (mpie << 3) | (1u << 7) | (3u << 11);
                csr[0] = status;
            }
            if (r.is_load() || r.is_store()) mem_count = (mem_count + 1) & 0xFF;
        }
        pc = p.next_pc;
    }

    uint32_t trap_vector(const Record& r) const {
        if (r.cause == kCauseNmi) return kNmiVector;
        uint32_t base = csr[2] & ~3u;
        if ((csr[2] & 3) == 1 && (r.cause >> 7)) return base + 4 * (r.cause & 0x7F);
        return base;
    }
};

// -----------------------------------------------------------------------------
// Inputs of one cycle
// -----------------------------------------------------------------------------
struct ShadowInput {
    bool     rst_n = true;
    bool     valid = false;
    Record   record;
    bool     checked = true;
    bool     pc_eq   = true;
    bool     diff_any = false;
    bool     mm_valid = false;
    bool     freeze   = false;
    bool     commit_enable = true;
    bool     rs_start = false;
    bool     inj = false;
    unsigned inj_word = 0;
    uint64_t inj_flip = 0;
};

struct RestoreItem {
    unsigned kind, addr;
    uint32_t data;
    bool     last, ue;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class ShadowBench {
public:
    ShadowBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_shadow(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~ShadowBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    ShadowModel& model() { return model_; }
    Vksl_shadow& dut() { return *dut_; }

    // gate side, held by the test
    unsigned next_seq_ahead = 8;   // next_seq = committed count + this, unless pinned
    bool     pin_next_seq = false;
    unsigned pinned_next_seq = 0;
    uint16_t load_err_vec = 0;
    bool     replay_active = false;
    unsigned replay_seq = 0;
    bool     scrub_en = false;
    unsigned scrub_rate = 0x400;

    // self-test ECC requester, held by the test until the handshake
    bool     st_valid = false;
    uint64_t st_flip = 0;
    uint64_t st_accepted = 0, st_done = 0, st_ready_cycles = 0;

    uint64_t ce_pulses = 0, ue_pulses = 0, ovf_pulses = 0, rs_ue_pulses = 0;

    // The model raises the overflow when a checked record finds the queue
    // full. It is exact only while nothing commits, so tests switch it on.
    bool     model_overflow = false;
    uint64_t model_overflows = 0;
    std::vector<unsigned> ce_words, ue_words;
    std::vector<RestoreItem> stream;
    uint64_t wq_high_cycles = 0;

    void reset(unsigned cycles = 3) {
        ShadowInput in;
        in.rst_n = false;
        for (unsigned i = 0; i < cycles; i++) step(in);
        model_.pending.clear();
        model_.stopped = false;
        model_.mem_count = 0;
        history_.clear();
        st_expected_.clear();
    }

    void step(const ShadowInput& in) {
        unsigned next_seq = pin_next_seq ? pinned_next_seq : (model_.mem_count + next_seq_ahead) & 0xFF;
        drive(in, next_seq);
        dut_->eval();
        if (in.valid && in.checked && in.record.csr_we && csr_index(in.record.csr_addr) < 0)
            unsh_arrived_addresses_.push_back(in.record.csr_addr);
        if (in.rst_n && since_reset_ > 0) observe(in);
        if (in.rst_n && since_reset_ > 0) observe_selftest();

        // model of this cycle's commits
        if (in.rst_n) {
            if (in.valid && in.commit_enable && in.checked && in.record.is_store()) stores_arrived_++;
            if (in.valid && in.commit_enable && in.checked && in.record.csr_we && csr_index(in.record.csr_addr) < 0) {
                unsh_arrived_++;
            }
            apply(in, next_seq);
        }
        history_.push_back(model_.mem_count);
        if (history_.size() > 8) history_.pop_front();
        committed_nmi_hist_.push_back(model_.nmi_commits);
        if (committed_nmi_hist_.size() > 8) committed_nmi_hist_.pop_front();
        committed_unsh_hist_.push_back(model_.unshadowed_commits);
        if (committed_unsh_hist_.size() > 8) committed_unsh_hist_.pop_front();

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
        cycle_++;
        since_reset_ = in.rst_n ? since_reset_ + 1 : 0;
        if (!in.rst_n) st_expected_.clear();
        prev_commit_enable_ = in.commit_enable;
        if (!in.rst_n) {
            stores_arrived_ = stores_seen_ = 0;
            unsh_arrived_ = 0;
            nmi_seen_ = unsh_seen_ = 0;
            model_.nmi_commits = model_.unshadowed_commits = 0;
            model_.unshadowed_addresses.clear();
            committed_nmi_hist_.clear();
            committed_unsh_hist_.clear();
        }
    }

    void idle(unsigned cycles, bool commit_enable = true, bool freeze = false) {
        ShadowInput in;
        in.commit_enable = commit_enable;
        in.freeze = freeze;
        for (unsigned i = 0; i < cycles; i++) step(in);
    }

    // The gate withholds fetch responses above the watermark, so the cores stop retiring.
    bool obey_watermark = true;

    void send(const Record& record, bool checked = true, bool pc_eq = true) {
        unsigned guard = 0;
        while (obey_watermark && dut_->wq_high_o && guard++ < 1000) idle(1);
        ShadowInput in;
        in.valid   = true;
        in.record  = record;
        in.checked = checked;
        in.pc_eq   = pc_eq && checked ? true : pc_eq;
        in.diff_any = !checked;
        step(in);
    }

    // Self-test request: hold valid and flip until the handshake.
    void st_request(uint64_t flip) {
        st_valid = true;
        st_flip  = flip;
    }

    bool st_idle() const { return !st_valid && st_expected_.empty(); }

    void st_wait(unsigned limit = 200) {
        unsigned guard = 0;
        while (!st_idle() && guard++ < limit) idle(1);
        check_.expect(st_idle(), "self-test access completed");
    }

    void inject(unsigned word, uint64_t flip) {
        ShadowInput in;
        in.inj = true;
        in.inj_word = word;
        in.inj_flip = flip;
        step(in);
    }

    // Rollback: stop, restore, check the stream against the model, resume.
    void rollback_and_check(bool expect_ue = false) {
        ShadowInput frozen;
        frozen.freeze = true;
        frozen.commit_enable = false;
        step(frozen);
        step(frozen);
        ShadowModel expected = model_;
        stream.clear();
        ShadowInput start = frozen;
        start.rs_start = true;
        step(start);
        unsigned guard = 0;
        while ((stream.empty() || !stream.back().last) && guard++ < 400) step(frozen);
        check_.expect(!stream.empty() && stream.back().last, "restore stream completed");

        size_t position = 0;
        unsigned ue_items = 0;
        auto expect_item = [&](unsigned kind, unsigned addr, uint32_t data, bool last) {
            if (position >= stream.size()) {
                check_.fail("restore item %zu missing", position);
                position++;
                return;
            }
            const RestoreItem& item = stream[position++];
            if (getenv("KSL_TRACE"))
                printf("    item %zu kind %u addr 0x%x data 0x%08x%s expected kind %u addr 0x%x data 0x%08x\n",
                       position - 1, item.kind, item.addr, item.data, item.ue ? " UE" : "", kind, addr, data);
            check_.eq("restore kind", item.kind, kind);
            check_.eq("restore addr", item.addr, addr);
            check_.eq("restore last", item.last, last);
            // Only MIE, MPIE and MPP of mstatus are shadowed.
            uint32_t mask = kind == kRsCsr && addr == 0x300 ? kMstatusMask : 0xFFFFFFFFu;
            if (item.ue) ue_items++;
            else check_.eq("restore data", item.data & mask, data & mask);
        };
        for (unsigned r = 1; r < 32; r++) expect_item(kRsGpr, r, expected.gpr[r], false);
        for (unsigned i = 0; i < 9; i++)
            expect_item(kRsCsr, kCsrTable[i], i == 0 ? expected.mstatus() : expected.csr[i], false);
        expect_item(kRsPc, 0, expected.pc, true);
        check_.eq("restore item count", stream.size(), 41);
        check_.eq("uncorrectable restore items", ue_items, expect_ue ? 1 : 0);
        check_.eq("commit_mem_count_o frozen", dut_->commit_mem_count_o, expected.mem_count);

        idle(2, false, true);
        idle(1, true, false);
    }

    // Restore stream alone, without comparing it.
    void rollback_stream_only() {
        ShadowInput frozen;
        frozen.freeze = true;
        frozen.commit_enable = false;
        step(frozen);
        step(frozen);
        stream.clear();
        ShadowInput start = frozen;
        start.rs_start = true;
        step(start);
        unsigned guard = 0;
        while ((stream.empty() || !stream.back().last) && guard++ < 400) step(frozen);
        idle(2, false, true);
        idle(1, true, false);
    }

    // Cycles from rs_start_i to the first restore item.
    unsigned restore_latency() {
        ShadowInput frozen;
        frozen.freeze = true;
        frozen.commit_enable = false;
        ShadowInput start = frozen;
        start.rs_start = true;
        stream.clear();
        step(start);
        unsigned cycles = 1;
        while (stream.empty() && cycles < 400) {
            step(frozen);
            cycles++;
        }
        unsigned guard = 0;
        while ((stream.empty() || !stream.back().last) && guard++ < 400) step(frozen);
        idle(2, false, true);
        idle(1, true, false);
        return cycles;
    }

    void check_count_exact(const char* what) {
        check_.eq(what, dut_->commit_mem_count_o, model_.mem_count);
    }

private:
    void drive(const ShadowInput& in, unsigned next_seq) {
        dut_->rst_n = in.rst_n;
        for (unsigned w = 0; w < 5; w++) dut_->rec_i[w] = 0;
        const Record& r = in.record;
        put_bits(dut_->rec_i, 0, 1, in.valid);
        put_bits(dut_->rec_i, 1, 32, r.pc);
        put_bits(dut_->rec_i, 33, 32, r.insn);
        put_bits(dut_->rec_i, 65, 5, r.rd);
        put_bits(dut_->rec_i, 70, 32, r.rd_data);
        put_bits(dut_->rec_i, 102, 1, r.csr_we);
        put_bits(dut_->rec_i, 103, 12, r.csr_addr);
        put_bits(dut_->rec_i, 115, 32, r.csr_data);
        put_bits(dut_->rec_i, 147, 1, r.trap);
        put_bits(dut_->rec_i, 148, 8, r.cause);
        dut_->rec_valid_i    = in.valid;
        dut_->rec_checked_i  = in.valid && in.checked;
        dut_->rec_pc_eq_i    = in.valid && in.pc_eq;
        dut_->diff_any_i     = in.diff_any;
        dut_->mm_valid_i     = in.mm_valid;
        dut_->freeze_i       = in.freeze;
        dut_->commit_enable_i = in.commit_enable;
        dut_->next_seq_i     = next_seq;
        dut_->load_err_vec_i = load_err_vec;
        dut_->replay_active_i = replay_active;
        dut_->replay_seq_i   = replay_seq;
        dut_->rs_start_i     = in.rs_start;
        dut_->scrub_en_i     = scrub_en;
        dut_->scrub_rate_i   = scrub_rate;
        dut_->inj_valid_i    = in.inj;
        dut_->inj_word_i     = in.inj_word;
        dut_->inj_flip_i     = in.inj_flip;
        dut_->st_ecc_valid_i = st_valid;
        dut_->st_ecc_flip_i  = st_valid ? st_flip : (cycle_ * 0x9E3779B97F4A7C15ull) >> 25;
    }

    // Handshake and answer of the self-test port. The answer is predicted
    // from the model code, not read back from the macro.
    void observe_selftest() {
        if (dut_->st_ecc_ready_o) st_ready_cycles++;
        if (dut_->st_ecc_done_o) {
            st_done++;
            if (st_expected_.empty()) {
                check_.fail("st_ecc_done_o without a request");
            } else {
                const StExpect& e = st_expected_.front();
                check_.eq("st_ecc_done_o three cycles after the handshake", cycle_ - e.cycle, 3);
                check_.eq("st_ecc_data_o", dut_->st_ecc_data_o, e.result.data);
                check_.eq("st_ecc_ce_o", dut_->st_ecc_ce_o, e.result.ce);
                check_.eq("st_ecc_ue_o", dut_->st_ecc_ue_o, e.result.ue);
                st_expected_.pop_front();
            }
        }
        if (!st_expected_.empty() && cycle_ - st_expected_.front().cycle > 3) {
            check_.fail("st_ecc_done_o missing");
            st_expected_.pop_front();
        }
        if (st_valid && dut_->st_ecc_ready_o) {
            st_accepted++;
            st_expected_.push_back(StExpect{cycle_, ecc_decode(ecc_encode(kStPattern) ^ st_flip)});
            st_valid = false;
        }
    }

    void apply(const ShadowInput& in, unsigned next_seq) {
        ShadowModel& m = model_;
        if (in.commit_enable && !prev_commit_enable_) {
            m.stopped = false;
            m.pending.clear();
        }
        if (!in.commit_enable) {
            m.pending.clear();
            return;
        }
        if (in.diff_any || in.mm_valid || in.freeze) {
            m.stopped = true;
            m.pending.clear();
        }
        if (m.stopped) return;

        if (in.valid && in.checked && !in.record.is_halt() && model_overflow &&
            m.pending.size() >= kRecordQueueDepth) {
            model_overflows++;
            m.stopped = true;
            m.pending.clear();
            return;
        }

        if (in.valid) {
            const Record& r = in.record;
            if (!m.pending.empty() && !m.pending.back().confirmed) {
                if (in.pc_eq) {
                    m.pending.back().confirmed = true;
                    m.pending.back().next_pc   = r.pc;
                } else {
                    m.pending.pop_back();
                }
            }
            if (!in.checked) {
                m.stopped = true;
            } else if (!r.is_halt()) {
                Pending p;
                p.record = r;
                if (r.is_trap_entry()) p.confirmed = true;
                if (r.insn == kInsnWfi && !r.trap) {
                    p.confirmed = true;
                    p.next_pc   = r.pc + 4;
                }
                m.pending.push_back(p);
            }
        }

        while (!m.pending.empty() && m.pending.front().confirmed) {
            Pending& p = m.pending.front();
            if (p.record.is_store() && !seq_older(m.mem_count, next_seq)) break;
            // during replay a store at or after the replay entry waits for its match
            if (p.record.is_store() && replay_active && !seq_older(m.mem_count, replay_seq)) break;
            if (p.record.is_trap_entry()) p.next_pc = m.trap_vector(p.record);
            m.commit(p, load_err_vec);
            m.pending.pop_front();
        }
    }

    void observe(const ShadowInput& in) {
        // committed count within the commit pipeline delay
        bool near = false;
        for (size_t i = history_.size() >= 3 ? history_.size() - 3 : 0; i < history_.size(); i++)
            if (history_[i] == dut_->commit_mem_count_o) near = true;
        if (history_.empty()) near = true;
        if (!near)
            check_.fail("commit_mem_count_o 0x%x not among the last committed counts (now 0x%x)",
                        dut_->commit_mem_count_o, history_.back());
        check_.checks++;

        // store records checked, zero or one cycle late
        if (dut_->store_checked_o) stores_seen_++;
        unsigned arrived_now = stores_arrived_ + (in.valid && in.commit_enable && in.checked &&
                                                  in.record.is_store());
        if (stores_seen_ > arrived_now || stores_seen_ < stores_arrived_)
            check_.fail("store_checked_o pulses %llu against %u checked store records",
                        (unsigned long long)stores_seen_, arrived_now);
        check_.checks++;

        // NMI commits and unshadowed CSR writes, up to three cycles late
        if (dut_->nmi_taken_o) nmi_seen_++;
        if (dut_->src_csr_unsh_o) {
            unsh_seen_++;
            bool known = false;
            for (unsigned address : unsh_arrived_addresses_)
                if (address == dut_->src_csr_unsh_info_o) known = true;
            check_.expect(known, "unshadowed CSR info names a committed write");
        }
        if (!committed_nmi_hist_.empty()) {
            uint64_t newest = committed_nmi_hist_.back();
            uint64_t oldest = committed_nmi_hist_.size() >= 4 ? committed_nmi_hist_[committed_nmi_hist_.size() - 4]
                                                              : committed_nmi_hist_.front();
            if (nmi_seen_ > newest || nmi_seen_ < oldest)
                check_.fail("nmi_taken_o pulses %llu against %llu NMI commits", (unsigned long long)nmi_seen_,
                            (unsigned long long)newest);
            uint64_t u_new = committed_unsh_hist_.back();
            uint64_t u_old = committed_unsh_hist_.size() >= 4 ? committed_unsh_hist_[committed_unsh_hist_.size() - 4]
                                                              : committed_unsh_hist_.front();
            if (unsh_seen_ > unsh_arrived_ + (in.valid && in.checked && in.record.csr_we && csr_index(in.record.csr_addr) < 0) || unsh_seen_ < u_old)
                check_.fail("unshadowed CSR pulses %llu against %llu commits", (unsigned long long)unsh_seen_,
                            (unsigned long long)u_new);
            check_.checks += 2;
        }

        if (getenv("KSL_TRACE") && (dut_->src_ce_o || dut_->src_ue_o || in.inj))
            printf("    cycle %llu: inj %u word %u, ce %u ue %u info %u\n", (unsigned long long)check_.cycle,
                   in.inj, in.inj_word, dut_->src_ce_o, dut_->src_ue_o, dut_->src_ecc_info_o);
        if (dut_->src_ce_o) {
            ce_pulses++;
            ce_words.push_back(dut_->src_ecc_info_o);
        }
        if (dut_->src_ue_o) {
            ue_pulses++;
            ue_words.push_back(dut_->src_ecc_info_o);
        }
        if (dut_->src_wq_ovf_o) ovf_pulses++;
        if (dut_->rs_ue_o) rs_ue_pulses++;
        if (dut_->wq_high_o) wq_high_cycles++;
        if (dut_->rs_valid_o)
            stream.push_back(RestoreItem{dut_->rs_kind_o, dut_->rs_addr_o, dut_->rs_data_o,
                                         (bool)dut_->rs_last_o, (bool)dut_->rs_ue_o});
    }

    struct StExpect {
        uint64_t  cycle;
        EccResult result;
    };

    Checker&                     check_;
    Rng                          rng_;
    uint64_t                     cycle_ = 0;
    std::deque<StExpect>         st_expected_;
    std::unique_ptr<Vksl_shadow> dut_;
    ShadowModel                  model_;
    std::deque<unsigned>         history_;
    std::deque<uint64_t>         committed_nmi_hist_, committed_unsh_hist_;
    uint64_t                     since_reset_ = 0;
    bool                         prev_commit_enable_ = true;
    unsigned                     stores_arrived_ = 0;
    uint64_t                     unsh_arrived_ = 0;
    std::vector<unsigned>        unsh_arrived_addresses_;
    uint64_t                     stores_seen_ = 0, nmi_seen_ = 0, unsh_seen_ = 0;
};

// -----------------------------------------------------------------------------
// Record generator
// -----------------------------------------------------------------------------
class Program {
public:
    explicit Program(Rng& rng) : rng_(rng) {}
    uint32_t pc = 0x80000000u;

    Record alu(unsigned rd, uint32_t value) {
        Record r = base();
        r.insn = (rng_.below(4096) << 20) | (rng_.below(32) << 15) | (rd << 7) | 0x13;
        r.rd = rd;
        r.rd_data = value;
        return advance(r, 4);
    }
    Record compressed_alu(unsigned rd, uint32_t value) {
        Record r = base();
        r.insn = 0x0001 | (rd << 7) | (rng_.below(32) << 2);
        r.rd = rd;
        r.rd_data = value;
        return advance(r, 2);
    }
    Record load(unsigned rd, uint32_t value, bool compressed = false) {
        Record r = base();
        if (compressed) r.insn = (rng_.pct(50) ? 0x4000u : 0x4002u) | (rng_.below(64) << 2);
        else r.insn = (rng_.below(4096) << 20) | (rng_.below(32) << 15) | (2u << 12) | (rd << 7) | 0x03;
        r.rd = rd;
        r.rd_data = value;
        return advance(r, compressed ? 2 : 4);
    }
    Record store(bool compressed = false) {
        Record r = base();
        if (compressed) r.insn = (rng_.pct(50) ? 0xC000u : 0xC002u) | (rng_.below(2048) << 2);
        else r.insn = (rng_.below(128) << 25) | (rng_.below(1024) << 15) | (2u << 12) | (rng_.below(32) << 7) | 0x23;
        return advance(r, compressed ? 2 : 4);
    }
    Record csr_write(unsigned address, uint32_t value, unsigned rd = 0) {
        Record r = base();
        r.insn = (address << 20) | (rng_.below(32) << 15) | (1u << 12) | (rd << 7) | 0x73;
        r.rd = rd;
        r.rd_data = rng_.u32();
        r.csr_we = true;
        r.csr_addr = address;
        r.csr_data = value;
        return advance(r, 4);
    }
    Record mret(uint32_t target) {
        Record r = base();
        r.insn = kInsnMret;
        pc = target;
        return r;
    }
    Record wfi() {
        Record r = base();
        r.insn = kInsnWfi;
        return advance(r, 4);
    }
    // Trap entry; the next pc is the vector the model computes.
    Record trap(unsigned cause, uint32_t vector) {
        Record r = base();
        r.trap = true;
        r.cause = cause;
        r.insn = rng_.u32();
        r.csr_data = rng_.u32();
        pc = vector;
        return r;
    }
    Record halt() {
        Record r = base();
        r.trap = true;
        r.cause = kCauseHalt;
        return r;
    }
    Record random_plain() {
        unsigned rd = rng_.below(32);
        switch (rng_.below(7)) {
        case 0: return compressed_alu(rd ? rd : 1, rng_.u32());
        case 1: return load(rd, rng_.u32(), rng_.pct(30));
        case 2: return store(rng_.pct(30));
        case 3: return csr_write(kCsrTable[1 + rng_.below(8)] , rng_.u32(), rd);
        default: return alu(rd, rng_.u32());
        }
    }

private:
    Record base() {
        Record r;
        r.pc = pc;
        return r;
    }
    Record advance(Record r, unsigned size) {
        pc += size;
        return r;
    }
    Rng& rng_;
};

// Write every register and table CSR once, so the restore has known values.
static void initialize_state(ShadowBench& bench, Program& program) {
    Rng& rng = bench.rng();
    for (unsigned r = 1; r < 32; r++) bench.send(program.alu(r, rng.u32()));
    for (unsigned i = 0; i < 9; i++) {
        uint32_t value = rng.u32();
        if (kCsrTable[i] == 0x305) value = (value & ~3u) | (rng.below(2));
        bench.send(program.csr_write(kCsrTable[i], value));
    }
    bench.send(program.alu(1, rng.u32()));
    bench.idle(6);
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(shadow_commit, 100000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();

    // records from the first cycle after reset, one per cycle
    for (unsigned n = 0; n < 120; n++) bench.send(program.alu(1 + rng.below(31), rng.u32()));
    bench.idle(40);
    check.eq("no overflow at full commit rate", bench.ovf_pulses, 0);
    initialize_state(bench, program);
    bench.rollback_and_check();

    // traps: exception, interrupt vectored and direct, NMI, with mret
    for (unsigned n = 0; n < 40; n++) {
        bench.send(program.csr_write(0x305, (rng.u32() & ~3u) | rng.below(2)));
        bench.send(program.csr_write(0x300, rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        unsigned kind = rng.below(4);
        unsigned cause = kind == 0 ? rng.range(0, 11) : kind == 1 ? 0x80 | (16 + rng.below(64))
                       : kind == 2 ? kCauseNmi : 0x80 | 3;
        if (cause == kCauseHalt) cause = 2;
        Record trap = program.trap(cause, 0);
        bench.send(trap);
        bench.idle(1);
        program.pc = bench.model().pc;
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        if (rng.pct(50)) bench.send(program.mret(bench.model().csr[4]));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        if (n % 8 == 7) bench.rollback_and_check();
    }

    // a trap entry right behind a write to mtvec or mstatus, or behind another
    // trap entry, takes the new values
    for (unsigned n = 0; n < 40; n++) {
        unsigned csr = rng.pct(50) ? 0x305 : 0x300;
        uint32_t value = csr == 0x305 ? (rng.u32() & ~3u) | rng.below(2) : rng.u32();
        bench.send(program.csr_write(csr, value, rng.pct(50) ? 1 + rng.below(31) : 0));
        unsigned traps = 1 + rng.below(2);
        for (unsigned k = 0; k < traps; k++) {
            unsigned cause = rng.pct(50) ? rng.range(0, 11) : 0x80 | (16 + rng.below(64));
            bench.send(program.trap(cause, 0));
            program.pc = bench.model().pc;
        }
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        bench.rollback_and_check();
    }

    // WFI commits alone, a halt record confirms the record before it
    for (unsigned n = 0; n < 20; n++) {
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.wfi());
        bench.idle(5);
        bench.rollback_and_check();
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.halt());
        bench.idle(4);
        bench.rollback_and_check();
    }

    // unchecked record, pc not confirmed, difference in the commit cycle and after it
    for (unsigned n = 0; n < 30; n++) {
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        switch (n % 4) {
        case 0: bench.send(program.alu(1 + rng.below(31), rng.u32()), false, true); break;
        case 1: bench.send(program.alu(1 + rng.below(31), rng.u32()), false, false); break;
        case 2: {
            ShadowInput in;
            in.diff_any = true;
            bench.step(in);
            break;
        }
        default: {
            bench.idle(1);
            ShadowInput in;
            in.mm_valid = true;
            bench.step(in);
            break;
        }
        }
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        bench.rollback_and_check();
    }

    // stores wait for the gate's next sequence number
    for (unsigned n = 0; n < 30; n++) {
        bench.pin_next_seq = true;
        bench.pinned_next_seq = bench.model().mem_count;
        bench.send(program.load(1 + rng.below(31), rng.u32()));
        bench.pinned_next_seq = (bench.model().mem_count + 1) & 0xFF;
        bench.send(program.store(rng.pct(50)));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(rng.range(1, 6));
        if (rng.pct(30)) {
            bench.rollback_and_check();
        } else {
            bench.pinned_next_seq = (bench.pinned_next_seq + 1) & 0xFF;
            bench.idle(4);
            bench.check_count_exact("store committed after acceptance");
        }
        bench.pin_next_seq = false;
        bench.idle(2);
    }

    // during replay a store at or after the replay entry waits until the pointer passes it
    for (unsigned n = 0; n < 20; n++) {
        bench.replay_active = true;
        bench.replay_seq = (bench.model().mem_count + (n % 3 == 0 ? 1 : 0)) & 0xFF;
        bench.send(program.store(rng.pct(50)));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        bench.check_count_exact("store against the replay entry");
        bench.replay_seq = (bench.model().mem_count + 1) & 0xFF;
        bench.idle(4);
        bench.check_count_exact("store after the replay pointer passed it");
        bench.replay_active = false;
        bench.idle(2);
        if (n % 5 == 4) bench.rollback_and_check();
    }

    // load-access-fault traps count when the gate answered the load with an error
    for (unsigned n = 0; n < 40; n++) {
        bench.load_err_vec = rng.u32() & 0xFFFF;
        bench.idle(2);
        bench.send(program.trap(kCauseLoadAf, 0));
        program.pc = bench.model().pc;
        bench.send(program.load(1 + rng.below(31), rng.u32(), rng.pct(30)));
        bench.send(program.trap(7, 0));
        program.pc = bench.model().pc;
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        bench.check_count_exact("commit_mem_count_o after load faults");
    }

    // unshadowed CSR writes and random records, rollbacks in between
    for (unsigned n = 0; n < 3000; n++) {
        if (rng.pct(3)) bench.send(program.csr_write(0x7C2 + rng.below(16), rng.u32()));
        else if (rng.pct(60)) bench.send(program.random_plain());
        else bench.idle(1);
        if (rng.pct(1)) {
            bench.idle(4);
            bench.rollback_and_check();
        }
        if (n == 1500) {
            bench.reset(2);
            initialize_state(bench, program);
        }
    }
    bench.idle(6);
    bench.rollback_and_check();
}

KSL_TEST(shadow_restore, 100000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);

    // a rollback before the first commit restores the state at reset
    bench.rollback_stream_only();
    check.eq("restore items after reset", bench.stream.size(), 41);
    for (const auto& item : bench.stream) {
        if (item.kind == kRsCsr && item.addr == 0x300) continue;
        check.eq("restore value after reset", item.data, 0);
        check.eq("no uncorrectable item after reset", item.ue, 0);
    }

    initialize_state(bench, program);
    bench.rollback_and_check();

    // single-bit errors corrected on the fly
    const unsigned words[] = {1, 2, 3, 7, 15, 16, 31, 33, 35, 36, 37, 38, 39, 40};
    for (unsigned n = 0; n < 30; n++) {
        unsigned word = words[rng.below(sizeof words / sizeof words[0])];
        bench.inject(word, 1ull << rng.below(39));
        bench.idle(10);
        bench.rollback_and_check(false);
        initialize_state(bench, program);
    }

    // double errors reported on exactly one item, the stream completes
    for (unsigned n = 0; n < 20; n++) {
        unsigned word = words[rng.below(sizeof words / sizeof words[0])];
        unsigned a = rng.below(39), b = (a + 1 + rng.below(38)) % 39;
        uint64_t before = bench.rs_ue_pulses;
        bench.inject(word, (1ull << a) | (1ull << b));
        bench.idle(10);
        bench.rollback_and_check(true);
        check.eq("rs_ue_o pulses", bench.rs_ue_pulses - before, 1);
        initialize_state(bench, program);
        bench.rollback_and_check(false);
    }

    // every ECC report carries the word address as its information word
    for (unsigned info : bench.ce_words) check.expect(info < 256, "correctable report information is a word and an origin");
    for (unsigned info : bench.ue_words) check.expect(info < 256, "uncorrectable report information is a word and an origin");
    check.expect(!bench.ue_words.empty(), "uncorrectable words reported");

    // restore right after heavy traffic writes the sealed records first
    for (unsigned n = 0; n < 20; n++) {
        for (unsigned k = 0; k < 6; k++) bench.send(program.random_plain());
        bench.rollback_and_check();
    }
}

KSL_TEST(shadow_r2_scrub_race, 400000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);
    bench.scrub_en = true;
    bench.scrub_rate = 1;

    for (unsigned round = 0; round < 60; round++) {
        // fresh values first, so that no word collects a second flipped bit
        initialize_state(bench, program);
        // correctable errors in every register word, then commits to one register with gaps
        for (unsigned word = 1; word < 32; word++) bench.inject(word, 1ull << rng.below(39));
        unsigned target = 1 + rng.below(31);
        for (unsigned n = 0; n < 120; n++) {
            if (rng.pct(45)) bench.send(program.alu(target, rng.u32()));
            else if (rng.pct(20)) bench.send(program.alu(1 + rng.below(31), rng.u32()));
            else bench.idle(1);
        }
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(4);
        bench.rollback_and_check();
    }
    check.expect(bench.ce_pulses > 0, "scrub corrected errors");
    check.eq("no uncorrectable error from single flips", bench.ue_pulses, 0);

    // a corrected word is written back once; reports in the cycles of the injection are not counted
    bench.scrub_rate = 2;
    bench.idle(400);
    unsigned word = 1 + rng.below(31);
    bench.inject(word, 1ull << rng.below(39));
    bench.idle(20);
    uint64_t before = bench.ce_pulses;
    bench.idle(600);
    check.eq("one scrub correction per planted error", bench.ce_pulses - before, 1);
    if (bench.ce_pulses > before) {
        check.eq("correction names the word", bench.ce_words.back() & 63, word);
        check.eq("correction comes from the scrub", bench.ce_words.back() >> 6, 0);
    }
}

KSL_TEST(shadow_r2_scrub_test_words, 200000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);
    // double errors planted in both test words; reports in the cycles of the injection are not counted
    bench.scrub_en = true;
    bench.scrub_rate = 1;
    for (unsigned word = 62; word < 64; word++) bench.inject(word, 3ull << (2 * word - 120));
    bench.idle(20);
    uint64_t ce = bench.ce_pulses, ue = bench.ue_pulses;
    unsigned ue_count = bench.dut().ue_count_o;
    for (unsigned n = 0; n < 4000; n++) {
        if (rng.pct(20)) bench.send(program.alu(1 + rng.below(31), rng.u32()));
        else bench.idle(1);
    }
    check.eq("no uncorrectable report from the test words", bench.ue_pulses - ue, 0);
    check.eq("no correctable report from the test words", bench.ce_pulses - ce, 0);
    check.eq("ue_count_o unchanged", bench.dut().ue_count_o, ue_count);
    for (unsigned info : bench.ue_words)
        check.expect(!(((info >> 6) & 3) == 0 && (info & 63) >= 62), "scrub never reports a test word");
    for (unsigned info : bench.ce_words)
        check.expect(!(((info >> 6) & 3) == 0 && (info & 63) >= 62), "scrub never reports a test word");

    // the scrub still reports a double error in a register word, on every pass
    unsigned word = 1 + rng.below(31);
    bench.inject(word, 3);
    bench.idle(20);
    ue = bench.ue_pulses;
    bench.idle(400);
    check.expect(bench.ue_pulses > ue, "scrub reports a double error in a register word");
    if (bench.ue_pulses > ue) check.eq("uncorrectable error names the word", bench.ue_words.back() & 63, word);
    check.expect(bench.dut().ue_count_o > ue_count, "ue_count_o counts");
}

KSL_TEST(shadow_wq_watermark, 100000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);

    // trap bursts fill the queue; the producer stops within four records of the watermark
    bench.obey_watermark = false;
    for (unsigned round = 0; round < 20; round++) {
        unsigned after_high = 0;
        uint64_t high_before = bench.wq_high_cycles;
        for (unsigned n = 0; n < 40 && after_high < 4; n++) {
            if (bench.dut().wq_high_o) after_high++;
            bench.send(program.trap(rng.range(0, 11), 0));
            program.pc = bench.model().pc;
        }
        check.expect(bench.wq_high_cycles > high_before || after_high > 0, "watermark reached by a trap burst");
        unsigned guard = 0;
        while (bench.dut().wq_high_o && guard++ < 200) bench.idle(1);
        check.eq("watermark clears once drained", bench.dut().wq_high_o, 0);
        bench.idle(rng.below(4));
        if (round % 5 == 4) bench.rollback_and_check();
    }
    check.eq("no overflow while the producer obeys the watermark", bench.ovf_pulses, 0);

    // a producer that ignores the watermark overflows the queue
    for (unsigned n = 0; n < 200 && bench.ovf_pulses == 0; n++) {
        bench.send(program.trap(2, 0));
        program.pc = bench.model().pc;
    }
    check.expect(bench.ovf_pulses > 0, "overflow reported");
}

// -----------------------------------------------------------------------------
// Core 0 under the retire-after-fetch rule
// -----------------------------------------------------------------------------
// The gate withholds instruction beats in every cycle in which wq_high_o is
// high. The core takes a beat in every other cycle and retires one record per
// cycle while fewer than `limit` records follow its last beat. A record
// retired in the cycle of a beat counts against the beat before, which is the
// most that the rule allows. The compare hands each record to the shadow state
// three cycles after core 0 retires it.
class ContractCore {
public:
    ContractCore(ShadowBench& bench) : bench_(bench) {
        for (unsigned i = 0; i < kRecordPipe; i++) line_.push_back(Slot{});
    }

    unsigned limit = kRetireAhead;
    unsigned most_after_mark = 0;   // records reaching the unit in one throttle episode

    // One cycle. `next` gives the next record while the program has one.
    template <typename Next>
    void cycle(bool more, Next next) {
        bool beat = !bench_.dut().wq_high_o;
        Slot slot;
        if (more && since_beat_ < limit) {
            slot.valid = true;
            slot.record = next();
            since_beat_++;
        }
        if (beat) since_beat_ = 0;
        line_.push_back(slot);

        Slot out = line_.front();
        line_.pop_front();
        if (!bench_.dut().wq_high_o) {
            after_mark_ = 0;
        } else if (out.valid) {
            after_mark_++;
            if (after_mark_ > most_after_mark) most_after_mark = after_mark_;
        }
        ShadowInput in;
        in.valid  = out.valid;
        in.record = out.record;
        bench_.step(in);
    }

    // Runs `records` records through the core, then lets the pipeline empty.
    template <typename Next>
    void run(unsigned records, Next next, unsigned guard = 20000) {
        unsigned sent = 0;
        for (unsigned n = 0; n < guard && sent < records; n++) {
            cycle(true, [&]() {
                sent++;
                return next();
            });
        }
        for (unsigned n = 0; n < kRecordPipe + 1; n++) cycle(false, next);
    }

    bool stopped_by_rule() const { return since_beat_ >= limit; }

private:
    struct Slot {
        bool   valid = false;
        Record record;
    };
    ShadowBench&     bench_;
    std::deque<Slot> line_;
    unsigned         since_beat_ = 0;
    unsigned         after_mark_ = 0;
};

// Two-write CSR records and trap entries, back to back. mtvec is left alone,
// so every trap goes to the vector the test set.
static Record slow_record(Program& program, Rng& rng, uint32_t vector) {
    static const unsigned kCsrs[6] = {0x300, 0x304, 0x340, 0x341, 0x343, 0x7C0};
    if (rng.pct(50)) return program.trap(rng.range(0, 11), vector);
    return program.csr_write(kCsrs[rng.below(6)], rng.u32(), 1 + rng.below(31));
}

static uint32_t set_direct_vector(ShadowBench& bench, Program& program) {
    uint32_t vector = 0x80001000u;
    bench.send(program.csr_write(0x305, vector));
    bench.send(program.alu(1, bench.rng().u32()));
    bench.idle(8);
    return vector;
}

KSL_TEST(shadow_r18_retire_ahead, 200000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);
    uint32_t vector = set_direct_vector(bench, program);

    // head held back by the SRAM port: every record needs two or three
    // writes, and the core retires at the contract's maximum
    ContractCore core(bench);
    core.run(3000, [&]() { return slow_record(program, rng, vector); });
    bench.idle(40);
    check.eq("no overflow with two-write and trap records", bench.ovf_pulses, 0);
    check.eq("records after the watermark reach the contract's maximum", core.most_after_mark,
             kRecordPipe + kRetireAhead);
    bench.rollback_and_check();

    // commit held completely: a store waits for the replay entry, and the
    // core retires until the rule stops it behind the throttle
    for (unsigned round = 0; round < 20; round++) {
        // a wfi commits at once and leaves the queue empty
        bench.send(program.wfi());
        bench.idle(6);
        bench.replay_active = true;
        bench.replay_seq = bench.model().mem_count;
        bench.idle(2);
        ContractCore held(bench);
        bool store_sent = false;
        unsigned most_pending = 0;
        for (unsigned n = 0; n < 200; n++) {
            held.cycle(true, [&]() {
                if (!store_sent) {
                    store_sent = true;
                    return program.store(rng.pct(50));
                }
                return slow_record(program, rng, vector);
            });
            if (bench.model().pending.size() > most_pending) most_pending = bench.model().pending.size();
        }
        check.expect(held.stopped_by_rule(), "core stopped by the contract");
        check.eq("queue filled to its depth", most_pending, kRecordQueueDepth);
        check.eq("no overflow at the contract's maximum", bench.ovf_pulses, 0);
        check.eq("nothing committed behind the held store", bench.dut().commit_mem_count_o,
                 bench.model().mem_count);

        bench.replay_seq = (bench.model().mem_count + 1) & 0xFF;
        bench.idle(60);
        bench.replay_active = false;
        bench.idle(4);
        check.expect(bench.model().pending.size() <= 1, "queue drained after the take");
        bench.check_count_exact("store and records behind it committed");
        if (round % 4 == 3) bench.rollback_and_check();
    }
    bench.idle(6);
    bench.rollback_and_check();
}

KSL_TEST(shadow_r18_overflow, 200000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);
    uint32_t vector = set_direct_vector(bench, program);
    bench.model_overflow = true;

    for (unsigned round = 0; round < 10; round++) {
        // the same held commit, with one record more than the rule allows
        bench.send(program.wfi());
        bench.idle(6);
        bench.replay_active = true;
        bench.replay_seq = bench.model().mem_count;
        bench.idle(2);
        uint64_t ovf_before = bench.ovf_pulses, model_before = bench.model_overflows;
        unsigned count_before = bench.model().mem_count;
        ContractCore past(bench);
        past.limit = kRetireAhead + 1;
        bool store_sent = false;
        int model_cycle = -1, unit_cycle = -1;
        for (unsigned n = 0; n < 200; n++) {
            uint64_t model_seen = bench.model_overflows, unit_seen = bench.ovf_pulses;
            past.cycle(true, [&]() {
                if (!store_sent) {
                    store_sent = true;
                    return program.store(rng.pct(50));
                }
                return slow_record(program, rng, vector);
            });
            if (bench.model_overflows != model_seen && model_cycle < 0) model_cycle = (int)n;
            if (bench.ovf_pulses != unit_seen && unit_cycle < 0) unit_cycle = (int)n;
        }
        check.eq("model overflows once", bench.model_overflows - model_before, 1);
        check.eq("overflow source pulses once", bench.ovf_pulses - ovf_before, 1);
        // the source is registered, so it pulses in the cycle after the record
        check.eq("overflow on the record past the queue depth", unit_cycle, model_cycle + 1);

        // commit stays stopped after the store is taken
        bench.replay_seq = (count_before + 1) & 0xFF;
        bench.idle(40);
        bench.replay_active = false;
        bench.idle(4);
        check.eq("commit stopped by the overflow", bench.dut().commit_mem_count_o, count_before);
        bench.check_count_exact("model stopped with the unit");
        bench.rollback_and_check();

        // commit resumes after the queue has been emptied
        for (unsigned n = 0; n < 6; n++) bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.store(false));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(8);
        bench.check_count_exact("commit resumed after the rollback");
        bench.rollback_and_check();
    }
}

// Sealed records that still wait at the head when a difference is
// seen are written before the restore read-out, and the open record after
// them is not.
KSL_TEST(shadow_sealed_at_mismatch, 200000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);
    uint32_t vector = set_direct_vector(bench, program);
    static const unsigned kCsrs[6] = {0x300, 0x304, 0x340, 0x341, 0x343, 0x7C0};
    static const unsigned kBurst = 7;

    bench.obey_watermark = false;
    for (unsigned round = 0; round < 30; round++) {
        // trap entries and two-write CSR records back to back, within the
        // queue depth, so that nothing overflows
        unsigned words = 0;
        for (unsigned i = 0; i < kBurst; i++) {
            if (i % 2 == 0) {
                bench.send(program.trap(rng.range(0, 11), vector));
                words += 3;
            } else {
                bench.send(program.csr_write(kCsrs[rng.below(6)], rng.u32(), 1 + rng.below(31)));
                words += 2;
            }
        }
        // the last record has no successor, so it stays open
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        check.eq("burst sealed but the last record", bench.model().pending.size(), 1);

        // Sealing takes a cycle per record and one more per trap entry, so
        // it has caught up after the gap. The head writes at most one word
        // per cycle, so the rest of the sealed words are still in the record
        // queue.
        static const unsigned kGap = 4;
        bench.idle(kGap);
        int waiting = (int)words - (int)(kBurst + 1 + kGap);
        check.expect(waiting > 0, "sealed records still wait at the head");

        ShadowInput stop;
        switch (round % 3) {
        case 0: stop.diff_any = true; break;
        case 1: stop.mm_valid = true; break;
        default: stop.freeze = true; break;
        }
        bench.step(stop);
        check.eq("no overflow in the burst", bench.ovf_pulses, 0);
        bench.rollback_and_check();
    }
    bench.obey_watermark = true;
    bench.send(program.alu(1, rng.u32()));
    bench.send(program.alu(2, rng.u32()));
    bench.idle(8);
    bench.rollback_and_check();
}

KSL_TEST(shadow_st_ecc, 400000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);

    // clean word, every single flip and a spread of double flips, port otherwise idle
    uint64_t ce = bench.ce_pulses, ue = bench.ue_pulses;
    unsigned ce_count = bench.dut().ce_count_o, ue_count = bench.dut().ue_count_o;
    bench.st_request(0);
    bench.st_wait();
    for (unsigned bit = 0; bit < 39; bit++) {
        bench.st_request(1ull << bit);
        bench.st_wait();
        unsigned other = (bit + 1 + rng.below(38)) % 39;
        bench.st_request((1ull << bit) | (1ull << other));
        bench.st_wait();
    }
    check.eq("self-test answers while idle", bench.st_done, 79);
    check.eq("no correctable report from the self-test", bench.ce_pulses - ce, 0);
    check.eq("no uncorrectable report from the self-test", bench.ue_pulses - ue, 0);
    check.eq("ce_count_o unchanged by the self-test", bench.dut().ce_count_o, ce_count);
    check.eq("ue_count_o unchanged by the self-test", bench.dut().ue_count_o, ue_count);

    // against queue writes: commits at full rate with requests in between
    for (unsigned round = 0; round < 40; round++) {
        for (unsigned n = 0; n < 60; n++) {
            if (bench.st_idle() && rng.pct(30)) {
                unsigned a = rng.below(39), b = (a + 1 + rng.below(38)) % 39;
                bench.st_request(rng.pct(50) ? (1ull << a) : (1ull << a) | (1ull << b));
            }
            if (rng.pct(70)) bench.send(program.random_plain());
            else bench.idle(1);
        }
        bench.idle(4);
        bench.rollback_and_check();
    }
    check.eq("no correctable report under queue traffic", bench.ce_pulses - ce, 0);
    check.eq("no uncorrectable report under queue traffic", bench.ue_pulses - ue, 0);

    // against scrub: planted single flips are still corrected once each
    bench.scrub_en = true;
    bench.scrub_rate = 1;
    bench.idle(300);
    for (unsigned round = 0; round < 20; round++) {
        initialize_state(bench, program);
        bench.st_wait();
        size_t before = bench.ce_words.size();
        unsigned word = 1 + rng.below(31);
        bench.inject(word, 1ull << rng.below(39));
        for (unsigned n = 0; n < 400; n++) {
            if (bench.st_idle() && rng.pct(40)) bench.st_request(1ull << rng.below(39));
            bench.idle(1);
        }
        bench.st_wait();
        unsigned check_reports = 0, scrub_reports = 0;
        for (size_t i = before; i < bench.ce_words.size(); i++) {
            unsigned info = bench.ce_words[i];
            check.eq("correction names the planted word", info & 63, word);
            if ((info >> 6) == 2) check_reports++;
            if ((info >> 6) == 0) scrub_reports++;
        }
        check.eq("injection check read reported once", check_reports, 1);
        check.eq("scrub corrects the planted error once", scrub_reports, 1);
        bench.rollback_and_check();
    }
    for (unsigned info : bench.ce_words) check.expect((info & 63) != kStWord, "no report names the self-test word");
    for (unsigned info : bench.ue_words) check.expect((info & 63) != kStWord, "no report names the self-test word");
    bench.scrub_en = false;
    bench.idle(10);

    // against a restore: the read-out starts at most one cycle later than without a request
    unsigned alone = bench.restore_latency();
    unsigned worst = 0;
    for (unsigned n = 0; n < 60; n++) {
        bench.st_request(1ull << rng.below(39));
        bench.idle(n % 3);
        unsigned latency = bench.restore_latency();
        if (latency > worst) worst = latency;
        bench.st_wait();
    }
    check.expect(worst <= alone + 1, "restore delayed by at most one cycle");
    for (unsigned n = 0; n < 20; n++) {
        bench.send(program.random_plain());
        bench.st_request(3ull << rng.below(38));
        bench.rollback_and_check();
        bench.st_wait();
    }
    check.expect(bench.st_accepted > 200, "self-test requests accepted");
    check.eq("every accepted request answered", bench.st_done, bench.st_accepted);
    check.expect(bench.st_ready_cycles > 0, "st_ecc_ready_o seen");
}

// Flop words: 0 pc, 1 count, 2 mtvec, 3 mstatus. Reports carry origin 3 and the index.
KSL_TEST(shadow_flop_upset, 200000) {
    ShadowBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Program program(rng);
    bench.reset();
    bench.idle(100);
    initialize_state(bench, program);

    // stored bits of a word: mstatus keeps data bits 3:0 and the check bits
    auto stored_bit = [&](unsigned word) -> unsigned {
        if (word != 3) return rng.below(39);
        unsigned pick = rng.below(11);
        return pick < 4 ? pick : 32 + (pick - 4);
    };
    // rewrite the word through an ordinary commit
    auto rewrite = [&](unsigned word) {
        if (word == 2) bench.send(program.csr_write(0x305, (rng.u32() & ~3u) | rng.below(2)));
        if (word == 3) bench.send(program.csr_write(0x300, rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(6);
    };
    auto reports = [&](const std::vector<unsigned>& words, size_t from, unsigned info) {
        unsigned n = 0;
        for (size_t i = from; i < words.size(); i++) {
            check.eq("flop report information", words[i], info);
            n++;
        }
        return n;
    };

    for (unsigned round = 0; round < 12; round++) {
        for (unsigned word = 1; word < 4; word++) {
            // single flip: one correctable report, written back, state intact
            size_t ce_from = bench.ce_words.size(), ue_from = bench.ue_words.size();
            g_upset_mask[word] = 1ull << stored_bit(word);
            bench.idle(40);
            check.eq("one correctable report per flop flip", reports(bench.ce_words, ce_from, 0xC0 | word), 1);
            check.eq("no uncorrectable report for one flip", bench.ue_words.size() - ue_from, 0);
            bench.rollback_and_check();

            // double flip: one uncorrectable report until the word is rewritten
            ce_from = bench.ce_words.size();
            ue_from = bench.ue_words.size();
            unsigned a = stored_bit(word), b = a;
            while (b == a) b = stored_bit(word);
            g_upset_mask[word] = (1ull << a) | (1ull << b);
            bench.idle(40);
            check.eq("one uncorrectable report per double flop flip", reports(bench.ue_words, ue_from, 0xC0 | word), 1);
            check.eq("no correctable report for a double flip", bench.ce_words.size() - ce_from, 0);
            rewrite(word);
            bench.idle(20);
            check.eq("no further report once rewritten", bench.ue_words.size() - ue_from, 1);
            bench.rollback_and_check();
        }

        // pc: reported and corrected by the restore that reads it
        size_t ce_from = bench.ce_words.size(), ue_from = bench.ue_words.size();
        g_upset_mask[0] = 1ull << rng.below(39);
        bench.idle(4);
        check.eq("pc flip not reported before a restore", bench.ce_words.size() - ce_from, 0);
        bench.rollback_and_check();
        check.eq("pc flip reported by the restore", reports(bench.ce_words, ce_from, 0xC0), 1);

        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.send(program.alu(1 + rng.below(31), rng.u32()));
        bench.idle(6);
        ue_from = bench.ue_words.size();
        uint64_t rs_ue = bench.rs_ue_pulses;
        unsigned a = rng.below(39), b = (a + 1 + rng.below(38)) % 39;
        g_upset_mask[0] = (1ull << a) | (1ull << b);
        bench.idle(4);
        bench.rollback_and_check(true);
        check.eq("double pc flip reported by the restore", reports(bench.ue_words, ue_from, 0xC0), 1);
        check.eq("double pc flip marks the pc item", bench.rs_ue_pulses - rs_ue, 1);
        rewrite(1);
        bench.rollback_and_check();
    }
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
