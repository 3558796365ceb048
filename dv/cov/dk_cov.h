// ============================================================================
// dk_cov.h : coverage data file of one simulation
// ============================================================================

#pragma once

#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Every simulation writes its own file into DK_COV_DIR, named after its tag,
// process and context, so parallel runs and several cases of one process
// never overwrite each other.
inline void dk_cov_write(VerilatedContext* context, const char* tag) {
  static int count = 0;
  const char* dir = std::getenv("DK_COV_DIR");
  if (!dir || !*dir || !context) return;
  const std::string path = std::string(dir) + "/" + tag + "-" + std::to_string(getpid()) + "-" +
                           std::to_string(count++) + ".dat";
  context->coveragep()->write(path.c_str());
}
#else
class VerilatedContext;
inline void dk_cov_write(VerilatedContext*, const char*) {}
#endif
