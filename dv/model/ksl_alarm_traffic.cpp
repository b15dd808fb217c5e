// =============================================================================
// ksl_alarm_traffic.cpp : random alarm traffic and self-test checks
// =============================================================================
#include "ksl_alarm_traffic.h"

#include "../tb/ksl_probe.h"

#include <algorithm>
#include <cstdio>
#include <set>

namespace ksl_model {

namespace {

constexpr uint64_t kFailSafeSettle  = 3000;
constexpr uint64_t kLeafSpacing     = 500;   // same leaf again only after its alarm surely left
constexpr uint64_t kAlarmSpacing    = 60;    // any two stimuli, so the first fault is unambiguous
constexpr uint64_t kRollbackSpacing = 1500;  // collector rollbacks never meet a running one
constexpr unsigned kLeafLatency     = 5;
constexpr unsigned kDeliverySlack   = 40;
constexpr int      kFieldTotal      = 45;
constexpr uint32_t kKindLevel       = 3;

// Compare fields in index order, as in the compare table
void field_values(const CoreOutputs& a, uint64_t values[kFieldTotal]) {
    const uint64_t list[kFieldTotal] = {
        a.iarvalid, a.iarid, a.iaraddr, a.iarlen, a.iarsize, a.iarburst, a.iarlock, a.iarcache, a.iarprot, a.irready,
        a.awvalid, a.awid, a.awaddr, a.awlen, a.awsize, a.awburst, a.awlock, a.awcache, a.awprot,
        a.wvalid, a.wdata, a.wstrb, a.wlast, a.bready,
        a.arvalid, a.arid, a.araddr, a.arlen, a.arsize, a.arburst, a.arlock, a.arcache, a.arprot, a.rready,
        a.retire_valid, a.retire_pc, a.retire_insn, a.retire_rd_addr, a.retire_rd_data, a.retire_csr_we,
        a.retire_csr_addr, a.retire_csr_data, a.retire_trap, a.retire_cause,
        a.halt_ack};
    std::copy(list, list + kFieldTotal, values);
}

// Program end, a fatal stand-in error, a settled fail-safe or the watchdog
bool run_program(KslHarness& harness, uint64_t limit) {
    uint64_t start = harness.cycle();
    uint64_t fail_safe_since = 0;
    while (!harness.program_done()) {
        if (harness.cycle() - start > limit) return false;
        if (!harness.core(0).fatal().empty() || !harness.core(1).fatal().empty()) return true;
        harness.step(16);
        if (!harness.fail_safe_seen()) fail_safe_since = 0;
        else if (!fail_safe_since) fail_safe_since = harness.cycle();
        else if (harness.cycle() - fail_safe_since > kFailSafeSettle) return true;
    }
    return true;
}

std::string cycle_text(uint64_t cycle) { return std::to_string(static_cast<unsigned long long>(cycle)); }

} // namespace

// -----------------------------------------------------------------------------
// Self-test
// -----------------------------------------------------------------------------
void enable_selftest(HarnessConfig& config) {
    config.setup_writes.push_back({kRegSelftestPeriod, kSelftestPeriod});
    config.setup_writes.push_back({kRegCtrl, kCtrlSelftest});
}

bool selftest_enabled(const HarnessConfig& config) {
    bool on = false;
    for (const auto& write : config.setup_writes)
        if (write.first == kRegCtrl) on = (write.second & 4u) != 0;
    return on;
}

void LowBitWatch::start() {
    leading_.clear();
    frames_.clear();
    probe_events().clear();
}

void LowBitWatch::sample(KslHarness& harness) {
    leading_.push_back(harness.core(0).outputs());
    if (leading_.size() > 3) leading_.erase(leading_.begin());
    if (leading_.size() < 3) return;
    uint64_t left[kFieldTotal];
    uint64_t right[kFieldTotal];
    field_values(leading_.front(), left);
    field_values(harness.core(1).outputs(), right);
    uint64_t mask = 0;
    for (int field = 0; field < kFieldTotal; field++)
        if ((left[field] ^ right[field]) & 1u) mask |= uint64_t(1) << field;
    if (mask) frames_[harness.cycle()] = mask;
}

// Injection in frame c, judgement in c+1, source 14 in c+2
void LowBitWatch::allow_selftest_failures(Prediction& prediction, const Config& config,
                                          std::vector<std::string>& failures, std::vector<std::string>& notes) const {
    unsigned legal = 0;
    for (const ProbeEvent& event : probe_events()) {
        if (event.kind != ProbeKind::Source || event.value != kSrcSelftest) continue;
        unsigned check = (event.info >> 8) & 0xFu;
        unsigned field = event.info & 0xFFu;
        uint64_t frame = event.cycle >= 2 ? event.cycle - 2 : 0;
        auto found = frames_.find(frame);
        bool met = check == 1 && field < kFieldTotal && found != frames_.end() && ((found->second >> field) & 1u);
        if (!met) {
            failures.push_back("source 14 with " + hex32(event.info) + " in cycle " + cycle_text(event.cycle) +
                               " without a real difference in the flipped bit of that field");
            continue;
        }
        legal++;
        notes.push_back("real difference in the lowest bit of field " + std::to_string(field) + " met its comparator "
                        "check in cycle " + cycle_text(frame) + ", source 14 raised");
        CollectorExpect& expect = prediction.collector;
        expect.sticky_must |= 1u << kSrcSelftest;
        expect.sticky_may |= 1u << kSrcSelftest;
        FirstFault first;
        first.source = kSrcSelftest;
        first.info = info_word(kSrcSelftest, event.info);
        expect.first_fault.insert(first);
        if (config.reaction(kSrcSelftest) == kReactIrq) expect.irq_fault = Tri::kYes;
    }
    if (legal) prediction.collector.multiple = Tri::kEither;
}

void check_selftest_ran(KslHarness& harness, std::vector<std::string>& failures, std::vector<std::string>& notes) {
    uint32_t status = 0;
    if (!harness.apb_read(kRegStStatus, status)) {
        failures.push_back("ST_STATUS read answered PSLVERR");
        return;
    }
    // Loopbacks come last in a round, so one seen means its comparator checks were done
    unsigned rounds = status & 0xFFFFu;
    unsigned loopbacks = 0;
    for (const ProbeEvent& event : probe_events()) loopbacks += event.kind == ProbeKind::Loopback;
    notes.push_back("self-test on, " + std::to_string(rounds) + " rounds completed, " + std::to_string(loopbacks) +
                    " loopbacks");
    if (rounds == 0 && loopbacks == 0) failures.push_back("self-test on but no round reached its loopback checks");
}

bool selftest_clean_run(HarnessConfig config, const ProgramModel& program, uint64_t limit, std::string& detail) {
    enable_selftest(config);
    KslHarness harness(config);
    if (!harness.loaded()) {
        detail = harness.load_error();
        return false;
    }
    probe_events().clear();
    harness.reset();
    uint64_t start = harness.cycle();
    bool finished = run_program(harness, limit);
    uint64_t length = harness.cycle() - start;
    Observation observation = observe(harness, 0);
    std::vector<std::string> failures = harness_failures(harness);
    if (!finished) failures.push_back("cycle watchdog expired");
    CheckResult result = check_all(program.prediction, program.config, program.elf.memory, observation);
    failures.insert(failures.end(), result.failures.begin(), result.failures.end());
    for (const ProbeEvent& event : probe_events())
        if (event.kind == ProbeKind::Source && event.value == kSrcSelftest)
            failures.push_back("source 14 with " + hex32(event.info) + " in cycle " + cycle_text(event.cycle));
    std::vector<std::string> notes;
    check_selftest_ran(harness, failures, notes);
    detail = failures.empty() ? std::to_string(length) + " cycles, " + notes.front() : failures.front();
    return failures.empty();
}

// -----------------------------------------------------------------------------
// Alarm plan
// -----------------------------------------------------------------------------
AlarmPlan plan_alarms(std::mt19937& random, uint64_t start, uint64_t length, bool allow_stop) {
    AlarmPlan plan;

    // Mostly disabled and interrupt, a few rollbacks, reset request only with allow_stop
    unsigned reactions[128];
    for (unsigned leaf = 0; leaf < 128; leaf++) {
        unsigned pick = random() % 16;
        unsigned reaction = pick < 6 ? kReactDisabled : pick < 13 ? kReactIrq : pick < 15 ? kReactRollback : kReactReset;
        if (reaction == kReactReset && !allow_stop) reaction = kReactIrq;
        reactions[leaf] = reaction;
        plan.react_ext[leaf / 8] |= reaction << (4 * (leaf % 8));
    }

    unsigned wanted = 8 + random() % 17;
    uint64_t first = start + 400;
    uint64_t last = start + length * 8 / 10;
    std::vector<uint64_t> rollbacks;
    for (unsigned attempt = 0; attempt < 20 * wanted && plan.stimuli.size() < wanted; attempt++) {
        AlarmStimulus stimulus;
        stimulus.cycle = first + random() % (last > first ? last - first : 1);
        stimulus.leaf = random() % 128;
        if (!plan.stimuli.empty() && random() % 10 < 4) stimulus.leaf = plan.stimuli[random() % plan.stimuli.size()].leaf;
        unsigned pick = random() % 10;
        stimulus.inject = pick < 3;
        stimulus.clear = pick >= 8 && !plan.stimuli.empty();
        if (stimulus.clear) stimulus.leaf = plan.stimuli[random() % plan.stimuli.size()].leaf;
        stimulus.high = 2 + random() % 5;
        bool fits = true;
        for (const AlarmStimulus& other : plan.stimuli) {
            uint64_t gap = other.cycle > stimulus.cycle ? other.cycle - stimulus.cycle : stimulus.cycle - other.cycle;
            if (gap < kAlarmSpacing || (other.leaf == stimulus.leaf && gap < kLeafSpacing)) fits = false;
        }
        bool rollback = !stimulus.clear && reactions[stimulus.leaf] == kReactRollback;
        if (rollback) {
            // At most two, so that three within RB_WINDOW never escalate
            if (rollbacks.size() >= 2) fits = false;
            for (uint64_t cycle : rollbacks)
                if ((cycle > stimulus.cycle ? cycle - stimulus.cycle : stimulus.cycle - cycle) < kRollbackSpacing) fits = false;
        }
        if (!fits) continue;
        if (rollback) rollbacks.push_back(stimulus.cycle);
        plan.stimuli.push_back(stimulus);
    }

    // Fail-safe as the last stimulus, on a leaf not used before
    if (allow_stop) {
        AlarmStimulus stop;
        stop.cycle = start + length * 9 / 10;
        stop.leaf = random() % 128;
        for (unsigned tries = 0; tries < 128; tries++, stop.leaf = (stop.leaf + 1) % 128) {
            bool used = false;
            for (const AlarmStimulus& other : plan.stimuli) used = used || other.leaf == stop.leaf;
            if (!used) break;
        }
        stop.inject = random() % 2;
        stop.high = 3;
        plan.react_ext[stop.leaf / 8] &= ~(0xFu << (4 * (stop.leaf % 8)));
        plan.react_ext[stop.leaf / 8] |= unsigned(kReactFailSafe) << (4 * (stop.leaf % 8));
        plan.stimuli.push_back(stop);
    }
    std::sort(plan.stimuli.begin(), plan.stimuli.end(),
              [](const AlarmStimulus& a, const AlarmStimulus& b) { return a.cycle < b.cycle; });
    return plan;
}

// -----------------------------------------------------------------------------
// Alarm prediction
// -----------------------------------------------------------------------------
// Every applied alarm stimulus is one packet at the collector and sets its
// sticky bit. The collector model decides which ones act; external sources
// carry information word 0.
AlarmExpect predict_alarms(const AlarmPlan& plan, Prediction& prediction) {
    AlarmExpect alarms;
    CollectorExpect& expect = prediction.collector;
    bool internal_possible = !expect.first_fault.empty();
    bool internal_sure = expect.sticky_must != 0;
    Config reactions;
    for (unsigned word = 0; word < 16; word++) reactions.react_ext[word] = plan.react_ext[word];
    CollectorModel collector(reactions);
    bool first = true;
    std::set<unsigned> cleared;
    for (const AlarmStimulus& stimulus : plan.stimuli) {
        if (!stimulus.applied) continue;
        int source = kSrcInternal + static_cast<int>(stimulus.leaf);
        if (stimulus.clear) {
            if (collector.sticky(source)) cleared.insert(stimulus.leaf);
            collector.write_one_to_clear(1 + static_cast<int>(stimulus.leaf / 32), 1u << (stimulus.leaf % 32));
            continue;
        }
        alarms.deliveries[stimulus.leaf]++;
        alarms.repeats += collector.sticky(source);
        alarms.after_clear += cleared.erase(stimulus.leaf) != 0;
        std::vector<int> acted = collector.fire({{source, 0}});
        if (acted.empty()) continue;
        alarms.acted++;
        if (first) {
            FirstFault fault;
            fault.source = source;
            fault.info = 0;
            expect.first_fault.insert(fault);
            first = false;
        }
    }
    for (unsigned word = 0; word < 4; word++) alarms.sticky[word] = collector.sticky_word(1 + static_cast<int>(word));
    if (collector.irq_fault()) expect.irq_fault = Tri::kYes;
    expect.rollbacks_min += collector.rollback_requests;
    expect.rollbacks_max += collector.rollback_requests;
    if (collector.reset_request) expect.reset_request = Tri::kYes;
    if (collector.fail_safe) {
        expect.fail_safe = Tri::kYes;
        expect.traffic_complete = false;
    }
    if (alarms.acted >= 2 || (alarms.acted == 1 && internal_sure)) expect.multiple = Tri::kYes;
    else if (alarms.acted == 1 && internal_possible) expect.multiple = Tri::kEither;
    return alarms;
}

// -----------------------------------------------------------------------------
// Alarm run
// -----------------------------------------------------------------------------
void alarm_run(HarnessConfig config, const ProgramModel& program, uint64_t length, std::mt19937& random, bool allow_stop,
               std::vector<std::string>& failures, std::vector<std::string>& notes) {
    AlarmPlan plan = plan_alarms(random, 0, length, allow_stop);
    for (unsigned word = 0; word < 16; word++)
        config.setup_writes.push_back({static_cast<uint16_t>(kRegReactExt0 + 4 * word), plan.react_ext[word]});

    KslHarness harness(config);
    if (!harness.loaded()) {
        failures.push_back("harness: " + harness.load_error());
        return;
    }
    LowBitWatch watch;
    watch.start();
    harness.on_cycle = [&](KslHarness& running) { watch.sample(running); };
    harness.reset();
    uint64_t base = harness.cycle();

    // Stimuli in cycle order. One that the program end overtakes is not applied.
    uint32_t pins[4] = {0, 0, 0, 0};
    for (AlarmStimulus& stimulus : plan.stimuli) {
        uint64_t at = base + stimulus.cycle;
        while (harness.cycle() < at && !harness.program_done() && !harness.fail_safe_seen()) harness.step(1);
        if (harness.program_done() || harness.fail_safe_seen()) break;
        stimulus.cycle = harness.cycle();
        stimulus.applied = true;
        if (stimulus.clear) {
            if (!harness.apb_write(static_cast<uint16_t>(kRegSrcExt0 + 4 * (stimulus.leaf / 32)), 1u << (stimulus.leaf % 32)))
                failures.push_back("SRC_EXT write answered PSLVERR");
        } else if (stimulus.inject) {
            harness.unlock();
            if (!harness.apb_write(kRegInjAlarm, 0x80000000u | stimulus.leaf))
                failures.push_back("INJ_ALARM write answered PSLVERR");
        } else {
            pins[stimulus.leaf / 32] |= 1u << (stimulus.leaf % 32);
            harness.set_alarm_pins(pins);
            harness.step(stimulus.high);
            pins[stimulus.leaf / 32] &= ~(1u << (stimulus.leaf % 32));
            harness.set_alarm_pins(pins);
        }
        notes.push_back(std::string(stimulus.clear ? "sticky clear" : stimulus.inject ? "INJ_ALARM" : "pin") + " leaf " +
                        std::to_string(stimulus.leaf) + " at cycle " + cycle_text(stimulus.cycle) + ", reaction " +
                        std::to_string((plan.react_ext[stimulus.leaf / 8] >> (4 * (stimulus.leaf % 8))) & 7u));
    }
    harness.step(kDeliverySlack);
    bool finished = run_program(harness, config.watchdog);
    harness.on_cycle = nullptr;
    if (!finished) failures.push_back("cycle watchdog expired");

    // Prediction and the common checks
    Prediction prediction = program.prediction;
    AlarmExpect alarms = predict_alarms(plan, prediction);
    watch.allow_selftest_failures(prediction, program.config, failures, notes);
    Observation observation = observe(harness, 0);
    std::vector<std::string> run = harness_failures(harness);
    failures.insert(failures.end(), run.begin(), run.end());
    CheckResult result = check_all(prediction, program.config, program.elf.memory, observation);
    failures.insert(failures.end(), result.failures.begin(), result.failures.end());

    // External sticky bits
    for (unsigned word = 0; word < 4; word++) {
        uint32_t sticky = 0;
        if (!harness.apb_read(static_cast<uint16_t>(kRegSrcExt0 + 4 * word), sticky))
            failures.push_back("SRC_EXT" + std::to_string(word) + " read answered PSLVERR");
        else if (sticky != alarms.sticky[word])
            failures.push_back("SRC_EXT" + std::to_string(word) + " reads " + hex32(sticky) + ", model " +
                               hex32(alarms.sticky[word]));
    }

    // One accepted alarm packet per stimulus, no later than the slack allows
    std::map<unsigned, unsigned> delivered;
    for (const ProbeEvent& event : probe_events())
        if (event.kind == ProbeKind::Alarm && (event.value >> 7) == 0) delivered[event.value & 0x7Fu]++;
    for (const auto& entry : alarms.deliveries)
        if (delivered[entry.first] != entry.second)
            failures.push_back("leaf " + std::to_string(entry.first) + ": " + std::to_string(delivered[entry.first]) +
                               " alarm packets accepted, model " + std::to_string(entry.second));
    for (const auto& entry : delivered)
        if (!alarms.deliveries.count(entry.first))
            failures.push_back("leaf " + std::to_string(entry.first) + ": alarm accepted without a stimulus");
    for (const AlarmStimulus& stimulus : plan.stimuli) {
        if (!stimulus.applied || stimulus.clear) continue;
        bool timely = false;
        for (const ProbeEvent& event : probe_events())
            if (event.kind == ProbeKind::Alarm && event.value == stimulus.leaf && event.cycle >= stimulus.cycle &&
                event.cycle <= stimulus.cycle + kLeafLatency + kDeliverySlack)
                timely = true;
        if (!timely)
            failures.push_back("leaf " + std::to_string(stimulus.leaf) + ": no alarm within " +
                               std::to_string(kLeafLatency + kDeliverySlack) + " cycles of cycle " +
                               cycle_text(stimulus.cycle));
    }
    // A level report names a leaf whose synchronized pin was high shortly
    // before, from a pin pulse or from the two samples that INJ_ALARM replaces
    unsigned reports = 0;
    for (const ProbeEvent& event : probe_events()) {
        if (event.kind != ProbeKind::Alarm || (event.value >> 7) != kKindLevel) continue;
        reports++;
        bool high = false;
        for (const AlarmStimulus& stimulus : plan.stimuli)
            if (stimulus.applied && !stimulus.clear && stimulus.leaf == (event.value & 0x7Fu) &&
                event.cycle >= stimulus.cycle && event.cycle <= stimulus.cycle + stimulus.high + kLeafLatency + kDeliverySlack)
                high = true;
        if (!high)
            failures.push_back("level report of leaf " + std::to_string(event.value & 0x7Fu) + " in cycle " +
                               cycle_text(event.cycle) + " without a pin pulse or injection before it");
    }
    if (reports) notes.push_back(std::to_string(reports) + " level reports after pin pulses or injections");
    if (selftest_enabled(config)) check_selftest_ran(harness, failures, notes);
    unsigned applied = 0;
    for (const AlarmStimulus& stimulus : plan.stimuli) applied += stimulus.applied;
    notes.push_back(std::to_string(applied) + " of " + std::to_string(plan.stimuli.size()) + " alarm stimuli applied, " +
                    std::to_string(alarms.acted) + " acted, " + std::to_string(alarms.repeats) +
                    " met a set sticky bit, " + std::to_string(alarms.after_clear) + " followed a clear");
}

} // namespace ksl_model
