// =============================================================================
// main.cpp  Test selection and result line
// =============================================================================

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

namespace {

const char* plusarg(int argc, char** argv, const char* prefix) {
  const size_t length = std::strlen(prefix);
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix, length) == 0) return argv[i] + length;
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  if (plusarg(argc, argv, "+list")) {
    for (const tb::TestCase& test : tb::test_list()) {
      if (test.build == TB_MAX_DISTANCE) std::printf("%s\n", test.name);
    }
    return 0;
  }

  const char* name = plusarg(argc, argv, "+test=");
  if (!name) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+verilator+rand+reset+2] | +list\n", argv[0]);
    return 2;
  }

  const tb::TestCase* selected = nullptr;
  for (const tb::TestCase& test : tb::test_list()) {
    if (test.build == TB_MAX_DISTANCE && std::strcmp(test.name, name) == 0) selected = &test;
  }
  if (!selected) {
    std::printf("FAIL %s (no such test in the MAX_DISTANCE %d build)\n", name, TB_MAX_DISTANCE);
    return 1;
  }

  uint64_t seed = selected->seed;
  if (const char* text = plusarg(argc, argv, "+seed=")) seed = std::strtoull(text, nullptr, 0);

  std::printf("test %s, seed %llu, MAX_DISTANCE %d\n", selected->name, static_cast<unsigned long long>(seed),
              TB_MAX_DISTANCE);
  const auto start = std::chrono::steady_clock::now();
  bool passed = false;
  uint64_t cycles = 0;
  {
    tb::Harness harness(argc, argv, seed, selected->cycle_limit);
    if (plusarg(argc, argv, "+keep_going")) harness.scoreboard.keep_going(true);
    if (plusarg(argc, argv, "+trace")) {
      harness.scoreboard.trace(true);
      harness.trace = true;
    }
    try {
      selected->body(harness);
      passed = true;
    } catch (const std::exception& error) {
      std::printf("error: %s\n", error.what());
      std::printf("%s\n", harness.register_snapshot().c_str());
    }
    cycles = harness.cycle();
    std::printf("cycles %llu, packets %llu, records %llu, decodes checked %llu, APB transfers %llu (%llu reads checked)\n",
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(harness.packets_sent()),
                static_cast<unsigned long long>(harness.scoreboard.compared()),
                static_cast<unsigned long long>(harness.decodes_checked()),
                static_cast<unsigned long long>(harness.apb_transfers()),
                static_cast<unsigned long long>(harness.apb_reads_checked()));
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("%s %s (%.1f s, %.0f cycles/s)\n", passed ? "PASS" : "FAIL", selected->name, seconds,
              seconds > 0 ? cycles / seconds : 0.0);
  return passed ? 0 : 1;
}
