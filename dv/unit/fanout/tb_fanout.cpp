// =============================================================================
// tb_fanout.cpp : input fan-out testbench with reference model
// =============================================================================
#include "Vksl_fanout.h"
#include "ksl_unit.h"

#include <deque>

// -----------------------------------------------------------------------------
// Core input bundle, in the order of the interface
// -----------------------------------------------------------------------------
struct Field {
    const char* name;
    unsigned    width;
    bool        control;
    unsigned    lo;
};

static std::vector<Field> build_fields() {
    std::vector<Field> fields = {
        {"i_arready", 1, true, 0},  {"i_rvalid", 1, true, 0},  {"i_rid", 2, false, 0},
        {"i_rdata", 32, false, 0},  {"i_rresp", 2, false, 0},  {"i_rlast", 1, false, 0},
        {"d_awready", 1, true, 0},  {"d_wready", 1, true, 0},  {"d_bvalid", 1, true, 0},
        {"d_bid", 2, false, 0},     {"d_bresp", 2, false, 0},  {"d_arready", 1, true, 0},
        {"d_rvalid", 1, true, 0},   {"d_rid", 2, false, 0},    {"d_rdata", 32, false, 0},
        {"d_rresp", 2, false, 0},   {"d_rlast", 1, false, 0},  {"halt_req", 1, true, 0},
        {"reg_we", 1, true, 0},     {"reg_addr", 5, false, 0}, {"reg_data", 32, false, 0},
        {"csr_we", 1, true, 0},     {"csr_addr", 12, false, 0}, {"csr_data", 32, false, 0},
        {"pc_we", 1, true, 0},      {"pc", 32, false, 0},      {"resume", 1, true, 0},
        {"irq", 64, false, 0},      {"nmi", 1, true, 0},       {"rst_n", 1, true, 0},
    };
    unsigned lo = 0;
    for (auto& f : fields) {
        f.lo = lo;
        lo += f.width;
    }
    return fields;
}

static const std::vector<Field> kFields = build_fields();
static const unsigned kBundleBits = 269;
static const unsigned kWords = 9;
static const unsigned kIrqField = 27, kNmiField = 28;

struct Bundle {
    uint32_t word[kWords] = {};
    uint64_t field(unsigned f) const {
        if (kFields[f].width == 64)
            return get_bits(word, kFields[f].lo, 32) | (get_bits(word, kFields[f].lo + 32, 32) << 32);
        return get_bits(word, kFields[f].lo, kFields[f].width);
    }
    void set_field(unsigned f, uint64_t value) {
        if (kFields[f].width == 64) {
            put_bits(word, kFields[f].lo, 32, value & 0xFFFFFFFFu);
            put_bits(word, kFields[f].lo + 32, 32, value >> 32);
        } else {
            put_bits(word, kFields[f].lo, kFields[f].width, value);
        }
    }
};

struct FanoutInput {
    bool     rst_n = true;
    Bundle   lead;
    uint64_t irq = 0;
    bool     nmi = false, react = false, taken = false, mask = false;
};

// -----------------------------------------------------------------------------
// Bench with reference model
// -----------------------------------------------------------------------------
class FanoutBench {
public:
    FanoutBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_fanout(context)) {
        dut_->clk = 0;
        dut_->eval();
    }
    ~FanoutBench() { dut_->final(); }

    Rng& rng() { return rng_; }
    uint64_t nmi_sets = 0;

    FanoutInput random_input(unsigned nmi_pct, unsigned mask_pct) {
        FanoutInput in;
        for (auto& w : in.lead.word) w = rng_.u32();
        in.lead.word[kWords - 1] &= (1u << (kBundleBits - 256)) - 1;
        in.irq   = (uint64_t(rng_.u32()) << 32) | rng_.u32();
        in.nmi   = rng_.pct(nmi_pct) ? !last_nmi_ : last_nmi_;
        in.react = rng_.pct(3);
        in.taken = rng_.pct(5);
        in.mask  = rng_.pct(mask_pct);
        return in;
    }

    void step(const FanoutInput& in) {
        dut_->rst_n = in.rst_n;
        for (unsigned w = 0; w < kWords; w++) dut_->lead_i[w] = in.lead.word[w];
        dut_->irq_i = in.irq;
        dut_->nmi_i = in.nmi;
        dut_->nmi_react_i = in.react;
        dut_->nmi_taken_i = in.taken;
        dut_->irq_mask_i = in.mask;
        dut_->eval();

        // copy 0: the bundle with the registered, masked interrupts; its NMI field is the latch
        Bundle copy0 = in.lead;
        copy0.set_field(kIrqField, in.mask ? 0 : irq_reg_);
        copy0.set_field(kNmiField, pending_ && !in.mask);
        if (reset_seen_) {
            check_.eq("nmi_pending_o", dut_->nmi_pending_o, pending_);
            compare_copy(0, copy0, false);
            // copy 1: copy 0 two cycles earlier; control bits idle just after reset
            if (history_.size() >= 2) {
                const auto& old = history_[history_.size() - 2];
                bool idle = !old.second || !history_.back().second;
                bool irq_known = irq_known_[irq_known_.size() - 2];
                compare_copy(1, old.first, idle, irq_known);
            }
        }

        // NMI latch and edge detector
        bool set = (in.nmi && !nmi_prev_) || in.react;
        irq_reg_ = in.irq;
        if (!in.rst_n) {
            pending_ = false;
            nmi_prev_ = false;
            reset_seen_ = true;
        } else {
            if (set) {
                pending_ = true;
                nmi_sets++;
            } else if (in.taken) {
                pending_ = false;
            }
            nmi_prev_ = in.nmi;
        }
        last_nmi_ = in.nmi;
        history_.push_back({copy0, in.rst_n});
        irq_known_.push_back(edges_ > 0);
        if (history_.size() > 4) history_.pop_front();
        if (irq_known_.size() > 4) irq_known_.pop_front();
        edges_++;

        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
    }

private:
    // A copy taken in reset shows idle control bits and any payload.
    // The interrupt register carries no reset and is undefined before the first edge.
    void compare_copy(unsigned copy, const Bundle& expected, bool idle, bool irq_known = true) {
        for (unsigned f = 0; f < kFields.size(); f++) {
            if (f == kIrqField && !irq_known) continue;
            uint64_t seen = 0;
            unsigned base = copy * kBundleBits + kFields[f].lo;
            if (kFields[f].width == 64) seen = get_bits(dut_->copy_o, base, 32) | (get_bits(dut_->copy_o, base + 32, 32) << 32);
            else seen = get_bits(dut_->copy_o, base, kFields[f].width);
            // payload carries no reset and keeps flowing through the stages
            uint64_t want = idle && kFields[f].control ? 0 : expected.field(f);
            check_.checks++;
            if (seen != want)
                check_.fail("copy %u field %s seen 0x%llx expected 0x%llx", copy, kFields[f].name,
                            (unsigned long long)seen, (unsigned long long)want);
        }
    }

    Checker&                     check_;
    Rng                          rng_;
    std::unique_ptr<Vksl_fanout> dut_;
    std::deque<std::pair<Bundle, bool>> history_;
    uint64_t irq_reg_ = 0;
    uint64_t edges_ = 0;
    std::deque<bool> irq_known_;
    bool pending_ = false, nmi_prev_ = false, last_nmi_ = false, reset_seen_ = false;
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
KSL_TEST(fanout_delay, 100000) {
    FanoutBench bench(context, check, seed);
    Rng& rng = bench.rng();
    for (unsigned round = 0; round < 20; round++) {
        // reset in mid-traffic, of one to four cycles, with the NMI pin high or low
        unsigned length = rng.range(1, 4);
        for (unsigned i = 0; i < length; i++) {
            FanoutInput in = bench.random_input(30, 20);
            in.rst_n = false;
            bench.step(in);
        }
        for (unsigned n = 0; n < 500; n++) bench.step(bench.random_input(n % 50 < 5 ? 50 : 4, 20));
    }
    check.expect(bench.nmi_sets > 100, "NMI requests exercised");
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
