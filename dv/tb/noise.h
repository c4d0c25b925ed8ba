// =============================================================================
// noise.h  Phenomenological noise and ground truth
// =============================================================================

#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <vector>

#include "patch.h"

namespace tb {

// Small deterministic random source, same sequence on every host
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t bits() { return engine_(); }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(engine_() % limit) : 0; }
  int range(int low, int high) { return low + static_cast<int>(below(static_cast<uint32_t>(high - low + 1))); }
  double unit() { return static_cast<double>(engine_() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double probability) { return unit() < probability; }

 private:
  std::mt19937_64 engine_;
};

// True cumulative error of a patch, indexed by fixed qubit index
struct Truth {
  int distance = 0;
  std::vector<uint8_t> x_error;
  std::vector<uint8_t> z_error;
};

struct NoisyRound {
  std::vector<uint64_t> beats;
  bool final = false;
  Truth truth;
  int measurement_flips = 0;
  int data_flips = 0;
};

class Noise {
 public:
  Noise(const Patch& patch, uint64_t seed);

  void set_distance(int distance);
  int distance() const { return distance_; }
  void set_rates(double data_rate, double measurement_rate);

  // Rates of the errors seen by one graph, which for GRAPH_X are Z data
  // errors and X measurement flips
  void set_graph_rates(int graph, double data_rate, double measurement_rate);

  // Random values in the bits that the block must ignore
  void set_junk(bool enable) { junk_ = enable; }

  // Measurement flips forced into the next round, on top of the random ones
  void force_measurement_flips(int graph, const std::vector<int>& positions);
  void force_data_flip(int row, int col, bool x_error, bool z_error);

  // Applies one round of noise and measures every stabilizer. The final
  // readout has no measurement flips and starts a new patch afterwards.
  NoisyRound next(bool final);

  // Fresh patch with no error, as after a preparation or a reset
  void new_patch();

  // Parity of a stabilizer on the current truth
  int syndrome(int graph, int pos) const;

 private:
  const Patch& patch_;
  Random random_;
  int distance_;
  double data_rate_[2] = {0.0, 0.0};
  double measurement_rate_[2] = {0.0, 0.0};
  bool junk_ = false;
  Truth truth_;
  std::set<int> forced_[2];
};

}  // namespace tb
