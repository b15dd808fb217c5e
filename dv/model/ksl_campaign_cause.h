// =============================================================================
// ksl_campaign_cause.h : root cause of an unrecovered campaign upset
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "../tb/ksl_core.h"
#include "../tb/ksl_probe.h"

// -----------------------------------------------------------------------------
// Stand-in states before the fail-safe
// -----------------------------------------------------------------------------
// The fail-safe holds every core in reset, so the states are kept for the last
// few cycles and the oldest of them is read once the fail-safe is seen.
struct CopyState {
    bool        halted = false;
    bool        past_log = false;
    int         entry = 0;
    std::string fatal;
};

class CauseWatch {
public:
    static constexpr size_t kDepth = 8;

    template <typename Harness>
    void sample(Harness& harness, int copies) {
        if (frozen_) return;
        if (harness.fail_safe_seen()) {
            frozen_ = true;
            return;
        }
        Snapshot snapshot;
        snapshot.cycle = harness.cycle();
        snapshot.outstanding = harness.system().outstanding();
        for (int index = 0; index < copies; index++) {
            CoreStandIn& core = harness.core(index);
            CopyState state;
            state.halted = core.halted();
            state.past_log = core.finished() && core.fatal().empty();
            state.entry = core.position();
            if (!core.fatal().empty()) state.fatal = core.fatal().front();
            snapshot.copies.push_back(state);
        }
        history_.push_back(snapshot);
        if (history_.size() > kDepth) history_.pop_front();
    }

    bool frozen() const { return frozen_; }

    // Stand-ins just before the fail-safe, in words
    std::string copies_text() const {
        if (history_.empty()) return "no stand-in state recorded";
        const Snapshot& snapshot = history_.front();
        std::string text;
        for (size_t index = 0; index < snapshot.copies.size(); index++) {
            const CopyState& state = snapshot.copies[index];
            text += index ? ", copy " : "copy ";
            text += std::to_string(index);
            if (!state.fatal.empty()) text += " stopped (" + state.fatal + ")";
            else if (state.halted) text += " halted";
            else if (state.past_log) text += " past the end of its log, not halted";
            else text += " running at log entry " + std::to_string(state.entry);
        }
        return text + ", " + std::to_string(snapshot.outstanding) + " system transactions outstanding in cycle " +
               std::to_string(snapshot.cycle);
    }

private:
    struct Snapshot {
        uint64_t               cycle = 0;
        int                    outstanding = 0;
        std::vector<CopyState> copies;
    };
    std::deque<Snapshot> history_;
    bool                 frozen_ = false;
};

// -----------------------------------------------------------------------------
// Root cause from the collector sources and the stand-ins
// -----------------------------------------------------------------------------
// The escalation cause of source 1 names the step that failed; the stand-in
// states say what that step waited for. A stand-in's own report comes first,
// because it stops the run before the design can finish.
inline std::string campaign_root_cause(const std::string& symptom, const std::vector<ProbeEvent>& events,
                                       const CauseWatch& watch, bool triple) {
    if (symptom.empty()) return "";
    if (symptom.rfind("core ", 0) == 0) return "stand-in report before the restore replaced its state: " + symptom;
    if (symptom.rfind("cycle watchdog", 0) == 0) return "hang without fail-safe: " + watch.copies_text();
    if (symptom.rfind("fail-safe", 0) != 0) return symptom;

    const char* step = triple ? "restore" : "rollback";
    const ProbeEvent* escalation = nullptr;
    const ProbeEvent* majority = nullptr;
    int halt_timeouts = 0;
    for (const ProbeEvent& event : events) {
        if (event.kind != ProbeKind::Source) continue;
        if (event.value == 1 && !escalation) escalation = &event;
        if (event.value == 11) halt_timeouts++;
        if (triple && event.value == 17 && !majority) majority = &event;
    }
    if (majority)
        return "no majority in field " + std::to_string(majority->info & 0x3Fu) + " in cycle " +
               std::to_string(majority->cycle);
    if (!escalation) return "fail-safe without an escalation of the " + std::string(step) + ": " + watch.copies_text();

    std::string when = " (cycle " + std::to_string(escalation->cycle) + ")";
    switch (escalation->info & 0xFu) {
    case 1:
        return std::string("third ") + step + " within RB_WINDOW" + when + ", " + std::to_string(halt_timeouts) +
               " halt time-outs: " + watch.copies_text();
    case 2:
        return "uncorrectable shadow word in the restore stream" + when;
    case 3:
        return std::string(triple ? "quiesce point or drain" : "drain") + " not reached within DRAIN_TMO" + when + ": " +
               watch.copies_text();
    case 4:
        return "I/O log departure in the replay" + when;
    case 5:
        return std::string("no resume within RESTORE_TMO") + when + ": " + watch.copies_text();
    default:
        return "escalation with cause " + std::to_string(escalation->info & 0xFu) + when;
    }
}
