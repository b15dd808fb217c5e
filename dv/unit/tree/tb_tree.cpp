// =============================================================================
// tb_tree.cpp : alarm tree testbench against the packet rules
// =============================================================================
#include "Vksl_alarm_tree.h"
#include "ksl_unit.h"

static const unsigned kLeaves   = 128;
static const unsigned kSubtrees = 32;
static const unsigned kAlarm     = 0;
static const unsigned kLoopback  = 1;
static const unsigned kHeartbeat = 2;
static const unsigned kLevel     = 3;

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
struct Packet {
    unsigned source;
    unsigned kind;
};

struct TreeBench {
    Vksl_alarm_tree     dut;
    Checker&            check;
    bool                pins[kLeaves] = {};
    std::vector<Packet> packets;
    uint64_t            dead_count = 0;
    unsigned            dead_subtree = 0;

    TreeBench(VerilatedContext* context, Checker& checker) : dut(context), check(checker) {
        dut.clk         = 0;
        dut.rst_n       = 0;
        dut.inj_valid_i = 0;
        dut.lb_valid_i  = 0;
        dut.alarm_ack_i = 1;
        dut.hb_period_i = 1024;
        drive_pins();
        dut.eval();
    }
    ~TreeBench() { dut.final(); }

    void drive_pins() {
        for (unsigned k = 0; k < kLeaves; k++) put_bits(dut.alarm_i, k, 1, pins[k]);
    }

    // One clock; a packet offered with the acknowledge high is taken at the edge
    void step() {
        drive_pins();
        dut.clk = 0;
        dut.eval();
        if (dut.rst_n && dut.alarm_valid_o && dut.alarm_ack_i) {
            packets.push_back(Packet{dut.alarm_src_o, dut.alarm_kind_o});
        }
        if (dut.rst_n && dut.src_dead_o) {
            dead_count++;
            dead_subtree = dut.src_dead_info_o & 0x1f;
        }
        dut.clk = 1;
        dut.eval();
        check.tick();
    }

    void run(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step();
    }

    void reset() {
        dut.rst_n = 0;
        run(4);
        dut.rst_n = 1;
        packets.clear();
    }

    // Packets of one kind taken since the list was last cleared
    unsigned count(unsigned kind, int source = -1) const {
        unsigned n = 0;
        for (const Packet& p : packets) {
            if (p.kind == kind && (source < 0 || p.source == unsigned(source))) n++;
        }
        return n;
    }

    // Every heartbeat must name its subtree, a level report a high leaf
    void check_heartbeats() {
        for (const Packet& p : packets) {
            if (p.kind == kHeartbeat) check.eq("heartbeat source", p.source % 4, 0);
            if (p.kind == kLevel) check.expect(pins[p.source], "level report names a high leaf");
        }
    }
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Each rising pin reaches the collector once, as an alarm of its own leaf.
KSL_TEST(tree_alarm_sources, 20000) {
    TreeBench bench(context, check);
    Rng rng(seed);
    bench.reset();
    bench.run(8);

    for (unsigned round = 0; round < 48; round++) {
        unsigned leaf = rng.below(kLeaves);
        bench.packets.clear();
        bench.pins[leaf] = true;
        bench.run(12);
        check.eq("alarms of the raised leaf", bench.count(kAlarm, leaf), 1);
        check.eq("alarms in all", bench.count(kAlarm), 1);
        check.eq("loopbacks", bench.count(kLoopback), 0);
        bench.check_heartbeats();

        // a held level raises nothing more
        bench.run(20);
        check.eq("alarms while held", bench.count(kAlarm), 1);
        bench.pins[leaf] = false;
        bench.run(4);
    }
}

// Every subtree sends one heartbeat per period while silent and is never
// reported dead while the collector takes its packets.
KSL_TEST(tree_heartbeat, 20000) {
    TreeBench bench(context, check);
    const unsigned period = 256;
    bench.dut.hb_period_i = period;
    bench.reset();

    bench.run(3 * period);
    for (unsigned s = 0; s < kSubtrees; s++) {
        check.eq("heartbeats of a subtree in three periods", bench.count(kHeartbeat, 4 * s), 3);
    }
    check.eq("packets in all", bench.packets.size(), 3 * kSubtrees);
    bench.check_heartbeats();
    check.eq("dead-link reports", bench.dead_count, 0);

    // With the acknowledge low nothing is heard, so every subtree is
    // reported once after two silent periods and once only.
    bench.dut.alarm_ack_i = 0;
    bench.run(4 * period);
    check.eq("dead-link reports with the acknowledge low", bench.dead_count, kSubtrees);
}

// A loopback request gives exactly one loopback packet of the tested leaf,
// with the pin low and with the pin held high.
KSL_TEST(tree_loopback, 20000) {
    TreeBench bench(context, check);
    Rng rng(seed);
    bench.reset();
    bench.run(8);

    for (unsigned round = 0; round < 24; round++) {
        unsigned leaf = rng.below(kLeaves);
        bool     held = round & 1;
        if (held) {
            bench.pins[leaf] = true;
            bench.run(12);
        }
        bench.packets.clear();

        bench.dut.lb_valid_i = 1;
        bench.dut.lb_leaf_i  = leaf;
        bench.step();
        bench.dut.lb_valid_i = 0;
        bench.run(60);

        check.eq("loopbacks of the tested leaf", bench.count(kLoopback, leaf), 1);
        check.eq("loopbacks in all", bench.count(kLoopback), 1);
        check.eq("alarms during the test", bench.count(kAlarm), 0);
        bench.check_heartbeats();

        bench.pins[leaf] = false;
        bench.run(4);
    }
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
