// =============================================================================
// tb_collector.cpp : fault collector testbench with reference model
// =============================================================================
#include "Vksl_fault_collector.h"
#include "ksl_unit.h"

static const unsigned kSources  = 160;
static const unsigned kInternal = 32;
static const unsigned kWatchdog = 12;
static const unsigned kEscalate = 1;
static const unsigned kModeSource = 21;

// Information bits defined per internal source; sources above 21 are reserved
static const unsigned kDefinedSources = 22;
static const uint32_t kInfoMask[kInternal] = {
    0x000000FFu, 0xFFFF000Fu, 0x000FFFFFu, 0x000000FFu, 0x000000FFu, 0, 0x00000FFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0x0000003Fu, 0,           0,           0,           0x0000001Fu, 0x00007FFFu, 0,
    0x0000033Fu, 0x0000003Fu, 0x000003FFu, 0,           0x0000033Fu, 0x00000007u,
};

// -----------------------------------------------------------------------------
// Inputs of one cycle
// -----------------------------------------------------------------------------
struct CollectorInput {
    bool     rst_n = true;
    uint32_t src   = 0;
    uint32_t info[kInternal] = {};
    bool     alarm_valid = false;
    unsigned alarm_src   = 0;
    unsigned alarm_kind  = 0;
    bool     wdg_service = false;
    bool     wdg_bad     = false;
    bool     ff_clear    = false;
    bool     reset_req_clear = false;
    uint32_t w1c_int = 0;
    uint32_t w1c_ext[4] = {};
};

// -----------------------------------------------------------------------------
// Reference model of the collector
// -----------------------------------------------------------------------------
struct CollectorModel {
    uint8_t  react[kSources] = {};
    bool     wdg_en    = false;
    uint32_t wdg_open  = 0;
    uint32_t wdg_close = 0x100000;
    bool     split     = false;   // split mode: a rollback reaction is a reset request

    // registered state as seen at the outputs
    bool     sticky[kSources] = {};
    bool     ff_valid = false;
    unsigned ff_src   = 0;
    uint32_t ff_info  = 0;
    bool     multi    = false;
    bool     reset_req = false;
    bool     fail_safe = false;
    bool     nmi = false, rollback = false, irq = false;
    bool     loopback = false;
    unsigned loopback_src = 0;

    // watchdog: cycles since the reference point, and a fault found this cycle
    uint64_t wdg_count   = 0;
    bool     wdg_pending = false;

    void reset() {
        for (auto& bit : sticky) bit = false;
        ff_valid = false;
        ff_src = 0;
        ff_info = 0;
        multi = reset_req = fail_safe = nmi = rollback = irq = loopback = false;
        loopback_src = 0;
        wdg_count = 0;
        wdg_pending = false;
    }

    // One clock edge. accepted tells whether the alarm packet was taken.
    void clock(const CollectorInput& in, bool accepted) {
        if (!in.rst_n) {
            reset();
            return;
        }
        bool fired[kSources] = {};
        uint32_t info[kSources] = {};
        for (unsigned s = 0; s < kDefinedSources; s++) {
            if ((in.src >> s) & 1) {
                fired[s] = true;
                info[s]  = in.info[s] & kInfoMask[s];
            }
        }
        if (wdg_pending) {
            if (!fired[kWatchdog]) info[kWatchdog] = 0;
            fired[kWatchdog] = true;
        }
        // an alarm or a level report fires its source, a heartbeat is dropped
        bool next_loopback = false;
        if (accepted && in.alarm_valid) {
            if (in.alarm_kind == 0 || in.alarm_kind == 3) fired[32 + in.alarm_src] = true;
            if (in.alarm_kind == 1) {
                next_loopback = true;
                loopback_src  = in.alarm_src;
            }
        }
        loopback = next_loopback;

        // watchdog detection for the next cycle
        bool detect = false;
        if (!wdg_en) {
            wdg_count = 0;
        } else {
            if (in.wdg_bad) detect = true;
            if (in.wdg_service) {
                if (wdg_count < wdg_open) detect = true;
                wdg_count = 1;
            } else if (wdg_count >= wdg_close) {
                detect = true;
                wdg_count = 1;
            } else {
                wdg_count++;
            }
        }
        wdg_pending = detect;

        // an enabled source acts, an external one only when its sticky bit rises
        bool acts[kSources] = {};
        for (unsigned s = 0; s < kSources; s++) {
            unsigned code = s == kEscalate ? 5 : react[s];
            acts[s] = fired[s] && code != 0 && (s < 32 || !sticky[s]);
        }

        unsigned count = 0, lowest = kSources;
        bool any_nmi = false, any_rollback = false, any_reset = false, any_failsafe = false;
        for (unsigned s = 0; s < kSources; s++) {
            if (!acts[s]) continue;
            count++;
            if (lowest == kSources) lowest = s;
            unsigned code = react[s];
            if (s == kEscalate) code = 5;
            if (code == 2) any_nmi = true;
            if (code == 3 && !split) any_rollback = true;
            if (code == 4 || (code == 3 && split)) any_reset = true;
            if (code >= 5) any_failsafe = true;
        }

        // sticky with W1C losing against a pulse
        for (unsigned s = 0; s < kSources; s++) {
            bool clear = s < 32 ? ((in.w1c_int >> s) & 1)
                                : ((in.w1c_ext[(s - 32) / 32] >> ((s - 32) % 32)) & 1);
            if (fired[s]) sticky[s] = true;
            else if (clear) sticky[s] = false;
        }

        // first fault and multiple flag
        bool held = ff_valid && !in.ff_clear;
        if (in.ff_clear) {
            ff_valid = false;
            ff_src   = 0;
            ff_info  = 0;
            multi    = false;
        }
        if (count) {
            if (held || count > 1) multi = true;
            if (!held) {
                ff_valid = true;
                ff_src   = lowest;
                ff_info  = lowest < 32 ? info[lowest] : 0;
            }
        }

        nmi      = any_nmi;
        rollback = any_rollback;
        if (any_reset) reset_req = true;
        else if (in.reset_req_clear) reset_req = false;
        if (any_failsafe) fail_safe = true;

        irq = false;
        for (unsigned s = 0; s < kSources; s++)
            if (sticky[s] && react[s] == 1 && s != kEscalate) irq = true;
    }
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class CollectorBench {
public:
    CollectorBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_fault_collector(context)) {
        dut_->clk = 0;
        dut_->eval();
        set_reactions_default();
    }
    ~CollectorBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    CollectorModel& model() { return model_; }
    Vksl_fault_collector& dut() { return *dut_; }
    uint64_t nmi_pulses = 0, rollback_pulses = 0, loopbacks = 0;

    void set_reactions_default() {
        const uint32_t words[4] = {0x11511553u, 0x11141551u, 0x00055153u, 0};
        for (unsigned s = 0; s < kSources; s++)
            model_.react[s] = s < 32 ? (words[s / 8] >> (4 * (s % 8))) & 7 : 1;
    }

    void step(const CollectorInput& request) {
        CollectorInput in = request;
        if (held_valid_) {
            in.alarm_valid = true;
            in.alarm_src   = held_src_;
            in.alarm_kind  = held_kind_;
        }
        drive(in);
        dut_->eval();
        bool accepted = in.alarm_valid && dut_->alarm_ack_o;
        held_valid_ = in.rst_n && in.alarm_valid && !accepted;
        held_src_   = in.alarm_src;
        held_kind_  = in.alarm_kind;
        if (in.rst_n && reset_seen_) check_outputs();
        last_failsafe_ = dut_->fail_safe_o;
        if (in.alarm_valid && in.rst_n && cycles_since_reset_ > 1)
            check_.eq("alarm_ack_o out of reset", dut_->alarm_ack_o, 1);
        model_.clock(in, accepted);
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
        if (!in.rst_n) {
            reset_seen_ = true;
            cycles_since_reset_ = 0;
        } else {
            cycles_since_reset_++;
        }
    }

    void idle(unsigned cycles) {
        for (unsigned i = 0; i < cycles; i++) step(CollectorInput{});
    }

    void reset(unsigned cycles = 3) {
        CollectorInput in;
        in.rst_n = false;
        for (unsigned i = 0; i < cycles; i++) step(in);
    }

    bool fail_safe_seen() const { return dut_->fail_safe_active_o; }

private:
    void drive(const CollectorInput& in) {
        dut_->rst_n     = in.rst_n;
        dut_->src_int_i = in.src;
        for (unsigned s = 0; s < kInternal; s++) dut_->src_info_i[s] = in.info[s];
        dut_->alarm_valid_i = in.alarm_valid;
        dut_->alarm_src_i   = in.alarm_src;
        dut_->alarm_kind_i  = in.alarm_kind;
        for (unsigned w = 0; w < 15; w++) dut_->react_i[w] = 0;
        for (unsigned s = 0; s < kSources; s++) put_bits(dut_->react_i, 3 * s, 3, model_.react[s]);
        dut_->wdg_en_i            = model_.wdg_en;
        dut_->wdg_open_i          = model_.wdg_open;
        dut_->wdg_close_i         = model_.wdg_close;
        dut_->wdg_service_i       = in.wdg_service;
        dut_->wdg_bad_i           = in.wdg_bad;
        dut_->ff_clear_i          = in.ff_clear;
        dut_->reset_req_clear_i   = in.reset_req_clear;
        dut_->w1c_int_i           = in.w1c_int;
        for (unsigned w = 0; w < 4; w++) dut_->w1c_ext_i[w] = in.w1c_ext[w];
        dut_->split_i             = model_.split;
    }

    void check_outputs() {
        const CollectorModel& m = model_;
        for (unsigned s = 0; s < 32; s++) {
            if (((dut_->sticky_int_o >> s) & 1) != m.sticky[s]) {
                check_.fail("sticky of source %u seen %u expected %u", s,
                            (dut_->sticky_int_o >> s) & 1, m.sticky[s]);
            }
        }
        for (unsigned a = 0; a < 128; a++) {
            if (get_bits(dut_->sticky_ext_o, a, 1) != m.sticky[32 + a])
                check_.fail("sticky of alarm %u seen %u", a, (unsigned)get_bits(dut_->sticky_ext_o, a, 1));
        }
        check_.checks += 2;
        check_.eq("ff_valid_o", dut_->ff_valid_o, m.ff_valid);
        if (m.ff_valid) {
            check_.eq("ff_src_o", dut_->ff_src_o, m.ff_src);
            check_.eq("ff_info_o", dut_->ff_info_o, m.ff_info);
        }
        check_.eq("multi_o", dut_->multi_o, m.multi);
        check_.eq("nmi_req_o", dut_->nmi_req_o, m.nmi);
        check_.eq("rollback_req_o", dut_->rollback_req_o, m.rollback);
        check_.eq("reset_req_o", dut_->reset_req_o, m.reset_req);
        check_.eq("irq_fault_o", dut_->irq_fault_o, m.irq);
        check_.eq("fail_safe_active_o", dut_->fail_safe_active_o, m.fail_safe);
        check_.eq("loopback_valid_o", dut_->loopback_valid_o, m.loopback);
        if (m.loopback) check_.eq("loopback_src_o", dut_->loopback_src_o, m.loopback_src);
        if (m.fail_safe) {
            check_.eq("fail_safe_o frozen", dut_->fail_safe_o, 0);
        } else if (cycles_since_reset_ == 0) {
            check_.eq("fail_safe_o first cycle after reset", dut_->fail_safe_o, 1);
        } else {
            check_.expect(dut_->fail_safe_o == 1 || dut_->fail_safe_o == 2, "fail_safe_o is 01 or 10");
            check_.eq("fail_safe_o toggles", dut_->fail_safe_o, last_failsafe_ ^ 3);
        }
        if (dut_->nmi_req_o) nmi_pulses++;
        if (dut_->rollback_req_o) rollback_pulses++;
        if (dut_->loopback_valid_o) loopbacks++;
    }

    Checker&                              check_;
    Rng                                   rng_;
    std::unique_ptr<Vksl_fault_collector> dut_;
    CollectorModel                        model_;
    bool                                  reset_seen_ = false;
    bool                                  held_valid_ = false;
    unsigned                              held_src_ = 0, held_kind_ = 0;
    uint64_t                              cycles_since_reset_ = 0;
    unsigned                              last_failsafe_ = 0;
};

// -----------------------------------------------------------------------------
// Random stimulus
// -----------------------------------------------------------------------------
static CollectorInput random_input(Rng& rng, unsigned source_pct, unsigned clear_pct,
                                   bool allow_failsafe_sources, const CollectorModel& model) {
    CollectorInput in;
    if (rng.pct(source_pct)) {
        unsigned count = rng.pct(75) ? 1 : rng.range(2, 5);
        for (unsigned n = 0; n < count; n++) {
            unsigned s = rng.below(32);
            if (!allow_failsafe_sources && (s == kEscalate || model.react[s] >= 5)) continue;
            in.src |= 1u << s;
            in.info[s] = rng.u32();
        }
    }
    if (rng.pct(source_pct)) {
        in.alarm_valid = true;
        in.alarm_src   = rng.below(128);
        in.alarm_kind  = rng.below(4);
        if (!allow_failsafe_sources && model.react[32 + in.alarm_src] >= 5) in.alarm_valid = false;
    }
    if (rng.pct(clear_pct)) in.w1c_int = rng.u32() & rng.u32();
    if (rng.pct(clear_pct)) in.w1c_ext[rng.below(4)] = rng.u32();
    if (rng.pct(clear_pct)) in.ff_clear = true;
    if (rng.pct(clear_pct)) in.reset_req_clear = true;
    return in;
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(collector_reactions, 50000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(3);

    // every code on internal and external sources
    for (unsigned code = 0; code < 8; code++) {
        for (unsigned trial = 0; trial < 6; trial++) {
            bench.reset();
            for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;
            unsigned source = trial < 4 ? rng.below(kDefinedSources) : 32 + rng.below(128);
            if (source == kEscalate) source = 2;
            bench.model().react[source] = code;
            bench.idle(2);
            uint64_t nmi = bench.nmi_pulses, rollback = bench.rollback_pulses;
            CollectorInput in;
            if (source < 32) {
                in.src = 1u << source;
                in.info[source] = rng.u32();
            } else {
                in.alarm_valid = true;
                in.alarm_src   = source - 32;
            }
            bench.step(in);
            bench.idle(4);
            bool sticky = source < 32 ? (bench.dut().sticky_int_o >> source) & 1
                                      : get_bits(bench.dut().sticky_ext_o, source - 32, 1);
            check.eq("sticky for code", sticky, 1);
            check.eq("first fault for code", bench.dut().ff_valid_o, code != 0);
            check.eq("multiple flag for code", bench.dut().multi_o, 0);
            check.eq("nmi pulses for code", bench.nmi_pulses - nmi, code == 2);
            check.eq("rollback pulses for code", bench.rollback_pulses - rollback, code == 3);
            check.eq("irq level for code", bench.dut().irq_fault_o, code == 1);
            check.eq("reset request for code", bench.dut().reset_req_o, code == 4);
            check.eq("fail-safe for code", bench.fail_safe_seen(), code >= 5);

            // interrupt drops after W1C, reset request after its clear
            CollectorInput clear;
            if (source < 32) clear.w1c_int = 1u << source;
            else clear.w1c_ext[(source - 32) / 32] = 1u << ((source - 32) % 32);
            clear.reset_req_clear = true;
            bench.step(clear);
            bench.idle(2);
            check.eq("irq after W1C", bench.dut().irq_fault_o, 0);
            check.eq("reset request after clear", bench.dut().reset_req_o, 0);
        }
    }

    // a reserved source is never taken, whatever its code
    for (unsigned source = kDefinedSources; source < kInternal; source++) {
        bench.reset();
        for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;
        bench.model().react[source] = 5;
        bench.idle(2);
        CollectorInput in;
        in.src = 1u << source;
        in.info[source] = rng.u32();
        bench.step(in);
        bench.idle(3);
        check.eq("reserved source sticky", (bench.dut().sticky_int_o >> source) & 1, 0);
        check.eq("reserved source first fault", bench.dut().ff_valid_o, 0);
        check.eq("reserved source fail-safe", bench.fail_safe_seen(), 0);
    }

    // escalation takes fail-safe whatever its code
    for (unsigned code = 0; code < 5; code++) {
        bench.reset();
        bench.set_reactions_default();
        bench.model().react[kEscalate] = code;
        bench.idle(2);
        CollectorInput in;
        in.src = 1u << kEscalate;
        bench.step(in);
        bench.idle(3);
        check.eq("escalation fail-safe", bench.fail_safe_seen(), 1);
    }

    // disabled alarms, repeats, level reports, loopback and heartbeat packets
    bench.reset();
    bench.set_reactions_default();
    for (unsigned a = 0; a < 128; a++) bench.model().react[32 + a] = rng.pct(50) ? 0 : 1 + rng.below(3);
    for (unsigned n = 0; n < 2000; n++) {
        CollectorInput in;
        if (rng.pct(60)) {
            in.alarm_valid = true;
            in.alarm_src   = rng.below(128);
            in.alarm_kind  = rng.below(4);
        }
        if (rng.pct(10)) in.w1c_ext[rng.below(4)] = rng.u32();
        if (rng.pct(5)) in.ff_clear = true;
        bench.step(in);
    }
    check.expect(bench.loopbacks > 50, "loopback packets delivered");

    // random internal traffic with non-fatal codes, reset in mid-traffic
    for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = rng.below(5);
    bench.model().react[kEscalate] = 5;
    for (unsigned n = 0; n < 4000; n++) {
        bench.step(random_input(rng, 30, 10, false, bench.model()));
        if (n == 2000) bench.reset(2);
    }
}

KSL_TEST(collector_capture, 50000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(3);
    for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;

    // simultaneous sources: lowest captured, multiple set
    for (unsigned n = 0; n < 200; n++) {
        CollectorInput clear;
        clear.ff_clear = true;
        clear.w1c_int  = 0xFFFFFFFFu;
        bench.step(clear);
        bench.idle(1);
        CollectorInput in;
        unsigned count = rng.range(1, 4);
        for (unsigned k = 0; k < count; k++) {
            unsigned s = rng.below(32);
            in.src |= 1u << s;
            in.info[s] = rng.u32();
        }
        if (rng.pct(30)) {
            in.alarm_valid = true;
            in.alarm_src   = rng.below(128);
        }
        bench.step(in);
        bench.idle(1);
        // a later single source sets multiple and keeps the first fault
        CollectorInput later;
        later.src = 1u << rng.below(32);
        bench.step(later);
        bench.idle(1);
    }

    // W1C against a pulse of the same source, clear against a new fault
    for (unsigned n = 0; n < 200; n++) {
        unsigned s = rng.below(32);
        CollectorInput in;
        in.src      = 1u << s;
        in.info[s]  = rng.u32();
        in.w1c_int  = 1u << s;
        in.ff_clear = rng.pct(50);
        bench.step(in);
        bench.idle(1);
        CollectorInput alarm;
        alarm.alarm_valid = true;
        alarm.alarm_src   = rng.below(128);
        alarm.w1c_ext[alarm.alarm_src / 32] = 1u << (alarm.alarm_src % 32);
        bench.step(alarm);
        bench.idle(1);
    }

    // random mix with every clear
    for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = rng.below(5);
    bench.model().react[kEscalate] = 5;
    for (unsigned n = 0; n < 8000; n++) {
        bench.step(random_input(rng, 40, 15, false, bench.model()));
        if (n == 5000) bench.reset(1);
    }
}

KSL_TEST(collector_disabled_and_repeat, 50000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    bench.idle(3);

    auto fire_internal = [&](unsigned source) {
        CollectorInput in;
        in.src          = 1u << source;
        in.info[source] = rng.u32();
        bench.step(in);
        bench.idle(2);
    };
    auto fire_external = [&](unsigned leaf, unsigned kind) {
        CollectorInput in;
        in.alarm_valid = true;
        in.alarm_src   = leaf;
        in.alarm_kind  = kind;
        bench.step(in);
        bench.idle(2);
    };
    auto clear_all = [&]() {
        CollectorInput in;
        in.ff_clear = true;
        in.reset_req_clear = true;
        in.w1c_int = 0xFFFFFFFFu;
        for (auto& word : in.w1c_ext) word = 0xFFFFFFFFu;
        bench.step(in);
        bench.idle(1);
    };

    for (unsigned round = 0; round < 40; round++) {
        bench.reset(2);
        bench.set_reactions_default();
        bench.idle(2);
        unsigned internal = rng.below(kDefinedSources);
        if (internal == kEscalate) internal = 0;
        unsigned leaf = rng.below(128);

        // a disabled source records its sticky bit and nothing else
        bench.model().react[internal] = 0;
        bench.model().react[32 + leaf] = 0;
        uint64_t rollback = bench.rollback_pulses;
        fire_internal(internal);
        fire_external(leaf, rng.pct(50) ? 0 : 3);
        check.eq("disabled internal sticky", (bench.dut().sticky_int_o >> internal) & 1, 1);
        check.eq("disabled external sticky", get_bits(bench.dut().sticky_ext_o, leaf, 1), 1);
        check.eq("disabled sources not captured", bench.dut().ff_valid_o, 0);
        check.eq("disabled sources set no multiple flag", bench.dut().multi_o, 0);
        check.eq("disabled sources take no interrupt", bench.dut().irq_fault_o, 0);

        // the code changed between firings: an internal source acts at once
        bench.model().react[internal] = 3;
        fire_internal(internal);
        check.eq("internal acts after the code change", bench.rollback_pulses - rollback, 1);
        check.eq("internal captured after the code change", bench.dut().ff_src_o, internal);

        // an external source with its sticky bit still set does nothing more
        bench.model().react[32 + leaf] = 3;
        fire_external(leaf, 0);
        fire_external(leaf, 3);
        check.eq("external repeat while sticky", bench.rollback_pulses - rollback, 1);
        check.eq("external repeat sets no multiple flag", bench.dut().multi_o, 0);

        // after a W1C of its sticky bit it acts again
        CollectorInput clear;
        clear.w1c_ext[leaf / 32] = 1u << (leaf % 32);
        bench.step(clear);
        bench.idle(1);
        fire_external(leaf, round % 2 ? 3 : 0);
        check.eq("external acts after W1C", bench.rollback_pulses - rollback, 2);
        check.eq("external after W1C sets the multiple flag", bench.dut().multi_o, 1);

        // a W1C in the cycle of the alarm leaves the bit set, so nothing acts
        CollectorInput both;
        both.alarm_valid = true;
        both.alarm_src   = leaf;
        both.w1c_ext[leaf / 32] = 1u << (leaf % 32);
        bench.step(both);
        bench.idle(2);
        check.eq("alarm against its own W1C", bench.rollback_pulses - rollback, 2);

        // a level report is an alarm of its source, first fault included
        clear_all();
        unsigned other = (leaf + 1 + rng.below(127)) % 128;
        bench.model().react[32 + other] = 4;
        fire_external(other, 3);
        check.eq("level report captured", bench.dut().ff_src_o, 32 + other);
        check.eq("level report reaction", bench.dut().reset_req_o, 1);
        fire_external(other, 3);
        check.eq("repeated level report", bench.dut().multi_o, 0);

        // heartbeats and loopbacks never touch a sticky bit
        clear_all();
        fire_external(other, 2);
        fire_external(other, 1);
        check.eq("heartbeat and loopback leave sticky clear", get_bits(bench.dut().sticky_ext_o, other, 1), 0);
        check.eq("heartbeat and loopback not captured", bench.dut().ff_valid_o, 0);
    }

    // random codes including 0, every packet kind, every clear
    for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = rng.pct(30) ? 0 : rng.below(5);
    bench.model().react[kEscalate] = rng.below(5);
    for (unsigned n = 0; n < 8000; n++) {
        bench.step(random_input(rng, 40, 15, false, bench.model()));
        if (rng.pct(1)) {
            unsigned s = rng.below(kSources);
            if (s != kEscalate) bench.model().react[s] = rng.below(5);
        }
    }
}

KSL_TEST(collector_watchdog, 200000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    bench.reset();
    for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;
    bench.model().react[kWatchdog] = 3;
    bench.idle(2);

    // services at the window edges, for several windows
    const uint32_t opens[]  = {0, 1, 5, 20};
    const uint32_t closes[] = {8, 30, 64};
    for (uint32_t open : opens) {
        for (uint32_t close : closes) {
            if (open >= close) continue;
            bench.reset(2);
            bench.model().wdg_open  = open;
            bench.model().wdg_close = close;
            bench.model().wdg_en    = true;
            const int offsets[] = {-1, 0};
            for (int base_is_close = 0; base_is_close < 2; base_is_close++) {
                for (int offset : offsets) {
                    int distance = (base_is_close ? (int)close + 1 : (int)open) + offset;
                    if (distance < 1) distance = 1;
                    // a correct service first sets the reference point
                    CollectorInput service;
                    service.wdg_service = true;
                    bench.idle(open + 1);
                    bench.step(service);
                    bench.idle(distance - 1);
                    bench.step(service);
                    bench.idle(close + 4);
                }
            }
            // no service at all: repeated missed windows
            bench.idle(3 * close + 5);
        }
    }
    check.expect(bench.rollback_pulses > 10, "watchdog faults raised");

    // wrong value, disable while counting, random services
    bench.reset(2);
    bench.model().wdg_open  = 10;
    bench.model().wdg_close = 40;
    bench.model().wdg_en    = true;
    for (unsigned n = 0; n < 20000; n++) {
        CollectorInput in;
        if (rng.pct(5)) in.wdg_service = true;
        else if (rng.pct(1)) in.wdg_bad = true;
        if (rng.pct(1)) bench.model().wdg_en = !bench.model().wdg_en;
        if (rng.pct(2)) in.w1c_int = 1u << kWatchdog;
        bench.step(in);
    }
}

KSL_TEST(collector_failsafe, 50000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    for (unsigned round = 0; round < 20; round++) {
        bench.reset(2);
        bench.set_reactions_default();
        bench.idle(rng.range(3, 30));
        check.eq("healthy before the fault", bench.fail_safe_seen(), 0);

        // fail-safe from an internal source, an alarm or escalation
        CollectorInput in;
        unsigned kind = round % 3;
        if (kind == 0) {
            in.src = 1u << 2;
        } else if (kind == 1) {
            bench.model().react[32 + 7] = 5 + rng.below(3);
            in.alarm_valid = true;
            in.alarm_src   = 7;
        } else {
            in.src = 1u << kEscalate;
        }
        bench.step(in);

        // every clear and further sources, the pair stays 00
        for (unsigned n = 0; n < 300; n++) {
            CollectorInput noise = random_input(rng, 30, 30, true, bench.model());
            noise.w1c_int = rng.u32();
            bench.step(noise);
            check.eq("fail_safe_o stays 00", bench.dut().fail_safe_o, 0);
        }
    }
    bench.reset(2);
    bench.idle(20);
}

// Split mode: a rollback reaction of any source is taken as a reset request,
// held until its clear, and no rollback request is sent. Lock mode keeps the
// rollback. Source 21 is taken like any internal source in both modes.
KSL_TEST(collector_split, 100000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();
    for (unsigned pass = 0; pass < 2; pass++) {
        bool split = pass == 0;
        bench.model().split = split;
        bench.reset(2);

        // every internal source but escalation, and a spread of alarms, with code 3
        std::vector<unsigned> sources;
        for (unsigned s = 0; s < kDefinedSources; s++)
            if (s != kEscalate) sources.push_back(s);
        for (unsigned n = 0; n < 12; n++) sources.push_back(32 + rng.below(128));
        for (unsigned source : sources) {
            bench.reset(2);
            for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;
            bench.model().react[source] = 3;
            bench.idle(2);
            uint64_t rollback = bench.rollback_pulses;
            CollectorInput in;
            if (source < 32) {
                in.src = 1u << source;
                in.info[source] = rng.u32();
            } else {
                in.alarm_valid = true;
                in.alarm_src   = source - 32;
                in.alarm_kind  = rng.pct(50) ? 0 : 3;
            }
            bench.step(in);
            bench.idle(3);
            check.eq("rollback pulses of a code 3 source", bench.rollback_pulses - rollback, split ? 0 : 1);
            check.eq("reset request of a code 3 source", bench.dut().reset_req_o, split);
            check.eq("first fault of a code 3 source", bench.dut().ff_src_o, source);
            check.eq("no fail-safe", bench.fail_safe_seen(), 0);

            // the request stays until FAULT_CLEAR bit 1, and a clear meeting a
            // new reaction leaves it set
            bench.idle(rng.range(1, 20));
            check.eq("reset request held", bench.dut().reset_req_o, split);
            if (source < 32) {
                CollectorInput both = in;
                both.reset_req_clear = true;
                bench.step(both);
                bench.idle(1);
                check.eq("clear against a new reaction", bench.dut().reset_req_o, split);
            }
            CollectorInput clear;
            clear.reset_req_clear = true;
            bench.step(clear);
            bench.idle(1);
            check.eq("reset request after its clear", bench.dut().reset_req_o, 0);
        }

        // source 21: sticky bit, capture with bits [2:0] of its word, reaction
        for (unsigned code = 0; code < 6; code++) {
            bench.reset(2);
            bench.set_reactions_default();
            bench.model().react[kModeSource] = code;
            bench.idle(2);
            uint64_t rollback = bench.rollback_pulses, nmi = bench.nmi_pulses;
            CollectorInput in;
            in.src = 1u << kModeSource;
            in.info[kModeSource] = 0xFFFFFFF8u | rng.range(1, 6);
            bench.step(in);
            bench.idle(3);
            check.eq("source 21 sticky bit", (bench.dut().sticky_int_o >> kModeSource) & 1, 1);
            check.eq("source 21 first fault", bench.dut().ff_valid_o, code != 0);
            if (code != 0) {
                check.eq("source 21 first-fault number", bench.dut().ff_src_o, kModeSource);
                check.eq("source 21 information word", bench.dut().ff_info_o, in.info[kModeSource] & 7u);
            }
            check.eq("source 21 interrupt", bench.dut().irq_fault_o, code == 1);
            check.eq("source 21 NMI", bench.nmi_pulses - nmi, code == 2);
            check.eq("source 21 rollback", bench.rollback_pulses - rollback, code == 3 && !split);
            check.eq("source 21 reset request", bench.dut().reset_req_o, code == 4 || (code == 3 && split));
            check.eq("source 21 fail-safe", bench.fail_safe_seen(), code >= 5);
            CollectorInput clear;
            clear.w1c_int = 1u << kModeSource;
            bench.step(clear);
            bench.idle(1);
            check.eq("source 21 sticky after W1C", (bench.dut().sticky_int_o >> kModeSource) & 1, 0);
        }

        // random traffic with rollback and reset codes in the mix
        bench.reset(2);
        for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = rng.pct(40) ? 3 : rng.below(5);
        bench.model().react[kEscalate] = 5;
        uint64_t rollback = bench.rollback_pulses;
        for (unsigned n = 0; n < 6000; n++) bench.step(random_input(rng, 30, 10, false, bench.model()));
        if (split) check.eq("no rollback request in split mode", bench.rollback_pulses - rollback, 0);
        else check.expect(bench.rollback_pulses - rollback > 100, "rollback requests in lock mode");
    }
}

// FF_INFO of each internal source holds exactly the fields of the
// information-word table of the Fault Collector section, built here from
// their bit ranges rather than from the model's masks.
struct InfoField {
    unsigned source, high, low;
};

static const InfoField kInfoFields[] = {
    {0, 7, 0},                                 // mismatch code
    {1, 3, 0},   {1, 31, 16},                  // cause, rollback count
    {2, 7, 0},   {2, 15, 8},   {2, 19, 16},    // sequence numbers, reason
    {3, 5, 0},   {3, 7, 6},                    // word, origin
    {4, 5, 0},   {4, 7, 6},
    {6, 11, 0},                                // CSR address
    {7, 31, 0},  {8, 31, 0},                   // address
    {9, 5, 0},                                 // P2 register index
    {13, 4, 0},                                // subtree
    {14, 7, 0},  {14, 11, 8},  {14, 13, 12}, {14, 14, 14},  // index, check, copy, not run
    {16, 5, 0},  {16, 9, 8},                   // field, copy
    {17, 5, 0},                                // field
    {18, 9, 0},                                // received packet
    {20, 5, 0},  {20, 9, 8},
    {21, 2, 0},                                // mode registers
};

static uint32_t table_mask(unsigned source) {
    uint32_t mask = 0;
    for (const InfoField& field : kInfoFields) {
        if (field.source != source) continue;
        for (unsigned bit = field.low; bit <= field.high; bit++) mask |= 1u << bit;
    }
    return mask;
}

KSL_TEST(collector_info_words, 50000) {
    CollectorBench bench(context, check, seed);
    Rng& rng = bench.rng();

    for (unsigned source = 0; source < kDefinedSources; source++) {
        const uint32_t words[] = {0xFFFFFFFFu, 0x00004000u, rng.u32(), rng.u32()};
        for (uint32_t word : words) {
            bench.reset(2);
            for (unsigned s = 0; s < kSources; s++) bench.model().react[s] = 0;
            bench.model().react[source] = 1;
            bench.idle(2);
            CollectorInput in;
            in.src          = 1u << source;
            in.info[source] = word;
            bench.step(in);
            bench.idle(2);
            check.eq("information word captured", bench.dut().ff_valid_o, 1);
            check.eq("information word source", bench.dut().ff_src_o, source);
            if (bench.dut().ff_info_o != (word & table_mask(source)))
                check.fail("source %u word 0x%08x: FF_INFO 0x%08x, table gives 0x%08x", source, word,
                           (unsigned)bench.dut().ff_info_o, word & table_mask(source));
            check.checks++;
        }
    }

    // a self-test check that could not run: comparator check of field 0
    bench.reset(2);
    bench.set_reactions_default();
    bench.idle(2);
    CollectorInput in;
    in.src = 1u << 14;
    in.info[14] = 0x00004100u;
    bench.step(in);
    bench.idle(2);
    check.eq("check not run, FF_SOURCE", bench.dut().ff_src_o, 14);
    check.eq("check not run, FF_INFO", bench.dut().ff_info_o, 0x00004100u);
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
