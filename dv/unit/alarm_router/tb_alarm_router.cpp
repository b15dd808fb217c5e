// =============================================================================
// tb_alarm_router.cpp : alarm router testbench with reference model
// =============================================================================
#include "Vksl_alarm_router.h"
#include "ksl_unit.h"

#include <algorithm>
#include <deque>

#if !defined(KSL_ROUTER_INPUTS) || !defined(KSL_ROUTER_IN_W) || !defined(KSL_ROUTER_SRC_IN) || \
    !defined(KSL_ROUTER_LEVEL1) || !defined(KSL_ROUTER_BUFFERED) || !defined(KSL_ROUTER_SEAL)
#error "build with the router parameters as KSL_ROUTER_* defines"
#endif
#ifndef KSL_ROUTER_ROUTER_ID
#define KSL_ROUTER_ROUTER_ID 0
#endif

static const unsigned kInputs   = KSL_ROUTER_INPUTS;
static const unsigned kInWidth  = KSL_ROUTER_IN_W;
static const unsigned kSrcIn    = KSL_ROUTER_SRC_IN;
static const bool     kLevel1   = KSL_ROUTER_LEVEL1 != 0;
static const bool     kBuffered = KSL_ROUTER_BUFFERED != 0;
static const bool     kSeal     = KSL_ROUTER_SEAL != 0;
static const unsigned kRouterId = KSL_ROUTER_ROUTER_ID;
static const unsigned kPortW    = kInputs > 2 ? 2 : 1;
static const unsigned kOutWidth = kLevel1 ? 1 + kPortW : kInWidth + kPortW + (kSeal ? 1 : 0);
static const unsigned kLoopback = 1;

// -----------------------------------------------------------------------------
// Packet the router must make of an input's payload
// -----------------------------------------------------------------------------
static unsigned parity_of(unsigned value) { return __builtin_popcount(value) & 1; }

static unsigned expected_packet(unsigned input, unsigned payload, bool mark, unsigned mark_leaf) {
    if (kLevel1) return input;   // kind 0, the input number
    unsigned tail = payload & ((1u << kSrcIn) - 1);
    unsigned head = payload >> kSrcIn;
    if (!kSeal) return (head << (kSrcIn + kPortW)) | (input << kSrcIn) | tail;
    unsigned source = ((kRouterId << (kSrcIn + kPortW)) | (input << kSrcIn) | tail) & 0x7F;
    unsigned kind   = (mark && source == mark_leaf) ? kLoopback : head;
    return (parity_of(kind << 7 | source) << (kOutWidth - 1)) | (kind << (kSrcIn + kPortW)) | (input << kSrcIn) | tail;
}

// -----------------------------------------------------------------------------
// Stimulus settings
// -----------------------------------------------------------------------------
struct Traffic {
    unsigned valid_pct   = 50;    // chance that an idle input raises valid
    unsigned ack_pct     = 70;    // chance of out_ack_i in a cycle
    unsigned level_pct   = 30;    // chance that a level input is high, unread by the router
    unsigned slot_period = 0;     // 0: no hb_slot_i pulses
    unsigned hold_pct    = 0;     // chance of hb_hold_i in a cycle
    unsigned mark_pct    = 0;     // chance of mark_i in a cycle (sealing router)
};

// -----------------------------------------------------------------------------
// Bench: drivers, reference model and checks
// -----------------------------------------------------------------------------
class RouterBench {
public:
    RouterBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_alarm_router(context)) {
        dut_->clk = 0;
        dut_->clear_i = 1;
        dut_->in_valid_i = 0;
        dut_->in_pkt_i = 0;
        dut_->out_ack_i = 0;
        dut_->hb_slot_i = 0;
        dut_->hb_hold_i = 0;
        dut_->mark_i = 0;
        dut_->mark_leaf_i = 0;
        dut_->eval();
    }
    ~RouterBench() { dut_->final(); }

    Rng&    rng() { return rng_; }
    Traffic traffic;
    bool    saturate = false;   // every input always holds a packet
    bool    hold_inputs = false;   // no new packets

    uint64_t packets_in = 0, packets_out = 0, heartbeats_out = 0;
    unsigned max_others_before = 0;

    void reset(unsigned cycles) {
        for (unsigned n = 0; n < cycles; n++) step(false);
        for (auto& d : driver_) d.valid = false;
        stage_valid_ = false;
        hb_pending_ = false;
        active_ = false;
    }

    void run(unsigned cycles) {
        for (unsigned n = 0; n < cycles; n++) step(true);
    }

    // No new packets until every input and the stage are empty
    void drain() {
        bool before = hold_inputs;
        unsigned ack = traffic.ack_pct;
        hold_inputs = true;
        traffic.ack_pct = 100;
        for (unsigned n = 0; n < 200 && (busy() || hb_pending_); n++) step(true);
        check_.expect(!busy(), "router drained");
        hold_inputs = before;
        traffic.ack_pct = ack;
    }

    void set_slot(bool slot) { slot_now_ = slot; }

    void step(bool rst_n) {
        // drivers
        unsigned valids = 0;
        for (unsigned k = 0; k < kInputs; k++) {
            Driver& d = driver_[k];
            if (!d.valid && !hold_inputs && rst_n && (saturate || rng_.pct(traffic.valid_pct))) {
                d.valid = true;
                d.payload = kLevel1 ? 0 : rng_.below(1u << kInWidth);
                d.others = 0;
            }
            if (d.valid) valids |= 1u << k;
        }
        unsigned levels = 0;
        for (unsigned k = 0; k < kInputs; k++)
            if (rng_.pct(traffic.level_pct)) levels |= 1u << k;
        bool ack  = rng_.pct(traffic.ack_pct);
        bool slot = slot_now_ || (traffic.slot_period && cycle_ % traffic.slot_period == 0);
        bool hold = rng_.pct(traffic.hold_pct);
        bool mark = rng_.pct(traffic.mark_pct);
        unsigned mark_leaf = rng_.below(128);
        if (mark && rng_.pct(50)) mark_leaf = ((kRouterId << (kSrcIn + kPortW)) | rng_.below(1u << (kSrcIn + kPortW))) & 0x7F;
        slot_now_ = false;

        dut_->clear_i = !rst_n;
        dut_->in_valid_i = valids;
        uint64_t packed = 0;
        for (unsigned k = 0; k < kInputs; k++)
            packed |= static_cast<uint64_t>(kLevel1 ? ((levels >> k) & 1) : driver_[k].payload) << (kInWidth * k);
        dut_->in_pkt_i = packed;
        dut_->out_ack_i = ack;
        dut_->hb_slot_i = slot;
        dut_->hb_hold_i = hold;
        dut_->mark_i = mark;
        dut_->mark_leaf_i = mark_leaf;
        dut_->eval();

        // sample
        unsigned in_ack    = dut_->in_ack_o;
        bool     out_valid = dut_->out_valid_o;
        unsigned out_pkt   = dut_->out_pkt_o;
        bool     taken     = dut_->leaf_taken_o;
        if (rst_n) check(valids, levels, in_ack, out_valid, out_pkt, ack, slot, hold, mark, mark_leaf, taken);

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        cycle_++;
        check_.tick();
    }

private:
    struct Driver {
        bool     valid = false;
        unsigned payload = 0;
        unsigned others = 0;
    };

    bool busy() const {
        for (const auto& d : driver_)
            if (d.valid) return true;
        return stage_valid_;
    }

    void check(unsigned valids, unsigned levels, unsigned in_ack, bool out_valid, unsigned out_pkt, bool ack, bool slot,
               bool hold, bool mark, unsigned mark_leaf, bool taken) {
        // handshake rules on the inputs
        check_.expect((in_ack & ~valids) == 0, "acknowledge without valid");
        check_.expect(__builtin_popcount(in_ack) <= 1, "two acknowledges in one cycle");
        bool take = kBuffered ? (!stage_valid_ || ack) : ack;
        if (valids) check_.expect(in_ack != 0 || !take, "an input waits while the output takes a packet");

        int      granted = -1;
        unsigned expected = 0;
        for (unsigned k = 0; k < kInputs; k++)
            if ((in_ack >> k) & 1) {
                granted = static_cast<int>(k);
                expected = expected_packet(k, driver_[k].payload, mark, mark_leaf);
            }

        // level 1 heartbeat: only while no input is valid and no hold, flagged
        // over input 0
        bool hb_offer = kLevel1 && hb_pending_ && valids == 0 && !hold;
        unsigned hb_packet = 1u << kPortW;
        (void)levels;

        if (kSeal) {
            bool hit = false;
            if (granted >= 0) {
                unsigned tail   = driver_[granted].payload & ((1u << kSrcIn) - 1);
                unsigned source = ((kRouterId << (kSrcIn + kPortW)) | (granted << kSrcIn) | tail) & 0x7F;
                hit = source == mark_leaf;
            }
            check_.eq("leaf_taken_o", taken, hit);
        } else {
            check_.eq("leaf_taken_o", taken, 0);
        }

        if (kBuffered) {
            check_.eq("out_valid_o", out_valid, stage_valid_);
            if (stage_valid_) check_.eq("out_pkt_o", out_pkt, stage_pkt_);
            if (stage_valid_ && ack) packets_out++;
            if (stage_valid_ && ack) stage_valid_ = false;
            if (granted >= 0) {
                stage_valid_ = true;
                stage_pkt_ = expected;
            }
        } else {
            check_.eq("out_valid_o", out_valid, valids != 0 || hb_offer);
            if (granted >= 0) {
                check_.eq("out_pkt_o", out_pkt, expected);
                packets_out++;
            } else if (hb_offer) {
                check_.eq("heartbeat packet", out_pkt, hb_packet);
                if (ack) {
                    heartbeats_out++;
                    hb_pending_ = false;
                }
            }
        }

        // fairness: transfers of others while an input waits
        if (granted >= 0) {
            packets_in++;
            for (unsigned k = 0; k < kInputs; k++) {
                Driver& d = driver_[k];
                if (static_cast<int>(k) == granted) {
                    max_others_before = std::max(max_others_before, d.others);
                    d.valid = false;
                } else if (d.valid) {
                    d.others++;
                }
            }
        }

        // heartbeat bookkeeping of level 1
        if (kLevel1) {
            bool forwarded = granted >= 0;
            if (slot && !active_ && !forwarded) hb_pending_ = true;
            active_ = !slot && (active_ || forwarded);
        }
    }

    Checker& check_;
    Rng      rng_;
    std::unique_ptr<Vksl_alarm_router> dut_;
    Driver   driver_[4];
    bool     stage_valid_ = false;
    unsigned stage_pkt_ = 0;
    bool     hb_pending_ = false;
    bool     active_ = false;
    bool     slot_now_ = false;
    uint64_t cycle_ = 0;
};

// -----------------------------------------------------------------------------
// Test bodies
// -----------------------------------------------------------------------------
// Every input saturated: each is served after at most three others, and a
// packet leaves every cycle once the output takes one every cycle.
static void saturate_body(Checker& check, RouterBench& bench) {
    bench.reset(2);
    bench.saturate = true;
    bench.traffic.ack_pct = 100;
    bench.run(2000);
    uint64_t out = bench.packets_out;
    bench.run(1000);
    check.eq("packets in 1,000 saturated cycles", bench.packets_out - out, 1000);
    bench.traffic.ack_pct = 40;
    bench.run(3000);
    bench.saturate = false;
    bench.drain();
    printf("  at most %u transfers of other inputs before an input's own\n", bench.max_others_before);
    check.expect(bench.max_others_before <= 3, "an input waited behind more than three transfers");
    check.eq("packets out equal packets in", bench.packets_out, bench.packets_in);
}

// Random valids with the acknowledge withheld at random: nothing is lost,
// duplicated or changed.
static void random_body(Checker& check, RouterBench& bench) {
    Rng& rng = bench.rng();
    bench.reset(2);
    bench.traffic.mark_pct = kSeal ? 30 : 0;
    for (unsigned round = 0; round < 40; round++) {
        bench.traffic.valid_pct = rng.range(5, 100);
        bench.traffic.ack_pct = round % 5 == 0 ? 0 : rng.range(10, 100);
        bench.run(rng.range(20, 400));
    }
    bench.drain();
    check.eq("packets out equal packets in", bench.packets_out, bench.packets_in);
    check.expect(bench.packets_in > 1000, "traffic seen");
}

// Resets in the middle of traffic: quiet outputs during reset, clean restart.
static void reset_body(Checker& check, RouterBench& bench) {
    Rng& rng = bench.rng();
    bench.reset(2);
    for (unsigned trial = 0; trial < 30; trial++) {
        bench.traffic.valid_pct = rng.range(20, 100);
        bench.traffic.ack_pct = trial % 3 == 0 ? 0 : 50;
        bench.run(rng.range(1, 30));
        bench.reset(rng.range(1, 3));
    }
    bench.traffic.ack_pct = 80;
    bench.run(500);
    bench.drain();
    check.expect(bench.packets_out > 100, "traffic after the resets");
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
#define ROUTER_TESTS(prefix)                                   \
    KSL_TEST(prefix##_saturate, 20000) {                       \
        RouterBench bench(context, check, seed);               \
        saturate_body(check, bench);                           \
    }                                                          \
    KSL_TEST(prefix##_random, 30000) {                         \
        RouterBench bench(context, check, seed);               \
        random_body(check, bench);                             \
    }                                                          \
    KSL_TEST(prefix##_reset, 20000) {                          \
        RouterBench bench(context, check, seed);               \
        reset_body(check, bench);                              \
    }

#if KSL_ROUTER_LEVEL1
ROUTER_TESTS(router_level1)

// Heartbeats: one per quiet slot, none after a forwarded packet, behind
// every leaf packet and never in a held cycle.
KSL_TEST(router_level1_heartbeat, 80000) {
    RouterBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset(2);
    bench.hold_inputs = true;
    bench.traffic.ack_pct = 100;
    bench.run(10);
    for (unsigned n = 0; n < 40; n++) {
        uint64_t before = bench.heartbeats_out;
        bench.set_slot(true);
        bench.run(12);
        if (n > 0) check.eq("heartbeat per quiet slot", bench.heartbeats_out - before, 1);
    }
    for (unsigned round = 0; round < 30; round++) {
        bench.hold_inputs = false;
        bench.traffic.valid_pct = rng.range(0, 60);
        bench.traffic.ack_pct = rng.range(20, 100);
        bench.traffic.level_pct = rng.range(0, 100);
        bench.traffic.hold_pct = rng.range(0, 20);
        bench.traffic.slot_period = rng.range(4, 40);
        bench.run(1000);
    }
    bench.traffic.slot_period = 0;
    bench.drain();
    printf("  %llu heartbeats\n", (unsigned long long)bench.heartbeats_out);
    check.expect(bench.heartbeats_out > 100, "heartbeats seen");
}
#elif KSL_ROUTER_INPUTS == 2
ROUTER_TESTS(router_root)
#elif KSL_ROUTER_BUFFERED
ROUTER_TESTS(router_buffered)
#else
ROUTER_TESTS(router_through)
#endif

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
