// =============================================================================
// cq_geometry.cpp  Code geometry, positions and configuration banks
// =============================================================================

#include "cq_model.h"

namespace cqm {

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
Sizes::Sizes(int max_distance_in) {
  if (max_distance_in < 3 || max_distance_in > LARGEST_DISTANCE || (max_distance_in & 1) == 0)
    throw std::invalid_argument("unsupported MAX_DISTANCE");
  max_distance  = max_distance_in;
  half_max      = (max_distance - 1) / 2;
  stab_max      = (max_distance * max_distance - 1) / 2;
  qubit_max     = max_distance * max_distance;
  layer_max     = 2 * max_distance;
  stab_beats    = (stab_max + 63) / 64;
  packet_beats  = 2 * stab_beats;
  vertex_max    = layer_max * stab_max;
  spatial_edges = layer_max * qubit_max;
}

// -----------------------------------------------------------------------------
// Stabilizer coordinates
// -----------------------------------------------------------------------------
int stab_count(int distance) { return (distance * distance - 1) / 2; }

int record_beats(int distance) { return (HEADER_BITS + 2 * distance * distance + 63) / 64; }

bool stab_present(int graph, int distance, int row, int k) {
  int half = distance / 2;
  if (k < 0 || row < 0) return false;
  if (graph == GRAPH_X) return row <= distance && k < half;
  return row >= 1 && row < distance && k <= half;
}

int stab_column(int graph, int row, int k) {
  if (graph == GRAPH_X) return 2 * k + 2 - (row & 1);
  return 2 * k + 1 - (row & 1);
}

int stab_pos(const Sizes& sizes, int graph, int row, int k) {
  if (graph == GRAPH_X) return row * sizes.half_max + k;
  return (row - 1) * (sizes.half_max + 1) + k;
}

int pos_row(const Sizes& sizes, int graph, int pos) {
  if (graph == GRAPH_X) return pos / sizes.half_max;
  return pos / (sizes.half_max + 1) + 1;
}

int pos_k(const Sizes& sizes, int graph, int pos) {
  if (graph == GRAPH_X) return pos % sizes.half_max;
  return pos % (sizes.half_max + 1);
}

bool pos_present(const Sizes& sizes, int graph, int distance, int pos) {
  if (pos < 0 || pos >= sizes.stab_max) return false;
  return stab_present(graph, distance, pos_row(sizes, graph, pos), pos_k(sizes, graph, pos));
}

int qubit_index(const Sizes& sizes, int row, int col) { return row * sizes.max_distance + col; }

// -----------------------------------------------------------------------------
// Banks
// -----------------------------------------------------------------------------
Bank Bank::make_default(int max_distance) {
  Sizes sizes(max_distance);
  Bank bank;
  bank.max_distance = max_distance;
  bank.distance     = max_distance;
  bank.window       = max_distance;

  for (int c = 0; c < max_distance; c++) bank.cut[XFRAME][qubit_index(sizes, 0, c)] = true;
  for (int r = 0; r < max_distance; r++) bank.cut[ZFRAME][qubit_index(sizes, r, 0)] = true;

  for (int graph = 0; graph < 2; graph++)
    for (int pos = 0; pos < sizes.stab_max; pos++) {
      bool present = pos_present(sizes, graph, max_distance, pos);
      bank.valid_act[graph][pos]  = present;
      bank.valid_prep[graph][pos] = present;
    }
  return bank;
}

int Bank::validate() const {
  Sizes sizes(max_distance);

  if ((distance & 1) == 0 || distance < 3 || distance > max_distance) return REJECT_DISTANCE;
  if (window == 0 || window > max_distance) return REJECT_WINDOW;
  if (window < SUSTAIN_WINDOW_MIN[distance]) return REJECT_SUSTAIN;

  for (int graph = 0; graph < 2; graph++)
    for (int pos = 0; pos < sizes.stab_max; pos++) {
      if (pos_present(sizes, graph, distance, pos)) continue;
      if (dead_stab[graph][pos] || valid_act[graph][pos] || valid_prep[graph][pos]) return REJECT_MASK;
    }

  for (int n = 0; n < sizes.qubit_max; n++) {
    int row = n / max_distance;
    int col = n % max_distance;
    if (row < distance && col < distance) continue;
    if (dead_qubit[n]) return REJECT_MASK;
  }

  for (int n = 0; n < sizes.qubit_max; n++) {
    int row = n / max_distance;
    int col = n % max_distance;
    if (row < distance && col < distance) continue;
    if (cut[XFRAME][n] || cut[ZFRAME][n]) return REJECT_CUT;
  }
  return REJECT_NONE;
}

// -----------------------------------------------------------------------------
// Ordering
// -----------------------------------------------------------------------------
bool Vertex::operator<(const Vertex& other) const {
  if (layer != other.layer) return layer < other.layer;
  if (row != other.row) return row < other.row;
  return k < other.k;
}

bool Vertex::operator==(const Vertex& other) const {
  return layer == other.layer && row == other.row && k == other.k;
}

bool Toggle::operator<(const Toggle& other) const {
  if (layer != other.layer) return layer < other.layer;
  if (row != other.row) return row < other.row;
  return col < other.col;
}

bool Toggle::operator==(const Toggle& other) const {
  return layer == other.layer && row == other.row && col == other.col;
}

}  // namespace cqm
