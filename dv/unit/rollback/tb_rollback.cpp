// =============================================================================
// tb_rollback.cpp : rollback sequencer testbench with environment model
// =============================================================================
#include "Vksl_rollback.h"
#include "ksl_unit.h"

#include <deque>

static const unsigned kRsGpr = 0, kRsCsr = 1, kRsPc = 2;

struct StreamItem {
    unsigned kind, addr;
    uint32_t data;
    bool     last;
};

// -----------------------------------------------------------------------------
// Bench: cores, shadow stream and drain around the sequencer, plus checks
// -----------------------------------------------------------------------------
class RollbackBench {
public:
    RollbackBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_rollback(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~RollbackBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    Vksl_rollback& dut() { return *dut_; }

    // configuration and environment knobs
    bool     split = false;
    bool     rb_enable = true;
    uint32_t rb_window = 0x100000;
    unsigned drain_tmo = 0x100, halt_tmo = 0x40, restore_tmo = 0x80;
    unsigned ack_delay_min = 2, ack_delay_max = 6;
    bool     acks_withheld = false;
    unsigned drain_min = 0, drain_max = 60;
    bool     drain_never = false;
    unsigned stream_delay = 2;
    bool     ue_in_stream = false;
    unsigned stream_cut = 0;         // items missing from the end of every stream
    int      ack_drop_after = -1;    // cycles after the restore start at which a core drops its ack
    unsigned ack_drop_core = 1;

    // pulses for the next cycle
    bool mm = false, react = false, sw = false, departure = false;

    // observations
    uint64_t resumes = 0, escalations = 0, halt_timeouts = 0, drain_timeouts = 0, starts_seen = 0;
    uint64_t restore_timeouts = 0;
    int64_t  last_restore_start = -1, last_escalation = -1;
    unsigned last_escalate_cause = 0;
    int64_t  last_trigger = -1;

    void reset(unsigned cycles = 3) {
        in_reset_ = true;
        for (unsigned i = 0; i < cycles; i++) step();
        in_reset_ = false;
        expected_count_ = 0;
        starts_.clear();
        state_busy_ = false;
        escalated_ = false;
        stream_.clear();
        rst_history_.assign(4, false);
        resume_history_.assign(4, false);
        ack0_ = ack1_ = false;
        ack0_at_ = ack1_at_ = -1;
        drain_done_ = true;
        reset_cycles_ = 0;
        expected_escalation_ = false;
        trigger_cycle_ = -1;
        pending_forward_ = false;
        stream_start_ = -1;
        halt_wait_start_ = -1;
        check_duration_ = false;
        prev_busy_ = prev_rst_ = false;
        orphan_ = false;
        timeout_pending_ = false;
        restore_active_ = false;
        restore_timeout_at_ = -1;
        ack_dropped_ = false;
        acks_prev_ = false;
        acks_back_ = -1;
    }

    void idle(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step();
    }

    // Run until the sequencer is idle again (or escalated), within a bound.
    void run_until_idle(unsigned limit = 2000) {
        for (unsigned i = 0; i < limit; i++) {
            step();
            if (!dut_->busy_o && !mm && !react && !sw) break;
            if (escalated_) break;
        }
        // the resume cycle itself shows busy low
        step();
        step();
    }

    bool busy() const { return dut_->busy_o; }
    bool escalated() const { return escalated_; }
    uint64_t now() const { return check_.cycle; }

    void step();

private:
    void drive();
    void check_and_update();

    Checker&                       check_;
    Rng                            rng_;
    std::unique_ptr<Vksl_rollback> dut_;
    bool in_reset_ = false;

    // environment state
    std::deque<bool> rst_history_ = std::deque<bool>(4, false);
    std::deque<bool> resume_history_ = std::deque<bool>(4, false);
    bool    ack0_ = false, ack1_ = false;
    int64_t ack0_at_ = -1, ack1_at_ = -1;
    bool    drain_done_ = true;
    int64_t drain_at_ = -1;
    std::deque<StreamItem> stream_;
    int64_t stream_start_ = -1;
    bool    stream_item_valid_ = false;
    StreamItem stream_item_{};
    bool    stream_ue_ = false;

    // checker state
    bool     prev_busy_ = false, prev_rst_ = false;
    bool     state_busy_ = false, escalated_ = false;
    unsigned reset_cycles_ = 0;
    unsigned expected_count_ = 0;
    std::deque<int64_t> starts_;
    int64_t  trigger_cycle_ = -1;
    int64_t  pc_write_ = -1, drain_rise_ = -1;
    bool     pending_forward_ = false;
    StreamItem forward_item_{};
    bool     acks_seen_since_reset_ = false;
    int64_t  restore_started_ = -1;
    bool     last_mm_ = false;
    int64_t  halt_wait_start_ = -1;
    int64_t  last_duration_expected_ = 0;
    bool     check_duration_ = false;
    bool     expected_escalation_ = false;
    bool     orphan_ = false;
    bool     timeout_pending_ = false;
    bool     restore_active_ = false;
    int64_t  restore_timeout_at_ = -1;
    bool     ack_dropped_ = false;
    bool     acks_prev_ = false;
    int64_t  acks_back_ = -1;
};

void RollbackBench::drive() {
    Vksl_rollback& d = *dut_;
    d.rst_n = !in_reset_;
    d.split_i = split;
    d.mm_valid_i = mm;
    d.react_rollback_i = react;
    d.sw_rollback_i = sw;
    d.rb_enable_i = rb_enable;
    d.rb_window_i = rb_window;
    d.drain_tmo_i = drain_tmo;
    d.halt_tmo_i = halt_tmo;
    d.restore_tmo_i = restore_tmo;
    d.halt_ack0_i = ack0_;
    d.halt_ack1_i = ack1_;
    d.drain_done_i = drain_done_;
    d.departure_i = departure;

    // shadow stream, one item per cycle after a start
    stream_item_valid_ = false;
    stream_ue_ = false;
    if (stream_start_ >= 0 && (int64_t)now() >= stream_start_ && !stream_.empty()) {
        stream_item_ = stream_.front();
        stream_.pop_front();
        stream_item_valid_ = true;
        if (ue_in_stream && stream_item_.kind == kRsGpr && stream_item_.addr == 7) stream_ue_ = true;
        if (stream_.empty()) stream_start_ = -1;
    }
    d.rs_valid_i = stream_item_valid_;
    d.rs_kind_i = stream_item_valid_ ? stream_item_.kind : rng_.below(4);
    d.rs_addr_i = stream_item_valid_ ? stream_item_.addr : rng_.below(4096);
    d.rs_data_i = stream_item_valid_ ? stream_item_.data : rng_.u32();
    d.rs_last_i = stream_item_valid_ && stream_item_.last;
    d.rs_ue_i = stream_ue_;
}

void RollbackBench::step() {
    drive();
    dut_->eval();
    if (!in_reset_) check_and_update();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    check_.tick();
    mm = react = sw = departure = false;
}

void RollbackBench::check_and_update() {
    Vksl_rollback& d = *dut_;
    int64_t t = static_cast<int64_t>(now());

    if (getenv("KSL_TRACE"))
        printf("%lld mm%d rs%d sw%d | busy%d rst%d cflush%d start%d rsv%d last%d fwd%d%d%d resume%d ack%d%d dd%d esc%d htmo%d cnt%u dur%u\n",
               (long long)t, mm, react, sw, d.busy_o, d.core_rst_o, d.cmp_flush_o, d.rs_start_o, stream_item_valid_,
               stream_item_valid_ && stream_item_.last, d.reg_we_o, d.csr_we_o, d.pc_we_o, d.resume_o, ack0_, ack1_,
               drain_done_, d.src_escalate_o, d.src_halt_tmo_o, d.rb_count_o, d.rb_last_dur_o);

    // output coherence
    check_.eq("halt_req_o follows freeze_o", d.halt_req_o, d.freeze_o);
    check_.eq("busy_o follows freeze_o", d.busy_o, d.freeze_o);
    check_.eq("commit_enable_o is the inverse of freeze_o", d.commit_enable_o, !d.freeze_o);
    check_.eq("core_flush_o follows core_rst_o", d.core_flush_o, d.core_rst_o);
    // the compare flush starts with the trigger itself
    if (d.core_rst_o) check_.expect(d.cmp_flush_o, "cmp_flush_o while the cores are in reset");
    // a halt time-out restarts like a trigger, and its source pulse follows in the next cycle
    bool timeout_restart = d.cmp_flush_o && !d.core_rst_o && !mm && !react && !sw && state_busy_ &&
                           halt_wait_start_ >= 0 && t - halt_wait_start_ + 1 >= (int64_t)halt_tmo;
    if (d.cmp_flush_o)
        check_.expect(d.core_rst_o || mm || react || sw || timeout_restart, "cmp_flush_o only with a trigger or the reset step");
    if (timeout_pending_) check_.expect(d.src_halt_tmo_o, "halt time-out source follows its restart");
    else check_.expect(!d.src_halt_tmo_o, "halt time-out source only after a time-out");
    timeout_pending_ = timeout_restart;
    if (d.core_rst_o) check_.expect(d.freeze_o, "core reset only while frozen");

    // a trigger from idle freezes in the next cycle; nothing else freezes
    bool rose = d.busy_o && !prev_busy_;
    if (rose) {
        check_.expect(trigger_cycle_ == t - 1 || escalated_ || expected_escalation_ || d.src_escalate_o,
                      "freeze rises the cycle after a trigger");
    }
    if (escalated_) check_.expect(d.freeze_o, "escalated state stays frozen");

    // reset step of exactly four cycles
    if (d.core_rst_o) reset_cycles_++;
    if (!d.core_rst_o && prev_rst_) {
        if (!escalated_ && !expected_escalation_) check_.eq("core reset lasts four cycles", reset_cycles_, 4);
        reset_cycles_ = 0;
        acks_seen_since_reset_ = false;
        halt_wait_start_ = t;
    }

    // restore start only after both acknowledges, two cycles into the halt wait
    if (d.rs_start_o) {
        check_.expect(d.freeze_o && !d.core_rst_o, "restore starts while held and out of reset");
        check_.expect(ack0_ && ack1_, "restore starts with both acknowledges");
        check_.expect(halt_wait_start_ >= 0 && t >= halt_wait_start_ + 2, "restore starts two cycles into the halt wait");
        check_.expect(stream_.empty() && stream_start_ < 0, "a new restore waits for an orphaned stream to end");
        orphan_ = false;
        stream_.clear();
        for (unsigned r = 1; r < 32; r++) stream_.push_back({kRsGpr, r, rng_.u32(), false});
        static const unsigned csrs[9] = {0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x7C0, 0x7C1};
        for (unsigned c : csrs) stream_.push_back({kRsCsr, c, rng_.u32(), false});
        stream_.push_back({kRsPc, 0, rng_.u32(), true});
        for (unsigned k = 0; k < stream_cut && !stream_.empty(); k++) stream_.pop_back();
        stream_start_ = stream_.empty() ? -1 : t + 1 + stream_delay;
        restore_started_ = t;
        last_restore_start = t;
        restore_active_ = true;
        pc_write_ = -1;
    }

    // each stream item reaches the restore port in the next cycle
    if (pending_forward_ && (expected_escalation_ || d.src_escalate_o)) {
        // an escalation may cut the forwarding short
    } else if (pending_forward_) {
        const StreamItem& it = forward_item_;
        check_.eq("reg_we_o", d.reg_we_o, it.kind == kRsGpr);
        check_.eq("csr_we_o", d.csr_we_o, it.kind == kRsCsr);
        check_.eq("pc_we_o", d.pc_we_o, it.kind == kRsPc);
        if (it.kind == kRsGpr) {
            check_.eq("reg_addr_o", d.reg_addr_o, it.addr);
            check_.eq("reg_data_o", d.reg_data_o, it.data);
        } else if (it.kind == kRsCsr) {
            check_.eq("csr_addr_o", d.csr_addr_o, it.addr);
            check_.eq("csr_data_o", d.csr_data_o, it.data);
        } else {
            check_.eq("pc_o", d.pc_o, it.data);
            pc_write_ = t;
        }
    } else {
        check_.expect(!d.reg_we_o && !d.csr_we_o && !d.pc_we_o, "no restore write without a stream item");
    }
    pending_forward_ = stream_item_valid_ && state_busy_ && !escalated_ && !orphan_;
    forward_item_ = stream_item_;

    // resume: after the pc write and the drain, one cycle
    if (d.resume_o) {
        resumes++;
        check_.expect(!escalated_, "no resume once escalated");
        check_.expect(pc_write_ >= 0 && t >= pc_write_ + 1, "resume after the pc write");
        check_.expect(drain_done_ && drain_rise_ >= 0 && t >= drain_rise_ + 1, "resume after the drain");
        int64_t latest = std::max(pc_write_ + 1, drain_rise_ + 2);
        check_.expect(acks_prev_, "resume only with both halt acknowledges still high");
        check_.expect(restore_active_ && t - restore_started_ <= (int64_t)restore_tmo,
                      "resume within the restore time-out");
        latest = std::max(latest, acks_back_ + 1);
        check_.expect(t <= latest, "resume within two cycles of its last condition");
        restore_active_ = false;
        last_duration_expected_ = t - trigger_cycle_;
        check_duration_ = true;
        state_busy_ = false;
        pc_write_ = -1;
    } else if (check_duration_) {
        check_.eq("rb_last_dur_o", d.rb_last_dur_o, last_duration_expected_);
        check_duration_ = false;
    }

    // escalation
    if (d.src_escalate_o) {
        escalations++;
        last_escalate_cause = d.src_escalate_info_o & 0xF;
        check_.expect(!escalated_, "one escalation pulse");
        escalated_ = true;
        check_.expect(expected_escalation_, "escalation with a cause");
        last_escalation = t;
        restore_active_ = false;
    }

    // restore time-out: the source and the escalation follow the cycle in
    // which the restore step reaches RESTORE_TMO cycles without a resume
    check_.eq("src_restore_tmo_o", d.src_restore_tmo_o, restore_timeout_at_ >= 0 && t == restore_timeout_at_ + 1);
    if (d.src_restore_tmo_o) {
        restore_timeouts++;
        check_.expect(d.src_escalate_o, "restore time-out escalates in the same cycle");
    }
    bool restore_timeout = restore_active_ && !escalated_ && t - restore_started_ == (int64_t)restore_tmo;
    if (restore_timeout) {
        restore_timeout_at_ = t;
        expected_escalation_ = true;
        restore_active_ = false;
    }
    if (d.src_halt_tmo_o) halt_timeouts++;
    if (d.src_drain_tmo_o) {
        drain_timeouts++;
        check_.expect(d.src_escalate_o, "drain time-out escalates in the same cycle");
    }

    // rollback count
    check_.eq("rb_count_o", d.rb_count_o, expected_count_);

    // ----- environment and reference of starts for the next cycle -----
    bool idle_now = !state_busy_ && !escalated_;
    bool trigger = (mm || react || sw) && rb_enable && idle_now && !split;
    bool in_reset_step = d.core_rst_o || (trigger_cycle_ == t);
    bool restart = mm && state_busy_ && !escalated_ && !in_reset_step && !d.resume_o && !restore_timeout && !split;
    bool halt_timeout = timeout_restart;
    if (trigger || restart || halt_timeout) {
        if (trigger) trigger_cycle_ = t;
        // a restart orphans the stream in flight; its items are dropped
        if (restart || halt_timeout) {
            if (!stream_.empty() || stream_start_ >= 0 || stream_item_valid_) orphan_ = true;
            pending_forward_ = false;
            restore_active_ = false;
        }
        state_busy_ = true;
        expected_count_ = std::min(expected_count_ + 1, 0xFFFFu);
        starts_.push_back(t);
        starts_seen++;
        if (starts_.size() >= 3 && rb_window >= 2 && t - starts_[starts_.size() - 3] < (int64_t)rb_window)
            expected_escalation_ = true;
        if (!drain_never) {
            drain_done_ = false;
            drain_at_ = t + 1 + rng_.range(drain_min, drain_max);
        }
        if (drain_never) drain_done_ = false;
    }
    if ((departure || stream_ue_) && !split) expected_escalation_ = true;
    // with rollback disabled a mismatch event in idle escalates (cause 6)
    if (mm && !rb_enable && idle_now && !split) expected_escalation_ = true;
    if (state_busy_ && !drain_done_ && !drain_never && drain_at_ >= 0 && t >= drain_at_) {
        drain_done_ = true;
        drain_rise_ = t + 1;
    }
    if (state_busy_ && trigger_cycle_ >= 0 && (int64_t)drain_tmo + trigger_cycle_ < t && !drain_done_)
        expected_escalation_ = true;

    // cores: acknowledge a few cycles after leaving reset with halt request held
    rst_history_.push_back(d.core_rst_o);
    rst_history_.pop_front();
    resume_history_.push_back(d.resume_o);
    resume_history_.pop_front();
    bool core0_rst = d.core_rst_o, core1_rst = rst_history_[1];
    if (core0_rst) {
        ack0_ = false;
        ack0_at_ = t + 1 + rng_.range(ack_delay_min, ack_delay_max);
    }
    if (core1_rst) {
        ack1_ = false;
        ack1_at_ = t + 1 + rng_.range(ack_delay_min, ack_delay_max);
    }
    if (!acks_withheld && d.halt_req_o && ack0_at_ >= 0 && t + 1 >= ack0_at_) ack0_ = true;
    if (!acks_withheld && d.halt_req_o && ack1_at_ >= 0 && t + 1 >= ack1_at_) ack1_ = true;
    // a core that breaks the contract drops its acknowledge during the restore
    if (ack_drop_after >= 0 && restore_active_ && t + 1 == restore_started_ + ack_drop_after) ack_dropped_ = true;
    if (ack_dropped_) {
        if (ack_drop_core == 0) ack0_ = false;
        else ack1_ = false;
    }
    if (d.resume_o) {
        ack0_ = false;
        ack0_at_ = -1;
    }
    if (resume_history_[1]) {
        ack1_ = false;
        ack1_at_ = -1;
    }

    bool acks_now = d.halt_ack0_i && d.halt_ack1_i;
    if (acks_now && !acks_prev_) acks_back_ = t;
    acks_prev_ = acks_now;
    prev_busy_ = d.busy_o;
    prev_rst_ = d.core_rst_o;
    last_mm_ = mm;
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(rollback_sequence, 200000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.rb_window = 0;
    bench.reset();
    bench.idle(5);

    // each trigger, one rollback at a time, with short and long drains
    for (unsigned n = 0; n < 60; n++) {
        unsigned kind = n % 3;
        bench.drain_max = n % 2 ? 5 : 120;
        bench.drain_tmo = 0x200;
        if (kind == 0) bench.mm = true;
        else if (kind == 1) bench.react = true;
        else bench.sw = true;
        uint64_t resumes = bench.resumes;
        bench.run_until_idle();
        check.eq("one resume per rollback", bench.resumes - resumes, 1);
        bench.idle(rng.range(1, 20));
    }

    // disabled: collector and software requests are ignored
    bench.rb_enable = false;
    for (unsigned n = 0; n < 20; n++) {
        bench.react = rng.pct(50);
        bench.sw = true;
        bench.idle(3);
        check.eq("no rollback while disabled", bench.busy(), 0);
    }
    bench.rb_enable = true;

    // reset in mid-sequence, then a trigger in the first cycle after it
    for (unsigned n = 0; n < 10; n++) {
        bench.mm = true;
        bench.idle(rng.range(2, 40));
        bench.reset(2);
        bench.mm = true;
        bench.run_until_idle();
        bench.idle(3);
    }
}

KSL_TEST(rollback_restart, 200000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.rb_window = 0;
    bench.reset();
    bench.idle(5);

    // a second mismatch at every distance from the first
    for (unsigned distance = 1; distance < 70; distance++) {
        bench.mm = true;
        bench.idle(distance);
        bench.mm = true;
        bench.run_until_idle();
        bench.idle(5);
        check.eq("no escalation for two events", bench.escalated(), 0);
    }

    // collector and software requests never restart a running rollback
    for (unsigned n = 0; n < 40; n++) {
        bench.mm = true;
        bench.idle(rng.range(1, 50));
        if (rng.pct(50)) bench.react = true;
        else bench.sw = true;
        bench.run_until_idle();
        bench.idle(5);
    }

    // halt time-out restarts and counts
    bench.halt_tmo = 20;
    bench.acks_withheld = true;
    bench.rb_window = 0;
    bench.mm = true;
    bench.idle(70);
    check.expect(bench.halt_timeouts >= 2, "halt time-out raised and restarts");
    bench.acks_withheld = false;
    bench.run_until_idle();
    check.eq("no escalation with a window of 0", bench.escalated(), 0);
}

KSL_TEST(rollback_escalation, 200000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();

    // departure in idle and while running
    for (unsigned n = 0; n < 4; n++) {
        bench.reset();
        bench.idle(3);
        if (n % 2) {
            bench.mm = true;
            bench.idle(rng.range(1, 30));
        }
        bench.departure = true;
        bench.idle(20);
        check.eq("departure escalates", bench.escalated(), 1);
        check.eq("departure cause", bench.last_escalate_cause, 4);
    }

    // a trigger in the first cycle after reset, with a window, is one start only
    for (unsigned n = 0; n < 4; n++) {
        bench.rb_window = n < 2 ? 0x100000 : 2 + rng.below(8);
        bench.reset(1 + n);
        bench.mm = true;
        bench.run_until_idle();
        bench.idle(5);
        check.eq("first trigger after reset does not escalate", bench.escalated(), 0);
    }
    bench.rb_window = 0x100000;

    // uncorrectable word in the restore stream
    bench.reset();
    bench.ue_in_stream = true;
    bench.mm = true;
    bench.run_until_idle();
    bench.idle(10);
    check.eq("restore error escalates", bench.escalated(), 1);
    check.eq("restore error cause", bench.last_escalate_cause, 2);
    bench.ue_in_stream = false;

    // drain time-out
    bench.reset();
    bench.drain_never = true;
    bench.drain_tmo = 90;
    bench.mm = true;
    bench.idle(200);
    check.eq("drain time-out escalates", bench.escalated(), 1);
    check.eq("drain time-out cause", bench.last_escalate_cause, 3);
    check.eq("drain time-out source", bench.drain_timeouts, 1);
    bench.drain_never = false;

    // three rollbacks within the window, and just outside it
    for (unsigned n = 0; n < 6; n++) {
        bench.reset();
        bench.drain_max = 5;
        bench.rb_window = 300;
        bench.idle(3);
        int64_t first = -1;
        for (unsigned k = 0; k < 3; k++) {
            bench.mm = true;
            if (first < 0) first = static_cast<int64_t>(bench.now());
            bench.run_until_idle();
            if (k == 1) {
                // space the third start around the window edge
                int64_t target = first + (n % 2 ? 300 + 5 : 300 - 80);
                while ((int64_t)bench.now() < target) bench.idle(1);
            }
        }
        bench.idle(10);
        check.eq("third rollback in the window escalates", bench.escalated(), n % 2 ? 0 : 1);
        if (n % 2 == 0) check.eq("window cause", bench.last_escalate_cause, 1);
    }
}

KSL_TEST(rollback_restore_timeout, 200000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.rb_window = 0;

    // a restore stream that never ends, the pc missing or nothing at all
    const unsigned cuts[] = {1, 2, 41, 1, 17};
    for (unsigned cut : cuts) {
        bench.reset();
        bench.stream_cut = cut;
        bench.restore_tmo = 60 + rng.below(100);
        bench.idle(3);
        uint64_t timeouts = bench.restore_timeouts, resumes = bench.resumes;
        bench.mm = true;
        bench.idle(bench.restore_tmo + 60);
        check.eq("unfinished restore escalates", bench.escalated(), 1);
        check.eq("unfinished restore cause", bench.last_escalate_cause, 5);
        check.eq("restore time-out source", bench.restore_timeouts - timeouts, 1);
        check.eq("escalation RESTORE_TMO + 1 cycles into the restore",
                 bench.last_escalation - bench.last_restore_start, bench.restore_tmo + 1);
        check.eq("no resume", bench.resumes - resumes, 0);
        bench.idle(20);
        check.eq("escalated state held", bench.busy(), 1);
    }
    bench.stream_cut = 0;

    // a core drops its halt acknowledge during the restore or the drain wait
    for (unsigned n = 0; n < 12; n++) {
        bench.reset();
        bench.restore_tmo = 0x80;
        bench.drain_max = n % 3 == 0 ? 110 : 5;
        bench.ack_drop_core = n % 2;
        bench.ack_drop_after = 1 + rng.below(44);
        bench.idle(3);
        uint64_t timeouts = bench.restore_timeouts, resumes = bench.resumes;
        bench.mm = true;
        bench.idle(bench.restore_tmo + 80);
        check.eq("dropped acknowledge escalates", bench.escalated(), 1);
        check.eq("dropped acknowledge cause", bench.last_escalate_cause, 5);
        check.eq("dropped acknowledge source", bench.restore_timeouts - timeouts, 1);
        check.eq("escalation RESTORE_TMO + 1 cycles into the restore",
                 bench.last_escalation - bench.last_restore_start, bench.restore_tmo + 1);
        check.eq("no resume after a dropped acknowledge", bench.resumes - resumes, 0);
    }
    bench.ack_drop_after = -1;

    // time-outs around the length of a normal restore, both outcomes
    bench.drain_max = 0;
    uint64_t resumed = 0, timed_out = 0;
    for (unsigned tmo = 38; tmo < 56; tmo++) {
        bench.reset();
        bench.restore_tmo = tmo;
        bench.idle(3);
        uint64_t timeouts = bench.restore_timeouts, resumes = bench.resumes;
        bench.mm = true;
        bench.idle(tmo + 40);
        resumed += bench.resumes - resumes;
        timed_out += bench.restore_timeouts - timeouts;
        check.eq("either resume or time-out", bench.resumes - resumes + bench.restore_timeouts - timeouts, 1);
    }
    check.expect(resumed > 0 && timed_out > 0, "both outcomes seen around the restore length");

    // a restart during the restore starts a fresh time-out
    bench.reset();
    bench.restore_tmo = 70;
    bench.drain_max = 5;
    bench.idle(3);
    uint64_t resumes = bench.resumes;
    bench.mm = true;
    bench.idle(40);
    bench.mm = true;
    bench.run_until_idle();
    check.eq("restart inside the time-out resumes", bench.resumes - resumes, 1);
    check.eq("restart inside the time-out does not escalate", bench.escalated(), 0);
}

// Split mode: no trigger starts the sequencer and nothing escalates
KSL_TEST(rollback_split, 100000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Vksl_rollback& d = bench.dut();
    bench.rb_window = 4;
    bench.halt_tmo = 8;

    for (unsigned round = 0; round < 4; round++) {
        bench.split = true;
        bench.reset(1 + round);
        uint64_t quiet_cycles = 0;
        for (unsigned n = 0; n < 3000; n++) {
            bench.mm = rng.pct(20);
            bench.react = rng.pct(10);
            bench.sw = rng.pct(10);
            bench.departure = rng.pct(2);
            bench.rb_enable = !rng.pct(5);
            bench.step();
            bool quiet = !d.busy_o && !d.freeze_o && !d.halt_req_o && !d.core_rst_o && !d.core_flush_o &&
                         !d.cmp_flush_o && d.commit_enable_o && !d.rs_start_o && !d.reg_we_o && !d.csr_we_o &&
                         !d.pc_we_o && !d.resume_o && !d.src_escalate_o && !d.src_drain_tmo_o &&
                         !d.src_halt_tmo_o && !d.src_restore_tmo_o && d.rb_count_o == 0;
            quiet_cycles += quiet;
        }
        check.eq("sequencer idle in every cycle of split mode", quiet_cycles, 3000);
        check.eq("no restore started", bench.last_restore_start, -1);
    }
    check.eq("no escalation in split mode", bench.escalations, 0);
    check.eq("no resume in split mode", bench.resumes, 0);

    // after a reset into lock mode the same triggers start rollbacks again
    bench.split = false;
    bench.rb_enable = true;
    bench.rb_window = 0;
    bench.halt_tmo = 0x40;
    bench.reset();
    bench.idle(3);
    bench.mm = true;
    bench.run_until_idle();
    check.eq("lock mode after split mode rolls back", bench.resumes, 1);
}

// Rollback disabled: a collector or software request is ignored, and a
// mismatch event in idle escalates with cause 6 and the rollback count. The
// cores are then held, frozen and out of reset until rst_n.
KSL_TEST(rollback_disabled_mismatch, 200000) {
    RollbackBench bench(context, check, seed);
    Rng& rng = bench.rng();
    Vksl_rollback& d = bench.dut();
    bench.rb_window = 0;
    bench.reset();

    for (unsigned round = 0; round < 24; round++) {
        bench.rb_enable = true;
        bench.reset(1 + round % 3);
        bench.idle(rng.range(1, 6));

        // earlier rollbacks, so that the count field is not 0
        unsigned rollbacks = round % 4;
        for (unsigned k = 0; k < rollbacks; k++) {
            bench.mm = true;
            bench.run_until_idle();
            bench.idle(rng.range(1, 10));
        }
        check.eq("rollbacks before the test", d.rb_count_o, rollbacks);

        bench.rb_enable = false;
        for (unsigned n = 0; n < 10; n++) {
            bench.react = rng.pct(60);
            bench.sw = !bench.react || rng.pct(50);
            bench.idle(rng.range(1, 4));
            check.eq("request ignored while disabled", d.busy_o, 0);
        }
        check.eq("no escalation from requests", bench.escalations, 0);

        // the mismatch, alone or with a request in the same cycle
        bench.mm = true;
        bench.react = round % 3 == 1;
        bench.sw = round % 3 == 2;
        bench.step();
        check.eq("escalation pulse in the next cycle", d.src_escalate_o, 1);
        check.eq("cause 6", d.src_escalate_info_o & 0xFu, 6);
        check.eq("bits [15:4] clear", (d.src_escalate_info_o >> 4) & 0xFFFu, 0);
        check.eq("rollback count in bits [31:16]", d.src_escalate_info_o >> 16, rollbacks);
        check.eq("rollback not counted", d.rb_count_o, rollbacks);

        // held until reset, whatever arrives and even with rollback enabled
        uint64_t pulses = 0, bad = 0;
        for (unsigned n = 0; n < 400; n++) {
            bench.mm = rng.pct(10);
            bench.react = rng.pct(10);
            bench.sw = rng.pct(10);
            if (n == 200) bench.rb_enable = true;
            bool held = d.busy_o && d.freeze_o && d.halt_req_o && !d.commit_enable_o;
            bool quiet = !d.core_rst_o && !d.core_flush_o && !d.rs_start_o && !d.resume_o && !d.reg_we_o &&
                         !d.csr_we_o && !d.pc_we_o;
            if (!held || !quiet) bad++;
            if (n > 0 && d.src_escalate_o) pulses++;
            bench.step();
        }
        check.eq("held in every cycle after the escalation", bad, 0);
        check.eq("no second escalation pulse", pulses, 0);
        check.eq("count unchanged while escalated", d.rb_count_o, rollbacks);
        bench.escalations = 0;
    }

    // a departure in the same cycle reports the lower cause
    bench.rb_enable = false;
    bench.reset();
    bench.idle(3);
    bench.mm = true;
    bench.departure = true;
    bench.step();
    check.eq("departure and mismatch escalate once", d.src_escalate_o, 1);
    check.eq("lowest cause reported", d.src_escalate_info_o & 0xFu, 4);

    // split mode never escalates on a mismatch
    bench.split = true;
    bench.reset();
    for (unsigned n = 0; n < 500; n++) {
        bench.mm = rng.pct(30);
        bench.step();
        check.eq("split mode stays idle", d.busy_o, 0);
    }
    check.eq("no escalation in split mode", d.src_escalate_o, 0);
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
