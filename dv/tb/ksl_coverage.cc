// ============================================================================
// ksl_coverage.cc : coverage data of one model, written at final
// ============================================================================
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The dump is bound to every module that can be a model's top, so only the
// instance right below the top writes. Its scope has one dot, as in
// "top.ksl_dual_top.u_coverage_dump" less the prefix, or two with it.
extern "C" void ksl_coverage_write(const char* scope) {
  const char* folder = std::getenv("KSL_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string name(scope);
  int dots = 0;
  for (char character : name) dots += character == '.';
  if (dots != 2) return;

  static int serial = 0;
  std::string file = std::string(folder) + "/" + std::to_string(getpid()) + "_" + std::to_string(serial++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(file);
}
