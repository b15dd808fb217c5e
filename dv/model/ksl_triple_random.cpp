// =============================================================================
// ksl_triple_random.cpp : random triple-build runs checked against the model
// =============================================================================
#include "ksl_triple_bench.h"

#include "verilated.h"

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

using namespace ksl_triple_model;

namespace {

constexpr uint64_t kFailSafeSettle = 1000;

struct Verdict {
    std::string              name;
    std::vector<std::string> failures;
};

void print(const Verdict& verdict) {
    for (size_t i = 0; i < verdict.failures.size() && i < 16; i++)
        std::printf("  %s: %s\n", verdict.name.c_str(), verdict.failures[i].c_str());
    std::printf("%s %s\n", verdict.failures.empty() ? "PASS" : "FAIL", verdict.name.c_str());
    std::fflush(stdout);
}

// -----------------------------------------------------------------------------
// Random settings of one seed
// -----------------------------------------------------------------------------
HarnessConfig seed_config(const std::string& directory, const std::string& program, uint32_t seed,
                          std::mt19937& random) {
    auto between = [&](int low, int high) { return low + static_cast<int>(random() % static_cast<uint32_t>(high - low + 1)); };
    HarnessConfig config;
    config.program_dir = directory;
    config.program = program;
    config.seed = seed;
    config.watchdog = 400000;

    config.system.read_min = between(1, 4);
    config.system.read_max = between(config.system.read_min, 32);
    config.system.write_min = between(1, 4);
    config.system.write_max = between(config.system.write_min, 32);
    config.system.ready_percent = between(30, 90);
    config.system.valid_percent = between(40, 95);
    config.system.reorder = between(0, 3) != 0;

    config.core.fetch_shape = static_cast<CoreConfig::FetchShape>(between(0, 2));
    config.core.store_retire = static_cast<CoreConfig::StoreRetire>(between(0, 3));
    config.core.rotate_data_ids = between(0, 1) != 0;
    config.core.max_delay = between(0, 3);
    config.core.ready_percent = between(40, 100);
    config.core.split_write_percent = between(0, 50);
    config.core.data_depth = between(1, 4);
    config.core.lookahead = between(4, 32);
    config.core.buffer_words = 2 * config.core.lookahead;
    return config;
}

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

// -----------------------------------------------------------------------------
// One run: fault-free, or one upset in one copy
// -----------------------------------------------------------------------------
Verdict run_part(const std::string& directory, const std::string& program, uint32_t seed, bool with_upset) {
    Verdict verdict;
    verdict.name = "triple_random." + program + (with_upset ? ".upset" : ".clean");
    std::mt19937 random(seed * 7919u + 17u);
    HarnessConfig config = seed_config(directory, program, seed, random);

    TripleProgram model;
    std::string error;
    if (!model.load(directory, program, config, error)) {
        verdict.failures.push_back("model: " + error);
        return verdict;
    }
    KslTripleHarness harness(config);
    if (!harness.loaded()) {
        verdict.failures.push_back("harness: " + harness.load_error());
        return verdict;
    }
    harness.reset();

    const UpsetTarget targets[] = {UpsetTarget::RETIRE_RD_DATA, UpsetTarget::DATA_AWADDR, UpsetTarget::DATA_WDATA,
                                   UpsetTarget::RETIRE_PC, UpsetTarget::DATA_ARADDR};
    if (with_upset) {
        Upset upset;
        upset.core = static_cast<int>(seed % ksl_triple::COPIES);
        upset.target = targets[random() % (sizeof targets / sizeof targets[0])];
        upset.bit = static_cast<int>(random() % 32);
        upset.cycle = harness.cycle() + 200 + random() % 2000;
        harness.arm_upset(upset);
        std::printf("NOTE %s: %s bit %d in copy %d from cycle %llu\n", verdict.name.c_str(),
                    upset_target_name(upset.target), upset.bit, upset.core,
                    static_cast<unsigned long long>(upset.cycle));
    }
    bool finished = run_to_end(harness, config.watchdog);
    if (!finished) verdict.failures.push_back("cycle watchdog expired (hang)");
    std::vector<std::string> failures = harness_failures(harness);
    verdict.failures.insert(verdict.failures.end(), failures.begin(), failures.end());
    std::vector<std::string> traffic = check_against_model(harness, model, true);
    verdict.failures.insert(verdict.failures.end(), traffic.begin(), traffic.end());

    const std::vector<VoteFrame>& frames = harness.frames();
    TripleReadback registers = read_collector(harness);
    if (!with_upset) {
        if (!frames.empty()) verdict.failures.push_back("the stand-ins differed without an upset");
        std::vector<std::string> collector = check_collector(TripleExpect(), registers);
        verdict.failures.insert(verdict.failures.end(), collector.begin(), collector.end());
        return verdict;
    }
    if (frames.empty()) {
        std::printf("NOTE %s: the upset changed no output\n", verdict.name.c_str());
        if (!harness.restores().empty()) verdict.failures.push_back("a restore ran without a difference");
        return verdict;
    }
    int resumed = 0;
    for (const RestoreSeen& restore : harness.restores())
        if (restore.resume) {
            resumed++;
            std::printf("MEASURE %s restore_time %d cycles\n", verdict.name.c_str(),
                        static_cast<int>(restore.resume - frames.front().cycle));
        }
    if (resumed != 1 || harness.restores().size() != 1)
        verdict.failures.push_back(std::to_string(harness.restores().size()) + " restores, " + std::to_string(resumed) +
                                   " resumed, expected one");
    if (harness.fail_safe_seen()) verdict.failures.push_back("fail-safe after a single upset");
    auto reports = harness.sources(ksl_triple::SRC_DISAGREE);
    if (reports.empty() || reports.front().cycle < frames.front().cycle ||
        reports.front().cycle > frames.front().cycle + ksl_triple::DETECTION_LIMIT)
        verdict.failures.push_back("source 16 not raised within the detection limit of the first difference");
    return verdict;
}

} // namespace

int main(int argc, char** argv) {
    std::string directory = "progs";
    std::vector<std::string> programs;
    for (int i = 1; i < argc; i++) {
        std::string argument = argv[i];
        if (argument.rfind("--progs=", 0) == 0) directory = argument.substr(8);
        else if (argument[0] != '+') programs.push_back(argument);
    }
    Verilated::commandArgs(argc, argv);
    int passed = 0, failed = 0;
    if (programs.empty()) {
        std::printf("FAIL triple_random (no program given)\n0 passed, 1 failed\n");
        return 1;
    }
    uint32_t seed = 1;
    for (const std::string& program : programs) {
        for (bool with_upset : {false, true}) {
            // Each run in its own process, so that a crash fails that run alone
            std::fflush(stdout);
            pid_t child = fork();
            if (child == 0) {
                Verdict verdict = run_part(directory, program, seed, with_upset);
                print(verdict);
                _exit(verdict.failures.empty() ? 0 : 1);
            }
            int status = 0;
            bool ok = child > 0 && waitpid(child, &status, 0) > 0 && WIFEXITED(status) && WEXITSTATUS(status) == 0;
            if (child > 0 && WIFSIGNALED(status))
                std::printf("FAIL triple_random.%s.%s (ended by signal %d)\n", program.c_str(),
                            with_upset ? "upset" : "clean", WTERMSIG(status));
            (ok ? passed : failed)++;
        }
        seed++;
    }
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
