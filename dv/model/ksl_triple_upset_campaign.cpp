// =============================================================================
// ksl_triple_upset_campaign.cpp : single-bit upsets into one triple-build stand-in
// =============================================================================
#include "ksl_triple_bench.h"

#include "ksl_campaign_cause.h"
#include "ksl_campaign_targets.h"
#include "ksl_workers.h"
#include "verilated.h"


#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

using namespace ksl_triple_model;

namespace {

constexpr double   kRecoveryTarget = 0.99;
constexpr int      kUpsetCore      = 0;
constexpr uint64_t kFailSafeSettle = 300;

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
struct Options {
    std::string              directory = "progs";
    std::vector<std::string> programs;
    int                      upsets = 10000;
    uint32_t                 seed = 1;
    int                      jobs = 2;
    std::string              target = "make -C dv triple-upset-campaign";
    int                      only = -1;
};

// Memory within 32 cycles and backpressure on every channel
HarnessConfig campaign_config(const Options& options, const std::string& program) {
    HarnessConfig config;
    config.program_dir = options.directory;
    config.program = program;
    config.seed = options.seed;
    config.watchdog = 100000;
    config.drain_cycles = 60;
    config.system.read_min = 1;
    config.system.read_max = 32;
    config.system.write_min = 1;
    config.system.write_max = 32;
    config.system.ready_percent = 70;
    config.system.valid_percent = 80;
    config.core.max_delay = 1;
    return config;
}

struct ProgramSetup {
    TripleProgram model;
    uint64_t      length = 0;
};

// -----------------------------------------------------------------------------
// One upset
// -----------------------------------------------------------------------------
struct Outcome {
    int         index = 0;
    bool        changed = false;
    bool        recovered = false;
    bool        collector_ok = true;
    bool        silent = false;
    bool        assertion = false;
    int         restore_time = -1;
    int         report_latency = -1;
    std::string upset;
    std::string cause;
    std::string root;
    std::string collector;
};

// Runs to the program's end and the end of any restore; a fail-safe or a stand-in's fatal error decides the
// outcome early
bool restore_open(KslTripleHarness& harness) {
    return !harness.restores().empty() && !harness.restores().back().resume_copy[ksl_triple::COPIES - 1];
}

bool run_to_end(KslTripleHarness& harness, uint64_t limit) {
    uint64_t start = harness.cycle();
    while (!harness.program_done() || restore_open(harness)) {
        if (harness.cycle() - start > limit) return false;
        for (int index = 0; index < ksl_triple::COPIES; index++)
            if (!harness.core(index).fatal().empty()) return true;
        if (harness.fail_safe_seen() && harness.cycle() > harness.fail_safe_cycle() + kFailSafeSettle) return true;
        harness.step(16);
    }
    return true;
}

Outcome run_upset(const Options& options, const std::vector<ProgramSetup>& programs, int index, bool detail = false) {
    Outcome outcome;
    outcome.index = index;
    std::mt19937 random(options.seed * 1000003u + static_cast<uint32_t>(index) * 2654435761u);
    const ProgramSetup& setup = programs[static_cast<size_t>(index) % programs.size()];
    HarnessConfig config = campaign_config(options, setup.model.name);

    Upset upset = draw_campaign_upset(random, kUpsetCore);

    std::ostringstream name;
    name << "upset " << index << " (" << setup.model.name << ", core " << upset.core << ", "
         << upset_target_name(upset.target);
    if (upset.target == UpsetTarget::REGISTER) name << " x" << upset.index;
    name << " bit " << upset.bit;

    KslTripleHarness harness(config);
    if (!harness.loaded()) {
        outcome.upset = name.str() + ")";
        outcome.changed = true;
        outcome.cause = "harness: " + harness.load_error();
        return outcome;
    }
    harness.reset();
    uint64_t start = harness.cycle();
    upset.cycle = start + 20 + random() % (setup.length > 120 ? setup.length - 100 : 20);
    harness.arm_upset(upset);
    CauseWatch watch;
    harness.on_cycle = [&watch](KslTripleHarness& running) { watch.sample(running, ksl_triple::COPIES); };
    name << " at cycle " << upset.cycle << ")";
    outcome.upset = name.str();

    bool finished = run_to_end(harness, setup.length * 4 + 5000);
    const std::vector<VoteFrame>& frames = harness.frames();
    outcome.changed = !frames.empty();
    if (detail) {
        for (size_t item = 0; item < frames.size() && item < 12; item++)
            std::printf("DETAIL frame %llu field %s copy %d\n", static_cast<unsigned long long>(frames[item].cycle),
                        ksl_triple::field_name(frames[item].field), frames[item].copy);
        for (const auto& event : harness.probe())
            if (event.kind == ProbeKind::Source)
                std::printf("DETAIL source %u info %s in cycle %llu\n", event.value, hex32(event.info).c_str(),
                            static_cast<unsigned long long>(event.cycle));
        for (const auto& restore : harness.restores())
            std::printf("DETAIL restore halt request %llu, %d core resets, resume %llu\n",
                        static_cast<unsigned long long>(restore.halt_request), restore.core_resets,
                        static_cast<unsigned long long>(restore.resume));
        std::printf("DETAIL stand-ins before the fail-safe: %s\n", watch.copies_text().c_str());
        std::printf("DETAIL program end %llu, run ended %llu\n",
                    static_cast<unsigned long long>(harness.system().tohost_cycle),
                    static_cast<unsigned long long>(harness.cycle()));
    }

    std::vector<std::string> failures = harness_failures(harness);
    if (!finished) failures.push_back("cycle watchdog expired (hang)");
    auto assertion = std::find_if(failures.begin(), failures.end(),
                                  [](const std::string& text) { return text.find("design assertion") == 0; });
    if (assertion != failures.end()) {
        outcome.assertion = true;
        failures.erase(assertion);
    }
    std::vector<std::string> model = check_against_model(harness, setup.model, true);
    failures.insert(failures.end(), model.begin(), model.end());

    int resumed = 0;
    for (const RestoreSeen& restore : harness.restores())
        if (restore.resume) resumed++;
    TripleReadback registers = read_collector(harness);
    bool fail_safe = harness.fail_safe_seen() || ((registers.fault_status >> 1) & 1u);

    std::string cause;
    if (!failures.empty()) cause = failures.front();
    else if (fail_safe)
        cause = "fail-safe (SRC_INT " + hex32(registers.src_int) + ", FF_SOURCE " +
                std::to_string(registers.ff_source & 0xFFu) + " info " + hex32(registers.ff_info) + ")";
    else if (outcome.changed && (harness.restores().size() != 1 || resumed != 1))
        cause = std::to_string(harness.restores().size()) + " restores, " + std::to_string(resumed) + " resumed";
    else if (!outcome.changed && !harness.restores().empty())
        cause = std::to_string(harness.restores().size()) + " restores without a difference";
    if (cause.empty() && outcome.changed)
        for (int copy = 0; copy < ksl_triple::COPIES; copy++)
            if (harness.core(copy).rewinds().size() != 1) cause = "core " + std::to_string(copy) + " not resumed once at a Spike state";

    if (outcome.changed) {
        outcome.recovered = cause.empty();
        outcome.cause = cause;
        outcome.upset += std::string(" first difference ") + ksl_triple::field_name(frames.front().field) + " of copy " +
                         std::to_string(frames.front().copy) + " at cycle " + std::to_string(frames.front().cycle);
        if (!harness.restores().empty() && harness.restores().front().resume)
            outcome.restore_time = static_cast<int>(harness.restores().front().resume - frames.front().cycle);
        auto reports = harness.sources(ksl_triple::SRC_DISAGREE);
        if (!reports.empty() && reports.front().cycle >= frames.front().cycle)
            outcome.report_latency = static_cast<int>(reports.front().cycle - frames.front().cycle);
    } else {
        outcome.silent = !cause.empty();
        outcome.cause = cause;
    }
    if (!outcome.recovered) outcome.root = campaign_root_cause(cause, harness.probe(), watch, true);

    // Collector registers against the model's prediction, reported on their own
    if (cause.empty()) {
        std::vector<std::string> collector = check_collector(predict_single_episode(frames), registers);
        outcome.collector_ok = collector.empty();
        for (size_t item = 0; item < collector.size() && item < 2; item++)
            outcome.collector += (item ? "; " : "") + collector[item];
    }
    return outcome;
}

std::string encode(const Outcome& outcome) {
    auto clean = [](std::string text) {
        for (char& c : text)
            if (c == '\t' || c == '\n') c = ' ';
        return text;
    };
    std::ostringstream line;
    line << outcome.index << '\t' << outcome.changed << '\t' << outcome.recovered << '\t' << outcome.collector_ok << '\t'
         << outcome.silent << '\t' << outcome.assertion << '\t' << outcome.restore_time << '\t'
         << outcome.report_latency << '\t' << clean(outcome.upset) << '\t' << clean(outcome.cause) << '\t'
         << clean(outcome.collector) << '\t' << clean(outcome.root) << '\n';
    return line.str();
}

bool decode(const std::string& line, Outcome& outcome) {
    std::vector<std::string> fields;
    std::istringstream input(line);
    for (std::string field; std::getline(input, field, '\t');) fields.push_back(field);
    if (fields.size() < 10) return false;
    outcome.index = std::atoi(fields[0].c_str());
    outcome.changed = fields[1] == "1";
    outcome.recovered = fields[2] == "1";
    outcome.collector_ok = fields[3] == "1";
    outcome.silent = fields[4] == "1";
    outcome.assertion = fields[5] == "1";
    outcome.restore_time = std::atoi(fields[6].c_str());
    outcome.report_latency = std::atoi(fields[7].c_str());
    outcome.upset = fields[8];
    outcome.cause = fields[9];
    outcome.collector = fields.size() > 10 ? fields[10] : "";
    outcome.root = fields.size() > 11 ? fields[11] : "";
    return true;
}

void report(bool pass, const std::string& name, const std::string& detail, int& passed, int& failed) {
    std::printf("%s %s%s%s\n", pass ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
    (pass ? passed : failed)++;
}

} // namespace

int main(int argc, char** argv) {
    Options options;
    for (int i = 1; i < argc; i++) {
        std::string argument = argv[i];
        if (argument.rfind("--progs=", 0) == 0) options.directory = argument.substr(8);
        else if (argument.rfind("--upsets=", 0) == 0) options.upsets = std::atoi(argv[i] + 9);
        else if (argument.rfind("--seed=", 0) == 0) options.seed = static_cast<uint32_t>(std::atoi(argv[i] + 7));
        else if (argument.rfind("--jobs=", 0) == 0) options.jobs = std::max(1, std::atoi(argv[i] + 7));
        else if (argument.rfind("--target=", 0) == 0) options.target = argument.substr(9);
        else if (argument.rfind("--only=", 0) == 0) options.only = std::atoi(argv[i] + 7);
        else if (argument[0] != '+') options.programs.push_back(argument);
    }
    Verilated::commandArgs(argc, argv);
    int passed = 0;
    int failed = 0;

    // Programs and their fault-free runs
    std::vector<ProgramSetup> programs;
    bool all_clean = !options.programs.empty();
    for (const std::string& name : options.programs) {
        ProgramSetup setup;
        HarnessConfig config = campaign_config(options, name);
        std::string error;
        if (!setup.model.load(options.directory, name, config, error)) {
            report(false, "triple_upset_campaign.clean." + name, "model: " + error, passed, failed);
            all_clean = false;
            continue;
        }
        KslTripleHarness harness(config);
        if (!harness.loaded()) {
            report(false, "triple_upset_campaign.clean." + name, harness.load_error(), passed, failed);
            all_clean = false;
            continue;
        }
        harness.reset();
        uint64_t start = harness.cycle();
        bool finished = run_to_end(harness, config.watchdog);
        setup.length = harness.cycle() - start;
        std::vector<std::string> failures = harness_failures(harness);
        if (!finished) failures.push_back("cycle watchdog expired");
        std::vector<std::string> model = check_against_model(harness, setup.model, true);
        failures.insert(failures.end(), model.begin(), model.end());
        if (!harness.frames().empty()) failures.push_back("the stand-ins differed without an upset");
        if (!harness.restores().empty()) failures.push_back("a restore ran without an upset");
        bool usable = failures.empty();
        for (size_t i = 1; i < failures.size() && i < 6; i++) std::printf("  %s: %s\n", name.c_str(), failures[i].c_str());
        report(usable, "triple_upset_campaign.clean." + name,
               usable ? std::to_string(setup.length) + " cycles" : failures.front(), passed, failed);
        all_clean &= usable;
        if (usable) programs.push_back(std::move(setup));
    }
    if (programs.empty()) {
        report(false, "triple_upset_campaign.recovery_rate", "no fault-free run matches the model, campaign not run",
               passed, failed);
        std::printf("%d passed, %d failed\n", passed, failed);
        return 1;
    }
    if (!all_clean)
        std::printf("NOTE triple_upset_campaign: upsets run on the %zu of %zu programs whose fault-free run passed\n",
                    programs.size(), options.programs.size());

    if (options.only >= 0) {
        Outcome outcome = run_upset(options, programs, options.only, true);
        std::printf("%s: changed %d recovered %d assertion %d restore %d report %d cause %s root cause %s collector %s\n",
                    outcome.upset.c_str(), outcome.changed, outcome.recovered, outcome.assertion, outcome.restore_time,
                    outcome.report_latency, outcome.cause.c_str(), outcome.root.c_str(), outcome.collector.c_str());
        return outcome.changed && !outcome.recovered;
    }

    // Upsets split over worker processes
    std::vector<Outcome> outcomes;
    for (const std::string& line :
         run_workers(options.jobs, options.upsets, [&](int index) { return encode(run_upset(options, programs, index)); })) {
        Outcome outcome;
        if (decode(line, outcome)) outcomes.push_back(outcome);
    }

    // Summary
    int ran = static_cast<int>(outcomes.size());
    int changed = 0, recovered = 0, silent = 0, collector_wrong = 0, assertions = 0;
    int worst_restore = -1, worst_report = -1, unreported = 0;
    std::map<std::string, int> causes, collector_causes;
    for (const Outcome& outcome : outcomes) {
        if (outcome.changed) {
            changed++;
            worst_restore = std::max(worst_restore, outcome.restore_time);
            worst_report = std::max(worst_report, outcome.report_latency);
            if (outcome.report_latency < 0) unreported++;
            if (outcome.recovered) {
                recovered++;
            } else {
                std::printf("NOT RECOVERED %s: %s; root cause: %s\n", outcome.upset.c_str(), outcome.cause.c_str(),
                            outcome.root.c_str());
                causes[outcome.root.substr(0, outcome.root.find_first_of(":("))]++;
            }
        } else if (outcome.silent) {
            silent++;
            std::printf("SILENT %s: %s; root cause: %s\n", outcome.upset.c_str(), outcome.cause.c_str(),
                        outcome.root.c_str());
        }
        if (outcome.assertion) {
            if (assertions < 20) std::printf("ASSERTION %s\n", outcome.upset.c_str());
            assertions++;
        }
        if (!outcome.collector_ok) {
            if (collector_wrong < 10) std::printf("COLLECTOR %s: %s\n", outcome.upset.c_str(), outcome.collector.c_str());
            collector_causes[outcome.collector.substr(0, outcome.collector.find_first_of(" "))]++;
            collector_wrong++;
        }
    }
    for (const auto& cause : causes) std::printf("CAUSE %5d  %s\n", cause.second, cause.first.c_str());
    for (const auto& cause : collector_causes) std::printf("COLLECTOR CAUSE %5d  %s\n", cause.second, cause.first.c_str());

    double rate = changed ? static_cast<double>(recovered) / changed : 0.0;
    char detail[320];
    std::snprintf(detail, sizeof detail,
                  "%d upsets run of %d planned, %d changed a voted output, %d masked and restored with identical "
                  "memory and device traffic, recovery rate %.2f%% (target at least %.0f%%), measured by: %s",
                  ran, options.upsets, changed, recovered, 100.0 * rate, 100.0 * kRecoveryTarget, options.target.c_str());
    std::printf("MEASURE triple_upset_campaign recovery_rate %.2f%%\n", 100.0 * rate);
    std::printf("MEASURE triple_upset_campaign restore time worst: %d cycles\n", worst_restore);
    std::printf("MEASURE triple_upset_campaign disagreement report latency worst: %d cycles\n", worst_report);
    report(ran == options.upsets, "triple_upset_campaign.all_upsets_ran",
           std::to_string(ran) + " of " + std::to_string(options.upsets), passed, failed);
    report(changed > 0 && rate >= kRecoveryTarget, "triple_upset_campaign.recovery_rate", detail, passed, failed);
    report(silent == 0, "triple_upset_campaign.no_silent_corruption",
           std::to_string(silent) + " upsets without a difference still changed the traffic, the image or the restore count",
           passed, failed);
    report(assertions == 0, "triple_upset_campaign.assertions",
           std::to_string(assertions) + " runs with a design assertion failure", passed, failed);
    report(unreported == 0 && worst_report >= 0 && worst_report <= ksl_triple::DETECTION_LIMIT,
           "triple_upset_campaign.report_latency",
           "worst " + std::to_string(worst_report) + " cycles (limit " + std::to_string(ksl_triple::DETECTION_LIMIT) +
               "), " + std::to_string(unreported) + " differences never reported",
           passed, failed);
    report(collector_wrong == 0, "triple_upset_campaign.collector",
           std::to_string(collector_wrong) + " runs with collector registers unlike the model", passed, failed);
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
