// =============================================================================
// ksl_alarm_traffic.h : random alarm traffic and self-test checks
// =============================================================================
#ifndef KSL_ALARM_TRAFFIC_H
#define KSL_ALARM_TRAFFIC_H

#include "ksl_bench.h"

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace ksl_model {

constexpr uint16_t kRegSelftestPeriod = 0x024;
constexpr uint16_t kRegInjAlarm       = 0x03C;
constexpr uint16_t kRegStStatus       = 0x0B0;
constexpr uint32_t kCtrlSelftest      = 0x7u;
constexpr uint32_t kSelftestPeriod    = 0x40u;

// -----------------------------------------------------------------------------
// Self-test
// -----------------------------------------------------------------------------
// CTRL bit 2 with a period shorter than a round, so rounds run back to back
// through the program's traffic.
void enable_selftest(HarnessConfig& config);
bool selftest_enabled(const HarnessConfig& config);

// Records, for every compare frame, the fields whose lowest bit differs
// between core 0 at t and core 1 at t+2, as the design compares them.
class LowBitWatch {
public:
    void start();   // before the harness reset; clears the collector probe
    void sample(KslHarness& harness);

    // A source 14 is legal only where a real difference in the flipped bit met
    // a comparator check. Each one seen must name such a field in its frame,
    // and the expectation then allows it with its interrupt.
    void allow_selftest_failures(Prediction& prediction, const Config& config, std::vector<std::string>& failures,
                                 std::vector<std::string>& notes) const;

private:
    std::vector<CoreOutputs>     leading_;
    std::map<uint64_t, uint64_t> frames_;   // cycle of core 1's copy -> field mask
};

// A run with the self-test on must reach the loopback checks of a round
void check_selftest_ran(KslHarness& harness, std::vector<std::string>& failures, std::vector<std::string>& notes);

// Fault-free run with the self-test on: the model and no source 14
bool selftest_clean_run(HarnessConfig config, const ProgramModel& program, uint64_t limit, std::string& detail);

// -----------------------------------------------------------------------------
// Alarm traffic
// -----------------------------------------------------------------------------
struct AlarmStimulus {
    uint64_t cycle   = 0;      // planned; the applied cycle replaces it
    unsigned leaf    = 0;
    bool     inject  = false;  // INJ_ALARM instead of a pin pulse
    bool     clear   = false;  // W1C of the leaf's sticky bit instead of an alarm
    unsigned high    = 2;      // pin high cycles
    bool     applied = false;
};

struct AlarmPlan {
    uint32_t                   react_ext[16] = {};
    std::vector<AlarmStimulus> stimuli;
};

// Random reactions (code 0 disables a source), pin pulses, INJ_ALARM writes and
// sticky-bit clears over a run of the given length. Leaves are often reused, so
// that alarms meet a sticky bit still set. NMI is never chosen, because it
// changes the program path that the trace follows. Fail-safe and reset request
// only with allow_stop.
AlarmPlan plan_alarms(std::mt19937& random, uint64_t start, uint64_t length, bool allow_stop);

// Alarm prediction on top of the program's fault-free collector expectation
struct AlarmExpect {
    uint32_t sticky[4] = {};
    unsigned acted = 0;
    unsigned repeats = 0;       // alarms that met their sticky bit set
    unsigned after_clear = 0;   // alarms of a leaf whose sticky bit software cleared
    std::map<unsigned, unsigned> deliveries;   // leaf -> alarm packets accepted
};
AlarmExpect predict_alarms(const AlarmPlan& plan, Prediction& prediction);

// Runs the program with the plan applied and checks it against the model
void alarm_run(HarnessConfig config, const ProgramModel& program, uint64_t length, std::mt19937& random, bool allow_stop,
               std::vector<std::string>& failures, std::vector<std::string>& notes);

} // namespace ksl_model

#endif
