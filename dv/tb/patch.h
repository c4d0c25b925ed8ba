// =============================================================================
// patch.h  Surface-code patch geometry for the testbench
// =============================================================================

#pragma once

#include <cstdint>
#include <utility>
#include <vector>

namespace tb {

constexpr int GRAPH_X = 0;
constexpr int GRAPH_Z = 1;

struct Qubit {
  int row = 0;
  int col = 0;
};

// Plaquette and qubit layout of one build. Kept apart from the reference
// model so that ground truth never depends on it.
class Patch {
 public:
  explicit Patch(int max_distance);

  int max_distance() const { return max_distance_; }
  int half_max() const { return half_max_; }
  int stab_max() const { return stab_max_; }
  int qubit_max() const { return qubit_max_; }
  int stab_beats() const { return stab_beats_; }
  int packet_beats() const { return packet_beats_; }

  // Stabilizer coordinates of a fixed position
  int row_of(int graph, int pos) const;
  int k_of(int graph, int pos) const;
  int column_of(int graph, int pos) const;
  int position(int graph, int row, int k) const;
  bool present(int graph, int distance, int pos) const;

  // Data qubits of a plaquette that exist at a distance
  std::vector<Qubit> qubits(int graph, int distance, int pos) const;

  // Plaquette touches only qubits inside a smaller patch
  bool inside(int graph, int pos, int distance) const;

  int fixed_index(int row, int col) const { return row * max_distance_ + col; }

 private:
  int max_distance_;
  int half_max_;
  int stab_max_;
  int qubit_max_;
  int stab_beats_;
  int packet_beats_;
};

}  // namespace tb
