// =============================================================================
// tb_alarm_router.cpp : alarm router testbench with reference model
// =============================================================================
#include "Vksl_alarm_router.h"
#include "ksl_unit.h"

#include <algorithm>
#include <deque>
#include <type_traits>

#ifndef KSL_ROUTER_LEVEL1
#error "build with -DKSL_ROUTER_LEVEL1=0 or 1"
#endif
#ifndef KSL_ROUTER_ID
#define KSL_ROUTER_ID 0
#endif

static const bool     kLevel1   = KSL_ROUTER_LEVEL1 != 0;
static const unsigned kRouterId = KSL_ROUTER_ID;
static const unsigned kInputs   = 4;
static const unsigned kInWidth  = kLevel1 ? 3 : 10;
static const unsigned kKindHeartbeat = 2;

// -----------------------------------------------------------------------------
// Packet helpers
// -----------------------------------------------------------------------------
static unsigned parity_of(unsigned value) { return __builtin_popcount(value) & 1; }

static unsigned make_packet(unsigned parity, unsigned kind, unsigned source) {
    return (parity & 1) << 9 | (kind & 3) << 7 | (source & 0x7F);
}

static unsigned packet_source(unsigned packet) { return packet & 0x7F; }
static unsigned packet_kind(unsigned packet) { return (packet >> 7) & 3; }

// Output packet that a leaf link payload must become on level-1 input k
static unsigned leaf_to_packet(unsigned leaf, unsigned input) {
    unsigned source = (kRouterId << 2) | input;
    return make_packet(((leaf >> 2) & 1) ^ parity_of(source), leaf & 3, source);
}

static unsigned heartbeat_packet() {
    unsigned source = kRouterId << 2;
    return make_packet(parity_of(kKindHeartbeat) ^ parity_of(source), kKindHeartbeat, source);
}

// Upper-level inputs draw from disjoint classes of the 1,024 packet values, so
// that an output packet names the input it came from. Every bit still toggles.
static unsigned fold_class(unsigned value) {
    return (value ^ (value >> 2) ^ (value >> 4) ^ (value >> 6) ^ (value >> 8)) & 3;
}

// -----------------------------------------------------------------------------
// Stimulus settings
// -----------------------------------------------------------------------------
struct Traffic {
    unsigned valid_pct     = 50;   // chance that an idle input raises valid
    unsigned ack_pct       = 70;   // chance of out_ack_i in a cycle
    bool     ack_registered = false; // ack only toward a valid held without transfer
    unsigned corrupt_pct   = 10;   // leaf payloads with wrong parity
    bool     heartbeat_mode = false; // leaf kind 2 is not sent, slots are pulsed
    unsigned slot_period   = 0;    // 0: no hb_slot_i pulses
    unsigned input_mask    = 0xF;  // inputs that may send
};

// -----------------------------------------------------------------------------
// Bench: drivers, reference model and checks
// -----------------------------------------------------------------------------
class RouterBench {
public:
    RouterBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_alarm_router(context)) {
        for (unsigned k = 0; k < kInputs; k++) class_of_input_[k] = k;
        for (unsigned k = kInputs - 1; k > 0; k--) std::swap(class_of_input_[k], class_of_input_[rng_.below(k + 1)]);
        dut_->clk = 0;
        dut_->rst_n = 0;
        dut_->in_valid_i = 0;
        dut_->out_ack_i = 0;
        dut_->hb_slot_i = 0;
        dut_->eval();
    }
    ~RouterBench() { dut_->final(); }

    Rng&     rng() { return rng_; }
    Traffic  traffic;

    // results
    uint64_t packets_in = 0, packets_out = 0, heartbeats_out = 0;
    uint64_t max_wait_cycles = 0;
    unsigned max_others_before = 0;
    uint64_t eligible_slots = 0;

    // One clock cycle with the inputs chosen by the drivers.
    void step(bool rst_n = true, bool slot = false) {
        // drivers choose this cycle's inputs
        for (unsigned k = 0; k < kInputs; k++) {
            Driver& d = driver_[k];
            if (!d.valid && !hold_inputs_ && ((traffic.input_mask >> k) & 1) && rng_.pct(traffic.valid_pct)) {
                d.valid = true;
                d.payload = next_payload(k);
                d.valid_since = cycle_;
                d.others_before = 0;
            }
        }
        bool ack = out_ack_choice();
        if (!rst_n) {
            if (drop_at_reset_)
                for (auto& d : driver_) d.valid = false;
            ack = rng_.pct(50);
        }
        drive(rst_n, ack, slot);
        dut_->eval();

        // sample
        unsigned in_ack   = dut_->in_ack_o & 0xF;
        bool     out_valid = dut_->out_valid_o;
        unsigned out_pkt  = dut_->out_pkt_o & 0x3FF;
        unsigned valids   = current_valids();
        bool     after_reset = rst_n && in_reset_;

        // Reset takes effect at the first edge that samples rst_n low, so the
        // first low cycle still shows the state from before.
        bool first_low = !rst_n && !in_reset_;
        if ((!rst_n && !first_low) || after_reset) {
            check_.eq("in_ack_o in and right after reset", in_ack, 0);
            check_.eq("out_valid_o in and right after reset", out_valid, 0);
        }

        // rule 1: ack only toward a valid input that held valid without a transfer
        for (unsigned k = 0; k < kInputs; k++) {
            if (!((in_ack >> k) & 1) || first_low) continue;
            check_.checks++;
            if (!((valids >> k) & 1)) check_.fail("in_ack_o[%u] without in_valid_i", k);
            else if (!driver_[k].held_before) check_.fail("in_ack_o[%u] toward a valid not held in the previous cycle", k);
        }

        // the router as sender holds its packet until the ack
        if (rst_n && last_out_valid_ && !last_out_transfer_) {
            check_.expect(out_valid, "out_valid_o dropped without a transfer");
            if (out_valid) check_.eq("out_pkt_o changed without a transfer", out_pkt, last_out_pkt_);
        }

        unsigned transfers = rst_n ? (in_ack & valids) : 0;
        bool     out_transfer = rst_n && out_valid && ack;

        if (rst_n) {
            // reference model: input transfers
            for (unsigned k = 0; k < kInputs; k++) {
                if (!((transfers >> k) & 1)) continue;
                Driver& d = driver_[k];
                expected_[k].push_back(Expected{expected_packet(k, d.payload), cycle_});
                packets_in++;
                transferred_since_slot_ = true;
                if (slot) slot_ambiguous_ = true;
                uint64_t wait = cycle_ - d.valid_since;
                if (wait > max_wait_cycles) max_wait_cycles = wait;
                if (d.others_before > max_others_before) max_others_before = d.others_before;
            }
            unsigned count = __builtin_popcount(transfers);
            for (unsigned k = 0; k < kInputs; k++) {
                if (!driver_[k].valid || ((transfers >> k) & 1)) continue;
                driver_[k].others_before += count;
                if (driver_[k].others_before > 3)
                    check_.fail("input %u waited through %u other transfers", k, driver_[k].others_before);
            }
            check_.checks++;

            // quiet cycles, for the heartbeat placement rule
            quiet_.push_back(valids == 0);

            if (out_transfer) observe_output(out_pkt);

            // heartbeat slot bookkeeping
            if (slot) {
                bool eligible = !transferred_since_slot_ || slot_ambiguous_ || first_slot_;
                if (eligible) {
                    eligible_slots++;
                    if (first_slot_earliest_ == UINT64_MAX) first_slot_earliest_ = cycle_;
                }
                transferred_since_slot_ = false;
                slot_ambiguous_ = (transfers != 0);
                first_slot_ = false;
                if (transfers) transferred_since_slot_ = true;
            }
        } else {
            quiet_.push_back(true);
        }

        // drivers see their transfers
        for (unsigned k = 0; k < kInputs; k++) {
            Driver& d = driver_[k];
            d.held_before = rst_n && d.valid && !((transfers >> k) & 1);
            if ((transfers >> k) & 1) {
                d.valid = false;
                if (saturate_ && ((traffic.input_mask >> k) & 1)) {
                    d.valid = true;
                    d.payload = next_payload(k);
                    d.valid_since = cycle_ + 1;
                    d.others_before = 0;
                }
            }
        }
        if (!rst_n)
            for (auto& d : driver_) d.held_before = false;

        in_reset_          = !rst_n;
        last_out_valid_    = rst_n && out_valid;
        last_out_transfer_ = out_transfer;
        last_out_pkt_      = out_pkt;
        out_held_before_   = rst_n && out_valid && !out_transfer;
        ack_stall_run_     = ack ? 0 : ack_stall_run_ + 1;

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
        cycle_++;

        if (!rst_n) {
            for (auto& queue : expected_) queue.clear();
            for (auto& d : driver_) {
                d.valid_since = cycle_;
                d.others_before = 0;
            }
            transferred_since_slot_ = false;
            slot_ambiguous_ = false;
            first_slot_ = true;
            first_slot_earliest_ = UINT64_MAX;
            last_out_input_cycle_ = 0;
            pending_heartbeats_.clear();
        }
        last_transfers_ = transfers;
    }

    void run(unsigned cycles) {
        for (unsigned n = 0; n < cycles; n++) {
            bool slot = traffic.slot_period && (cycle_ % traffic.slot_period) == slot_phase_;
            step(true, slot);
        }
    }

    void reset(unsigned cycles = 2) {
        for (unsigned n = 0; n < cycles; n++) step(false, false);
    }

    // Stops new packets and lets every held packet drain with out_ack high.
    void drain(unsigned limit = 200) {
        hold_inputs_ = true;
        bool saved_saturate = saturate_;
        saturate_ = false;
        unsigned saved_ack = traffic.ack_pct;
        bool saved_registered = traffic.ack_registered;
        traffic.ack_pct = 100;
        traffic.ack_registered = false;
        for (unsigned n = 0; n < limit; n++) {
            bool busy = dut_->out_valid_o;
            for (auto& d : driver_) busy = busy || d.valid;
            if (!busy && n > 4) break;
            run(1);
        }
        hold_inputs_ = false;
        saturate_ = saved_saturate;
        traffic.ack_pct = saved_ack;
        traffic.ack_registered = saved_registered;
        for (unsigned k = 0; k < kInputs; k++) {
            if (!expected_[k].empty())
                check_.fail("%zu packet(s) of input %u never left the router", expected_[k].size(), k);
            expected_[k].clear();
        }
        check_.checks++;
    }

    void set_saturate(bool on) { saturate_ = on; }
    void set_hold_inputs(bool on) { hold_inputs_ = on; }
    void set_drop_at_reset(bool on) { drop_at_reset_ = on; }
    void set_slot_phase(unsigned phase) { slot_phase_ = phase; }
    bool input_busy(unsigned k) const { return driver_[k].valid; }
    uint64_t cycle() const { return cycle_; }
    unsigned last_transfers() const { return last_transfers_; }
    bool out_valid() const { return dut_->out_valid_o; }
    void force_ack(int value) { forced_ack_ = value; }

    // Raise valid on one input now, with a fresh packet.
    void offer(unsigned k) {
        Driver& d = driver_[k];
        if (d.valid) return;
        d.valid = true;
        d.payload = next_payload(k);
        d.valid_since = cycle_;
        d.others_before = 0;
    }

private:
    struct Driver {
        bool     valid = false;
        unsigned payload = 0;
        unsigned last_payload = 0xFFFF;
        uint64_t valid_since = 0;
        unsigned others_before = 0;
        bool     held_before = false;
    };
    struct Expected {
        unsigned packet;
        uint64_t accepted;
    };
    struct HeartbeatSeen {
        uint64_t out_cycle;
        uint64_t after_accept;  // acceptance cycle of the last input packet ahead of it
    };

    unsigned next_payload(unsigned k) {
        Driver& d = driver_[k];
        unsigned payload;
        do {
            if (kLevel1) {
                unsigned kind = rng_.below(4);
                if (traffic.heartbeat_mode && kind == kKindHeartbeat) kind = rng_.pct(50) ? 0 : 1;
                unsigned parity = parity_of(kind);
                if (rng_.pct(traffic.corrupt_pct)) parity ^= 1;
                payload = parity << 2 | kind;
                break;  // eight values only, repeats are allowed
            }
            unsigned upper = rng_.below(256);
            payload = upper << 2 | ((fold_class(upper) ^ class_of_input_[k]) & 3);
        } while (payload == d.last_payload);
        d.last_payload = payload;
        return payload;
    }

    unsigned expected_packet(unsigned k, unsigned payload) const {
        return kLevel1 ? leaf_to_packet(payload, k) : payload;
    }

    unsigned current_valids() const {
        unsigned valids = 0;
        for (unsigned k = 0; k < kInputs; k++)
            if (driver_[k].valid) valids |= 1u << k;
        return valids;
    }

    bool out_ack_choice() {
        if (forced_ack_ >= 0) return forced_ack_;
        if (traffic.ack_registered) {
            // a receiving router acks only a valid held in the previous cycle
            return out_held_before_ && rng_.pct(traffic.ack_pct);
        }
        if (traffic.ack_pct >= 100) return true;
        // stall runs as well as single-cycle gaps
        if (ack_stall_run_ > 0 && ack_stall_run_ < stall_target_) return false;
        if (!rng_.pct(traffic.ack_pct)) {
            stall_target_ = rng_.pct(10) ? rng_.range(2, 20) : 1;
            return false;
        }
        return true;
    }

    void drive(bool rst_n, bool ack, bool slot) {
        dut_->rst_n = rst_n;
        dut_->out_ack_i = ack;
        dut_->hb_slot_i = slot;
        dut_->in_valid_i = current_valids();
        uint64_t packed = 0;
        for (unsigned k = 0; k < kInputs; k++) {
            // an idle input drives noise, which must be ignored
            unsigned payload = driver_[k].valid ? driver_[k].payload : rng_.below(1u << kInWidth);
            packed |= (uint64_t)payload << (kInWidth * k);
        }
        dut_->in_pkt_i = static_cast<std::remove_reference<decltype(dut_->in_pkt_i)>::type>(packed);
    }

    void observe_output(unsigned packet) {
        packets_out++;
        if (kLevel1 && traffic.heartbeat_mode && packet == heartbeat_packet()) {
            heartbeats_out++;
            check_.checks++;
            if (heartbeats_out > eligible_slots)
                check_.fail("heartbeat %llu sent with only %llu eligible slots",
                            (unsigned long long)heartbeats_out, (unsigned long long)eligible_slots);
            pending_heartbeats_.push_back(HeartbeatSeen{cycle_, last_out_input_cycle_});
            return;
        }

        unsigned input;
        if (kLevel1) {
            unsigned source = packet_source(packet);
            if ((source >> 2) != kRouterId) {
                check_.fail("output source 0x%x outside router %u", source, kRouterId);
                return;
            }
            input = source & 3;
        } else {
            unsigned value_class = fold_class(packet);
            input = 0;
            while (class_of_input_[input] != value_class) input++;
        }
        if (expected_[input].empty()) {
            check_.fail("packet 0x%03x from input %u was never sent (lost order or duplicate)", packet, input);
            return;
        }
        Expected head = expected_[input].front();
        expected_[input].pop_front();
        check_.eq("output packet against input order", packet, head.packet);
        if (head.accepted >= cycle_) check_.fail("packet presented in its own acceptance cycle");

        // a heartbeat ahead of this packet went in during a quiet cycle between the two packets
        for (const HeartbeatSeen& seen : pending_heartbeats_) check_heartbeat_placement(seen, head.accepted);
        pending_heartbeats_.clear();
        last_out_input_cycle_ = head.accepted;
    }

    void check_heartbeat_placement(const HeartbeatSeen& seen, uint64_t next_accept) {
        uint64_t first = seen.after_accept + 1;
        if (first_slot_earliest_ != UINT64_MAX && first < first_slot_earliest_) first = first_slot_earliest_;
        uint64_t last = std::min(next_accept, seen.out_cycle);
        bool found = false;
        for (uint64_t c = first; c < last && c < quiet_.size(); c++) found = found || quiet_[c];
        check_.checks++;
        if (!found)
            check_.fail("heartbeat out in cycle %llu had no quiet cycle between packets accepted in %llu and %llu",
                        (unsigned long long)seen.out_cycle, (unsigned long long)seen.after_accept,
                        (unsigned long long)next_accept);
    }

    Checker&                           check_;
    Rng                                rng_;
    std::unique_ptr<Vksl_alarm_router> dut_;
    Driver                             driver_[kInputs];
    std::deque<Expected>               expected_[kInputs];
    std::vector<bool>                  quiet_;
    std::vector<HeartbeatSeen>         pending_heartbeats_;
    unsigned class_of_input_[kInputs];
    uint64_t cycle_ = 0;
    bool     saturate_ = false;
    bool     in_reset_ = false;
    bool     hold_inputs_ = false;
    bool     drop_at_reset_ = true;
    bool     last_out_valid_ = false, last_out_transfer_ = false, out_held_before_ = false;
    unsigned last_out_pkt_ = 0;
    unsigned ack_stall_run_ = 0, stall_target_ = 1;
    int      forced_ack_ = -1;
    unsigned slot_phase_ = 0;
    bool     transferred_since_slot_ = false, slot_ambiguous_ = false, first_slot_ = true;
    uint64_t first_slot_earliest_ = UINT64_MAX;
    uint64_t last_out_input_cycle_ = 0;
    unsigned last_transfers_ = 0;
};

// -----------------------------------------------------------------------------
// Test bodies shared by both builds
// -----------------------------------------------------------------------------
// Every input always holds a packet, for thousands of cycles, under random
// and registered backpressure.
static void saturate_body(Checker& check, RouterBench& bench) {
    bench.reset(3);
    bench.set_saturate(true);
    for (unsigned k = 0; k < kInputs; k++) bench.offer(k);
    bench.traffic.ack_pct = 60;
    bench.run(6000);
    bench.traffic.ack_registered = true;
    bench.traffic.ack_pct = 80;
    bench.run(3000);
    bench.traffic.ack_registered = false;
    bench.traffic.ack_pct = 100;
    bench.run(3000);
    bench.set_saturate(false);
    bench.drain();
    printf("  %llu packets, longest wait %llu cycles, at most %u other transfers ahead\n",
           (unsigned long long)bench.packets_in, (unsigned long long)bench.max_wait_cycles,
           bench.max_others_before);
    check.expect(bench.packets_in > 5000, "saturated traffic moved");
    check.eq("packets out equal packets in", bench.packets_out, bench.packets_in);
}

// Random valids and backpressure, corrupted leaf payloads, resets in mid-traffic.
static void random_body(Checker& check, RouterBench& bench, bool slots) {
    Rng& rng = bench.rng();
    bench.reset(3);
    uint64_t in_total = 0, out_total = 0;
    for (unsigned round = 0; round < 24; round++) {
        bench.traffic.valid_pct      = rng.range(5, 90);
        bench.traffic.ack_pct        = rng.range(20, 100);
        bench.traffic.ack_registered = rng.pct(30);
        bench.traffic.input_mask     = rng.pct(70) ? 0xF : rng.range(1, 15);
        bench.traffic.corrupt_pct    = 15;
        bench.traffic.heartbeat_mode = slots;
        bench.traffic.slot_period    = slots ? rng.range(3, 40) : 0;
        bench.run(rng.range(300, 800));
        if (rng.pct(30)) {
            bench.set_drop_at_reset(rng.pct(50));
            bench.reset(rng.range(1, 3));
            in_total = bench.packets_in;
            out_total = bench.packets_out;
            // an input raising valid in the first cycle after reset
            bench.offer(rng.below(kInputs));
        }
    }
    bench.traffic.slot_period = 0;
    bench.drain();
    check.eq("packets out equal packets in since the last reset",
             bench.packets_out - out_total, bench.packets_in - in_total);
    check.expect(bench.packets_in > 3000, "random traffic moved");
}

// Rule 3 with two, three and four inputs held valid, and the empty-stage latency.
static void throughput_body(Checker& check, RouterBench& bench) {
    bench.reset(2);
    bench.traffic.ack_pct = 100;
    const unsigned masks[] = {0x3, 0x5, 0x9, 0x6, 0xA, 0xC, 0x7, 0xB, 0xD, 0xE, 0xF};
    for (unsigned mask : masks) {
        bench.traffic.input_mask = mask;
        bench.set_hold_inputs(true);
        bench.set_saturate(true);
        for (unsigned k = 0; k < kInputs; k++)
            if ((mask >> k) & 1) bench.offer(k);
        bool started = false;
        unsigned gaps = 0;
        for (unsigned n = 0; n < 400; n++) {
            bench.run(1);
            unsigned moved = __builtin_popcount(bench.last_transfers());
            if (started && moved == 0) gaps++;
            if (moved) started = true;
        }
        check.eq("input transfers missing at full rate", gaps, 0);
        check.expect(started, "held inputs were served");
        bench.set_saturate(false);
        bench.drain();
        bench.set_hold_inputs(false);
    }

    // one packet into an empty router: out_valid_o in the next cycle
    bench.traffic.input_mask = 0xF;
    bench.set_hold_inputs(true);
    for (unsigned trial = 0; trial < 40; trial++) {
        bench.run(6);
        unsigned k = bench.rng().below(kInputs);
        bench.offer(k);
        unsigned cycles_to_transfer = 0;
        while (!(bench.last_transfers() & (1u << k)) && cycles_to_transfer < 10) {
            bench.run(1);
            cycles_to_transfer++;
        }
        check.expect(cycles_to_transfer <= 4, "single packet accepted");
        check.expect(bench.out_valid(), "packet presented in the cycle after its acceptance");
        bench.run(3);
    }
    bench.set_hold_inputs(false);
    bench.drain();
}

// Reset alone, in mid-traffic with full output stage, and a valid in the first cycle after it.
static void reset_body(Checker& check, RouterBench& bench) {
    Rng& rng = bench.rng();
    for (unsigned trial = 0; trial < 60; trial++) {
        bench.set_drop_at_reset(trial % 2 == 0);
        bench.reset(rng.range(1, 4));
        for (unsigned k = 0; k < kInputs; k++)
            if (rng.pct(60)) bench.offer(k);
        bench.traffic.valid_pct = 60;
        bench.traffic.ack_pct = trial % 3 == 0 ? 0 : 50;
        bench.run(rng.range(1, 30));
    }
    bench.reset(2);
    bench.traffic.ack_pct = 80;
    bench.run(200);
    bench.drain();
    check.expect(bench.packets_out > 100, "traffic after the resets");
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
#if KSL_ROUTER_LEVEL1

KSL_TEST(router_level1_saturate, 20000) {
    RouterBench bench(context, check, seed);
    bench.traffic.corrupt_pct = 10;
    saturate_body(check, bench);
}

KSL_TEST(router_level1_random, 30000) {
    RouterBench bench(context, check, seed);
    random_body(check, bench, false);
}

KSL_TEST(router_level1_throughput, 20000) {
    RouterBench bench(context, check, seed);
    throughput_body(check, bench);
}

KSL_TEST(router_level1_reset, 20000) {
    RouterBench bench(context, check, seed);
    reset_body(check, bench);
}

// Source numbering and parity: every leaf payload on every input once.
KSL_TEST(router_level1_parity, 5000) {
    RouterBench bench(context, check, seed);
    bench.reset(2);
    bench.traffic.valid_pct = 100;
    bench.traffic.ack_pct = 100;
    bench.traffic.corrupt_pct = 50;
    bench.run(1500);
    bench.drain();
    check.expect(bench.packets_in > 1000, "payloads sent");
}

KSL_TEST(router_level1_heartbeat, 60000) {
    RouterBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.traffic.heartbeat_mode = true;
    bench.traffic.corrupt_pct = 10;
    bench.reset(2);
    bench.set_hold_inputs(true);
    bench.traffic.ack_pct = 100;

    // quiet router: one heartbeat per slot after the first
    bench.run(10);
    for (unsigned n = 0; n < 20; n++) {
        uint64_t before = bench.heartbeats_out;
        bench.step(true, true);
        bench.run(12);
        if (n > 0) check.eq("heartbeat per quiet slot", bench.heartbeats_out - before, 1);
    }

    // a packet between two slots suppresses the heartbeat of the second
    for (unsigned n = 0; n < 20; n++) {
        bench.step(true, true);
        bench.run(12);
        uint64_t before = bench.heartbeats_out;
        bench.offer(rng.below(kInputs));
        bench.run(12);
        bench.step(true, true);
        bench.run(12);
        check.eq("no heartbeat after a forwarded packet", bench.heartbeats_out - before, 0);
    }

    // with the output stalled, repeated quiet slots merge behind a full stage
    bench.drain();
    bench.set_hold_inputs(true);
    bench.step(true, true);
    bench.run(12);
    for (unsigned round = 0; round < 10; round++) {
        uint64_t before = bench.heartbeats_out;
        bench.force_ack(0);
        for (unsigned s = 0; s < 6; s++) {
            bench.step(true, true);
            bench.run(8);
        }
        bench.force_ack(-1);
        bench.run(20);
        uint64_t seen = bench.heartbeats_out - before;
        check.expect(seen >= 1 && seen <= 3, "stalled heartbeats merge (one pending, two in the stage)");
    }

    // a pending heartbeat waits while inputs hold valid, then never jumps ahead by more than one
    bench.set_hold_inputs(false);
    bench.traffic.valid_pct = 40;
    for (unsigned round = 0; round < 20; round++) {
        bench.traffic.slot_period = rng.range(4, 30);
        bench.traffic.ack_pct = rng.range(30, 100);
        bench.traffic.ack_registered = rng.pct(30);
        bench.set_slot_phase(rng.below(bench.traffic.slot_period));
        bench.run(1000);
    }
    bench.traffic.slot_period = 0;
    bench.drain();
    printf("  %llu heartbeats out, %llu eligible slots\n", (unsigned long long)bench.heartbeats_out,
           (unsigned long long)bench.eligible_slots);
    check.expect(bench.heartbeats_out > 40, "heartbeats seen");
}

#else

KSL_TEST(router_upper_saturate, 20000) {
    RouterBench bench(context, check, seed);
    saturate_body(check, bench);
}

KSL_TEST(router_upper_random, 30000) {
    RouterBench bench(context, check, seed);
    random_body(check, bench, false);
}

KSL_TEST(router_upper_throughput, 20000) {
    RouterBench bench(context, check, seed);
    throughput_body(check, bench);
}

KSL_TEST(router_upper_reset, 20000) {
    RouterBench bench(context, check, seed);
    reset_body(check, bench);
}

// Slots pulsed on an upper router must add no packet.
KSL_TEST(router_upper_no_heartbeat, 20000) {
    RouterBench bench(context, check, seed);
    bench.reset(2);
    bench.traffic.slot_period = 7;
    bench.traffic.valid_pct = 20;
    bench.run(3000);
    bench.set_hold_inputs(true);
    bench.run(500);
    bench.traffic.slot_period = 0;
    bench.drain();
    check.eq("packets out equal packets in", bench.packets_out, bench.packets_in);
}

#endif

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
