#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// parallel runs share a directory, so each one writes a file named after its pid
extern "C" void qh_coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const char* directory = std::getenv("QH_COVERAGE_DIR");
  if (directory && *directory) {
    context->coveragep()->write(std::string(directory) + "/top_" + std::to_string(getpid()) + ".dat");
  } else {
    context->coveragep()->write(context->coverageFilename());
  }
}
