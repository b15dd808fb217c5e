// =============================================================================
// tb_restore.cpp : triple-build restore controller testbench
// =============================================================================
#include "Vksl_voter_restore.h"
#include "ksl_unit.h"

#include <deque>
#include <string>

static const unsigned kRsGpr = 0, kRsCsr = 1, kRsPc = 2;
static const unsigned kCauseNoMajority = 6;
static const unsigned kResetCycles     = 4;

enum class Trigger { Disagree, NoMajority, Both, Reaction, Software };

static const char* trigger_name(Trigger trigger) {
    switch (trigger) {
    case Trigger::Disagree:   return "disagreement";
    case Trigger::NoMajority: return "no majority";
    case Trigger::Both:       return "disagreement and no majority";
    case Trigger::Reaction:   return "restore reaction";
    default:                  return "software request";
    }
}

struct StreamItem {
    unsigned kind, addr;
    uint32_t data;
    bool     last;
};

// -----------------------------------------------------------------------------
// Bench: three halting cores, the gate's drain and the shadow stream
// -----------------------------------------------------------------------------
class RestoreBench {
public:
    RestoreBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_voter_restore(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~RestoreBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    Vksl_voter_restore& dut() { return *dut_; }

    // configuration
    bool     rb_enable   = true;
    uint32_t rb_window   = 0;
    unsigned drain_tmo   = 0x200, halt_tmo = 0x40, restore_tmo = 0x200;

    // pulses for the next cycle
    bool dis = false, nomaj = false, react = false, sw = false;

    // observations
    uint64_t resumes = 0, core_resets = 0, escalations = 0;
    uint32_t last_escalation_info = 0;
    unsigned last_reset_length = 0;

    void reset(unsigned cycles = 3) {
        in_reset_ = true;
        for (unsigned i = 0; i < cycles; i++) step();
        in_reset_ = false;
        resumes = core_resets = escalations = 0;
        for (auto& since : since_) since = 0;
        for (auto& ack : ack_) ack = false;
        vote_ack_ = false;
        drain_left_ = 0;
        stream_.clear();
        stream_wait_ = 0;
        prev_freeze_ = prev_core_rst_ = false;
        reset_length_ = 0;
    }

    void run(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step();
    }

    // Pulse one trigger and return the cycles from its cycle to the first
    // cycle in which the halt request is high, or -1 within the bound.
    int trigger(Trigger kind, unsigned bound = 8) {
        dis   = kind == Trigger::Disagree || kind == Trigger::Both;
        nomaj = kind == Trigger::NoMajority || kind == Trigger::Both;
        react = kind == Trigger::Reaction;
        sw    = kind == Trigger::Software;
        for (unsigned i = 1; i <= bound; i++) {
            step();
            if (dut_->halt_req_o) return static_cast<int>(i);
        }
        return -1;
    }

    // Run until resume, or until the bound. Returns whether resume came.
    bool run_to_resume(unsigned bound = 600) {
        uint64_t before = resumes;
        for (unsigned i = 0; i < bound; i++) {
            step();
            if (resumes != before) return true;
        }
        return false;
    }

    void step() {
        drive();
        dut_->eval();

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
        dis = nomaj = react = sw = false;
        if (!in_reset_) observe();
    }

private:
    void drive() {
        dut_->rst_n             = !in_reset_;
        dut_->dis_i             = dis;
        dut_->nomaj_i           = nomaj;
        dut_->restore_dis_i     = 0;
        dut_->react_restore_i   = react;
        dut_->sw_restore_i      = sw;
        dut_->rb_enable_i       = rb_enable;
        dut_->rb_window_i       = rb_window;
        dut_->drain_tmo_i       = drain_tmo;
        dut_->halt_tmo_i        = halt_tmo;
        dut_->restore_tmo_i     = restore_tmo;
        dut_->vote_halt_ack_i   = vote_ack_;
        dut_->skid_empty_i      = 1;
        dut_->next_seq_i        = 0;
        dut_->commit_mem_count_i = 0;
        dut_->drain_done_i      = drain_left_ == 0;
        dut_->halt_ack0_i       = ack_[0];
        dut_->halt_ack1_i       = ack_[1];
        dut_->halt_ack2_i       = ack_[2];
        dut_->rs_ue_i           = 0;

        bool present = !stream_.empty() && stream_wait_ == 0;
        dut_->rs_valid_i = present;
        if (present) {
            const StreamItem& item = stream_.front();
            dut_->rs_kind_i = item.kind;
            dut_->rs_addr_i = item.addr;
            dut_->rs_data_i = item.data;
            dut_->rs_last_i = item.last;
            stream_.pop_front();
        } else {
            dut_->rs_kind_i = 0;
            dut_->rs_addr_i = 0;
            dut_->rs_data_i = 0;
            dut_->rs_last_i = 0;
        }
        if (stream_wait_) stream_wait_--;
    }

    // Environment after the clock edge
    void observe() {
        if (dut_->resume_o) resumes++;
        if (dut_->src_escalate_o) {
            escalations++;
            last_escalation_info = dut_->src_escalate_info_o;
        }

        if (dut_->core_rst_o && !prev_core_rst_) {
            core_resets++;
            reset_length_ = 0;
        }
        if (dut_->core_rst_o) reset_length_++;
        if (!dut_->core_rst_o && prev_core_rst_) last_reset_length = reset_length_;
        prev_core_rst_ = dut_->core_rst_o;

        // Each core acknowledges its halt a few cycles after the request,
        // or after its reset ends with the request still high.
        for (unsigned k = 0; k < 3; k++) {
            if (dut_->core_rst_o || !dut_->halt_req_o) {
                since_[k] = 0;
                ack_[k]   = false;
            } else {
                since_[k]++;
                if (since_[k] == 1) delay_[k] = 2 + k + rng_.below(4);
                ack_[k] = since_[k] > delay_[k];
            }
        }
        vote_ack_ = !dut_->core_rst_o && ((ack_[0] && ack_[1]) || (ack_[1] && ack_[2]) || (ack_[0] && ack_[2]));

        if (dut_->freeze_o && !prev_freeze_) drain_left_ = rng_.below(30);
        else if (drain_left_) drain_left_--;
        prev_freeze_ = dut_->freeze_o;

        if (dut_->rs_start_o) {
            stream_.clear();
            stream_wait_ = rng_.range(1, 3);
            unsigned gprs = rng_.range(2, 8);
            for (unsigned r = 1; r <= gprs; r++) stream_.push_back({kRsGpr, r, rng_.u32(), false});
            stream_.push_back({kRsCsr, 0x305, rng_.u32(), false});
            stream_.push_back({kRsPc, 0, rng_.u32() & ~1u, true});
        }
    }

    Checker&                            check_;
    Rng                                 rng_;
    std::unique_ptr<Vksl_voter_restore> dut_;
    bool                                in_reset_ = false;

    unsigned               since_[3] = {};
    unsigned               delay_[3] = {};
    bool                   ack_[3]   = {};
    bool                   vote_ack_ = false;
    unsigned               drain_left_ = 0;
    bool                   prev_freeze_ = false, prev_core_rst_ = false;
    unsigned               reset_length_ = 0;
    std::deque<StreamItem> stream_;
    unsigned               stream_wait_ = 0;
};

// -----------------------------------------------------------------------------
// Shared checks
// -----------------------------------------------------------------------------
// One restore from idle: started, counted, cores reset once for four cycles
// and resumed, with no escalation.
static void complete_restore(RestoreBench& bench, Checker& check, Trigger kind, int* offset) {
    uint16_t count     = bench.dut().rb_count_o;
    uint64_t resumes   = bench.resumes;
    uint64_t resets    = bench.core_resets;
    uint64_t escalated = bench.escalations;
    int      started   = bench.trigger(kind);
    if (offset) *offset = started;
    std::string what = std::string("restore on a ") + trigger_name(kind);
    if (!check.expect(started > 0, (what + " did not start").c_str())) return;
    check.expect(bench.run_to_resume(), (what + " did not resume").c_str());
    check.eq((what + ": RB_STATUS count").c_str(), bench.dut().rb_count_o, static_cast<uint16_t>(count + 1));
    check.eq((what + ": resumes").c_str(), bench.resumes - resumes, 1);
    check.eq((what + ": core resets").c_str(), bench.core_resets - resets, 1);
    check.eq((what + ": core reset length").c_str(), bench.last_reset_length, kResetCycles);
    check.eq((what + ": escalations").c_str(), bench.escalations - escalated, 0);
    check.expect(!bench.dut().halt_req_o, (what + ": halt request still high after resume").c_str());
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Every trigger starts a restore while CTRL bit 0 is set, and a field with
// no majority starts it at the same offset as a disagreement.
KSL_TEST(restore_trigger_nomaj, 40000) {
    RestoreBench bench(context, check, seed);
    bench.reset();
    Rng& rng = bench.rng();
    const Trigger kinds[] = {Trigger::Disagree, Trigger::NoMajority, Trigger::Both, Trigger::Reaction,
                             Trigger::Software};
    int offsets[5] = {-1, -1, -1, -1, -1};
    for (unsigned round = 0; round < 40; round++) {
        unsigned pick = round < 5 ? round : rng.below(5);
        int      offset = -1;
        complete_restore(bench, check, kinds[pick], &offset);
        if (offsets[pick] < 0) offsets[pick] = offset;
        else check.eq("halt request offset of one trigger kind", offset, offsets[pick]);
        bench.run(rng.range(1, 20));
    }
    check.eq("halt request offset, no majority against disagreement", offsets[1], offsets[0]);
    check.eq("halt request offset, both against disagreement", offsets[2], offsets[0]);
}

// With CTRL bit 0 clear a field with no majority escalates with cause 6 and
// the restore count, and the cores stay held in reset. A disagreement, a
// reaction and a software request are ignored.
KSL_TEST(restore_nomaj_disabled, 40000) {
    RestoreBench bench(context, check, seed);
    Rng& rng = bench.rng();
    for (unsigned earlier = 0; earlier <= 2; earlier++) {
        bench.rb_enable = true;
        bench.reset();
        for (unsigned n = 0; n < earlier; n++) {
            complete_restore(bench, check, rng.pct(50) ? Trigger::Disagree : Trigger::NoMajority, nullptr);
            bench.run(rng.range(1, 10));
        }
        bench.rb_enable = false;
        bench.run(rng.range(1, 5));

        for (Trigger kind : {Trigger::Disagree, Trigger::Reaction, Trigger::Software}) {
            bench.trigger(kind, 1);
            bench.run(20);
            std::string what = std::string(trigger_name(kind)) + " with CTRL bit 0 clear";
            check.expect(!bench.dut().busy_o && !bench.dut().halt_req_o, (what + " started a restore").c_str());
            check.eq((what + ": escalations").c_str(), bench.escalations, 0);
        }
        check.eq("RB_STATUS count before the escalation", bench.dut().rb_count_o, earlier);

        // a lone copy in the same frame does not change the cause
        uint64_t resumes = bench.resumes;
        bench.trigger(earlier == 1 ? Trigger::Both : Trigger::NoMajority, 1);
        bench.run(2);
        check.eq("source 1 pulses after no majority with CTRL bit 0 clear", bench.escalations, 1);
        check.eq("source 1 information word", bench.last_escalation_info, (earlier << 16) | kCauseNoMajority);

        // held in reset and halted until rst_n, whatever comes after
        bool held = true;
        for (unsigned i = 0; i < 300; i++) {
            if (rng.pct(5)) bench.nomaj = true;
            if (rng.pct(5)) bench.dis = true;
            if (i == 150) bench.rb_enable = true;
            bench.step();
            held = held && bench.dut().core_rst_o && bench.dut().halt_req_o && bench.dut().freeze_o;
        }
        check.expect(held, "cores not held in reset and halted after the escalation");
        check.eq("resumes after the escalation", bench.resumes - resumes, 0);
        check.eq("source 1 pulses after the escalation", bench.escalations, 1);
        check.eq("RB_STATUS count after the escalation", bench.dut().rb_count_o, earlier);
    }
}

// A field with no majority, a disagreement, a reaction or a software request
// during a restore starts no new one, also once CTRL bit 0 is cleared.
KSL_TEST(restore_nomaj_running, 100000) {
    RestoreBench bench(context, check, seed);
    bench.reset();
    Rng& rng = bench.rng();
    for (unsigned round = 0; round < 60; round++) {
        bench.rb_enable = true;
        uint16_t count   = bench.dut().rb_count_o;
        uint64_t resets  = bench.core_resets;
        uint64_t resumes = bench.resumes;
        bool     clear   = rng.pct(40);
        unsigned percent = rng.range(10, 60);
        check.expect(bench.trigger(Trigger::Disagree) > 0, "disagreement did not start a restore");

        unsigned cycles = 0;
        while (bench.resumes == resumes && cycles < 600) {
            if (rng.pct(percent)) bench.nomaj = true;
            if (rng.pct(percent / 3)) bench.dis = true;
            if (rng.pct(percent / 3)) bench.react = true;
            if (rng.pct(percent / 3)) bench.sw = true;
            if (clear && rng.pct(10)) bench.rb_enable = false;
            bench.step();
            cycles++;
        }
        check.eq("resumes of one restore", bench.resumes - resumes, 1);
        check.eq("RB_STATUS count of one restore", bench.dut().rb_count_o, static_cast<uint16_t>(count + 1));
        check.eq("core resets of one restore", bench.core_resets - resets, 1);
        check.eq("escalations", bench.escalations, 0);
        bench.rb_enable = true;
        bench.run(rng.range(1, 10));
    }
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
