#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// One file per model and process, so tests that build several models keep every run.
extern "C" void ctg_coverage_write() {
  static int count = 0;
  const char* folder = std::getenv("CTG_COVERAGE_DIR");
  if (!folder || !*folder) return;
  const std::string name = std::string(folder) + "/run_" + std::to_string(getpid()) + "_" +
                           std::to_string(count++) + ".dat";
  // The calling model's own context, because a test may hold several models with a context each.
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope ? scope->contextp() : Verilated::threadContextp();
  context->coveragep()->write(name);
}
