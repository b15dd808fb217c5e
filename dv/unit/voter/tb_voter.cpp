// =============================================================================
// tb_voter.cpp : triple-build voter testbench with reference model
// =============================================================================
#include "Vksl_voter.h"
#include "ksl_unit.h"

#include <algorithm>
#include <deque>

// -----------------------------------------------------------------------------
// Field table, in vote order
// -----------------------------------------------------------------------------
struct Field {
    const char* name;
    unsigned    width;
    unsigned    lo;
};

static std::vector<Field> build_fields() {
    const std::vector<std::pair<const char*, unsigned>> members = {
        {"i_arvalid", 1}, {"i_arid", 2}, {"i_araddr", 32}, {"i_arlen", 8}, {"i_arsize", 3},
        {"i_arburst", 2}, {"i_arlock", 1}, {"i_arcache", 4}, {"i_arprot", 3}, {"i_rready", 1},
        {"awvalid", 1}, {"awid", 2}, {"awaddr", 32}, {"awlen", 8}, {"awsize", 3},
        {"awburst", 2}, {"awlock", 1}, {"awcache", 4}, {"awprot", 3},
        {"wvalid", 1}, {"wdata", 32}, {"wstrb", 4}, {"wlast", 1}, {"bready", 1},
        {"d_arvalid", 1}, {"d_arid", 2}, {"d_araddr", 32}, {"d_arlen", 8}, {"d_arsize", 3},
        {"d_arburst", 2}, {"d_arlock", 1}, {"d_arcache", 4}, {"d_arprot", 3}, {"d_rready", 1},
        {"r_valid", 1}, {"r_pc", 32}, {"r_insn", 32}, {"r_rd_addr", 5}, {"r_rd_data", 32},
        {"r_csr_we", 1}, {"r_csr_addr", 12}, {"r_csr_data", 32}, {"r_trap", 1}, {"r_cause", 8},
        {"halt_ack", 1},
    };
    std::vector<Field> fields;
    unsigned lo = 0;
    for (const auto& member : members) {
        fields.push_back(Field{member.first, member.second, lo});
        lo += member.second;
    }
    return fields;
}

static const std::vector<Field> kFields = build_fields();
static const unsigned kFieldCount  = 45;
static const unsigned kBundleBits  = 366;
static const unsigned kWords       = 12;
static const unsigned kRetireValid = 34;
static const unsigned kRetirePc    = 35;
static const unsigned kRetireLast  = 43;
static const unsigned kHaltAck     = 44;
static const unsigned kRecordLo    = 209;
static const unsigned kRecordBits  = 156;

// Channel valid fields, in st_idle_o bit order
static const unsigned kChannelValid[6] = {0, 10, 19, 24, kRetireValid, kHaltAck};

struct Bundle {
    uint32_t word[kWords] = {};
    uint64_t field(unsigned f) const { return get_bits(word, kFields[f].lo, kFields[f].width); }
    void set_field(unsigned f, uint64_t value) { put_bits(word, kFields[f].lo, kFields[f].width, value); }
    void flip_low(unsigned f) { word[kFields[f].lo / 32] ^= 1u << (kFields[f].lo % 32); }
};

static uint64_t field_mask(unsigned f) {
    return kFields[f].width == 64 ? ~0ull : ((1ull << kFields[f].width) - 1);
}

// -----------------------------------------------------------------------------
// One frame as the test plans it
// -----------------------------------------------------------------------------
struct Plan {
    Bundle   copy[3];
    bool     sw       = false;
    unsigned sw_field = 0;
    bool     st       = false;
    unsigned st_field = 0;
    unsigned st_copy  = 0;
};

// Control inputs of one cycle
struct Control {
    bool rst_n      = true;
    bool core_rst_n = true;
    bool busy       = false;
    bool held       = false;
};

// Registered results of one frame, as the model expects them in T+1 and T+2
struct Stage1 {
    bool     masked    = true;
    bool     rec_valid = false;
    bool     rec_checked = false;
    bool     rec_pc_eq = false;
    bool     halt_ack  = false;
    bool     st_hit    = false;
    bool     has_lone  = false;
    unsigned lone_field = 0;
    unsigned lone_copy  = 0;
    bool     has_three = false;
    unsigned three_field = 0;
    Bundle   vote;
};

struct Stage2 {
    bool     dis       = false;
    bool     restore_dis = false;
    uint32_t dis_info  = 0;
    bool     nomaj     = false;
    uint32_t nomaj_info = 0;
};

// -----------------------------------------------------------------------------
// Bench with reference model
// -----------------------------------------------------------------------------
class VoterBench {
public:
    enum class Mode { Manual, Restore };

    VoterBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_voter(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~VoterBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    Mode mode = Mode::Manual;
    Control manual;

    uint64_t dis_seen = 0, restore_dis_seen = 0, nomaj_seen = 0, hits_seen = 0, restores = 0;

    Bundle random_bundle() {
        Bundle bundle;
        for (auto& word : bundle.word) word = rng_.u32();
        bundle.word[kWords - 1] &= (1u << (kBundleBits - 32 * (kWords - 1))) - 1;
        return bundle;
    }

    Plan clean_plan() {
        Plan plan;
        Bundle base = random_bundle();
        for (auto& copy : plan.copy) copy = base;
        return plan;
    }

    // Make copy `who` stand alone on field f.
    void make_lone(Plan& plan, unsigned f, unsigned who) {
        uint64_t delta = 0;
        while (!delta) delta = rng_.next() & field_mask(f);
        plan.copy[who].set_field(f, plan.copy[who].field(f) ^ delta);
    }

    // Make the three copies pairwise different on field f (two bits or more).
    void make_three(Plan& plan, unsigned f) {
        uint64_t mask = field_mask(f);
        uint64_t a = plan.copy[0].field(f), b = a, c = a;
        while (b == a) b = rng_.next() & mask;
        while (c == a || c == b) c = rng_.next() & mask;
        unsigned order = rng_.below(3);
        uint64_t values[3] = {a, b, c};
        for (unsigned k = 0; k < 3; k++) plan.copy[k].set_field(f, values[(k + order) % 3]);
    }

    void push(const Plan& plan) { plans_.push_back(plan); }

    // Drop the planned frames. Used only while the copies are in reset, so
    // that the next pushed plan is the frame two cycles ahead.
    void clear_plans() { plans_.clear(); }
    size_t pending() const { return plans_.size(); }

    void run(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step();
    }

    // Run until the planned frames are used up, plus the report latency.
    void drain() {
        run(static_cast<unsigned>(plans_.size()) + 3);
    }

    void step() {
        while (plans_.size() < 3) plans_.push_back(clean_plan());
        Control control = mode == Mode::Manual ? manual : restore_control();
        if (!control.rst_n) control.core_rst_n = false;
        history_.push_back(control);

        // copy k of cycle x is frame x+2-k, or noise while core k is in reset
        for (unsigned k = 0; k < 3; k++) {
            Bundle value = plans_[2 - k].copy[k];
            if (!core_rst_at(k)) value = random_bundle();
            driven_[k].push_back(value);
        }
        drive(control, plans_[0]);
        dut_->eval();

        // The restore controller starts, or restarts, in the cycle in which
        // it takes the report
        dut_->restore_start_i = mode == Mode::Restore && control.rst_n &&
                                ((step_state_ == Step::Idle && dut_->src_dis_o) ||
                                 (step_state_ == Step::Held && dut_->src_restore_dis_o));
        dut_->eval();
        check_combinational(control, plans_[0]);
        check_registered(control);
        update_restore(control);
        advance(control, plans_[0]);

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
        plans_.pop_front();
        trim();
    }

    // Model state visible to tests
    uint32_t model_vote_status() const { return status_field_ | (status_copy_ << 8) | (status_count_ << 16); }

private:
    // ---------------------------------------------------------------------
    // Restore controller played by the bench
    // ---------------------------------------------------------------------
    enum class Step { Idle, Quiesce, Reset, Halt, Held };
    Step     step_state_ = Step::Idle;
    unsigned step_left_  = 0;

    Control restore_control() const {
        Control control;
        control.busy       = step_state_ != Step::Idle;
        control.held       = step_state_ == Step::Held;
        control.core_rst_n = step_state_ != Step::Reset;
        return control;
    }

    void enter(Step state, unsigned cycles) {
        step_state_ = state;
        step_left_  = cycles;
    }

    void update_restore(const Control& control) {
        if (!control.rst_n) {
            enter(Step::Idle, 0);
            return;
        }
        if (mode != Mode::Restore) return;
        switch (step_state_) {
        case Step::Idle:
            if (dut_->src_dis_o) {
                restores++;
                enter(Step::Quiesce, rng_.range(3, 20));
            }
            break;
        case Step::Held:
            if (dut_->src_restore_dis_o) {
                enter(Step::Reset, 4);
                break;
            }
            if (--step_left_ == 0) enter(Step::Idle, 0);
            break;
        case Step::Quiesce:
            if (--step_left_ == 0) enter(Step::Reset, 4);
            break;
        case Step::Reset:
            if (--step_left_ == 0) enter(Step::Halt, rng_.range(3, 8));
            break;
        case Step::Halt:
            if (--step_left_ == 0) enter(Step::Held, rng_.range(4, 20));
            break;
        }
    }

    // ---------------------------------------------------------------------
    // Drive and history
    // ---------------------------------------------------------------------
    bool core_rst_at(unsigned back) const {
        if (history_.size() <= back) return false;
        return history_[history_.size() - 1 - back].core_rst_n;
    }

    const Control* control_at(unsigned back) const {
        if (history_.size() <= back) return nullptr;
        return &history_[history_.size() - 1 - back];
    }

    // A frame is masked when copy 0 came from a core reset, or when rst_n
    // was low in any cycle of the frame, because core 2 leaves reset two
    // cycles after rst_n rises.
    bool frame_masked() const {
        if (history_.size() < 3) return true;
        for (unsigned back = 0; back < 3; back++)
            if (!control_at(back)->rst_n) return true;
        return !control_at(2)->core_rst_n;
    }

    void drive(const Control& control, const Plan& frame) {
        dut_->rst_n          = control.rst_n;
        dut_->core_rst_n_i   = control.core_rst_n;
        dut_->restore_busy_i = control.busy;
        dut_->restore_held_i = control.held;
        dut_->restore_start_i = 0;
        for (unsigned i = 0; i < kWords; i++) {
            dut_->copy0_i[i] = driven_[0].back().word[i];
            dut_->copy1_i[i] = driven_[1].back().word[i];
            dut_->copy2_i[i] = driven_[2].back().word[i];
        }
        dut_->sw_inj_valid_i = frame.sw;
        dut_->sw_inj_field_i = frame.sw_field;
        dut_->st_inj_valid_i = frame.st;
        dut_->st_inj_field_i = frame.st_field;
        dut_->st_inj_copy_i  = frame.st_copy;
    }

    // The three copies of the current frame as the voter holds them in T.
    bool frame_copies(Bundle copies[3]) const {
        if (driven_[0].size() < 3) return false;
        copies[0] = driven_[0][driven_[0].size() - 3];
        copies[1] = driven_[1][driven_[1].size() - 2];
        copies[2] = driven_[2].back();
        return true;
    }

    // ---------------------------------------------------------------------
    // Model of one frame
    // ---------------------------------------------------------------------
    static Bundle majority(const Bundle copies[3]) {
        Bundle vote;
        for (unsigned i = 0; i < kWords; i++) {
            uint32_t a = copies[0].word[i], b = copies[1].word[i], c = copies[2].word[i];
            vote.word[i] = (a & b) | (a & c) | (b & c);
        }
        return vote;
    }

    static bool three_way(const Bundle copies[3], unsigned f) {
        uint64_t a = copies[0].field(f), b = copies[1].field(f), c = copies[2].field(f);
        return a != b && b != c && a != c;
    }

    // Copy standing alone on field f, or -1.
    static int lone_copy(const Bundle copies[3], unsigned f) {
        uint64_t a = copies[0].field(f), b = copies[1].field(f), c = copies[2].field(f);
        if (a != b && a != c && b == c) return 0;
        if (b != a && b != c && a == c) return 1;
        if (c != a && c != b && a == b) return 2;
        return -1;
    }

    static bool any_three(const Bundle copies[3], unsigned first, unsigned last) {
        for (unsigned f = first; f <= last; f++)
            if (three_way(copies, f)) return true;
        return false;
    }

    void check_combinational(const Control& control, const Plan& frame) {
        Bundle copies[3];
        if (!control.rst_n || !frame_copies(copies) || frame_masked()) return;
        Bundle raw1 = copies[1];
        if (frame.sw && frame.sw_field < kFieldCount) copies[1].flip_low(frame.sw_field);

        Bundle vote = majority(copies);
        for (unsigned i = 0; i < kWords; i++) {
            if (dut_->vote_o[i] != vote.word[i]) {
                check_.fail("vote_o word %u seen 0x%08x expected 0x%08x", i, dut_->vote_o[i],
                            vote.word[i]);
                break;
            }
        }
        check_.checks++;

        unsigned idle = 0;
        bool     idle_known = true;
        for (unsigned c = 0; c < 6; c++) {
            unsigned f = kChannelValid[c];
            bool quiet = !copies[0].field(f) && !copies[1].field(f) && !copies[2].field(f);
            bool quiet_raw = !copies[0].field(f) && !raw1.field(f) && !copies[2].field(f);
            if (quiet != quiet_raw) idle_known = false;
            if (quiet) idle |= 1u << c;
        }
        if (idle_known) check_.eq("st_idle_o", dut_->st_idle_o, idle);

        if (vote.field(0)) check_.eq("instr_bad_o", dut_->instr_bad_o, any_three(copies, 0, 9));
        if (vote.field(24)) check_.eq("data_ar_bad_o", dut_->data_ar_bad_o, any_three(copies, 24, 33));
        if (vote.field(10) && vote.field(19))
            check_.eq("data_wr_bad_o", dut_->data_wr_bad_o, any_three(copies, 10, 23));
    }

    Stage1 model_stage1(const Control& control, const Plan& frame) const {
        Stage1 stage;
        Bundle copies[3];
        if (!control.rst_n || !frame_copies(copies) || frame_masked()) return stage;
        stage.masked = false;
        if (frame.sw && frame.sw_field < kFieldCount) copies[1].flip_low(frame.sw_field);
        stage.vote        = majority(copies);
        stage.rec_valid   = stage.vote.field(kRetireValid);
        stage.rec_checked = stage.rec_valid && !any_three(copies, kRetireValid, kRetireLast);
        stage.rec_pc_eq   = stage.rec_valid && !three_way(copies, kRetirePc);
        stage.halt_ack    = stage.vote.field(kHaltAck);
        for (unsigned f = 0; f < kFieldCount; f++) {
            int who = lone_copy(copies, f);
            if (who >= 0 && !stage.has_lone) {
                stage.has_lone   = true;
                stage.lone_field = f;
                stage.lone_copy  = who;
            }
            if (three_way(copies, f) && !stage.has_three) {
                stage.has_three   = true;
                stage.three_field = f;
            }
        }
        if (frame.st && frame.st_field < kFieldCount && frame.st_copy < 3) {
            Bundle flipped[3] = {copies[0], copies[1], copies[2]};
            flipped[frame.st_copy].flip_low(frame.st_field);
            unsigned k = frame.st_copy;
            unsigned lo = kFields[frame.st_field].lo;
            auto low = [&](unsigned c) { return get_bits(flipped[c].word, lo, 1); };
            unsigned o1 = (k + 1) % 3, o2 = (k + 2) % 3;
            stage.st_hit = low(k) != low(o1) && low(k) != low(o2) && low(o1) == low(o2);
        }
        return stage;
    }

    void advance(const Control& control, const Plan& frame) {
        // stage 2 from the frame of the previous cycle, decided in this cycle
        Stage2 next2;
        if (control.rst_n && !stage1_.masked) {
            bool in_restore = control.busy || expected_now_.dis;
            if (stage1_.has_lone) {
                uint32_t info = stage1_.lone_field | (stage1_.lone_copy << 8);
                if (!in_restore) {
                    next2.dis = true;
                    next2.dis_info = info;
                } else if (control.held && control.busy) {
                    next2.restore_dis = true;
                    next2.dis_info = info;
                }
            }
            if (stage1_.has_three) {
                next2.nomaj      = true;
                next2.nomaj_info = stage1_.three_field;
            }
        }
        Stage1 next1 = model_stage1(control, frame);

        // VOTE_STATUS follows the reports of this cycle
        if (!control.rst_n) {
            status_field_ = status_copy_ = status_count_ = 0;
            status_quiet_ = 0;
        } else if (expected_now_.dis || expected_now_.restore_dis) {
            status_field_ = expected_now_.dis_info & 0x3F;
            status_copy_  = (expected_now_.dis_info >> 8) & 3;
            if (status_count_ < 65535) status_count_++;
            status_quiet_ = 0;
        } else {
            status_quiet_++;
        }

        stage1_       = next1;
        expected_now_ = next2;
        reg1_valid_   = true;
    }

    void check_registered(const Control& control) {
        if (!reg1_valid_) return;
        const Stage1& s1 = stage1_;
        if (!s1.masked) {
            check_.eq("rec_valid_o", dut_->rec_valid_o, s1.rec_valid);
            check_.eq("rec_checked_o", dut_->rec_checked_o, s1.rec_checked);
            if (s1.rec_valid) {
                check_.eq("rec_pc_eq_o", dut_->rec_pc_eq_o, s1.rec_pc_eq);
                for (unsigned i = 0; i < kRecordBits; i += 32) {
                    unsigned width = std::min(32u, kRecordBits - i);
                    check_.eq("rec_o", get_bits(dut_->rec_o, i, width),
                              get_bits(s1.vote.word, kRecordLo + i, width));
                }
            }
            check_.eq("halt_ack_o", dut_->halt_ack_o, s1.halt_ack);
            check_.eq("st_hit_o", dut_->st_hit_o, s1.st_hit);
        } else {
            check_.eq("rec_valid_o of a masked frame", dut_->rec_valid_o, 0);
            check_.eq("rec_checked_o of a masked frame", dut_->rec_checked_o, 0);
        }
        if (dut_->st_hit_o) hits_seen++;

        const Stage2& s2 = expected_now_;
        check_.eq("src_dis_o (source 16)", dut_->src_dis_o, s2.dis);
        if (s2.dis) check_.eq("src_dis_info_o", dut_->src_dis_info_o, s2.dis_info);
        check_.eq("src_restore_dis_o (source 20)", dut_->src_restore_dis_o, s2.restore_dis);
        if (s2.restore_dis) check_.eq("src_restore_dis_info_o", dut_->src_restore_dis_info_o, s2.dis_info);
        check_.eq("src_nomaj_o (source 17)", dut_->src_nomaj_o, s2.nomaj);
        if (s2.nomaj) check_.eq("src_nomaj_info_o", dut_->src_nomaj_info_o, s2.nomaj_info);
        dis_seen += dut_->src_dis_o;
        restore_dis_seen += dut_->src_restore_dis_o;
        nomaj_seen += dut_->src_nomaj_o;

        // The register may follow a report by one cycle.
        if (status_quiet_ >= 1 && control.rst_n && !s2.dis && !s2.restore_dis)
            check_.eq("vote_status_o", dut_->vote_status_o, model_vote_status());
    }

    void trim() {
        while (history_.size() > 8) history_.pop_front();
        for (auto& queue : driven_)
            while (queue.size() > 8) queue.pop_front();
    }

    Checker&                    check_;
    Rng                         rng_;
    std::unique_ptr<Vksl_voter> dut_;
    std::deque<Plan>            plans_;
    std::deque<Control>         history_;
    std::deque<Bundle>          driven_[3];
    Stage1                      stage1_;
    Stage2                      expected_now_;
    bool                        reg1_valid_   = false;
    uint32_t                    status_field_ = 0, status_copy_ = 0, status_count_ = 0;
    uint64_t                    status_quiet_ = 0;
};

// -----------------------------------------------------------------------------
// Shared stimulus
// -----------------------------------------------------------------------------
static void reset(VoterBench& bench, unsigned cycles) {
    VoterBench::Mode mode = bench.mode;
    bench.mode            = VoterBench::Mode::Manual;
    bench.manual          = Control{};
    bench.manual.rst_n    = false;
    bench.run(cycles);
    bench.manual = Control{};
    bench.mode   = mode;
}

// Random frames with lone copies on a few fields, spaced so that each
// disagreement is judged on its own.
static void lone_traffic(VoterBench& bench, unsigned frames, unsigned percent, unsigned first_field,
                         unsigned last_field, bool software) {
    Rng& rng = bench.rng();
    unsigned gap = 0;
    for (unsigned i = 0; i < frames; i++) {
        Plan plan = bench.clean_plan();
        if (gap == 0 && rng.pct(percent)) {
            unsigned count = rng.range(1, 3);
            for (unsigned n = 0; n < count; n++)
                bench.make_lone(plan, rng.range(first_field, last_field), rng.below(3));
            gap = 3;
        } else if (gap == 0 && software && rng.pct(3)) {
            plan.sw       = true;
            plan.sw_field = rng.below(kFieldCount);
            gap           = 3;
        }
        if (gap) gap--;
        bench.push(plan);
        bench.step();
    }
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(voter_vote, 200000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    bench.mode = VoterBench::Mode::Restore;
    lone_traffic(bench, 8000, 12, 0, kFieldCount - 1, true);
    bench.drain();
    check.expect(bench.dis_seen >= 20, "too few disagreement reports for the test to mean anything");
    check.expect(bench.restore_dis_seen >= 5, "too few reports inside a restore step");
    check.expect(bench.restores >= 20, "too few restores");
    printf("  source 16: %llu, source 20: %llu, restores: %llu\n",
           (unsigned long long)bench.dis_seen, (unsigned long long)bench.restore_dis_seen,
           (unsigned long long)bench.restores);
}

KSL_TEST(voter_nomajority, 200000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    Rng& rng = bench.rng();
    std::vector<unsigned> wide;
    std::vector<unsigned> narrow;
    for (unsigned f = 0; f < kFieldCount; f++) (kFields[f].width > 1 ? wide : narrow).push_back(f);

    // three-way fields, also in consecutive frames, some with lone fields
    for (unsigned i = 0; i < 3000; i++) {
        Plan plan = bench.clean_plan();
        if (rng.pct(40)) bench.make_three(plan, wide[rng.below(wide.size())]);
        if (rng.pct(20)) bench.make_three(plan, wide[rng.below(wide.size())]);
        bench.manual.busy = (i / 200) % 2;
        if (bench.manual.busy && i % 200 < 190 && rng.pct(15)) bench.make_lone(plan, rng.below(kFieldCount), rng.below(3));
        bench.push(plan);
        bench.step();
    }
    bench.manual = Control{};
    bench.drain();

    // one-bit fields can never lose the majority, even with every copy
    // standing alone on a different one
    for (unsigned i = 0; i < 1500; i++) {
        Plan plan = bench.clean_plan();
        unsigned count = rng.range(2, 6);
        for (unsigned n = 0; n < count; n++)
            bench.make_lone(plan, narrow[rng.below(narrow.size())], rng.below(3));
        bench.manual.busy = true;
        bench.push(plan);
        bench.step();
    }
    bench.drain();
    bench.manual = Control{};
    bench.run(4);
    check.expect(bench.nomaj_seen >= 500, "too few no-majority reports");
}

KSL_TEST(voter_record, 200000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    bench.mode = VoterBench::Mode::Restore;
    Rng& rng = bench.rng();
    unsigned gap = 0;
    for (unsigned i = 0; i < 4000; i++) {
        Plan plan = bench.clean_plan();
        bool valid = rng.pct(70);
        for (auto& copy : plan.copy) copy.set_field(kRetireValid, valid);
        if (gap == 0 && rng.pct(20)) {
            bench.make_lone(plan, rng.range(kRetireValid, kHaltAck), rng.below(3));
            gap = 3;
        }
        if (gap) gap--;
        if (rng.pct(8)) {
            std::vector<unsigned> wide;
            for (unsigned f = kRetirePc; f <= kRetireLast; f++)
                if (kFields[f].width > 1) wide.push_back(f);
            bench.make_three(plan, wide[rng.below(wide.size())]);
        }
        bench.push(plan);
        bench.step();
    }
    bench.drain();
}

KSL_TEST(voter_selftest, 200000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    Rng& rng = bench.rng();
    unsigned injections = 0;
    unsigned gap = 0;
    for (unsigned i = 0; i < 6000; i++) {
        Plan plan = bench.clean_plan();
        for (unsigned c = 0; c < 6; c++)
            if (rng.pct(50))
                for (auto& copy : plan.copy) copy.set_field(kChannelValid[c], 0);
        if (rng.pct(60)) {
            plan.st       = true;
            plan.st_field = rng.below(kFieldCount);
            plan.st_copy  = rng.below(3);
            injections++;
        }

        // Real differences are spaced, so that each is reported on its own.
        unsigned f = plan.st ? plan.st_field : rng.below(kFieldCount);
        if (gap == 0 && rng.pct(40)) {
            switch (rng.below(4)) {
            case 0:
                plan.copy[rng.below(3)].flip_low(f);
                break;
            case 1:
                if (kFields[f].width > 1) {
                    unsigned bit = kFields[f].lo + rng.range(1, kFields[f].width - 1);
                    plan.copy[rng.below(3)].word[bit / 32] ^= 1u << (bit % 32);
                } else {
                    plan.copy[rng.below(3)].flip_low(f);
                }
                break;
            case 2:
                bench.make_lone(plan, rng.below(kFieldCount), rng.below(3));
                break;
            default:
                plan.sw       = true;
                plan.sw_field = rng.pct(50) ? f : rng.below(kFieldCount);
                break;
            }
            gap = 3;
        }
        if (gap) gap--;
        bench.push(plan);
        bench.step();
    }
    bench.drain();
    check.expect(bench.hits_seen > injections / 2, "self-test flag too rarely set");
    check.expect(bench.dis_seen > 300, "too few reports of real differences beside injections");
}

// One fault whose difference lasts several frames is reported once per
// restore, and the next fault after the restore is reported again.
KSL_TEST(voter_once, 100000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    bench.mode = VoterBench::Mode::Restore;
    Rng& rng = bench.rng();
    for (unsigned episode = 0; episode < 40; episode++) {
        unsigned length = rng.range(2, 5);
        unsigned f      = rng.below(kFieldCount);
        unsigned who    = rng.below(3);
        for (unsigned i = 0; i < length; i++) {
            Plan plan = bench.clean_plan();
            bench.make_lone(plan, f, who);
            bench.push(plan);
        }
        bench.drain();
        bench.run(120);
    }
    check.eq("source 16 reports", bench.dis_seen, 40);
}

// Reports against the busy and held inputs, and frames of the restore's
// core reset.
KSL_TEST(voter_restore, 100000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    Rng& rng = bench.rng();
    for (unsigned round = 0; round < 60; round++) {
        // a disagreement in frame T with busy or held changing around T+1
        unsigned offset = rng.below(7);
        bool     held   = rng.pct(50);
        Plan plan = bench.clean_plan();
        bench.make_lone(plan, rng.below(kFieldCount), rng.below(3));
        if (rng.pct(50)) bench.make_three(plan, 12 + rng.below(2) * 14);
        bench.push(plan);
        bench.manual = Control{};
        for (unsigned i = 0; i < 8; i++) {
            if (i == offset) {
                bench.manual.busy = true;
                bench.manual.held = held;
            }
            bench.step();
        }
        bench.manual = Control{};
        bench.run(4);

        // core reset of a restore, with noise and three-way fields around it
        bench.manual.busy = true;
        bench.run(2);
        bench.manual.core_rst_n = false;
        bench.run(4);
        bench.manual.core_rst_n = true;
        bench.clear_plans();
        for (unsigned i = 0; i < 2; i++) {
            Plan noise = bench.clean_plan();
            bench.make_lone(noise, rng.below(kFieldCount), rng.below(3));
            bench.push(noise);
        }
        for (unsigned i = 0; i < 6; i++) {
            Plan edge = bench.clean_plan();
            bench.make_three(edge, 2);
            bench.push(edge);
        }
        bench.drain();
        bench.manual.held = true;
        lone_traffic(bench, 30, 40, 0, kFieldCount - 1, false);
        bench.manual = Control{};
        bench.run(4);
    }
    check.expect(bench.restore_dis_seen >= 20, "too few reports inside a restore step");
}

// Reset alone, in the middle of reported traffic, and a report from the
// first frame that may give one.
KSL_TEST(voter_reset, 100000) {
    VoterBench bench(context, check, seed);
    reset(bench, 3);
    bench.mode = VoterBench::Mode::Restore;
    Rng& rng = bench.rng();
    for (unsigned round = 0; round < 40; round++) {
        lone_traffic(bench, rng.range(20, 200), 30, 0, kFieldCount - 1, true);
        for (unsigned i = 0; i < 4; i++) {
            Plan plan = bench.clean_plan();
            if (i == 0 || i == 3) bench.make_lone(plan, rng.below(kFieldCount), rng.below(3));
            bench.make_three(plan, 2);
            bench.push(plan);
        }
        bench.run(rng.range(0, 3));
        reset(bench, rng.range(1, 4));

        // Frames of the first two cycles after reset hold noise from the
        // copies still in reset, the third is the first that may report.
        bench.clear_plans();
        for (unsigned i = 0; i < 3; i++) {
            Plan plan = bench.clean_plan();
            if (i == 2) {
                bench.make_lone(plan, rng.below(kFieldCount), rng.below(3));
                bench.make_three(plan, 20);
            }
            bench.push(plan);
        }
        bench.drain();
        bench.run(150);
    }
    check.expect(bench.dis_seen >= 40, "too few reports after reset");
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
