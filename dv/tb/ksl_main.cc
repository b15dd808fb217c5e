// ============================================================================
// ksl_main.cc : test list runner for the top-level testbench
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "ksl_harness.h"
#include "verilated.h"

namespace {

struct Worst {
  int detection = -1;
  int rollback = -1;
};

// Run-wide worst case of the per-test measurement lines
void scan_measurement(const char* line, Worst& worst) {
  char test[256];
  int cycles = 0;
  if (std::sscanf(line, "MEASURE %255s detection_latency %d cycles", test, &cycles) == 2)
    worst.detection = std::max(worst.detection, cycles);
  if (std::sscanf(line, "MEASURE %255s rollback_time %d cycles", test, &cycles) == 2)
    worst.rollback = std::max(worst.rollback, cycles);
}

// One test in a child process, so that a crash counts as a failure of that test alone
bool run_isolated(const TestCase& test, const std::string& program_dir, int wall_seconds, Worst& worst) {
  std::fflush(stdout);
  int pipe_ends[2];
  if (pipe(pipe_ends) != 0) {
    std::printf("FAIL %s (no pipe)\n", test.name);
    return false;
  }
  pid_t child = fork();
  if (child == 0) {
    close(pipe_ends[0]);
    dup2(pipe_ends[1], STDOUT_FILENO);
    close(pipe_ends[1]);
    alarm(static_cast<unsigned>(wall_seconds));
    TestResult result;
    result.name = test.name;
    try {
      test.body(program_dir, result);
    } catch (const std::exception& caught) {
      result.failures.push_back(std::string("exception: ") + caught.what());
    }
    for (const auto& text : ResponseMonitor::run_violations()) result.failures.push_back("response channel: " + text);
    for (const auto& note : result.notes) std::printf("NOTE %s: %s\n", test.name, note.c_str());
    for (const auto& failure : result.failures) std::printf("  %s: %s\n", test.name, failure.c_str());
    std::printf("%s %s\n", result.pass() ? "PASS" : "FAIL", test.name);
    std::fflush(stdout);
    _exit(result.pass() ? 0 : 1);
  }
  close(pipe_ends[1]);
  FILE* output = fdopen(pipe_ends[0], "r");
  char line[4096];
  while (output && std::fgets(line, sizeof line, output)) {
    std::fputs(line, stdout);
    scan_measurement(line, worst);
  }
  if (output) std::fclose(output);
  int status = 0;
  if (child < 0 || waitpid(child, &status, 0) < 0) {
    std::printf("FAIL %s (not started)\n", test.name);
    return false;
  }
  if (WIFSIGNALED(status)) {
    std::printf("FAIL %s (ended by signal %d)\n", test.name, WTERMSIG(status));
    return false;
  }
  return WIFEXITED(status) && WEXITSTATUS(status) == 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string program_dir = "progs";
  std::string list_file;
  std::vector<std::string> names;
  int wall_seconds = 600;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("--progs=", 0) == 0) program_dir = arg.substr(8);
    else if (arg.rfind("--list=", 0) == 0) list_file = arg.substr(7);
    else if (arg.rfind("--wall=", 0) == 0) wall_seconds = std::atoi(arg.c_str() + 7);
    else if (arg == "--names") {
      for (const auto& test : top_tests()) std::printf("%s\n", test.name);
      return 0;
    } else if (arg.rfind("+verilator+seed+", 0) == 0) {
      KslHarness::set_run_seed(static_cast<uint32_t>(std::strtoul(arg.c_str() + 16, nullptr, 10)));
    } else if (arg[0] != '+') {
      names.push_back(arg);
    }
  }
  Verilated::commandArgs(argc, argv);

  if (!list_file.empty()) {
    std::ifstream file(list_file);
    if (!file) {
      std::printf("FAIL test list %s cannot be read\n0 passed, 1 failed\n", list_file.c_str());
      return 1;
    }
    std::string line;
    while (std::getline(file, line)) {
      size_t hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      line.erase(0, line.find_first_not_of(" \t"));
      line.erase(line.find_last_not_of(" \t\r") + 1);
      if (!line.empty()) names.push_back(line);
    }
  }
  if (names.empty())
    for (const auto& test : top_tests()) names.push_back(test.name);

  int passed = 0, failed = 0;
  Worst worst;
  for (const auto& name : names) {
    const TestCase* found = nullptr;
    for (const auto& test : top_tests())
      if (name == test.name) found = &test;
    if (!found) {
      std::printf("FAIL %s (no such test)\n", name.c_str());
      failed++;
      continue;
    }
    if (run_isolated(*found, program_dir, wall_seconds, worst)) passed++;
    else failed++;
  }
  if (worst.detection >= 0) std::printf("MEASURE all detection_latency worst %d target <= 4\n", worst.detection);
  if (worst.rollback >= 0) std::printf("MEASURE all rollback_time worst %d target < 200\n", worst.rollback);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
