// =============================================================================
// tb_log.cpp : I/O log testbench with reference model
// =============================================================================
#include "Vksl_io_log.h"
#include "ksl_unit.h"

#include <algorithm>
#include <deque>
#include <vector>

// KSL_LOG_DEPTH, the depth of the log
static const unsigned kDepth = 5;

// Sequence numbers wrap at 256 and compare within a window of 128.
static bool seq_older(unsigned a, unsigned b) {
    unsigned distance = (b - a) & 0xFF;
    return distance != 0 && distance < 128;
}

// -----------------------------------------------------------------------------
// Log records
// -----------------------------------------------------------------------------
struct Record {
    unsigned seq  = 0;
    bool     write = false;
    uint32_t addr = 0;
    unsigned size = 0;
    unsigned strb = 0;
    uint32_t data = 0;
    unsigned id   = 0;
    // filled in by the model
    unsigned index = 0;
    bool     done  = false;
    uint32_t rdata = 0;
    unsigned rresp = 0;
};

struct Request {
    bool     valid = false;
    unsigned seq   = 0;
    bool     write = false;
    uint32_t addr  = 0;
    unsigned size  = 0;
    unsigned strb  = 0;
    uint32_t data  = 0;
};

struct LogInput {
    bool     rst_n = true;
    bool     push  = false;
    Record   record;
    bool     resp  = false;
    unsigned resp_index = 0;
    uint32_t resp_data  = 0;
    unsigned resp_resp  = 0;
    unsigned commit_count = 0;
    bool     arm  = false;
    Request  rq;
    bool     take = false;
};

// -----------------------------------------------------------------------------
// Bench with reference model
// -----------------------------------------------------------------------------
class LogBench {
public:
    LogBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), context_(context), rng_(seed), dut_(new Vksl_io_log(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~LogBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    const std::deque<Record>& entries() const { return entries_; }
    bool replay_active() const { return replay_pos_ < replay_end_; }
    const Record* replay_entry() const {
        return replay_active() ? &entries_[replay_pos_] : nullptr;
    }
    unsigned commit_count = 0;
    unsigned next_seq     = 0;
    uint64_t departures   = 0;
    bool     check_first_cycle = false;   // ready in the first cycle after reset
    bool     last_ready   = true;
    // A push request on a full log is outside the core contract, so the
    // checker's depth bound must fire in that cycle.
    bool     outside_contract = false;
    unsigned bound_failures   = 0;
    // a gate pushes only while the log shows ready
    bool can_push() const { return entries_.size() < kDepth && dut_->ready_o; }
    bool     last_hit = false, last_match = false, last_done = false;
    bool     last_mask = false;

    void reset(unsigned cycles = 3) {
        LogInput in;
        in.rst_n = false;
        for (unsigned i = 0; i < cycles; i++) step(in);
    }

    // One cycle: drive, check the combinational answers and the state, clock.
    void step(LogInput in) {
        in.commit_count = commit_count;
        // ready_o is low in a response cycle, so a gate holds its push there
        if (in.resp) in.push = false;
        drive(in);
        dut_->eval();

        if (in.rst_n && reset_seen_ && (since_reset_ > 0 || check_first_cycle)) check_state(in.resp);
        last_ready = dut_->ready_o;

        // replay answers of this cycle
        const Record* entry = replay_entry();
        bool departure_now = false;
        last_mask = dut_->irq_mask_o;
        if (in.rst_n && since_reset_ > 0) {
            // Interrupts are masked from the resume cycle while an entry
            // logged before it waits for replay.
            size_t left = entries_.size();
            if (left > 0 && seq_older(entries_.front().seq, in.commit_count)) left--;
            check_.eq("irq_mask_o", dut_->irq_mask_o, replay_active() || (in.arm && left > 0));

            bool hit = false, match = false, done = false;
            if (in.rq.valid && entry) {
                hit   = in.rq.seq == entry->seq;
                match = hit && in.rq.write == entry->write && in.rq.addr == entry->addr &&
                        in.rq.size == entry->size && in.rq.strb == entry->strb &&
                        (!entry->write || in.rq.data == entry->data);
                done  = entry->write || entry->done;
                if (hit && !match) departure_now = true;
                if (seq_older(entry->seq, in.rq.seq)) departure_now = true;
            }
            if (in.rq.valid) {
                check_.eq("rq_hit_o", dut_->rq_hit_o, hit);
                if (hit) check_.eq("rq_match_o", dut_->rq_match_o, match);
                if (hit && match) check_.eq("rq_done_o", dut_->rq_done_o, done);
                if (hit && match && done && !entry->write) {
                    check_.eq("rq_rdata_o", dut_->rq_rdata_o, entry->rdata);
                    check_.eq("rq_rresp_o", dut_->rq_rresp_o, entry->rresp);
                }
                last_hit = hit;
                last_match = match;
                last_done = done;
            }
            if (in.push && dut_->ready_o) {
                for (const auto& e : entries_)
                    if (e.index == dut_->push_idx_o) check_.fail("push index %u already in use", e.index);
            }

            // departure: one pulse within three cycles of the first offending cycle
            if (departure_now && !departure_owed_ && !departure_done_) {
                departure_owed_  = true;
                departure_wait_  = 0;
                departure_seqs_[0] = in.rq.seq;
                departure_seqs_[1] = entry->seq;
                departure_reason_ = in.rq.seq == entry->seq ? 1 : 2;
            }
            if (dut_->departure_o) {
                departures++;
                if (!departure_owed_) check_.fail("departure without a departing request");
                else {
                    // offending sequence number, replay entry and reason
                    uint32_t info = dut_->departure_info_o;
                    uint32_t expected = departure_seqs_[0] | (departure_seqs_[1] << 8) | (departure_reason_ << 16);
                    check_.eq("departure_info_o", info, expected);
                }
                departure_owed_ = false;
                departure_done_ = true;
            } else if (departure_owed_ && ++departure_wait_ > 3) {
                check_.fail("departure not raised");
                departure_owed_ = false;
                departure_done_ = true;
            }
        }

        // model update at the clock edge
        if (!in.rst_n) {
            entries_.clear();
            replay_pos_ = replay_end_ = 0;
            reset_seen_ = true;
            departure_owed_ = departure_done_ = false;
        } else {
            if (in.resp) {
                for (auto& e : entries_) {
                    if (e.index == in.resp_index && !e.write) {
                        e.done  = true;
                        e.rdata = in.resp_data;
                        e.rresp = in.resp_resp;
                    }
                }
            }
            if (in.take && entry) replay_pos_++;
            if (!entries_.empty() && seq_older(entries_.front().seq, in.commit_count)) {
                entries_.pop_front();
                if (replay_pos_ > 0) replay_pos_--;
                if (replay_end_ > 0) replay_end_--;
            }
            if (in.push && dut_->ready_o) {
                Record record = in.record;
                record.index  = dut_->push_idx_o;
                record.done   = false;
                entries_.push_back(record);
            }
            if (in.arm) {
                departure_done_ = false;
                departure_owed_ = false;
                replay_pos_ = 0;
                replay_end_ = entries_.size();
            }
        }

        int errors = context_->errorCount();
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        // The expected failure is counted and cleared, so that a later one
        // still stops the test.
        if (outside_contract && context_->errorCount() > errors) {
            bound_failures += context_->errorCount() - errors;
            context_->gotError(false);
            context_->gotFinish(false);
        }
        check_.tick();
        since_reset_ = in.rst_n ? since_reset_ + 1 : 0;
    }

    void idle(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step(LogInput{});
    }

    Record random_record(unsigned seq) {
        Record r;
        r.seq   = seq & 0xFF;
        r.write = rng_.pct(50);
        r.size  = rng_.below(3);
        r.addr  = rng_.u32() & ~((1u << r.size) - 1);
        r.strb  = rng_.below(16);
        r.data  = rng_.u32();
        r.id    = rng_.below(4);
        return r;
    }

    // Push one record with a fresh sequence number, skipping a few numbers.
    bool push_next(LogInput& in) {
        next_seq = (next_seq + rng_.range(1, 3)) & 0xFF;
        in.push   = true;
        in.record = random_record(next_seq);
        return true;
    }

    // Answer one outstanding read of the log, in any order.
    bool respond_random(LogInput& in) {
        std::vector<const Record*> open;
        for (const auto& e : entries_)
            if (!e.write && !e.done) open.push_back(&e);
        if (open.empty()) return false;
        const Record* e = open[rng_.below(open.size())];
        in.resp       = true;
        in.resp_index = e->index;
        in.resp_data  = rng_.u32();
        in.resp_resp  = rng_.below(4);
        return true;
    }

    Request request_of(const Record& e) {
        Request rq;
        rq.valid = true;
        rq.seq   = e.seq;
        rq.write = e.write;
        rq.addr  = e.addr;
        rq.size  = e.size;
        rq.strb  = e.strb;
        rq.data  = e.data;
        return rq;
    }

private:
    void drive(const LogInput& in) {
        dut_->rst_n   = in.rst_n;
        dut_->push_i  = in.push;
        dut_->seq_i   = in.record.seq;
        dut_->kind_i  = in.record.write;
        dut_->addr_i  = in.record.addr;
        dut_->size_i  = in.record.size;
        dut_->strb_i  = in.record.strb;
        dut_->data_i  = in.record.data;
        dut_->id_i    = in.record.id;
        dut_->resp_valid_i = in.resp;
        dut_->resp_idx_i   = in.resp_index;
        dut_->resp_data_i  = in.resp_data;
        dut_->resp_resp_i  = in.resp_resp;
        dut_->commit_mem_count_i = in.commit_count;
        dut_->replay_arm_i = in.arm;
        dut_->rq_valid_i   = in.rq.valid;
        dut_->rq_seq_i     = in.rq.seq;
        dut_->rq_kind_i    = in.rq.write;
        dut_->rq_addr_i    = in.rq.addr;
        dut_->rq_size_i    = in.rq.size;
        dut_->rq_strb_i    = in.rq.strb;
        dut_->rq_data_i    = in.rq.data;
        dut_->rq_take_i    = in.take;
    }

    // A response cycle takes the data input, so no push is accepted in it.
    void check_state(bool response) {
        check_.eq("occupancy_o", dut_->occupancy_o, entries_.size());
        check_.eq("ready_o", dut_->ready_o, entries_.size() < kDepth && !response);
        check_.eq("replay_active_o", dut_->replay_active_o, replay_active());
        if (replay_active()) check_.eq("replay_seq_o", dut_->replay_seq_o, entries_[replay_pos_].seq);
    }

    Checker&                     check_;
    VerilatedContext*            context_;
    Rng                          rng_;
    std::unique_ptr<Vksl_io_log> dut_;
    std::deque<Record>           entries_;
    size_t                       replay_pos_ = 0, replay_end_ = 0;
    uint64_t                     since_reset_ = 0;
    bool                         reset_seen_ = false;
    bool                         departure_owed_ = false, departure_done_ = false;
    unsigned                     departure_wait_ = 0;
    unsigned                     departure_seqs_[2] = {};
    unsigned                     departure_reason_ = 0;
};

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Commit one more sequence number (the head pops once the count passes it).
static void commit_through(LogBench& bench, unsigned seq) {
    while (!seq_older(seq, bench.commit_count)) {
        bench.commit_count = (bench.commit_count + 1) & 0xFF;
        bench.step(LogInput{});
    }
}

// Count push cycles only, because a response cycle takes no push.
static void fill(LogBench& bench, unsigned count, unsigned respond_pct) {
    for (unsigned n = 0; n < count;) {
        LogInput in;
        if (bench.rng().pct(respond_pct)) bench.respond_random(in);
        if (!in.resp) {
            if (bench.can_push()) bench.push_next(in);
            n++;
        }
        bench.step(in);
    }
}

// Replay every entry logged at arm time, in order, with matching requests.
static void replay_all(LogBench& bench, unsigned respond_pct) {
    unsigned guard = 0;
    while (bench.replay_active() && guard++ < 400) {
        const Record* e = bench.replay_entry();
        LogInput in;
        in.rq = bench.request_of(*e);
        bool ready = e->write || e->done;
        in.take = ready;
        if (!ready && bench.rng().pct(respond_pct)) {
            // the response of a logged read may arrive during the replay
            in.take = false;
        }
        bench.step(in);
        if (!ready) {
            LogInput answer;
            bench.respond_random(answer);
            bench.step(answer);
        }
        if (bench.rng().pct(30)) bench.idle(1);
    }
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(log_fifo, 100000) {
    LogBench bench(context, check, seed);
    bench.check_first_cycle = true;
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(2);

    // fill to full, responses by index in random order, backpressure
    for (unsigned round = 0; round < 40; round++) {
        fill(bench, kDepth + 4, 40);
        check.eq("log full", bench.entries().size(), kDepth);
        bench.idle(1);
        check.eq("full log refuses", bench.last_ready, 0);

        // One push past the depth waits while the log is full, the depth
        // bound of the checker fires, and the push enters in the cycle after
        // the head leaves.
        LogInput extra;
        bench.push_next(extra);
        bench.outside_contract = true;
        bench.step(extra);
        bench.outside_contract = false;
        check.eq("push past the depth refused", bench.last_ready, 0);
        check.eq("log still full", bench.entries().size(), kDepth);
        check.eq("depth bound fired once", bench.bound_failures, 1);
        bench.bound_failures = 0;
        commit_through(bench, bench.entries().front().seq);
        check.eq("one entry left", bench.entries().size(), kDepth - 1);
        bench.step(extra);
        check.eq("waiting push taken", bench.entries().size(), kDepth);
        check.eq("waiting push is the youngest", bench.entries().back().seq, extra.record.seq);

        for (unsigned n = 0; n < kDepth; n++) {
            LogInput in;
            bench.respond_random(in);
            bench.step(in);
        }
        while (!bench.entries().empty()) {
            unsigned head = bench.entries().front().seq;
            commit_through(bench, head);
            if (rng.pct(50)) {
                LogInput in;
                if (bench.can_push()) bench.push_next(in);
                bench.step(in);
            }
            if (rng.pct(20)) break;
        }
    }

    // random push, respond and commit, reset in mid-traffic
    for (unsigned n = 0; n < 6000; n++) {
        LogInput in;
        if (bench.can_push() && rng.pct(40)) bench.push_next(in);
        if (rng.pct(40)) bench.respond_random(in);
        if (!bench.entries().empty() && rng.pct(30)) {
            unsigned head = bench.entries().front().seq;
            if (!seq_older(head, bench.commit_count))
                bench.commit_count = (bench.commit_count + 1) & 0xFF;
        }
        bench.step(in);
        if (n == 3000) {
            bench.reset(2);
            bench.commit_count = bench.next_seq;
        }
    }
}

KSL_TEST(log_replay, 100000) {
    LogBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(2);

    for (unsigned round = 0; round < 60; round++) {
        fill(bench, rng.range(1, kDepth), 40);
        bench.idle(1);
        LogInput arm;
        arm.arm = true;
        bench.step(arm);
        check.eq("replay armed", bench.replay_active(), 1);

        unsigned mode = round % 6;
        if (mode < 2) {
            // matching replay, reads answered on the way, replay end
            replay_all(bench, 50);
            bench.idle(2);
        } else {
            // replay part of the log, then depart
            while (bench.replay_active() && rng.pct(50)) {
                const Record* e = bench.replay_entry();
                if (!e->write && !e->done) break;
                LogInput in;
                in.rq   = bench.request_of(*e);
                in.take = true;
                bench.step(in);
            }
            if (bench.replay_active()) {
                const Record* e = bench.replay_entry();
                // an older sequence number is not logged and is no departure
                LogInput older;
                older.rq = bench.request_of(*e);
                older.rq.seq = (e->seq - 1) & 0xFF;
                bench.step(older);
                check.eq("older request does not hit", bench.last_hit, 0);

                LogInput in;
                in.rq = bench.request_of(*e);
                switch (mode) {
                case 2: in.rq.addr ^= 4u << rng.below(28); break;
                case 3:
                    if (rng.pct(50)) in.rq.write = !in.rq.write;
                    else if (rng.pct(50)) in.rq.strb ^= 1u << rng.below(4);
                    else if (e->write) in.rq.data ^= 1u << rng.below(32);
                    else in.rq.size = (in.rq.size + 1) % 3;
                    break;
                case 4: in.rq.seq = (e->seq + rng.range(1, 5)) & 0xFF; break;
                default:
                    // a field difference, then a newer number: one pulse with the first reason
                    in.rq.addr ^= 4u << rng.below(28);
                    break;
                }
                LogInput later = in;
                if (mode == 5) later.rq.seq = (e->seq + rng.range(1, 5)) & 0xFF;
                uint64_t before = bench.departures;
                bench.step(in);
                for (unsigned hold = 1; hold < 6; hold++) bench.step(later);
                bench.idle(2);
                check.eq("one departure pulse", bench.departures - before, 1);
            }
        }

        // a departure escalates, so the unit is reset; a clean replay commits
        if (mode >= 2) {
            bench.reset(2);
            bench.commit_count = bench.next_seq;
        } else if (!bench.entries().empty()) {
            commit_through(bench, bench.entries().back().seq);
        }
        bench.idle(2);
        check.eq("log empty after commit", bench.entries().size(), 0);
        // a new arm with an empty log starts no replay
        LogInput empty_arm;
        empty_arm.arm = true;
        bench.step(empty_arm);
        bench.idle(1);
    }
}

// The sequences of the Depth section of the I/O log, at the log's ports.
// Device reads are pushed five cycles apart, the closest that the Port
// timing rules allow. A store stays open behind its unretired successor
// while four reads are pushed, which fills the log. After a rollback the
// store is taken in cycle T and its count passes in T+3, each read is taken
// five cycles after the one before and passes three cycles later, and two
// new reads follow the last take at the same spacing.
static const unsigned kReadSpacing = 5;

KSL_TEST(log_replay_hold, 20000) {
    LogBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(2);

    for (unsigned round = 0; round < 40; round++) {
        // store, then four device reads, all uncommitted
        LogInput store;
        bench.push_next(store);
        store.record.write = true;
        bench.step(store);
        unsigned store_seq = bench.next_seq;
        std::vector<unsigned> read_seqs;
        for (unsigned read = 0; read < kDepth - 1; read++) {
            bench.idle(read == 0 ? rng.below(3) : kReadSpacing - 1);
            LogInput in;
            bench.push_next(in);
            in.record.write = false;
            size_t before = bench.entries().size();
            bench.step(in);
            check.eq("read push taken", bench.entries().size(), before + 1);
            read_seqs.push_back(bench.next_seq);
        }
        check.eq("log holds the depth", bench.entries().size(), kDepth);

        // the reads are answered, then a rollback replays all five entries
        for (unsigned read = 0; read < kDepth - 1; read++) {
            LogInput in;
            bench.respond_random(in);
            bench.step(in);
        }
        bench.idle(rng.below(3));
        LogInput arm;
        arm.arm = true;
        bench.step(arm);
        check.eq("replay starts on a full log", bench.entries().size(), kDepth);
        bench.idle(rng.below(4));

        // cycle 0 is T, the take of the store
        unsigned now = 0;
        unsigned take_at[kDepth - 1];
        for (unsigned read = 0; read < kDepth - 1; read++) take_at[read] = 1 + read * kReadSpacing;
        unsigned last_take = take_at[kDepth - 2];
        unsigned new_push_at[2] = {last_take + kReadSpacing, last_take + 2 * kReadSpacing};
        unsigned committed = 0;   // entries whose number the count has passed
        unsigned new_reads = 0;
        size_t most = 0;
        for (; now <= new_push_at[1] + 4; now++) {
            LogInput in;
            if (now == 0 || (now >= 1 && now <= last_take && (now - 1) % kReadSpacing == 0)) {
                const Record* e = bench.replay_entry();
                check.expect(e != nullptr, "replay entry present at a take");
                if (e) {
                    in.rq   = bench.request_of(*e);
                    in.take = true;
                }
            }
            // count passes the store in T+3 and each read three cycles after its take
            unsigned passes = 0;
            if (now >= 3) passes = 1;
            for (unsigned read = 0; read < kDepth - 1; read++)
                if (now >= take_at[read] + 3) passes = 2 + read;
            while (committed < passes) {
                unsigned seq = committed == 0 ? store_seq : read_seqs[committed - 1];
                bench.commit_count = (seq + 1) & 0xFF;
                committed++;
            }
            bool push = new_reads < 2 && now == new_push_at[new_reads];
            if (push) {
                bench.push_next(in);
                in.record.write = false;
            }
            bench.step(in);
            if (push) {
                new_reads++;
                check.eq("new read push taken", bench.entries().back().seq, bench.next_seq);
            }
            if (now > last_take) most = std::max(most, bench.entries().size());
        }
        check.eq("replay ended", bench.replay_active(), 0);
        check.eq("two new reads logged", new_reads, 2);
        check.eq("entries after the last take", most, 2);

        commit_through(bench, bench.entries().back().seq);
        check.eq("log empty after commit", bench.entries().size(), 0);
        bench.idle(rng.below(3));
    }
}

KSL_TEST(log_second_rollback, 100000) {
    LogBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(2);

    for (unsigned round = 0; round < 60; round++) {
        fill(bench, rng.range(2, kDepth), 60);
        LogInput arm;
        arm.arm = true;
        bench.step(arm);

        // replay part of the log, then a second rollback before commit
        unsigned replayed = 0;
        while (bench.replay_active() && replayed < 3) {
            const Record* e = bench.replay_entry();
            LogInput in;
            in.rq = bench.request_of(*e);
            if (!e->write && !e->done) {
                bench.respond_random(in);
                bench.step(in);
                continue;
            }
            in.take = true;
            bench.step(in);
            replayed++;
        }
        // commit of the first replayed entry, sometimes
        if (replayed > 0 && rng.pct(50)) commit_through(bench, bench.entries().front().seq);
        // a new release during the replay joins the log
        if (rng.pct(50) && bench.can_push()) {
            LogInput in;
            bench.push_next(in);
            bench.step(in);
        }
        bench.idle(rng.below(3));
        LogInput again;
        again.arm = true;
        bench.step(again);
        replay_all(bench, 50);
        bench.idle(2);
        check.eq("second replay ended", bench.replay_active(), 0);
        if (!bench.entries().empty()) commit_through(bench, bench.entries().back().seq);
        if (round == 30) {
            bench.reset(2);
            bench.commit_count = bench.next_seq;
        }
    }
}

// The interrupt mask toward the cores starts in the cycle of the resume
// pulse, because a core may sample its lines at the edge that ends it. It
// holds while an entry logged before the rollback waits for replay, and a
// resume that leaves nothing to replay masks no cycle.
KSL_TEST(log_resume_mask, 40000) {
    LogBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(2);

    enum Mode { LEFT, EMPTY, LAST_COMMITS, HEAD_COMMITS, SECOND_RESUME, MODES };
    for (unsigned round = 0; round < 60; round++) {
        Mode mode = static_cast<Mode>(round % MODES);
        unsigned count = 0;
        switch (mode) {
        case EMPTY: count = 0; break;
        case LAST_COMMITS: count = 1; break;
        case HEAD_COMMITS: count = 2; break;
        case SECOND_RESUME: count = rng.range(2, kDepth); break;
        default: count = rng.range(1, kDepth); break;
        }
        fill(bench, count, 0);
        check.eq("entries before the resume", bench.entries().size(), count);
        bench.idle(rng.below(3));

        // the head's instruction commits in the resume cycle itself
        if (mode == LAST_COMMITS || mode == HEAD_COMMITS)
            bench.commit_count = (bench.entries().front().seq + 1) & 0xFF;

        LogInput resume;
        resume.arm = true;
        bench.step(resume);
        bool left = mode != EMPTY && mode != LAST_COMMITS;
        check.eq("mask in the resume cycle", bench.last_mask, left);

        if (!left) {
            for (unsigned n = 0; n < 4; n++) {
                bench.step(LogInput{});
                check.eq("no mask after a resume with nothing to replay", bench.last_mask, 0);
            }
            check.eq("log empty", bench.entries().size(), 0);
            continue;
        }

        // every cycle up to the last take is masked
        unsigned takes = 0;
        bool second = false;
        unsigned guard = 0;
        while (bench.replay_active() && guard++ < 200) {
            if (mode == SECOND_RESUME && !second && takes == 1) {
                bench.step(resume);
                check.eq("mask in a second resume cycle", bench.last_mask, 1);
                second = true;
                continue;
            }
            const Record* e = bench.replay_entry();
            LogInput in;
            in.rq = bench.request_of(*e);
            if (e->write || e->done) in.take = true;
            else bench.respond_random(in);
            bench.step(in);
            check.eq("mask during the replay", bench.last_mask, 1);
            if (in.take) takes++;
        }
        check.eq("replay ended", bench.replay_active(), 0);

        bench.step(LogInput{});
        check.eq("mask lifted after the last take", bench.last_mask, 0);
        commit_through(bench, bench.entries().back().seq);
        bench.idle(2);
        check.eq("mask stays lifted", bench.last_mask, 0);
    }
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
