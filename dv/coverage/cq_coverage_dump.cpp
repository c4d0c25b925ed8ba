// =============================================================================
// cq_coverage_dump.cpp  Coverage file name for each run
// =============================================================================

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// CQ_COVERAGE_DIR/CQ_COVERAGE_NAME[_test].dat, or Verilator's own file name
// when the directory is not set
//
// The context is taken from the scope of the call, because a test that builds
// a second model leaves the thread context pointing at that model's context
// once it is gone.
extern "C" void cq_coverage_write() {
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope ? scope->contextp() : Verilated::threadContextp();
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
