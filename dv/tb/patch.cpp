// =============================================================================
// patch.cpp  Surface-code patch geometry for the testbench
// =============================================================================

#include "patch.h"

namespace tb {

Patch::Patch(int max_distance)
    : max_distance_(max_distance),
      half_max_((max_distance - 1) / 2),
      stab_max_((max_distance * max_distance - 1) / 2),
      qubit_max_(max_distance * max_distance),
      stab_beats_((stab_max_ + 63) / 64),
      packet_beats_(2 * stab_beats_) {}

int Patch::row_of(int graph, int pos) const {
  if (graph == GRAPH_X) return pos / half_max_;
  return pos / (half_max_ + 1) + 1;
}

int Patch::k_of(int graph, int pos) const {
  if (graph == GRAPH_X) return pos % half_max_;
  return pos % (half_max_ + 1);
}

int Patch::column_of(int graph, int pos) const {
  const int row = row_of(graph, pos);
  const int k = k_of(graph, pos);
  if (graph == GRAPH_X) return 2 * k + 2 - (row % 2);
  return 2 * k + 1 - (row % 2);
}

int Patch::position(int graph, int row, int k) const {
  if (graph == GRAPH_X) return row * half_max_ + k;
  return (row - 1) * (half_max_ + 1) + k;
}

bool Patch::present(int graph, int distance, int pos) const {
  if (pos < 0 || pos >= stab_max_) return false;
  const int half = (distance - 1) / 2;
  const int row = row_of(graph, pos);
  const int k = k_of(graph, pos);
  if (graph == GRAPH_X) return row <= distance && k < half;
  return row >= 1 && row <= distance - 1 && k <= half;
}

std::vector<Qubit> Patch::qubits(int graph, int distance, int pos) const {
  std::vector<Qubit> result;
  const int i = row_of(graph, pos);
  const int j = column_of(graph, pos);
  const int corners[4][2] = {{i - 1, j - 1}, {i - 1, j}, {i, j - 1}, {i, j}};
  for (const auto& corner : corners) {
    if (corner[0] >= 0 && corner[0] < distance && corner[1] >= 0 && corner[1] < distance)
      result.push_back({corner[0], corner[1]});
  }
  return result;
}

bool Patch::inside(int graph, int pos, int distance) const {
  const int i = row_of(graph, pos);
  const int j = column_of(graph, pos);
  return i <= distance - 1 && j <= distance - 1;
}

}  // namespace tb
