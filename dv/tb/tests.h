// =============================================================================
// tests.h  Top-level test list
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace tb {

class Harness;

struct TestCase {
  const char* name;
  int build;                  // MAX_DISTANCE of the build that runs it
  uint64_t seed;
  uint64_t cycle_limit;       // watchdog
  void (*body)(Harness&);
};

const std::vector<TestCase>& test_list();

}  // namespace tb
