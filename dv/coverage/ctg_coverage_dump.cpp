#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// One file per write and process
extern "C" void ctg_coverage_write() {
  static int count = 0;
  const char* folder = std::getenv("CTG_COVERAGE_DIR");
  if (!folder || !*folder) return;
  const std::string name = std::string(folder) + "/run_" + std::to_string(getpid()) + "_" +
                           std::to_string(count++) + ".dat";
  // Models of one test can share a context, and the points of a model outlive it there. The
  // first model to finish therefore writes every point while all models still exist, and then
  // drops them, so a later model never reads the counters of a deleted one.
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope ? scope->contextp() : Verilated::threadContextp();
  context->coveragep()->write(name);
  context->coveragep()->clear();
}
