// =============================================================================
// cq_engine.cpp  Growth, peeling and routing of one decode
// =============================================================================

#include <algorithm>
#include <numeric>
#include <sstream>

#include "cq_model.h"

namespace cqm {

namespace {

// -----------------------------------------------------------------------------
// Decoding graph of one window
// -----------------------------------------------------------------------------
struct LocalEdge {
  bool present   = false;
  bool time_edge = false;
  bool boundary  = false;
  int  neighbor  = -1;     // vertex address, -1 for a boundary
  int  id        = 0;      // edge address
  int  weight    = 0;
  bool dead      = false;  // dead qubit
  int  qubit_row = 0;
  int  qubit_col = 0;
  int  lower     = 0;      // lower layer of a time edge
  int  pos       = 0;
};

class Graph {
 public:
  Graph(const Bank& bank, int graph, const Geometry& geometry)
      : bank_(bank), sizes_(bank.max_distance), graph_(graph), geometry_(geometry) {
    if (geometry.distance != bank.distance) throw std::invalid_argument("geometry distance differs from bank");
    if (geometry.distance < 3 || geometry.distance > bank.max_distance || (geometry.distance & 1) == 0)
      throw std::invalid_argument("bad distance");
    if (geometry.layers < 1 || geometry.layers > sizes_.layer_max) throw std::invalid_argument("bad layer count");
    if (geometry.commit_layers < 1 || geometry.commit_layers > geometry.layers)
      throw std::invalid_argument("bad commit layer count");
    if (geometry.closure && geometry.commit_layers != geometry.layers)
      throw std::invalid_argument("closure must commit every layer");
  }

  int vertex_count() const { return geometry_.layers * sizes_.stab_max; }
  int edge_count() const { return sizes_.spatial_edges + sizes_.layer_max * sizes_.stab_max; }

  int address(const Vertex& v) const { return v.layer * sizes_.stab_max + stab_pos(sizes_, graph_, v.row, v.k); }

  Vertex vertex(int address) const {
    int pos = address % sizes_.stab_max;
    return Vertex{address / sizes_.stab_max, pos_row(sizes_, graph_, pos), pos_k(sizes_, graph_, pos)};
  }

  bool live(int layer, int row, int k) const {
    if (layer < 0 || layer >= geometry_.layers) return false;
    if (!stab_present(graph_, geometry_.distance, row, k)) return false;
    return !bank_.dead_stab[graph_][stab_pos(sizes_, graph_, row, k)];
  }

  bool live(const Vertex& v) const { return live(v.layer, v.row, v.k); }

  // Plaquette (i, j) of this graph's type, or false
  bool plaquette_stab(int i, int j, int& k) const {
    int d = geometry_.distance;
    if (graph_ == GRAPH_X) {
      if (i < 0 || i > d || j < 1 || j > d - 1 || ((i + j) & 1) != 0) return false;
      k = (j - 2 + (i & 1)) / 2;
    } else {
      if (i < 1 || i > d - 1 || j < 0 || j > d || ((i + j) & 1) != 1) return false;
      k = (j - 1 + (i & 1)) / 2;
    }
    return stab_present(graph_, d, i, k);
  }

  void edges(const Vertex& v, LocalEdge out[6]) const {
    int d   = geometry_.distance;
    int i   = v.row;
    int j   = stab_column(graph_, v.row, v.k);
    int pos = stab_pos(sizes_, graph_, v.row, v.k);

    // spatial edges
    static const int qubit_dr[4] = {-1, -1, 0, 0};
    static const int qubit_dc[4] = {-1, 0, -1, 0};
    static const int plaq_di[4]  = {-1, -1, 1, 1};
    static const int plaq_dj[4]  = {-1, 1, -1, 1};
    for (int e = 0; e < 4; e++) {
      LocalEdge& edge = out[e];
      edge = LocalEdge();
      int r = i + qubit_dr[e];
      int c = j + qubit_dc[e];
      if (r < 0 || r >= d || c < 0 || c >= d) continue;
      int n = qubit_index(sizes_, r, c);
      edge.present   = true;
      edge.qubit_row = r;
      edge.qubit_col = c;
      edge.id        = v.layer * sizes_.qubit_max + n;
      edge.weight    = bank_.spatial_class[graph_][n] & 3;
      edge.dead      = bank_.dead_qubit[n];
      int other_k    = 0;
      if (plaquette_stab(i + plaq_di[e], j + plaq_dj[e], other_k) && live(v.layer, i + plaq_di[e], other_k)) {
        edge.neighbor = address(Vertex{v.layer, i + plaq_di[e], other_k});
      } else {
        edge.boundary = true;
      }
    }

    // time edges
    LocalEdge& down = out[4];
    down = LocalEdge();
    if (v.layer >= 1) {
      down.present   = true;
      down.time_edge = true;
      down.lower     = v.layer - 1;
      down.pos       = pos;
      down.id        = sizes_.spatial_edges + (v.layer - 1) * sizes_.stab_max + pos;
      down.weight    = bank_.time_class[graph_][pos] & 3;
      down.neighbor  = address(Vertex{v.layer - 1, v.row, v.k});
    }

    LocalEdge& up = out[5];
    up = LocalEdge();
    bool top_layer = v.layer == geometry_.layers - 1;
    if (!top_layer || geometry_.top != TOP_CLOSED) {
      up.present   = true;
      up.time_edge = true;
      up.lower     = v.layer;
      up.pos       = pos;
      up.id        = sizes_.spatial_edges + v.layer * sizes_.stab_max + pos;
      up.weight    = bank_.time_class[graph_][pos] & 3;
      if (top_layer) up.boundary = true;
      else up.neighbor = address(Vertex{v.layer + 1, v.row, v.k});
    }
  }

  const Sizes& sizes() const { return sizes_; }
  const Geometry& geometry() const { return geometry_; }
  int graph() const { return graph_; }

 private:
  const Bank&     bank_;
  Sizes           sizes_;
  int             graph_;
  Geometry        geometry_;
};

// -----------------------------------------------------------------------------
// Plain union-find over vertex addresses
// -----------------------------------------------------------------------------
struct Forest {
  std::vector<int>  parent;
  std::vector<char> member;
  std::vector<char> defect;
  std::vector<int>  parity;
  std::vector<char> boundary;

  explicit Forest(int count)
      : parent(count), member(count, 0), defect(count, 0), parity(count, 0), boundary(count, 0) {
    std::iota(parent.begin(), parent.end(), 0);
  }

  int find(int a) {
    while (parent[a] != a) {
      parent[a] = parent[parent[a]];
      a = parent[a];
    }
    return a;
  }

  bool active(int a) {
    int root = find(a);
    return parity[root] && !boundary[root];
  }

  void join(int a, int b) {
    if (!member[a]) member[a] = 1;
    if (!member[b]) member[b] = 1;
    int ra = find(a);
    int rb = find(b);
    if (ra == rb) return;
    parent[rb] = ra;
    parity[ra] ^= parity[rb];
    boundary[ra] |= boundary[rb];
  }
};

Correction correction_of(const LocalEdge& edge, const Vertex& at) {
  Correction corr;
  corr.time_edge = edge.time_edge;
  corr.boundary  = edge.time_edge && edge.boundary;
  if (edge.time_edge) {
    corr.layer = edge.lower;
    corr.row   = at.row;
    corr.col   = at.k;
    corr.pos   = edge.pos;
  } else {
    corr.layer = at.layer;
    corr.row   = edge.qubit_row;
    corr.col   = edge.qubit_col;
  }
  return corr;
}

}  // namespace

// -----------------------------------------------------------------------------
// Release bound
// -----------------------------------------------------------------------------
int EngineResult::allowed_final_layers(size_t cluster_index, int commit_layers) const {
  if (cluster_index >= schedule.size()) return commit_layers;
  int reach = steps / 2;
  int bound = schedule[cluster_index] - reach;
  return std::max(0, std::min(bound, commit_layers));
}

// -----------------------------------------------------------------------------
// Decode
// -----------------------------------------------------------------------------
EngineResult decode_window(const Bank& bank, int graph, const Geometry& geometry,
                           const std::vector<Vertex>& defects) {
  Graph        window(bank, graph, geometry);
  const Sizes& sizes = window.sizes();
  int          count = window.vertex_count();
  EngineResult result;

  Forest forest(count);
  std::vector<LocalEdge> local(static_cast<size_t>(count) * 6);
  std::vector<char>      known(count, 0);
  auto edges_of = [&](int a) -> const LocalEdge* {
    if (!known[a]) {
      window.edges(window.vertex(a), &local[static_cast<size_t>(a) * 6]);
      known[a] = 1;
    }
    return &local[static_cast<size_t>(a) * 6];
  };

  // defects
  std::vector<int> defect_list;
  for (const Vertex& v : defects) {
    if (!window.live(v)) {
      std::ostringstream text;
      text << "defect on absent or dead vertex (" << v.layer << "," << v.row << "," << v.k << ")";
      throw std::invalid_argument(text.str());
    }
    int a = window.address(v);
    if (forest.defect[a]) throw std::invalid_argument("repeated defect");
    forest.defect[a] = 1;
    forest.member[a] = 1;
    forest.parity[a] = 1;
    defect_list.push_back(a);
  }
  std::sort(defect_list.begin(), defect_list.end());

  // growth
  int edge_total = window.edge_count();
  std::vector<int>  support(edge_total, 0);
  std::vector<char> full(edge_total, 0);
  std::vector<int>  members = defect_list;

  const int step_limit = 4 * (sizes.layer_max + sizes.max_distance) * 8 + 64;
  for (;;) {
    bool any_active = false;
    for (int a : defect_list) {
      if (forest.active(a)) {
        any_active = true;
        break;
      }
    }
    if (!any_active) break;
    if (result.steps >= step_limit) throw std::runtime_error("growth does not terminate");
    result.steps++;

    struct Grown {
      int a;
      int e;
    };
    std::vector<int>   added(edge_total, 0);
    std::vector<Grown> touched;
    for (int a : members) {
      if (!forest.active(a)) continue;
      const LocalEdge* list = edges_of(a);
      for (int e = 0; e < 6; e++) {
        const LocalEdge& edge = list[e];
        if (!edge.present || full[edge.id]) continue;
        if (added[edge.id] == 0) touched.push_back(Grown{a, e});
        added[edge.id]++;
      }
    }

    std::vector<Grown> fresh;
    for (const Grown& grown : touched) {
      const LocalEdge& edge = edges_of(grown.a)[grown.e];
      int need = 2 * (edge.weight + 1);
      if (!edge.time_edge && edge.dead) support[edge.id] = need;
      else support[edge.id] = std::min(need, support[edge.id] + added[edge.id]);
      if (support[edge.id] >= need) {
        full[edge.id] = 1;
        fresh.push_back(grown);
      }
    }

    for (const Grown& grown : fresh) {
      const LocalEdge& edge = edges_of(grown.a)[grown.e];
      if (edge.boundary) {
        forest.boundary[forest.find(grown.a)] = 1;
      } else {
        if (!forest.member[edge.neighbor]) members.push_back(edge.neighbor);
        forest.join(grown.a, edge.neighbor);
      }
    }
  }

  // clusters
  std::sort(members.begin(), members.end());
  std::map<int, std::vector<int>> by_root;
  for (int a : members) by_root[forest.find(a)].push_back(a);

  struct Work {
    ClusterInfo      info;
    std::vector<int> vertices;
    int              lowest_defect = 0;
    int              anchor        = -1;
    int              anchor_edge   = 0;
  };
  std::vector<Work> clusters;
  for (auto& entry : by_root) {
    Work work;
    work.vertices          = entry.second;
    work.lowest_defect     = -1;
    work.info.size         = static_cast<int>(work.vertices.size());
    work.info.lowest_layer = window.vertex(work.vertices.front()).layer;
    for (int a : work.vertices) {
      if (forest.defect[a]) {
        if (work.lowest_defect < 0) work.lowest_defect = a;
        work.info.defects++;
      }
      if (work.anchor < 0) {
        const LocalEdge* list = edges_of(a);
        for (int e = 0; e < 6; e++) {
          if (list[e].present && list[e].boundary && full[list[e].id]) {
            work.anchor      = a;
            work.anchor_edge = e;
            break;
          }
        }
      }
    }
    if (work.lowest_defect < 0) throw std::logic_error("cluster without a defect");
    work.info.boundary      = forest.boundary[entry.first] != 0;
    work.info.lowest_defect = window.vertex(work.lowest_defect);
    if (work.info.boundary != (work.anchor >= 0)) throw std::logic_error("boundary flag without anchor");
    if (work.anchor >= 0) {
      work.info.has_anchor  = true;
      work.info.anchor      = window.vertex(work.anchor);
      work.info.anchor_edge = work.anchor_edge;
    }
    if (!work.info.boundary && (work.info.defects & 1))
      throw std::logic_error("odd cluster left after growth");
    clusters.push_back(std::move(work));
  }
  std::sort(clusters.begin(), clusters.end(),
            [](const Work& x, const Work& y) { return x.lowest_defect < y.lowest_defect; });

  // peeling
  int commit = geometry.commit_layers;
  std::vector<int> visited(count, -1);
  for (size_t index = 0; index < clusters.size(); index++) {
    Work& work = clusters[index];
    if (work.info.lowest_layer >= commit) continue;
    work.info.peeled = true;
    result.schedule.push_back(work.info.lowest_defect.layer);

    int root       = work.info.boundary ? work.anchor : work.lowest_defect;
    work.info.root = window.vertex(root);

    struct Visit {
      int       a;
      int       parent;
      LocalEdge edge;
    };
    std::vector<Visit> order;
    order.push_back(Visit{root, -1, LocalEdge()});
    visited[root] = static_cast<int>(index);
    for (size_t head = 0; head < order.size(); head++) {
      const LocalEdge* list = edges_of(order[head].a);
      for (int e = 0; e < 6; e++) {
        const LocalEdge& edge = list[e];
        if (!edge.present || edge.boundary || !full[edge.id]) continue;
        if (visited[edge.neighbor] == static_cast<int>(index)) continue;
        visited[edge.neighbor] = static_cast<int>(index);
        order.push_back(Visit{edge.neighbor, static_cast<int>(head), edge});
      }
    }
    if (order.size() != work.vertices.size()) throw std::logic_error("spanning tree misses cluster vertices");

    std::vector<int> parity(order.size());
    for (size_t slot = 0; slot < order.size(); slot++) parity[slot] = forest.defect[order[slot].a];
    for (size_t slot = order.size(); slot-- > 1;) {
      if (!parity[slot]) continue;
      work.info.corrections.push_back(correction_of(order[slot].edge, window.vertex(order[slot].a)));
      parity[order[slot].parent] ^= 1;
    }
    if (parity[0]) {
      if (!work.info.boundary) throw std::logic_error("odd root without boundary");
      work.info.corrections.push_back(correction_of(edges_of(root)[work.anchor_edge], window.vertex(root)));
    }

    for (const Correction& corr : work.info.corrections) result.corrections.push_back(corr);
  }

  // routing
  for (const Correction& corr : result.corrections) {
    if (!corr.time_edge) {
      if (corr.layer >= commit) continue;
      Toggle toggle{corr.layer, corr.row, corr.col};
      if (!result.toggles.erase(toggle)) result.toggles.insert(toggle);
    } else if (corr.boundary) {
      if (geometry.top != TOP_OPEN_CARRY) continue;
      if (!result.carries.erase(corr.pos)) result.carries.insert(corr.pos);
    } else if (!geometry.closure && corr.layer == commit - 1) {
      if (!result.carries.erase(corr.pos)) result.carries.insert(corr.pos);
    }
  }

  for (Work& work : clusters) result.clusters.push_back(std::move(work.info));
  return result;
}

// -----------------------------------------------------------------------------
// Cancellation invariant
// -----------------------------------------------------------------------------
void check_cancellation(const Bank& bank, int graph, const Geometry& geometry,
                        const std::vector<Vertex>& defects, const EngineResult& result) {
  Graph        window(bank, graph, geometry);
  const Sizes& sizes  = window.sizes();
  int          commit = geometry.commit_layers;
  std::vector<int> count(window.vertex_count(), 0);

  for (const Vertex& v : defects) count[window.address(v)]++;

  // committed spatial toggles, seen from both plaquettes of the qubit
  for (const Toggle& toggle : result.toggles) {
    if (toggle.layer >= commit) throw InvariantError("toggle outside the commit region");
    for (int row = 0; row <= geometry.distance; row++)
      for (int k = 0; k <= geometry.distance / 2; k++) {
        if (!window.live(toggle.layer, row, k)) continue;
        LocalEdge list[6];
        window.edges(Vertex{toggle.layer, row, k}, list);
        for (int e = 0; e < 4; e++)
          if (list[e].present && list[e].qubit_row == toggle.row && list[e].qubit_col == toggle.col)
            count[window.address(Vertex{toggle.layer, row, k})]++;
      }
  }

  // time corrections inside the commit region and into the time boundary
  for (const Correction& corr : result.corrections) {
    if (!corr.time_edge) continue;
    int pos = corr.pos;
    int row = pos_row(sizes, graph, pos);
    int k   = pos_k(sizes, graph, pos);
    bool carried = corr.boundary ? geometry.top == TOP_OPEN_CARRY
                                 : (!geometry.closure && corr.layer == commit - 1);
    if (carried) continue;
    if (corr.boundary) {
      // discarded only in a dropped final-readout closure
      if (corr.layer < commit && !(geometry.closure && geometry.top == TOP_OPEN_DISCARD))
        throw InvariantError("time-boundary correction discarded");
      if (corr.layer < commit) count[window.address(Vertex{corr.layer, row, k})]++;
      continue;
    }
    if (corr.layer < commit) count[window.address(Vertex{corr.layer, row, k})]++;
    if (corr.layer + 1 < commit) count[window.address(Vertex{corr.layer + 1, row, k})]++;
  }

  // carries cancel their lower end in layer c-1
  for (int pos : result.carries) {
    int row = pos_row(sizes, graph, pos);
    int k   = pos_k(sizes, graph, pos);
    if (!window.live(commit - 1, row, k)) throw InvariantError("carry of a dead or absent position");
    count[window.address(Vertex{commit - 1, row, k})]++;
  }

  for (int t = 0; t < commit; t++)
    for (int pos = 0; pos < sizes.stab_max; pos++) {
      int a = t * sizes.stab_max + pos;
      if (count[a] & 1) {
        std::ostringstream text;
        text << "cancellation fails at layer " << t << " position " << pos << " (graph " << graph << ")";
        throw InvariantError(text.str());
      }
    }
}

}  // namespace cqm
