#pragma once

#include <string>
#include <vector>

#include "backend_check.h"

#if defined(CTG_BUILD_FULL)

namespace ctg::tests {

// FILES OF ONE APPLY

struct BackendFiles {
  std::string folder;
  std::string config;    // reg and table lines as programmed
  std::string schedule;  // model schedule of the run's frames
  std::string samples;   // CTGADC01, the pins as driven over every chirp window
  std::string backend;   // CTGBEF01, the model's back end with its kept list
  std::string cube;      // CTGCUB01, the model's cube writes, empty unless asked for
};

// Writes the files of a run's frames into folder, which is created. The
// configuration file is read back, and a back end that differs from the one
// programmed is a failure.
BackendFiles write_backend_files(TestContext& ctx, Device& device, const std::string& folder,
                                 const model::Config& config, const model::BackendConfig& backend, const FullRun& run,
                                 const std::vector<BackendFrame>& frames, bool cube);

// SCRIPTS

// Runs a script of dv/py with python3 and returns true when it exits with
// status 0. Its output goes into the case's log. The folder comes from
// CTG_PY_DIR, which the test makefile exports, and a script that cannot be
// started fails the case like one that fails its checks.
bool run_script(TestContext& ctx, const std::string& script, const std::vector<std::string>& arguments);

}  // namespace ctg::tests

#endif
