// =============================================================================
// cq_coverage_dump.cpp  Coverage file name for each run
// =============================================================================

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// CQ_COVERAGE_DIR/CQ_COVERAGE_NAME[_test].dat, or Verilator's own file name
// when the directory is not set
extern "C" void cq_coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const char* directory = std::getenv("CQ_COVERAGE_DIR");
  if (!directory || !*directory) {
    context->coveragep()->write();
    return;
  }

  const char* name = std::getenv("CQ_COVERAGE_NAME");
  std::string file = std::string(directory) + "/" + (name && *name ? name : "run");
  const std::string test = context->commandArgsPlusMatch("test=");
  if (!test.empty()) file += "_" + test.substr(std::string("+test=").size());
  context->coveragep()->write(file + ".dat");
}
