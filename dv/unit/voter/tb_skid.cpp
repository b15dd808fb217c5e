// =============================================================================
// tb_skid.cpp : triple-build input queue testbench with reference model
// =============================================================================
#include "Vksl_gate_skid.h"
#include "ksl_unit.h"

#include <deque>

// -----------------------------------------------------------------------------
// Core output bundle offsets
// -----------------------------------------------------------------------------
static const unsigned kWords     = 12;
static const unsigned kIArvalid  = 0;
static const unsigned kIArid     = 1;
static const unsigned kIAraddr   = 3;
static const unsigned kAwvalid   = 57;
static const unsigned kAwid      = 58;
static const unsigned kAwaddr    = 60;
static const unsigned kAwsize    = 100;
static const unsigned kWvalid    = 113;
static const unsigned kWdata     = 114;
static const unsigned kWstrb     = 146;
static const unsigned kWlast     = 150;
static const unsigned kArvalid   = 152;
static const unsigned kArid      = 153;
static const unsigned kAraddr    = 155;
static const unsigned kArsize    = 195;

// The voted frame of T carries core 0's outputs of T-2
static const unsigned kVoteDelay = 2;

// -----------------------------------------------------------------------------
// Data requests in program order
// -----------------------------------------------------------------------------
struct Request {
    bool     write = false;
    uint32_t id    = 0;
    uint32_t addr  = 0;
    uint32_t data  = 0;
    uint32_t strb  = 0;
    // store halves: 0 together, 1 AW first, 2 W first, the second after gap cycles
    unsigned split = 0;
    unsigned gap   = 0;
};

struct CoreOut {
    uint32_t word[kWords] = {};
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
// Core 0 presents requests in program order: a request is first shown only
// after the one before it, one request per cycle, and each channel shows its
// own requests in order. The second half of a store follows its gap.
class SkidBench {
public:
    SkidBench(VerilatedContext* context, Checker& check, uint64_t seed)
        : check_(check), rng_(seed), dut_(new Vksl_gate_skid(context)) {
        dut_->clk = 0;
        dut_->eval();
        for (unsigned k = 0; k < kVoteDelay; k++) history_.push_back(CoreOut{});
    }
    ~SkidBench() { dut_->final(); }

    Rng& rng() { return rng_; }

    // Stimulus settings
    unsigned gate_ready_pct = 100;
    unsigned fetch_pct      = 0;
    unsigned hold_pct       = 0;

    // Results
    uint64_t data_taken   = 0;
    uint64_t fetch_taken  = 0;
    uint64_t ready_cycles = 0;
    uint64_t busy_cycles  = 0;
    uint64_t responses    = 0;
    uint64_t together     = 0;

    void add(const Request& request) {
        Item item;
        item.request = request;
        item.index   = next_index_++;
        program_.push_back(item);
    }

    bool idle() const { return program_.empty() && expect_.empty() && fetch_expect_.empty(); }

    // The top releases the cores one cycle after rst_n rises, when the
    // queue's own out-of-reset register is set.
    void reset(unsigned cycles) {
        dut_->rst_n = 0;
        for (unsigned k = 0; k < cycles; k++) step_clock();
        dut_->rst_n = 1;
        step_clock();
    }

    // One cycle: core 0 presents, the readies decide, the vote of two cycles
    // back reaches the queues, the gate side takes.
    void step() {
        bool hold     = rng_.pct(hold_pct);
        dut_->flush_i = 0;
        dut_->hold_i  = hold;
        dut_->eval();

        bool ar_ready = dut_->lead_data_arready_o;
        bool aw_ready = dut_->lead_data_awready_o;
        bool w_ready  = dut_->lead_data_wready_o;
        bool i_ready  = dut_->lead_instr_arready_o;

        CoreOut out;
        Shown shown = present(out);

        if (!hold && (shown.ar || shown.aw || shown.w)) {
            busy_cycles++;
            if (ar_ready && aw_ready && w_ready) ready_cycles++;
        }
        if (shown.ar && (shown.aw || shown.w)) together++;

        history_.push_back(out);
        const CoreOut& vote = history_.front();
        for (unsigned k = 0; k < kWords; k++) dut_->vote_i[k] = vote.word[k];
        dut_->vote_instr_bad_i   = 0;
        dut_->vote_data_ar_bad_i = 0;
        dut_->vote_data_wr_bad_i = 0;

        bool gate_ready       = rng_.pct(gate_ready_pct);
        dut_->g_data_arready  = gate_ready;
        dut_->g_data_awready  = gate_ready;
        dut_->g_data_wready   = gate_ready;
        dut_->g_instr_arready = rng_.pct(gate_ready_pct);
        dut_->eval();
        observe_gate();
        if (dut_->lead_data_bvalid_o) {
            responses++;
            if (check_.expect(!bid_expect_.empty(), "posted write response without a store"))
                check_.eq("posted BID", dut_->lead_data_bid_o, bid_expect_.front());
            if (!bid_expect_.empty()) bid_expect_.pop_front();
        }

        handshake(shown, shown.ar && ar_ready, shown.aw && aw_ready, shown.w && w_ready,
                  shown.fetch && i_ready);

        step_clock();
        history_.pop_front();
        cycle_++;
    }

    void finish(unsigned settle) {
        for (unsigned k = 0; k < settle && !idle(); k++) step();
        for (unsigned k = 0; k < 8; k++) step();
        check_.expect(program_.empty(), "core 0 still holds requests at the end");
        check_.expect(expect_.empty(), "data requests never reached the gate");
        check_.expect(fetch_expect_.empty(), "fetches never reached the gate");
        check_.expect(bid_expect_.empty(), "stores without a posted write response");
    }

private:
    struct Item {
        Request  request;
        uint64_t index   = 0;
        bool     started = false;
        uint64_t start   = 0;
        bool     ar_done = false;
        bool     aw_done = false;
        bool     w_done  = false;
        uint64_t first_taken = 0;
        bool     counted = false;
    };

    struct Shown {
        bool  ar = false, aw = false, w = false, fetch = false;
        Item* ar_item = nullptr;
        Item* aw_item = nullptr;
        Item* w_item  = nullptr;
    };

    // The half of a store shown first, and when each half may be shown
    static bool aw_first(const Request& r) { return r.split != 2; }
    static bool w_first(const Request& r) { return r.split != 1; }
    bool aw_due(const Item& item) const {
        return item.started && (aw_first(item.request) || cycle_ >= item.start + item.request.gap);
    }
    bool w_due(const Item& item) const {
        return item.started && (w_first(item.request) || cycle_ >= item.start + item.request.gap);
    }

    Shown present(CoreOut& out) {
        Shown shown;

        // channel heads: the oldest request owing a half on each channel
        Item* ar_head = nullptr;
        Item* aw_head = nullptr;
        Item* w_head  = nullptr;
        for (auto& item : program_) {
            const Request& r = item.request;
            if (!r.write && !item.ar_done && !ar_head) ar_head = &item;
            if (r.write && !item.aw_done && !aw_head) aw_head = &item;
            if (r.write && !item.w_done && !w_head) w_head = &item;
        }

        // the oldest request not yet shown starts when its first half's
        // channel is free
        for (auto& item : program_) {
            if (item.started) continue;
            const Request& r = item.request;
            bool free = r.write ? ((!aw_first(r) || aw_head == &item) && (!w_first(r) || w_head == &item))
                                : (ar_head == &item);
            if (free) {
                item.started = true;
                item.start   = cycle_;
            }
            break;
        }

        if (ar_head && ar_head->started) {
            const Request& r = ar_head->request;
            put_bits(out.word, kArvalid, 1, 1);
            put_bits(out.word, kArid, 2, r.id);
            put_bits(out.word, kAraddr, 32, r.addr);
            put_bits(out.word, kArsize, 3, 2);
            shown.ar      = true;
            shown.ar_item = ar_head;
        }
        if (aw_head && aw_due(*aw_head)) {
            const Request& r = aw_head->request;
            put_bits(out.word, kAwvalid, 1, 1);
            put_bits(out.word, kAwid, 2, r.id);
            put_bits(out.word, kAwaddr, 32, r.addr);
            put_bits(out.word, kAwsize, 3, 2);
            shown.aw      = true;
            shown.aw_item = aw_head;
        }
        if (w_head && w_due(*w_head)) {
            const Request& r = w_head->request;
            put_bits(out.word, kWvalid, 1, 1);
            put_bits(out.word, kWdata, 32, r.data);
            put_bits(out.word, kWstrb, 4, r.strb);
            put_bits(out.word, kWlast, 1, 1);
            shown.w      = true;
            shown.w_item = w_head;
        }

        // fetches, independent of the data port
        if (!fetch_valid_ && !program_.empty() && rng_.pct(fetch_pct)) {
            fetch_valid_ = true;
            fetch_addr_  = 0x80000000u + 4 * rng_.below(1024);
            fetch_id_    = rng_.below(4);
        }
        if (fetch_valid_) {
            put_bits(out.word, kIArvalid, 1, 1);
            put_bits(out.word, kIArid, 2, fetch_id_);
            put_bits(out.word, kIAraddr, 32, fetch_addr_);
            shown.fetch = true;
        }
        return shown;
    }

    void handshake(const Shown& shown, bool ar, bool aw, bool w, bool fetch) {
        if (fetch) {
            fetch_expect_.push_back({fetch_id_, fetch_addr_});
            fetch_valid_ = false;
            fetch_taken++;
        }
        if (ar) shown.ar_item->ar_done = true;
        if (aw) shown.aw_item->aw_done = true;
        if (w) shown.w_item->w_done = true;

        // program order is start order; a store's response is posted once
        // both halves are in
        while (!program_.empty()) {
            Item& head = program_.front();
            bool  done = head.request.write ? (head.aw_done && head.w_done) : head.ar_done;
            if (!done) break;
            expect_.push_back(head.request);
            data_taken++;
            if (head.request.write) bid_expect_.push_back(head.request.id);
            program_.pop_front();
        }
    }

    void observe_gate() {
        if (dut_->g_data_arvalid && dut_->g_data_awvalid)
            check_.fail("read and write shown together to the gate");
        if (dut_->g_data_awvalid != dut_->g_data_wvalid) check_.fail("AW and W shown apart to the gate");
        if (dut_->g_data_arvalid && dut_->g_data_arready) {
            if (check_.expect(!expect_.empty(), "read at the gate ahead of its program order")) {
                const Request& r = expect_.front();
                check_.expect(!r.write, "read at the gate where a write was next in program order");
                check_.eq("gate ARADDR", dut_->g_data_araddr, r.addr);
                check_.eq("gate ARID", dut_->g_data_arid, r.id);
                expect_.pop_front();
            }
        }
        if (dut_->g_data_awvalid && dut_->g_data_awready && dut_->g_data_wready) {
            if (check_.expect(!expect_.empty(), "write at the gate ahead of its program order")) {
                const Request& r = expect_.front();
                check_.expect(r.write, "write at the gate where a read was next in program order");
                check_.eq("gate AWADDR", dut_->g_data_awaddr, r.addr);
                check_.eq("gate AWID", dut_->g_data_awid, r.id);
                check_.eq("gate WDATA", dut_->g_data_wdata, r.data);
                check_.eq("gate WSTRB", dut_->g_data_wstrb, r.strb);
                expect_.pop_front();
            }
        }
        if (dut_->g_instr_arvalid && dut_->g_instr_arready) {
            if (check_.expect(!fetch_expect_.empty(), "fetch at the gate with nothing expected")) {
                check_.eq("gate fetch ARADDR", dut_->g_instr_araddr, fetch_expect_.front().second);
                check_.eq("gate fetch ARID", dut_->g_instr_arid, fetch_expect_.front().first);
                fetch_expect_.pop_front();
            }
        }
    }

    void step_clock() {
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        check_.tick();
    }

    Checker&                                  check_;
    Rng                                       rng_;
    std::unique_ptr<Vksl_gate_skid>           dut_;
    std::deque<CoreOut>                       history_;
    std::deque<Item>                          program_;
    std::deque<Request>                       expect_;
    std::deque<uint32_t>                      bid_expect_;
    std::deque<std::pair<uint32_t, uint32_t>> fetch_expect_;
    uint64_t                                  next_index_  = 0;
    uint64_t                                  cycle_       = 0;
    bool                                      fetch_valid_ = false;
    uint32_t                                  fetch_addr_  = 0;
    uint32_t                                  fetch_id_    = 0;
};

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------
enum class Mix { Loads, Stores, Alternate, Random };

static Request make_request(Rng& rng, bool write, bool split) {
    Request r;
    r.write = write;
    r.id    = rng.below(4);
    r.addr  = 0x80000000u + 4 * rng.below(4096);
    r.data  = rng.u32();
    r.strb  = rng.range(1, 15);
    if (write && split) {
        r.split = rng.below(3);
        r.gap   = r.split ? rng.range(1, 4) : 0;
    }
    return r;
}

static void add_stream(SkidBench& bench, Mix mix, unsigned count, bool split) {
    Rng& rng = bench.rng();
    for (unsigned k = 0; k < count; k++) {
        bool write = false;
        switch (mix) {
            case Mix::Loads: write = false; break;
            case Mix::Stores: write = true; break;
            case Mix::Alternate: write = (k & 1) != 0; break;
            case Mix::Random: write = rng.pct(40); break;
        }
        bench.add(make_request(rng, write, split));
    }
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// With a gate that always takes, every cycle in which core 0 presents a data
// request has all three data readies high, and one request is taken per cycle.
KSL_TEST(skid_rate, 100000) {
    const struct {
        const char* label;
        Mix         mix;
    } streams[] = {{"loads", Mix::Loads}, {"stores", Mix::Stores}, {"alternate", Mix::Alternate},
                   {"random", Mix::Random}};
    constexpr unsigned kCount = 2000;
    for (const auto& stream : streams) {
        SkidBench bench(context, check, seed);
        bench.reset(3);
        bench.fetch_pct = 100;
        add_stream(bench, stream.mix, kCount, false);
        uint64_t start = check.cycle;
        while (!bench.idle()) bench.step();
        uint64_t cycles = check.cycle - start;
        bench.finish(200);
        double rate = double(kCount) / double(cycles);
        printf("  %-9s %u requests in %llu cycles (%.3f a cycle), all readies high in %llu of %llu busy cycles, "
               "%llu fetches\n",
               stream.label, kCount, (unsigned long long)cycles, rate, (unsigned long long)bench.ready_cycles,
               (unsigned long long)bench.busy_cycles, (unsigned long long)bench.fetch_taken);
        check.expect(cycles <= kCount + 8, "the queues set the rate of the data port");
        check.expect(bench.ready_cycles == bench.busy_cycles, "a data ready was low while core 0 presented a request");
        check.expect(bench.fetch_taken + 8 >= cycles, "the queue set the rate of the instruction port");
    }
}

// Random gate stalls, holds and split stores: order, fields and posted
// responses against the program, with the queue checker bound.
KSL_TEST(skid_random, 400000) {
    SkidBench bench(context, check, seed);
    bench.reset(3);
    bench.gate_ready_pct = 45;
    bench.fetch_pct      = 60;
    bench.hold_pct       = 5;
    add_stream(bench, Mix::Random, 20000, true);
    while (!bench.idle()) bench.step();
    bench.finish(0);
    check.expect(bench.together >= 100, "too few cycles with a load and a store half shown together");
    printf("  %llu data requests, %llu fetches, %llu posted responses, %llu cycles with a load and a store half "
           "shown together\n",
           (unsigned long long)bench.data_taken, (unsigned long long)bench.fetch_taken,
           (unsigned long long)bench.responses, (unsigned long long)bench.together);
}

int main(int argc, char** argv) { return run_unit_main(argc, argv); }
