// =============================================================================
// engine_tb.cpp  Unit testbench of the decoding engine against the model
// =============================================================================

#include <algorithm>
#include <chrono>
#include <cstdlib>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vengine_wrap.h"
#include "Vengine_wrap__Dpi.h"
#include "cq_model.h"
#include "verilated.h"

using cqm::Bank;
using cqm::EngineResult;
using cqm::Geometry;
using cqm::Sizes;
using cqm::Toggle;
using cqm::Vertex;

namespace {

#ifndef CQ_MAX_DISTANCE
#define CQ_MAX_DISTANCE 17
#endif

constexpr int      MAX_DISTANCE  = CQ_MAX_DISTANCE;
constexpr int      STEP_LIMIT    = 256;

bool fail_fast = false;

// Under +show_decodes every decode is printed before it runs, so that a run
// stopped by an assertion names the decode that stopped it
bool show_decodes = false;

const Sizes SIZES(MAX_DISTANCE);

// -----------------------------------------------------------------------------
// Early stop
// -----------------------------------------------------------------------------
// Under +fail_fast the first failure of any kind ends the run, named by its
// kind, with the totals line that the mutant runner reads.
[[noreturn]] void stop_early(const std::string& kind, const std::string& where,
                             const std::vector<std::string>& details) {
  std::printf("FAIL %s in %s\n", kind.c_str(), where.c_str());
  size_t limit = std::min<size_t>(details.size(), 10);
  for (size_t i = 0; i < limit; i++) std::printf("    %s\n", details[i].c_str());
  std::printf("0 passed, 1 failed\n");
  std::exit(1);
}

// -----------------------------------------------------------------------------
// Wide port helpers
// -----------------------------------------------------------------------------
// At a reduced distance a port of up to 64 bits is a plain integer
template <typename Wide>
void put_bits(Wide& port, int bit, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int index = bit + b;
    if constexpr (std::is_integral_v<Wide>) {
      Wide mask = Wide{1} << index;
      if ((value >> b) & 1) port |= mask;
      else port &= ~mask;
    } else {
      uint32_t mask = 1u << (index % 32);
      if ((value >> b) & 1) port[index / 32] |= mask;
      else port[index / 32] &= ~mask;
    }
  }
}

// -----------------------------------------------------------------------------
// One decode
// -----------------------------------------------------------------------------
struct Decode {
  std::string         name;
  Bank                bank;
  int                 graph = 0;
  Geometry            geometry;
  std::vector<Vertex> defects;
  double              ready = 1.0;   // correction and carry ready probability
  double              gaps  = 0.0;   // defect stream idle probability
  uint64_t            limit = 300000;  // watchdog in cycles
  int                 steps = -1;      // G the directed stimulus is built for
};

struct Observed {
  std::set<Toggle> toggles;
  std::set<int>    carries;
  int              steps       = 0;
  uint64_t         cycles      = 0;
  uint64_t         grow_cycles = 0;
  uint64_t         uf_requests = 0;
  uint64_t         lane_fires  = 0;
  uint64_t         peel_fires  = 0;
  bool             finished    = false;
  std::vector<int> step_rises;
  std::vector<std::string> problems;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vengine_wrap(context)) {}
  ~Bench() { dut_->final(); }

  std::mt19937_64 rng{5};
  uint64_t        cycle         = 0;
  uint64_t        reset_release = 0;

  bool reset() {
    quiet_inputs();
    dut_->rst_n = 0;
    for (int i = 0; i < 8; i++) tick();
    dut_->rst_n   = 1;
    reset_release = cycle;
    for (uint64_t wait = 0; wait < 400000; wait++) {
      settle();
      if (dut_->init_done) return true;
      tick();
    }
    return false;
  }

  int event_depth() {
    settle();
    return dut_->event_depth;
  }

  Observed run(const Decode& decode, const EngineResult* expect = nullptr) {
    Observed seen;
    load_bank(decode.bank, rng() & 1);
    load_geometry(decode);
    dut_->graph_select = decode.graph;

    std::vector<Vertex> stream = decode.defects;
    std::sort(stream.begin(), stream.end());

    uint64_t start = cycle;
    int commit = decode.geometry.commit_layers;
    int last_final = 0;
    int grow_dones = 0, peel_dones = 0;
    bool done_seen = false;
    uint64_t done_cycle = 0;
    uint64_t grow_cycle = 0;
    bool reached_commit = false;

    // release bounds from the model
    std::map<int, std::set<Toggle>> expected_layers;
    int reach = 0;
    if (expect) {
      for (const Toggle& toggle : expect->toggles) expected_layers[toggle.layer].insert(toggle);
      for (const cqm::ClusterInfo& cluster : expect->clusters)
        if (cluster.defects > 0 && cluster.lowest_layer < commit)
          reach = std::max(reach, cluster.lowest_defect.layer - cluster.lowest_layer);
    }
    int released   = 0;
    int peel_floor = -1;
    settle();
    int last_steps = dut_->steps;

    auto problem = [&seen, &decode, this](const std::string& text) {
      std::string line = "cycle " + std::to_string(cycle) + ": " + text;
      if (seen.problems.size() < 12) seen.problems.push_back(line);
      if (fail_fast)
        stop_early(text.rfind("watchdog", 0) == 0 ? "watchdog" : "port check", decode.name, {line});
    };

    // grow stream, then peel stream once grow is done
    size_t next = 0;
    int phase = 0;
    bool offer = false;
    std::uniform_real_distribution<double> uniform(0, 1);
    for (;;) {
      if (cycle - start > decode.limit) {
        problem("watchdog: no done after " + std::to_string(decode.limit) + " cycles (phase " +
                std::to_string(phase) + ")");
        break;
      }

      offer = (phase == 0 || phase == 2) && (offer || uniform(rng) >= decode.gaps);
      bool empty = stream.empty();
      if (offer) {
        if (empty) {
          put_vertex(Vertex{0, 0, 0}, decode.graph);
          dut_->stream_empty = 1;
          dut_->stream_last  = 1;
        } else {
          put_vertex(stream[next], decode.graph);
          dut_->stream_empty = 0;
          dut_->stream_last  = next + 1 == stream.size();
        }
      }
      dut_->grow_valid = offer && phase == 0;
      dut_->peel_valid = offer && phase == 2;
      dut_->correction_ready = uniform(rng) < decode.ready;
      dut_->carry_ready      = uniform(rng) < decode.ready;
      settle();

      // steps added by each pass
      // The count is cleared when a decode begins, so a fall starts the list
      // again and the value it falls to is the first rise.
      int steps_now = dut_->steps;
      if (!done_seen && steps_now != last_steps) {
        if (steps_now < last_steps) seen.step_rises.clear();
        int base = steps_now < last_steps ? 0 : last_steps;
        if (steps_now > base) seen.step_rises.push_back(steps_now - base);
      }
      last_steps = steps_now;

      // release count
      int final_layers = dut_->final_layers;
      if (phase >= 2 && !done_seen) {
        if (final_layers < last_final) problem("final_layers fell from " + std::to_string(last_final));
        else if (final_layers < released)
          problem("final_layers " + std::to_string(final_layers) + " below " + std::to_string(released) +
                  " reached earlier");
        if (final_layers > commit) problem("final_layers " + std::to_string(final_layers) + " above commit layers");
        if (final_layers == commit) reached_commit = true;
      } else if (phase < 2 && final_layers != 0) {
        problem("final_layers " + std::to_string(final_layers) + " before the peel stream");
      }
      last_final = final_layers;

      // A cluster not yet started has its lowest defect at or above the last
      // defect taken and reaches at most R' below it, so while the stream
      // runs the count stays at or below that layer less R'.
      if (expect && phase == 2) {
        int bound = peel_floor < 0 ? 0 : std::max(0, peel_floor - reach);
        if (final_layers > bound)
          problem("final_layers " + std::to_string(final_layers) + " with the peel stream at layer " +
                  std::to_string(peel_floor) + " and R' " + std::to_string(reach));
      }

      if (dut_->correction_valid && dut_->correction_ready) {
        Toggle toggle{static_cast<int>(dut_->correction_layer), static_cast<int>(dut_->correction_row),
                      static_cast<int>(dut_->correction_col)};
        if (toggle.layer < std::max(final_layers, released))
          problem("toggle for layer " + std::to_string(toggle.layer) + " after final_layers " +
                  std::to_string(std::max(final_layers, released)));
        if (done_seen) problem("toggle after done");
        if (!seen.toggles.erase(toggle)) seen.toggles.insert(toggle);
      }

      // every layer the count passes holds the toggles of the model
      if (phase >= 2 && final_layers > released) {
        for (int layer = released; expect && layer < final_layers; layer++) {
          std::set<Toggle> layer_toggles;
          for (const Toggle& toggle : seen.toggles)
            if (toggle.layer == layer) layer_toggles.insert(toggle);
          if (layer_toggles != expected_layers[layer])
            problem("layer " + std::to_string(layer) + " released with " + std::to_string(layer_toggles.size()) +
                    " toggles against " + std::to_string(expected_layers[layer].size()) + " of the model");
        }
        released = final_layers;
      }

      if (dut_->carry_valid && dut_->carry_ready) {
        int pos = dut_->carry_pos;
        if (done_seen) problem("carry after done");
        if (!seen.carries.erase(pos)) seen.carries.insert(pos);
      }
      seen.lane_fires += __builtin_popcount(static_cast<unsigned>(dut_->uf_lane_fire));
      if (dut_->uf_peel_fire) seen.peel_fires++;

      if (dut_->grow_done) {
        if (grow_dones == 0) grow_cycle = cycle;
        grow_dones++;
        if (phase != 1) problem("grow done while streaming");
      }
      if (dut_->peel_done) {
        peel_dones++;
        if (phase != 3) problem("peel done while streaming");
        if (!done_seen) {
          done_seen  = true;
          done_cycle = cycle;
          seen.steps = dut_->steps;
          if (!reached_commit && final_layers != commit)
            problem("final_layers " + std::to_string(final_layers) + " short of " + std::to_string(commit) +
                    " at done");
        }
      }

      // handshakes on the defect streams
      if (offer && ((phase == 0 && dut_->grow_ready) || (phase == 2 && dut_->peel_ready))) {
        offer = false;
        if (phase == 2 && !empty) peel_floor = stream[next].layer;
        if (empty || ++next == stream.size()) {
          phase++;
          next = 0;
        }
      }
      bool grow_finished = phase == 1 && grow_dones > 0;
      tick();
      if (grow_finished) phase = 2;
      if (done_seen && cycle - done_cycle > 6) break;
    }

    dut_->grow_valid = 0;
    dut_->peel_valid = 0;
    settle();
    if (done_seen && dut_->final_layers != 0) problem("final_layers not back to 0 after done");
    if (grow_dones != 1) problem("grow done pulsed " + std::to_string(grow_dones) + " times");
    if (peel_dones != 1 && done_seen) problem("peel done pulsed " + std::to_string(peel_dones) + " times");
    seen.finished = done_seen;
    seen.cycles      = done_seen ? done_cycle - start : cycle - start;
    seen.grow_cycles = grow_dones > 0 ? grow_cycle - start : seen.cycles;
    seen.uf_requests = seen.lane_fires + seen.peel_fires;
    return seen;
  }

 private:
  void quiet_inputs() {
    dut_->grow_valid       = 0;
    dut_->peel_valid       = 0;
    dut_->correction_ready = 1;
    dut_->carry_ready      = 1;
    dut_->graph_select     = 0;
  }

  void settle() {
    dut_->clk = 0;
    dut_->eval();
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    cycle++;
  }

  void load_bank(const Bank& bank, bool select) {
    dut_->bank_select = select;
    dut_->distance    = bank.distance;
    dut_->window      = bank.window;
    for (int g = 0; g < 2; g++) {
      for (int n = 0; n < SIZES.qubit_max; n++)
        put_bits(dut_->spatial_class, (g * SIZES.qubit_max + n) * 2, 2, bank.spatial_class[g][n]);
      for (int p = 0; p < SIZES.stab_max; p++) {
        put_bits(dut_->time_class, (g * SIZES.stab_max + p) * 2, 2, bank.time_class[g][p]);
        put_bits(dut_->dead_stab, g * SIZES.stab_max + p, 1, bank.dead_stab[g][p]);
      }
    }
    for (int n = 0; n < SIZES.qubit_max; n++) put_bits(dut_->dead_qubit, n, 1, bank.dead_qubit[n]);
    geo_bank_ = select;
  }

  void load_geometry(const Decode& decode) {
    dut_->geo_bank          = geo_bank_;
    dut_->geo_distance      = decode.geometry.distance;
    dut_->geo_layers        = decode.geometry.layers;
    dut_->geo_commit_layers = decode.geometry.commit_layers;
    dut_->geo_top           = decode.geometry.top;
    dut_->geo_closure       = decode.geometry.closure;
  }

  void put_vertex(const Vertex& v, int graph) {
    dut_->vertex_layer = v.layer;
    dut_->vertex_row   = v.row;
    dut_->vertex_k     = v.k;
    dut_->vertex_address  = v.layer * SIZES.stab_max + cqm::stab_pos(SIZES, graph, v.row, v.k);
  }

  std::unique_ptr<Vengine_wrap> dut_;
  bool                          geo_bank_ = false;
};

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
Bank plain_bank(int distance, int window) {
  Bank bank = Bank::make_default(MAX_DISTANCE);
  bank.distance = distance;
  bank.window   = window;
  for (int g = 0; g < 2; g++)
    for (int p = 0; p < SIZES.stab_max; p++) {
      bool present = cqm::pos_present(SIZES, g, distance, p);
      bank.valid_act[g][p]  = present;
      bank.valid_prep[g][p] = present;
    }
  for (int n = 0; n < SIZES.qubit_max; n++) {
    int r = n / MAX_DISTANCE, c = n % MAX_DISTANCE;
    bank.cut[cqm::XFRAME][n] = r == 0 && c < distance;
    bank.cut[cqm::ZFRAME][n] = c == 0 && r < distance;
  }
  return bank;
}

Geometry make_geometry(int distance, int layers, int commit, cqm::Top top, bool closure) {
  Geometry geometry;
  geometry.distance      = distance;
  geometry.layers        = layers;
  geometry.commit_layers = commit;
  geometry.top           = top;
  geometry.closure       = closure;
  return geometry;
}

bool live(const Bank& bank, int graph, int distance, int pos) {
  return cqm::pos_present(SIZES, graph, distance, pos) && !bank.dead_stab[graph][pos];
}

std::vector<Vertex> random_defects(std::mt19937_64& rng, const Bank& bank, int graph, const Geometry& geometry,
                                   double density) {
  std::uniform_real_distribution<double> uniform(0, 1);
  std::vector<Vertex> defects;
  for (int t = 0; t < geometry.layers; t++)
    for (int p = 0; p < SIZES.stab_max; p++)
      if (live(bank, graph, geometry.distance, p) && uniform(rng) < density)
        defects.push_back(Vertex{t, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)});
  return defects;
}

bool plaquette_exists(int graph, int distance, int i, int j) {
  if (graph == 0) return i >= 0 && i <= distance && j >= 1 && j <= distance - 1 && ((i + j) & 1) == 0;
  return i >= 1 && i <= distance - 1 && j >= 0 && j <= distance && ((i + j) & 1) == 1;
}

bool next_to_boundary(int graph, int distance, int i, int j) {
  for (int di : {-1, 1})
    for (int dj : {-1, 1}) {
      int r = di < 0 ? i - 1 : i;
      int c = dj < 0 ? j - 1 : j;
      if (r < 0 || r >= distance || c < 0 || c >= distance) continue;
      if (!plaquette_exists(graph, distance, i + di, j + dj)) return true;
    }
  return false;
}

Vertex vertex_at(int graph, int layer, int i, int j) {
  int k = graph == 0 ? (j - 2 + (i & 1)) / 2 : (j - 1 + (i & 1)) / 2;
  return Vertex{layer, i, k};
}

Decode random_decode(std::mt19937_64& rng, int distance, int index, bool dead_heavy) {
  Decode decode;
  int window = 1 + static_cast<int>(rng() % distance);
  decode.bank  = plain_bank(distance, window);
  decode.graph = static_cast<int>(rng() & 1);

  // weight classes: uniform class 0..3 or random per edge
  int flavour = index % 5;
  for (int g = 0; g < 2; g++) {
    for (int n = 0; n < SIZES.qubit_max; n++) {
      int r = n / MAX_DISTANCE, c = n % MAX_DISTANCE;
      if (r >= distance || c >= distance) continue;
      decode.bank.spatial_class[g][n] = static_cast<uint8_t>(flavour < 4 ? flavour : rng() % 4);
    }
    for (int p = 0; p < SIZES.stab_max; p++)
      if (cqm::pos_present(SIZES, g, distance, p))
        decode.bank.time_class[g][p] = static_cast<uint8_t>(flavour < 4 ? (flavour + index / 5) % 4 : rng() % 4);
  }

  // dead stabilizers and qubits
  if (dead_heavy || index % 4 == 3) {
    int stab_odds  = dead_heavy ? 6 : 20;
    int qubit_odds = dead_heavy ? 8 : 25;
    for (int g = 0; g < 2; g++)
      for (int p = 0; p < SIZES.stab_max; p++)
        decode.bank.dead_stab[g][p] = cqm::pos_present(SIZES, g, distance, p) && rng() % stab_odds == 0;
    for (int r = 0; r < distance; r++)
      for (int c = 0; c < distance; c++)
        decode.bank.dead_qubit[r * MAX_DISTANCE + c] = rng() % qubit_odds == 0;
  }

  // normal window or one of the three closures
  int kind = static_cast<int>(rng() % 4);
  if (kind == 0) {
    decode.geometry = make_geometry(distance, 2 * window, window, cqm::TOP_OPEN_DISCARD, false);
  } else {
    int layers = 1 + static_cast<int>(rng() % (2 * window));
    cqm::Top top = kind == 1 ? cqm::TOP_CLOSED : kind == 2 ? cqm::TOP_OPEN_CARRY : cqm::TOP_OPEN_DISCARD;
    decode.geometry = make_geometry(distance, layers, layers, top, true);
  }

  double density = distance >= 17 ? 0.01 : 0.03;
  int roll = static_cast<int>(rng() % 10);
  if (roll == 0) density = 0.0;
  if (roll == 1) density = 0.25;
  decode.defects = random_defects(rng, decode.bank, decode.graph, decode.geometry, density);
  decode.ready   = (rng() % 3 == 0) ? 0.3 : 1.0;
  decode.gaps    = (rng() % 3 == 0) ? 0.3 : 0.0;
  return decode;
}

// -----------------------------------------------------------------------------
// Checking
// -----------------------------------------------------------------------------
struct Tally {
  int      decodes  = 0;
  int      failures = 0;
  uint64_t cycles   = 0;
  uint64_t requests = 0;
  uint64_t toggles  = 0;
  uint64_t carries  = 0;
  int      shown    = 0;
};

std::string describe(const Decode& decode) {
  char text[200];
  std::snprintf(text, sizeof(text), "graph %c d %d layers %d commit %d top %d closure %d defects %zu",
                decode.graph ? 'Z' : 'X', decode.geometry.distance, decode.geometry.layers,
                decode.geometry.commit_layers, decode.geometry.top, decode.geometry.closure, decode.defects.size());
  return text;
}

std::string toggle_text(const Toggle& toggle) {
  return "(" + std::to_string(toggle.layer) + "," + std::to_string(toggle.row) + "," + std::to_string(toggle.col) + ")";
}

bool check(Bench& bench, const Decode& decode, Tally& tally, Observed* kept = nullptr) {
  EngineResult expect;
  std::vector<std::string> problems;
  try {
    expect = cqm::decode_window(decode.bank, decode.graph, decode.geometry, decode.defects);
    cqm::check_cancellation(decode.bank, decode.graph, decode.geometry, decode.defects, expect);
  } catch (const std::exception& error) {
    problems.push_back(std::string("model: ") + error.what());
  }
  if (decode.steps >= 0 && expect.steps != decode.steps)
    problems.push_back("stimulus built for G = " + std::to_string(decode.steps) + ", model gives " +
                       std::to_string(expect.steps));
  if (fail_fast && !problems.empty()) stop_early("model or stimulus error", describe(decode), problems);

  if (show_decodes) {
    std::string list;
    for (const Vertex& v : decode.defects)
      list += " (" + std::to_string(v.layer) + "," + std::to_string(v.row) + "," + std::to_string(v.k) + ")";
    std::printf("  decode %s, %s, G %d of the model:%s\n", decode.name.c_str(), describe(decode).c_str(),
                expect.steps, decode.defects.size() <= 40 ? list.c_str() : " (more than 40 defects)");
  }
  Observed seen = bench.run(decode, problems.empty() ? &expect : nullptr);
  problems.insert(problems.end(), seen.problems.begin(), seen.problems.end());
  if (!seen.finished && !bench.reset()) problems.push_back("init_done never rose after the reset that follows a hang");
  if (seen.finished) {
    if (expect.steps >= STEP_LIMIT)
      problems.push_back("G = " + std::to_string(expect.steps) + " does not fit the steps field");
    else if (seen.steps != expect.steps)
      problems.push_back("G expected " + std::to_string(expect.steps) + " seen " + std::to_string(seen.steps));
    for (const Toggle& toggle : expect.toggles)
      if (!seen.toggles.count(toggle)) problems.push_back("missing toggle " + toggle_text(toggle));
    for (const Toggle& toggle : seen.toggles)
      if (!expect.toggles.count(toggle)) problems.push_back("extra toggle " + toggle_text(toggle));
    for (int pos : expect.carries)
      if (!seen.carries.count(pos)) problems.push_back("missing carry " + std::to_string(pos));
    for (int pos : seen.carries)
      if (!expect.carries.count(pos)) problems.push_back("extra carry " + std::to_string(pos));
  }
  if (fail_fast && !problems.empty()) stop_early("scoreboard mismatch", decode.name + ", " + describe(decode), problems);

  if (kept) *kept = seen;
  tally.decodes++;
  tally.cycles   += seen.cycles;
  tally.requests += seen.uf_requests;
  tally.toggles  += seen.toggles.size();
  tally.carries  += seen.carries.size();
  if (problems.empty()) return true;
  tally.failures++;
  if (tally.shown++ < 6) {
    std::printf("  %s: %s\n", decode.name.c_str(), describe(decode).c_str());
    std::string list;
    for (const Vertex& v : decode.defects)
      list += " (" + std::to_string(v.layer) + "," + std::to_string(v.row) + "," + std::to_string(v.k) + ")";
    if (decode.defects.size() <= 12) std::printf("    defects:%s\n", list.c_str());
    size_t limit = std::min<size_t>(problems.size(), 10);
    for (size_t i = 0; i < limit; i++) std::printf("    %s\n", problems[i].c_str());
  }
  return false;
}

// -----------------------------------------------------------------------------
// Directed stimulus helpers
// -----------------------------------------------------------------------------
constexpr int BANK_STRIDE  = 5;
constexpr int ROOT_BANKS   = 8;
constexpr int ROUND_CYCLES = 96;

enum Direction { NW = 0, NE = 1, SW = 2, SE = 3, DOWN = 4, UP = 5 };

int vertex_address(int graph, const Vertex& v) {
  return v.layer * SIZES.stab_max + cqm::stab_pos(SIZES, graph, v.row, v.k);
}

int root_bank(int address) { return (address + BANK_STRIDE * (address >> 3)) % ROOT_BANKS; }

int column_of(int graph, const Vertex& v) { return cqm::stab_column(graph, v.row, v.k); }

// Qubit of a spatial local edge, as its fixed index
int edge_qubit(int graph, const Vertex& v, int direction) {
  int row = v.row - (direction < SW ? 1 : 0);
  int col = column_of(graph, v) - (direction == NW || direction == SW ? 1 : 0);
  return row * MAX_DISTANCE + col;
}

bool edge_present(int graph, int distance, const Vertex& v, int direction) {
  int row = v.row - (direction < SW ? 1 : 0);
  int col = column_of(graph, v) - (direction == NW || direction == SW ? 1 : 0);
  return row >= 0 && row < distance && col >= 0 && col < distance;
}

// Other end of a local edge, false for a boundary or an absent edge
bool neighbor(const Bank& bank, int graph, const Geometry& geometry, const Vertex& v, int direction, Vertex& out) {
  int distance = geometry.distance;
  if (direction == DOWN || direction == UP) {
    out = Vertex{v.layer + (direction == UP ? 1 : -1), v.row, v.k};
    return out.layer >= 0 && out.layer < geometry.layers;
  }
  int i = v.row + (direction < SW ? -1 : 1);
  int j = column_of(graph, v) + (direction == NW || direction == SW ? -1 : 1);
  if (!edge_present(graph, distance, v, direction)) return false;
  if (!plaquette_exists(graph, distance, i, j)) return false;
  out = vertex_at(graph, v.layer, i, j);
  return live(bank, graph, distance, cqm::stab_pos(SIZES, graph, out.row, out.k));
}

std::vector<Vertex> neighbors(const Bank& bank, int graph, const Geometry& geometry, const Vertex& v) {
  std::vector<Vertex> list;
  Vertex other;
  for (int direction = NW; direction <= UP; direction++)
    if (neighbor(bank, graph, geometry, v, direction, other)) list.push_back(other);
  return list;
}

// Live vertex nearest the middle of the patch in one layer
Vertex central_vertex(const Bank& bank, int graph, int distance, int layer, int offset) {
  int target = distance / 2 + offset;
  Vertex best{layer, 0, 0};
  int best_gap = 1 << 20;
  for (int p = 0; p < SIZES.stab_max; p++) {
    if (!live(bank, graph, distance, p)) continue;
    Vertex v{layer, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)};
    int gap = std::abs(v.row - target) + std::abs(column_of(graph, v) - target);
    if (gap < best_gap) {
      best_gap = gap;
      best     = v;
    }
  }
  return best;
}

// Live vertex with a boundary edge, by index in address order of one layer
Vertex boundary_vertex(const Bank& bank, int graph, int distance, int layer, int index) {
  Vertex found{layer, 0, 0};
  for (int p = 0; p < SIZES.stab_max; p++) {
    if (!live(bank, graph, distance, p)) continue;
    Vertex v{layer, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)};
    if (!next_to_boundary(graph, distance, v.row, column_of(graph, v))) continue;
    found = v;
    if (index-- == 0) break;
  }
  return found;
}

void uniform_classes(Bank& bank, int spatial, int time) {
  for (int g = 0; g < 2; g++) {
    for (int n = 0; n < SIZES.qubit_max; n++)
      if (n / MAX_DISTANCE < bank.distance && n % MAX_DISTANCE < bank.distance) bank.spatial_class[g][n] = spatial;
    for (int p = 0; p < SIZES.stab_max; p++)
      if (cqm::pos_present(SIZES, g, bank.distance, p)) bank.time_class[g][p] = time;
  }
}

void random_classes(std::mt19937_64& rng, Bank& bank) {
  for (int g = 0; g < 2; g++) {
    for (int n = 0; n < SIZES.qubit_max; n++)
      if (n / MAX_DISTANCE < bank.distance && n % MAX_DISTANCE < bank.distance)
        bank.spatial_class[g][n] = static_cast<uint8_t>(rng() % 4);
    for (int p = 0; p < SIZES.stab_max; p++)
      if (cqm::pos_present(SIZES, g, bank.distance, p)) bank.time_class[g][p] = static_cast<uint8_t>(rng() % 4);
  }
}

Decode directed(const std::string& name, int graph, int distance, int window, const Geometry& geometry) {
  Decode decode;
  decode.name     = name;
  decode.graph    = graph;
  decode.bank     = plain_bank(distance, window);
  decode.geometry = geometry;
  decode.limit    = 50000;
  return decode;
}

Geometry closed_window(int distance, int layers) {
  return make_geometry(distance, layers, layers, cqm::TOP_CLOSED, true);
}

std::vector<Vertex> all_vertices(const Bank& bank, int graph, const Geometry& geometry) {
  std::vector<Vertex> list;
  for (int t = 0; t < geometry.layers; t++)
    for (int p = 0; p < SIZES.stab_max; p++)
      if (live(bank, graph, geometry.distance, p))
        list.push_back(Vertex{t, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)});
  return list;
}

// -----------------------------------------------------------------------------
// Planned schedule stimulus
// -----------------------------------------------------------------------------
int position_of(int graph, const Vertex& v) { return cqm::stab_pos(SIZES, graph, v.row, v.k); }

void set_spatial_class(Decode& decode, const Vertex& v, int direction, int weight_class) {
  decode.bank.spatial_class[decode.graph][edge_qubit(decode.graph, v, direction)] =
      static_cast<uint8_t>(weight_class);
}

void set_time_class(Decode& decode, const Vertex& v, int weight_class) {
  decode.bank.time_class[decode.graph][position_of(decode.graph, v)] = static_cast<uint8_t>(weight_class);
}

// Every spatial edge of v that ends at a boundary
std::vector<int> boundary_directions(const Decode& decode, const Vertex& v) {
  std::vector<int> list;
  Vertex other;
  for (int direction = NW; direction <= SE; direction++)
    if (edge_present(decode.graph, decode.geometry.distance, v, direction) &&
        !neighbor(decode.bank, decode.graph, decode.geometry, v, direction, other))
      list.push_back(direction);
  return list;
}

// v and its spatial neighbours in the same layer
std::set<Vertex> around(const Decode& decode, const Vertex& v) {
  std::set<Vertex> list{v};
  Vertex other;
  for (int direction = NW; direction <= SE; direction++)
    if (neighbor(decode.bank, decode.graph, decode.geometry, v, direction, other)) list.insert(other);
  return list;
}

// Spatial pairs over class-0 edges in one layer, above a given address and
// clear of the blocked vertices and of each other
void add_pairs(Decode& decode, int layer, const Vertex& above, int count, std::set<Vertex>& blocked) {
  int graph = decode.graph;
  for (const Vertex& a : all_vertices(decode.bank, graph, decode.geometry)) {
    if (count == 0) break;
    if (a.layer != layer || !(above < a) || blocked.count(a)) continue;
    for (int direction : {SW, SE}) {
      Vertex b;
      if (!neighbor(decode.bank, graph, decode.geometry, a, direction, b) || blocked.count(b)) continue;
      set_spatial_class(decode, a, direction, 0);
      decode.defects.push_back(a);
      decode.defects.push_back(b);
      for (const Vertex& v : {a, b})
        for (const Vertex& near : around(decode, v)) blocked.insert(near);
      count--;
      break;
    }
  }
}

// Union tail at the fence. Defect x is the lowest vertex and y, above it
// over a class-0 time edge, the highest. The pairs fill at their second
// ends before y is popped, so the union of x and y is the last of the step,
// and x is the first survivor popped in the next pass. A lone defect at the
// boundary keeps growth going past the first step.
Decode fence_union_tail(int distance, int graph, int offset, int pairs) {
  Decode decode = directed("fence union tail", graph, distance, 4, closed_window(distance, 6));
  uniform_classes(decode.bank, 2, 2);
  Vertex x = central_vertex(decode.bank, graph, distance, 1, offset);
  Vertex y{2, x.row, x.k};
  set_time_class(decode, x, 0);

  std::set<Vertex> blocked;
  for (const Vertex& near : around(decode, x))
    for (const Vertex& far : around(decode, near)) blocked.insert(far);
  Vertex lone = boundary_vertex(decode.bank, graph, distance, 1, 1000);
  for (const Vertex& near : around(decode, lone)) blocked.insert(near);

  decode.defects = {x, y, lone};
  add_pairs(decode, 1, x, pairs, blocked);
  return decode;
}

// Late pop of x after a union that links its root. Defect a holds x over a
// dead qubit from the first step, and its class-1 edge to defect b fills at
// the token of b in the pass of the link. Joined vertices are popped after
// every survivor, so the fillers above b move the pop of x back by one
// vertex each. In the inactive form a second defect joins a over a dead
// qubit in the first step, and the link comes one pass later. The joined
// vertices of b set the size of its cluster, and with it the direction of
// the link.
Decode late_pop_link(int distance, int graph, bool inactive, bool large, int fillers) {
  Decode decode = directed("late pop link", graph, distance, 4, closed_window(distance, 6));
  uniform_classes(decode.bank, 3, 3);
  const Geometry& geometry = decode.geometry;
  Vertex a = central_vertex(decode.bank, graph, distance, 2, 0);
  Vertex b, x, partner, first, second, third;
  neighbor(decode.bank, graph, geometry, a, SE, b);
  neighbor(decode.bank, graph, geometry, a, NW, x);
  set_spatial_class(decode, a, SE, 1);
  decode.bank.dead_qubit[edge_qubit(graph, a, NW)] = true;
  decode.defects = {a, b};

  if (inactive) {
    neighbor(decode.bank, graph, geometry, a, NE, partner);
    decode.bank.dead_qubit[edge_qubit(graph, a, NE)] = true;
    decode.defects.push_back(partner);
  }
  if (large) {
    neighbor(decode.bank, graph, geometry, b, SE, first);
    neighbor(decode.bank, graph, geometry, b, SW, second);
    decode.bank.dead_qubit[edge_qubit(graph, b, SE)] = true;
    decode.bank.dead_qubit[edge_qubit(graph, b, SW)] = true;
    // a third joined vertex, one step later, outweighs the three of a
    if (inactive && neighbor(decode.bank, graph, geometry, first, SE, third))
      decode.bank.dead_qubit[edge_qubit(graph, first, SE)] = true;
  }

  for (int index = 0; index < fillers; index++) {
    Vertex filler = boundary_vertex(decode.bank, graph, distance, 4, 2 * index);
    if (std::find(decode.defects.begin(), decode.defects.end(), filler) == decode.defects.end())
      decode.defects.push_back(filler);
  }
  return decode;
}

// Fusion store overflow. Every vertex of the even layers is a defect, so
// the odd layers between them are joined twice, once from below and once
// from above. With class-0 time edges they join in the plain second step.
// With class-1 time edges and class-3 spatial edges every open edge needs
// three more steps after the first, so the second pass applies k = 3 and
// fills every time edge and every spatial edge of the even layers at once.
Decode overflow_overlap(int distance, int graph, bool collapsed) {
  Decode decode = directed(collapsed ? "overflow k 3" : "overflow plain", graph, distance, 4,
                           closed_window(distance, 8));
  uniform_classes(decode.bank, 3, collapsed ? 1 : 0);
  for (const Vertex& v : all_vertices(decode.bank, graph, decode.geometry))
    if (v.layer % 2 == 0) decode.defects.push_back(v);
  decode.limit = 400000;
  return decode;
}

// One central defect with class-3 edges in a closed window, the longest
// growth the bound of the pass tags allows for
Decode pass_count(int graph, int layers) {
  Decode decode = directed("pass count", graph, 17, 17, closed_window(17, layers));
  uniform_classes(decode.bank, 3, 3);
  decode.defects = {central_vertex(decode.bank, graph, 17, layers / 2, 0)};
  decode.limit   = 200000;
  return decode;
}

// Release beside a tree in flight. A chain of six defects over class-0
// edges in layer 2 makes a long tree with lowest layer 2, and a pair in
// layer 3 a short one that ends first. A lone defect in layer 4 at the
// boundary grows down its class-0 time edges and reaches layer 1 in the
// step in which its class-2 boundary edge fills, so its cluster has lowest
// defect 4, lowest layer 1 and R' 3.
Decode release_reach(int distance, int graph, double ready) {
  Decode decode = directed("release reach", graph, distance, 4, closed_window(distance, 8));
  uniform_classes(decode.bank, 3, 3);
  const Geometry& geometry = decode.geometry;

  Vertex deep = boundary_vertex(decode.bank, graph, distance, 4, 0);
  set_time_class(decode, deep, 0);
  for (int direction : boundary_directions(decode, deep)) set_spatial_class(decode, deep, direction, 2);
  decode.defects = {deep};

  // chain and pair away from the deep cluster
  std::set<Vertex> blocked;
  for (int layer : {2, 3}) {
    Vertex flat{layer, deep.row, deep.k};
    for (const Vertex& near : around(decode, flat))
      for (const Vertex& far : around(decode, near)) blocked.insert(Vertex{2, far.row, far.k});
  }
  std::vector<Vertex> chain{central_vertex(decode.bank, graph, distance, 2, 1)};
  while (chain.size() < 6) {
    Vertex next;
    int direction = NW;
    for (int turn : {SE, SW, NE, NW}) {
      direction = turn;
      if (neighbor(decode.bank, graph, geometry, chain.back(), turn, next) && !blocked.count(next) &&
          std::find(chain.begin(), chain.end(), next) == chain.end())
        break;
      direction = -1;
    }
    if (direction < 0) break;
    set_spatial_class(decode, chain.back(), direction, 0);
    chain.push_back(next);
  }

  // an odd chain would stay active, so its last class-0 edge leads nowhere
  if (chain.size() % 2) chain.pop_back();
  for (const Vertex& v : chain) {
    decode.defects.push_back(v);
    for (const Vertex& near : around(decode, v))
      for (const Vertex& far : around(decode, near)) blocked.insert(far);
  }

  // the pair takes a vertex of layer 3 clear of the chain in every layer
  for (const Vertex& v : all_vertices(decode.bank, graph, geometry)) {
    if (v.layer != 3 || blocked.count(Vertex{2, v.row, v.k})) continue;
    Vertex other;
    if (!neighbor(decode.bank, graph, geometry, v, SE, other) || blocked.count(Vertex{2, other.row, other.k}))
      continue;
    set_spatial_class(decode, v, SE, 0);
    decode.defects.push_back(v);
    decode.defects.push_back(other);
    break;
  }
  decode.ready = ready;
  return decode;
}

// Release reach shape by the model: trees with lowest layer 2 and 3 and a
// cluster with lowest defect 4 and lowest layer 1. The clusters are listed
// when the shape is missing.
bool release_shape(const Decode& decode, std::string& clusters) {
  EngineResult result = cqm::decode_window(decode.bank, decode.graph, decode.geometry, decode.defects);
  bool low = false, short_tree = false, deep = false;
  for (const cqm::ClusterInfo& cluster : result.clusters) {
    low        = low || (cluster.lowest_layer == 2 && cluster.defects >= 4);
    short_tree = short_tree || (cluster.lowest_layer == 3 && cluster.defects == 2);
    deep       = deep || (cluster.lowest_defect.layer == 4 && cluster.lowest_layer == 1);
    clusters += " (" + std::to_string(cluster.defects) + " defects, lowest defect layer " +
                std::to_string(cluster.lowest_defect.layer) + ", lowest layer " +
                std::to_string(cluster.lowest_layer) + ")";
  }
  return low && short_tree && deep;
}

// Collapsed passes over classes 0 to 3. Defect u at the boundary has its
// boundary edges in the class under test. Defect t holds a chain of dead
// qubits, whose joins report an active root for the first steps, so that
// u has grown its nearest edge for that many steps when the first pass
// with k > 1 comes. In the chain v, w, q the vertex w joins q over a dead
// qubit in the first step, so the class-3 edge v-w has 3 half-steps after
// the second step, and its remaining 5 fill at the second token of a pass
// of k = 3.
Decode collapse_classes(int graph, int nearest, int chain, bool both_ends) {
  constexpr int distance = 9;
  Decode decode = directed("collapse classes", graph, distance, 4, closed_window(distance, 6));
  uniform_classes(decode.bank, 3, 3);
  const Geometry& geometry = decode.geometry;

  Vertex u = boundary_vertex(decode.bank, graph, distance, 1, 0);
  for (int direction : boundary_directions(decode, u)) set_spatial_class(decode, u, direction, nearest);
  decode.defects = {u};

  Vertex t = boundary_vertex(decode.bank, graph, distance, 5, 1000);
  decode.defects.push_back(t);
  Vertex at = t;
  for (int link = 0; link < chain; link++) {
    Vertex next;
    int direction = NW;
    while (direction <= NE && !neighbor(decode.bank, graph, geometry, at, direction, next)) direction++;
    if (direction > NE) break;
    decode.bank.dead_qubit[edge_qubit(graph, at, direction)] = true;
    at = next;
  }

  if (both_ends) {
    Vertex v = central_vertex(decode.bank, graph, distance, 3, 0), w, q;
    if (neighbor(decode.bank, graph, geometry, v, SE, w) && neighbor(decode.bank, graph, geometry, w, SE, q)) {
      decode.bank.dead_qubit[edge_qubit(graph, w, SE)] = true;
      decode.defects.push_back(v);
      decode.defects.push_back(q);
    }
  }
  return decode;
}

// Union held by the release floor. Defect a fills its dead-qubit edge to b,
// one row on and so at a higher address, with its first token of pass 1.
// The defect stream idles in most cycles, so the load is still short of b
// when that event reaches the fusion store, and the union must wait there
// until the load has passed b. In the second form b is a defect itself,
// loaded after the edge is full. A lone defect at the boundary ends the
// stream.
Decode release_floor(int distance, int graph, int direction, bool defect_b) {
  Decode decode = directed(defect_b ? "release floor, defect b" : "release floor", graph, distance, 4,
                           closed_window(distance, 6));
  uniform_classes(decode.bank, 1, 1);
  Vertex a = central_vertex(decode.bank, graph, distance, 1, 0);
  Vertex b;
  if (!neighbor(decode.bank, graph, decode.geometry, a, direction, b)) return decode;
  decode.bank.dead_qubit[edge_qubit(graph, a, direction)] = true;
  decode.defects = {a, boundary_vertex(decode.bank, graph, distance, 4, 1000)};
  if (defect_b) decode.defects.push_back(b);
  decode.gaps = 0.98;
  return decode;
}

// -----------------------------------------------------------------------------
// Phenomenological noise
// -----------------------------------------------------------------------------
// The round before the window has no measurement flip, because in a stream
// the carry of the previous window would have cancelled its event.
std::vector<Vertex> noise_defects(std::mt19937_64& rng, int graph, int distance, int layers, double rate) {
  std::uniform_real_distribution<double> uniform(0, 1);
  std::vector<std::vector<char>> events(layers, std::vector<char>(SIZES.stab_max, 0));
  auto toggle = [&](int t, int i, int j) {
    if (!plaquette_exists(graph, distance, i, j)) return;
    Vertex v = vertex_at(graph, t, i, j);
    events[t][cqm::stab_pos(SIZES, graph, v.row, v.k)] ^= 1;
  };

  // data qubits
  for (int t = 0; t < layers; t++)
    for (int r = 0; r < distance; r++)
      for (int c = 0; c < distance; c++) {
        if (uniform(rng) >= rate) continue;
        toggle(t, r, c);
        toggle(t, r, c + 1);
        toggle(t, r + 1, c);
        toggle(t, r + 1, c + 1);
      }

  // measurements
  for (int p = 0; p < SIZES.stab_max; p++) {
    if (!cqm::pos_present(SIZES, graph, distance, p)) continue;
    bool previous = false;
    for (int t = 0; t < layers; t++) {
      bool flip = uniform(rng) < rate;
      events[t][p] ^= static_cast<char>(flip != previous);
      previous = flip;
    }
  }

  std::vector<Vertex> defects;
  for (int t = 0; t < layers; t++)
    for (int p = 0; p < SIZES.stab_max; p++)
      if (events[t][p]) defects.push_back(Vertex{t, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)});
  return defects;
}

// -----------------------------------------------------------------------------
// Cycle figures
// -----------------------------------------------------------------------------
struct Figures {
  int      windows     = 0;
  uint64_t grow        = 0;
  uint64_t peel        = 0;
  uint64_t total       = 0;
  uint64_t grow_worst  = 0;
  uint64_t peel_worst  = 0;
  uint64_t total_worst = 0;
  uint64_t requests    = 0;
  double   rate_worst  = 0;

  void add(const Observed& seen) {
    if (!seen.finished) return;
    uint64_t peel_cycles = seen.cycles - seen.grow_cycles;
    windows++;
    grow  += seen.grow_cycles;
    peel  += peel_cycles;
    total += seen.cycles;
    grow_worst  = std::max(grow_worst, seen.grow_cycles);
    peel_worst  = std::max(peel_worst, peel_cycles);
    total_worst = std::max(total_worst, seen.cycles);
    requests += seen.uf_requests;
    if (seen.cycles > 0) rate_worst = std::max(rate_worst, static_cast<double>(seen.uf_requests) / seen.cycles);
  }

  double mean(uint64_t sum) const { return windows ? static_cast<double>(sum) / windows : 0.0; }
  double rate() const { return total ? static_cast<double>(requests) / total : 0.0; }
};

// -----------------------------------------------------------------------------
// Full sustained-window sweep
// -----------------------------------------------------------------------------
struct SweepPoint {
  int                   windows = 0;
  double                mean    = 0;
  uint64_t              p99     = 0;
  uint64_t              worst   = 0;
  std::vector<uint64_t> cycles;
  Observed              slowest;
  size_t                slowest_defects = 0;

  void finish() {
    std::sort(cycles.begin(), cycles.end());
    windows = static_cast<int>(cycles.size());
    if (cycles.empty()) return;
    uint64_t sum = 0;
    for (uint64_t value : cycles) sum += value;
    mean = static_cast<double>(sum) / windows;
    size_t rank = (99 * cycles.size() + 99) / 100;
    p99   = cycles[rank - 1];
    worst = cycles.back();
  }

  bool fits(int window) const {
    return windows > 0 && worst <= static_cast<uint64_t>(ROUND_CYCLES * window) && 2 * mean <= ROUND_CYCLES * window;
  }
};

// Every point draws from its own seed, so a run limited to some distances
// prints the same figures as the full run.
SweepPoint sweep_point(Bench& bench, Tally& tally, int distance, int window, bool random, int count) {
  std::mt19937_64 local(static_cast<uint64_t>(1000 * distance + 10 * window + (random ? 1 : 0)));
  SweepPoint point;
  for (int i = 0; i < count; i++) {
    Decode decode = directed("sweep", i & 1, distance, window,
                             make_geometry(distance, 2 * window, window, cqm::TOP_OPEN_DISCARD, false));
    if (random) random_classes(local, decode.bank);
    decode.defects = noise_defects(local, decode.graph, distance, 2 * window, 0.003);
    Observed seen;
    check(bench, decode, tally, &seen);
    if (!seen.finished) continue;
    point.cycles.push_back(seen.cycles);
    if (seen.cycles > point.slowest.cycles) {
      point.slowest         = seen;
      point.slowest_defects = decode.defects.size();
    }
  }
  point.finish();
  return point;
}

// Windows per point, fewer at the large distances to bound the run time
int sweep_windows(int distance) { return distance <= 9 ? 200 : distance <= 13 ? 100 : 50; }

int sustain_sweep(Bench& bench, const std::set<int>& distances, int count) {
  Tally tally;
  std::map<int, int> smallest;
  // The first decode after reset waits for the support table sweep, so it is
  // measured on its own and left out of the points.
  {
    int distance = *distances.begin();
    std::mt19937_64 local(7);
    Decode decode = directed("first decode", 0, distance, distance,
                             make_geometry(distance, 2 * distance, distance, cqm::TOP_OPEN_DISCARD, false));
    decode.defects = noise_defects(local, decode.graph, distance, 2 * distance, 0.003);
    Observed seen;
    check(bench, decode, tally, &seen);
    std::printf("  first decode after reset, d %d, w %d, %zu defects: %llu cycles, growth %llu, not counted\n",
                distance, distance, decode.defects.size(), static_cast<unsigned long long>(seen.cycles),
                static_cast<unsigned long long>(seen.grow_cycles));
  }

  std::printf("  normal 2w-layer windows at 0.3 %%, engine cycles per decode\n");
  std::printf("   d   w  classes  windows     mean    p99  worst  budget  fits\n");
  for (int distance : distances) {
    smallest[distance] = distance;
    bool inside = true;
    for (int window = distance; window >= 1; window--) {
      for (bool random : {true, false}) {
        int windows = count > 0 ? count : sweep_windows(distance);
        SweepPoint point = sweep_point(bench, tally, distance, window, random, windows);
        std::printf("  %2d  %2d  %-7s  %7d  %7.1f  %5llu  %5llu  %6d  %s\n", distance, window,
                    random ? "random" : "0", point.windows, point.mean, static_cast<unsigned long long>(point.p99),
                    static_cast<unsigned long long>(point.worst), ROUND_CYCLES * window,
                    point.fits(window) ? "yes" : "no");
        if (point.worst > static_cast<uint64_t>(ROUND_CYCLES * window))
          std::printf("          slowest: %zu defects, G %d, growth %llu cycles\n", point.slowest_defects,
                      point.slowest.steps, static_cast<unsigned long long>(point.slowest.grow_cycles));
        if (random && window < distance) inside = inside && point.fits(window);
      }
      if (inside && window < distance) smallest[distance] = window;
    }
  }

  // w = d is inside whether or not it fits
  std::printf("  smallest window with every smaller window up to d fitting, random classes:");
  for (const auto& [distance, window] : smallest) std::printf(" d %d: %d", distance, window);
  std::printf("\n");

  bool pass = tally.decodes > 0 && tally.failures == 0;
  std::printf("%s engine_sustain_sweep (%d decodes, %d failing)\n", pass ? "PASS" : "FAIL", tally.decodes,
              tally.failures);
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}

// -----------------------------------------------------------------------------
// Growth schedule profile
// -----------------------------------------------------------------------------
// The probe reports the selected graph's state in every cycle of a decode.
// A state code is the place of the state name in the in_state vectors that
// engine_state_code.sv binds into cq_grow and cq_peel.
constexpr int GROW_SWEEP = 0;
constexpr int GROW_IDLE  = 1;
constexpr int GROW_START = 2;
constexpr int GROW_LOAD  = 3;
constexpr int GROW_DRAIN = 4;
constexpr int GROW_PASS  = 5;
constexpr int GROW_FENCE = 6;
constexpr int GROW_SCAN  = 7;
constexpr int GROW_DONE  = 8;
constexpr int GROW_READY = 9;
constexpr int PEEL_RUN   = 2;
constexpr int PEEL_DONE  = 4;

struct StepCycles {
  uint64_t issue         = 0;
  uint64_t drain         = 0;
  uint64_t union_commit  = 0;
  uint64_t union_wait    = 0;
  uint64_t union_blocked = 0;
  uint64_t union_empty   = 0;
  uint64_t scan          = 0;
  uint64_t check         = 0;
  uint64_t check_commit  = 0;
  uint64_t check_wait    = 0;
  uint64_t check_blocked = 0;
  uint64_t check_empty   = 0;
  uint64_t fills         = 0;

  uint64_t pass() const { return issue + drain; }
  uint64_t unions() const { return union_commit + union_wait + union_blocked + union_empty; }
  uint64_t commits() const { return union_commit + check_commit; }
  uint64_t waits() const { return union_wait + check_wait; }
  uint64_t held() const { return union_blocked + check_blocked; }
  uint64_t empties() const { return union_empty + check_empty; }
};

struct DecodeCycles {
  uint64_t                cycle       = 0;
  uint64_t                start       = 0;
  uint64_t                load        = 0;
  uint64_t                first_check = 0;
  std::vector<StepCycles> steps;
  int                     last_state  = -1;
  bool                    grown       = false;
  uint64_t                grow_end    = 0;
  uint64_t                peel_run    = 0;
  uint64_t                last_retire = 0;
  uint64_t                release     = 0;
  bool                    released    = false;
  uint64_t                first_release   = 0;
  int                     layers_at_retire = 0;
  uint64_t                peel_end    = 0;
  uint64_t                lane_wait   = 0;
};

struct TableLoad {
  std::vector<uint64_t> histogram;
  uint64_t              cycles        = 0;
  uint64_t              sum           = 0;
  uint64_t              pass_cycles   = 0;
  uint64_t              pass_requests = 0;
  uint64_t              pass_commits  = 0;
  uint64_t              busy_cycles   = 0;
  uint64_t              busy_commits  = 0;
  uint64_t              union_cycles  = 0;
  uint64_t              union_commits = 0;
  uint64_t              blocked       = 0;
  uint64_t              pass_sum      = 0;
  int                   pass_worst    = 0;
  int                   union_worst   = 0;

  uint64_t percentile(double fraction) const {
    uint64_t rank = static_cast<uint64_t>(fraction * static_cast<double>(cycles) + 0.999999);
    uint64_t seen = 0;
    for (size_t value = 0; value < histogram.size(); value++) {
      seen += histogram[value];
      if (seen >= rank) return value;
    }
    return histogram.empty() ? 0 : histogram.size() - 1;
  }

  uint64_t worst() const {
    for (size_t value = histogram.size(); value > 0; value--)
      if (histogram[value - 1]) return value - 1;
    return 0;
  }
};

// Per-cycle values, pooled over the cycles of a condition
struct CycleHistogram {
  std::vector<uint64_t> counts;
  uint64_t              cycles = 0;
  uint64_t              sum    = 0;

  void add(int value) {
    if (counts.size() <= static_cast<size_t>(value)) counts.resize(value + 1, 0);
    counts[value]++;
    cycles++;
    sum += static_cast<uint64_t>(value);
  }

  double mean() const { return cycles ? static_cast<double>(sum) / static_cast<double>(cycles) : 0.0; }

  uint64_t percentile(double fraction) const {
    uint64_t rank = static_cast<uint64_t>(fraction * static_cast<double>(cycles) + 0.999999);
    uint64_t seen = 0;
    for (size_t value = 0; value < counts.size(); value++) {
      seen += counts[value];
      if (seen >= rank) return value;
    }
    return counts.empty() ? 0 : counts.size() - 1;
  }

  uint64_t worst() const {
    for (size_t value = counts.size(); value > 0; value--)
      if (counts[value - 1]) return value - 1;
    return 0;
  }

  uint64_t between(int low, int high) const {
    uint64_t total = 0;
    for (int value = low; value <= high && static_cast<size_t>(value) < counts.size(); value++) total += counts[value];
    return total;
  }
};

// Walkers of cq_uf in the cycles of one phase. A walk is in progress in
// WALK_READ or WALK_WAIT, and finished while its end waits for a hand-off port
// or sits in its side until the request commits. Waiting sides have no walker
// yet. In progress plus started counts every walk that holds or takes a
// walker, and in progress plus finished is what walkers held until their
// request commits would need.
struct WalkLoad {
  CycleHistogram walking;
  CycleHistogram finished;
  CycleHistogram demand;
  CycleHistogram held;
  CycleHistogram starts;
  CycleHistogram waiting;
};

struct WalkerSample {
  int walking  = 0;
  int finished = 0;
  int starts   = 0;
  int waiting  = 0;
};

bool         profile_on    = false;
int          profile_graph = 0;
DecodeCycles profile_decode;
TableLoad    profile_table;
WalkLoad     profile_grow_walks;
WalkLoad     profile_peel_walks;
uint64_t     profile_other_walks = 0;
WalkerSample walker_sample[2];

// Release terms of cq_peel_release in every cycle of a peel, with times
// counted from the first cycle in the run state
constexpr int PEEL_FINISH = 3;

struct ReleaseTrace {
  uint64_t cycle           = 0;
  bool     running         = false;
  bool     ended           = false;
  uint64_t stream_end      = 0;
  uint64_t floor_final     = 0;
  uint64_t candidate_final = 0;
  uint64_t all_final       = 0;
  uint64_t last_retire     = 0;
  uint64_t end             = 0;
  int      reach           = 0;
  int      trees           = 0;
  int      most_busy       = 0;
  int      final_at_retire = 0;
  int      last_tree_low   = 0;
  int      lowest_start    = 0;
  uint64_t waits_slot      = 0;
  uint64_t waits_start     = 0;
  uint64_t intake_held     = 0;
  uint64_t intake_starved  = 0;
  uint64_t marker_held     = 0;
  uint64_t held_by_floor   = 0;
  uint64_t held_by_reach   = 0;
  uint64_t held_by_tree    = 0;
  uint64_t layer_cycles_floor = 0;
  uint64_t layer_cycles_reach = 0;
  uint64_t layer_cycles_tree  = 0;
  int      trees_after_floor  = 0;
  int      deepest_start      = 0;
};

ReleaseTrace profile_release;

void release_cycle(int graph, int peel_state, int stream_floor, int reach, int slot_low, int floor_low, int candidate,
                   int final_layers, int commit_layers, int sequence_done, int busy_slots, int head_waits_slot,
                   int head_waits_start, int intake_held, int intake_starved, int marker_held, int start_valid,
                   int start_low, int start_defect, int retire_valid, int retire_low) {
  if (!profile_on || graph != profile_graph) return;
  ReleaseTrace& trace = profile_release;
  const bool active = peel_state == PEEL_RUN || peel_state == PEEL_FINISH;
  if (!active || trace.ended) {
    if (trace.running) trace.ended = true;
    if (trace.running && trace.end == 0) trace.end = trace.cycle;
    return;
  }
  if (!trace.running) {
    trace.running      = true;
    trace.reach        = reach;
    trace.lowest_start = commit_layers;
  }
  trace.cycle++;
  const uint64_t now = trace.cycle;

  // times
  const int floor_term = sequence_done ? commit_layers : std::min(floor_low, commit_layers);
  if (sequence_done && trace.stream_end == 0) trace.stream_end = now;
  if (floor_term >= commit_layers && trace.floor_final == 0) trace.floor_final = now;
  if (candidate >= commit_layers && trace.candidate_final == 0) trace.candidate_final = now;
  if (final_layers >= commit_layers && trace.all_final == 0) trace.all_final = now;

  // the term that holds the count below the commit layers
  if (candidate < commit_layers) {
    const uint64_t short_layers = static_cast<uint64_t>(commit_layers - candidate);
    if (busy_slots > 0 && slot_low <= floor_term) {
      trace.held_by_tree++;
      trace.layer_cycles_tree += short_layers;
    } else if (stream_floor >= commit_layers) {
      trace.held_by_reach++;
      trace.layer_cycles_reach += short_layers;
    } else {
      trace.held_by_floor++;
      trace.layer_cycles_floor += short_layers;
    }
  }

  // stalls of the stream to the trees
  trace.waits_slot += static_cast<uint64_t>(head_waits_slot);
  trace.waits_start += static_cast<uint64_t>(head_waits_start);
  trace.intake_held += static_cast<uint64_t>(intake_held);
  trace.intake_starved += static_cast<uint64_t>(intake_starved);
  trace.marker_held += static_cast<uint64_t>(marker_held);
  trace.most_busy = std::max(trace.most_busy, busy_slots);

  // trees
  if (start_valid) {
    trace.trees++;
    trace.lowest_start = std::min(trace.lowest_start, start_low);
    trace.deepest_start = std::max(trace.deepest_start, start_defect - start_low);
    if (trace.floor_final != 0) trace.trees_after_floor++;
  }
  if (retire_valid) {
    trace.last_retire     = now;
    trace.final_at_retire = final_layers;
    trace.last_tree_low   = retire_low;
  }
}

void profile_walkers(int graph, int walking, int finished, int starts, int waiting) {
  if (graph < 0 || graph > 1) return;
  walker_sample[graph] = WalkerSample{walking, finished, starts, waiting};
}

void profile_cycle(int graph, int grow_state, int pass_issuing, int fills, int requests, int request_blocked,
                   int uf_count, int uf_commits, int uf_head_valid, int uf_head_ready, int peel_state,
                   int peel_retire, int final_layers, int commit_layers, int lane_wait) {
  if (!profile_on || graph != profile_graph) return;
  DecodeCycles& decode = profile_decode;
  TableLoad&    table  = profile_table;
  decode.cycle++;

  // growth phases
  switch (grow_state) {
    case GROW_SWEEP:
    case GROW_IDLE:
    case GROW_START:
    case GROW_READY:
      if (!decode.grown) decode.start++;
      break;
    case GROW_LOAD: decode.load++; break;
    case GROW_DRAIN:
      if (decode.steps.empty()) {
        decode.first_check++;
      } else {
        // the last responses of growth return while the drain waits for them
        StepCycles& step = decode.steps.back();
        step.check++;
        if (uf_commits > 0) step.check_commit++;
        else if (uf_head_valid && !uf_head_ready) step.check_wait++;
        else if (uf_head_valid) step.check_blocked++;
        else step.check_empty++;
      }
      break;
    case GROW_PASS: {
      if (decode.last_state == GROW_FENCE) decode.steps.emplace_back();
      StepCycles& step = decode.steps.back();
      if (pass_issuing) step.issue++;
      else step.drain++;
      step.fills += static_cast<uint64_t>(fills);
      break;
    }
    case GROW_FENCE: {
      if (decode.steps.empty()) {
        decode.first_check++;
        break;
      }
      StepCycles& step = decode.steps.back();
      if (uf_commits > 0) step.union_commit++;
      else if (uf_head_valid && !uf_head_ready) step.union_wait++;
      else if (uf_head_valid) step.union_blocked++;
      else step.union_empty++;
      break;
    }
    case GROW_SCAN: decode.steps.back().scan++; break;
    case GROW_DONE:
      decode.grown    = true;
      decode.grow_end = decode.cycle;
      break;
    default: break;
  }
  decode.last_state = grow_state;

  // root table while growing
  if (grow_state >= GROW_LOAD && grow_state <= GROW_SCAN) {
    if (lane_wait) decode.lane_wait++;
    if (table.histogram.size() <= static_cast<size_t>(uf_count)) table.histogram.resize(uf_count + 1, 0);
    table.histogram[uf_count]++;
    table.cycles++;
    table.sum += static_cast<uint64_t>(uf_count);
    if (request_blocked) table.blocked++;
    if (grow_state == GROW_PASS) {
      table.pass_cycles++;
      table.pass_requests += static_cast<uint64_t>(requests);
      table.pass_commits += static_cast<uint64_t>(uf_commits);
      table.pass_worst = std::max(table.pass_worst, uf_count);
      table.pass_sum += static_cast<uint64_t>(uf_count);
      if (uf_count > 0) {
        table.busy_cycles++;
        table.busy_commits += static_cast<uint64_t>(uf_commits);
      }
    }
    if (grow_state == GROW_FENCE || (grow_state == GROW_DRAIN && !decode.steps.empty())) {
      table.union_cycles++;
      table.union_commits += static_cast<uint64_t>(uf_commits);
      table.union_worst = std::max(table.union_worst, uf_count);
    }
  }

  // peeling
  if (decode.grown) {
    if (peel_state == PEEL_RUN) decode.peel_run++;
    if (peel_retire) {
      decode.last_retire      = decode.cycle;
      decode.layers_at_retire = final_layers;
    }
    if (decode.first_release == 0 && final_layers > 0) decode.first_release = decode.cycle;
    if (!decode.released && commit_layers > 0 && final_layers == commit_layers) {
      decode.released = true;
      decode.release  = decode.cycle;
    }
    if (peel_state == PEEL_DONE && decode.peel_end == 0) decode.peel_end = decode.cycle;
  }

  // walkers of the root table, growth from load to the last check, peeling
  // from the growth done state to the first peel done state
  const WalkerSample& walkers = walker_sample[graph];
  WalkLoad*           walks   = nullptr;
  if (grow_state >= GROW_LOAD && grow_state <= GROW_SCAN) walks = &profile_grow_walks;
  else if (decode.grown && (decode.peel_end == 0 || decode.peel_end == decode.cycle)) walks = &profile_peel_walks;
  if (walks) {
    walks->walking.add(walkers.walking);
    walks->finished.add(walkers.finished);
    walks->demand.add(walkers.walking + walkers.starts);
    walks->held.add(walkers.walking + walkers.finished);
    walks->starts.add(walkers.starts);
    walks->waiting.add(walkers.waiting);
  } else {
    profile_other_walks += static_cast<uint64_t>(walkers.walking + walkers.finished + walkers.starts);
  }
}

// -----------------------------------------------------------------------------
// Fence and pass tail causes
// -----------------------------------------------------------------------------
// engine_fence_probe.sv reports in every cycle what the step fence and the
// pass tail still wait for. A fence cycle is put on the earliest stage that
// still holds work of the pass, because every later stage waits behind it.
constexpr int CAUSE_UNION_TAIL     = 1 << 0;
constexpr int CAUSE_JOIN_TAIL      = 1 << 1;
constexpr int CAUSE_DISPATCH_FULL  = 1 << 2;
constexpr int CAUSE_REMAINING      = 1 << 3;
constexpr int CAUSE_FINDS_OUT      = 1 << 4;
constexpr int CAUSE_RING_TOKENS    = 1 << 5;
constexpr int CAUSE_GRAPH_OUT      = 1 << 6;
constexpr int CAUSE_SUPPORT_BUSY   = 1 << 7;
constexpr int CAUSE_COLLECTOR_FULL = 1 << 8;
constexpr int CAUSE_EVENTS_STORED  = 1 << 9;
constexpr int CAUSE_LINKING_FULL   = 1 << 10;
constexpr int CAUSE_LINK_HELD      = 1 << 11;
constexpr int CAUSE_OVERFLOW       = 1 << 12;
constexpr int CAUSE_SORTED_BLOCKED = 1 << 13;
constexpr int CAUSE_JOIN_BUSY      = 1 << 14;
constexpr int CAUSE_TOKEN_HOLD     = 1 << 15;
constexpr int MARK_FENCE_OPEN      = 1 << 0;
constexpr int MARK_LAST_RESPONSE   = 1 << 1;
constexpr int MARK_GROWTH_ENDS     = 1 << 2;

enum FenceWait {
  WAIT_FINDS,
  WAIT_TOKENS_GRANTED,
  WAIT_TOKENS_HELD,
  WAIT_SUPPORT,
  WAIT_COLLECTOR,
  WAIT_EVENTS,
  WAIT_LINKS,
  WAIT_OVERFLOW,
  WAIT_OPEN,
  FENCE_WAITS
};

const char* const FENCE_WAIT_NAMES[FENCE_WAITS] = {
    "finds of the pass in flight",   "tokens granted, none to pop", "ring waits for graph or bank",
    "support pipeline",              "vertex collector",            "events in the store",
    "linking buffer or held link",   "overflow",                    "fence opens",
};

enum TailWait { TAIL_UNION, TAIL_JOIN, TAIL_LANES_FULL, TAIL_MOVING, TAIL_OTHER, TAIL_WAITS };

const char* const TAIL_WAIT_NAMES[TAIL_WAITS] = {
    "union tail of the step before", "join tail of the step before", "dispatch held, lane rings full",
    "dispatch buffers moving",       "other",
};

struct FenceCycles {
  uint64_t wait[FENCE_WAITS] = {};
  uint64_t tail[TAIL_WAITS]  = {};
  uint64_t first_fence       = 0;
  uint64_t popping_held      = 0;
  uint64_t pass_idle_lanes   = 0;
  uint64_t tokens            = 0;
  uint64_t token_cycles      = 0;
  uint64_t growth_cycles     = 0;
  uint64_t last_pass         = 0;
  uint64_t restart           = 0;
  uint64_t last_to_open      = 0;
  uint64_t open_to_response  = 0;
  uint64_t response_to_token = 0;
  int      restarts          = 0;
  // per pass tracking
  bool     opened            = false;
  bool     token_seen        = false;
  bool     response_seen     = false;
  uint64_t cycle             = 0;
  uint64_t last_token        = 0;
  uint64_t open_cycle        = 0;
  uint64_t response_cycle    = 0;
};

FenceCycles profile_fence;
int         fence_trace_decode = -1;
int         fence_decode_index = -1;

FenceWait fence_wait(int causes, int tokens) {
  if (causes & CAUSE_FINDS_OUT) return WAIT_FINDS;
  if (causes & (CAUSE_RING_TOKENS | CAUSE_GRAPH_OUT)) return tokens ? WAIT_TOKENS_GRANTED : WAIT_TOKENS_HELD;
  if (causes & CAUSE_SUPPORT_BUSY) return WAIT_SUPPORT;
  if (causes & CAUSE_COLLECTOR_FULL) return WAIT_COLLECTOR;
  if (causes & CAUSE_EVENTS_STORED) return WAIT_EVENTS;
  if (causes & (CAUSE_LINKING_FULL | CAUSE_LINK_HELD)) return WAIT_LINKS;
  if (causes & CAUSE_OVERFLOW) return WAIT_OVERFLOW;
  return WAIT_OPEN;
}

TailWait tail_wait(int causes) {
  if (causes & CAUSE_UNION_TAIL) return TAIL_UNION;
  if (causes & CAUSE_JOIN_TAIL) return TAIL_JOIN;
  if (causes & CAUSE_SORTED_BLOCKED) return TAIL_LANES_FULL;
  if (causes & CAUSE_DISPATCH_FULL) return TAIL_MOVING;
  return TAIL_OTHER;
}

void profile_fence_cycle(int graph, int grow_state, int causes, int tokens, int idle_lanes, int ring_vertices,
                         int marks) {
  if (!profile_on || graph != profile_graph) return;
  FenceCycles& fence = profile_fence;
  fence.cycle++;
  bool growing = grow_state == GROW_LOAD || grow_state == GROW_PASS || grow_state == GROW_FENCE ||
                 grow_state == GROW_SCAN || grow_state == GROW_DRAIN;
  if (growing) fence.growth_cycles++;
  if (tokens) {
    fence.tokens += static_cast<uint64_t>(tokens);
    fence.token_cycles++;
  }

  if (fence_decode_index == fence_trace_decode && growing) {
    std::printf("  trace %5llu state %d causes %04x tokens %d idle %d ring %2d marks %d\n",
                static_cast<unsigned long long>(fence.cycle), grow_state, causes, tokens, idle_lanes,
                ring_vertices, marks);
  }

  if (grow_state == GROW_FENCE) {
    if (!fence.opened) fence.first_fence++;
    else fence.wait[fence_wait(causes, tokens)]++;
  } else if (grow_state == GROW_PASS) {
    fence.pass_idle_lanes += static_cast<uint64_t>(idle_lanes);
    if (causes & CAUSE_REMAINING) {
      if (causes & (CAUSE_UNION_TAIL | CAUSE_JOIN_TAIL)) fence.popping_held++;
    } else {
      fence.tail[tail_wait(causes)]++;
    }
  }

  // restart chain of each pass
  if (tokens && fence.opened && !fence.token_seen) {
    fence.token_seen = true;
    fence.restart += fence.cycle - fence.open_cycle;
    if (fence.response_seen) fence.response_to_token += fence.cycle - fence.response_cycle;
    fence.restarts++;
  }
  if (tokens) fence.last_token = fence.cycle;
  if ((marks & MARK_LAST_RESPONSE) && fence.opened && !fence.response_seen) {
    fence.response_seen = true;
    fence.response_cycle = fence.cycle;
    fence.open_to_response += fence.cycle - fence.open_cycle;
  }
  if (marks & MARK_GROWTH_ENDS) fence.last_pass += fence.cycle - fence.open_cycle;
  if (marks & MARK_FENCE_OPEN) {
    if (fence.opened) fence.last_to_open += fence.cycle - fence.last_token;
    fence.opened        = true;
    fence.token_seen    = false;
    fence.response_seen = false;
    fence.open_cycle    = fence.cycle;
  }
}

// Figures of one decode, with the cycles two root table changes that are not
// built could save
struct DecodeFigures {
  uint64_t total        = 0;
  uint64_t grow         = 0;
  uint64_t peel         = 0;
  uint64_t load         = 0;
  uint64_t start        = 0;
  int      steps        = 0;
  int      passes       = 0;
  int      empty_steps  = 0;
  int      empty_runs   = 0;
  uint64_t pass         = 0;
  uint64_t empty_pass   = 0;
  uint64_t tail         = 0;
  uint64_t spread       = 0;
  uint64_t early_layers = 0;
  uint64_t peel_run     = 0;
  uint64_t lane_wait    = 0;
  StepCycles sum;
  uint64_t save_two_commits = 0;
  uint64_t save_short_finds = 0;
};

DecodeFigures summarize(const DecodeCycles& decode, const Observed& seen) {
  DecodeFigures figures;
  figures.total    = seen.cycles;
  figures.grow     = seen.grow_cycles;
  figures.peel     = seen.cycles - seen.grow_cycles;
  figures.load     = decode.load;
  figures.start    = decode.start;
  figures.steps    = seen.steps;
  figures.passes   = static_cast<int>(decode.steps.size());
  figures.peel_run = decode.peel_run;
  figures.lane_wait = decode.lane_wait;
  figures.tail     = decode.released && decode.release > decode.last_retire ? decode.release - decode.last_retire : 0;
  figures.sum.check = decode.first_check;
  figures.spread    = decode.released && decode.first_release ? decode.release - decode.first_release : 0;
  figures.early_layers = static_cast<uint64_t>(decode.layers_at_retire);

  bool in_run = false;
  for (const StepCycles& step : decode.steps) {
    figures.sum.issue += step.issue;
    figures.sum.drain += step.drain;
    figures.sum.union_commit += step.union_commit;
    figures.sum.union_wait += step.union_wait;
    figures.sum.union_blocked += step.union_blocked;
    figures.sum.union_empty += step.union_empty;
    figures.sum.scan += step.scan;
    figures.sum.check += step.check;
    figures.sum.check_commit += step.check_commit;
    figures.sum.check_wait += step.check_wait;
    figures.sum.check_blocked += step.check_blocked;
    figures.sum.check_empty += step.check_empty;
    figures.pass += step.pass();

    // steps without a fill
    bool empty = step.fills == 0;
    if (empty) {
      figures.empty_steps++;
      figures.empty_pass += step.pass();
      if (!in_run) figures.empty_runs++;
    }
    in_run = empty;

    // Only the commit and head-walking cycles of the fence and drain states
    // are counted, because the commits and head walks of a pass are hidden
    // behind its pops.
    figures.save_two_commits += step.commits() / 2;
    figures.save_short_finds += step.waits();
  }
  return figures;
}

template <typename Field>
std::vector<uint64_t> column(const std::vector<DecodeFigures>& rows, Field field) {
  std::vector<uint64_t> values;
  for (const DecodeFigures& row : rows) values.push_back(field(row));
  return values;
}

double mean_of(const std::vector<uint64_t>& values) {
  if (values.empty()) return 0.0;
  double sum = 0;
  for (uint64_t value : values) sum += static_cast<double>(value);
  return sum / static_cast<double>(values.size());
}

uint64_t rank_of(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = static_cast<size_t>(fraction * static_cast<double>(values.size()) + 0.999999);
  return values[std::max<size_t>(rank, 1) - 1];
}

uint64_t worst_of(const std::vector<uint64_t>& values) {
  return values.empty() ? 0 : *std::max_element(values.begin(), values.end());
}

struct Condition {
  std::string label;
  double      rate;
  bool        random;
  uint64_t    seed;
  int         windows;
};

// Totals of a condition after one saving, as mean and 99.9th percentile
template <typename Field>
void saving_row(const char* name, const std::vector<DecodeFigures>& rows, Field field) {
  std::vector<uint64_t> total = column(rows, [](const DecodeFigures& row) { return row.total; });
  std::vector<uint64_t> after;
  for (const DecodeFigures& row : rows) after.push_back(row.total - std::min(row.total, field(row)));
  std::printf("  %-56s  %8.1f  %10.1f  %6llu  %11llu\n", name, mean_of(total) - mean_of(after), mean_of(after),
              static_cast<unsigned long long>(rank_of(total, 0.999) - rank_of(after, 0.999)),
              static_cast<unsigned long long>(rank_of(after, 0.999)));
}

int profile_run(Bench& bench, const std::vector<Condition>& conditions, int only_count) {
  Tally tally;

  // The first decode after reset waits for the support table sweep, so it is
  // run before the profile and not counted
  {
    std::mt19937_64 local(7);
    Decode decode = directed("profile first decode", 0, 17, 17, make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false));
    decode.defects = noise_defects(local, decode.graph, 17, 34, 0.003);
    check(bench, decode, tally);
  }

  for (const Condition& condition : conditions) {
    std::mt19937_64 local(condition.seed);
    std::vector<DecodeFigures> rows;
    std::vector<StepCycles>    steps;
    std::vector<ReleaseTrace>  releases;
    std::vector<FenceCycles>   fences;
    std::vector<int>           indices;
    profile_table       = TableLoad();
    profile_grow_walks  = WalkLoad();
    profile_peel_walks  = WalkLoad();
    profile_other_walks = 0;
    int count = only_count > 0 ? only_count : condition.windows;
    for (int i = 0; i < count; i++) {
      Decode decode = directed("profile", i & 1, 17, 17, make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false));
      if (condition.random) random_classes(local, decode.bank);
      decode.defects = noise_defects(local, decode.graph, 17, 34, condition.rate);
      profile_decode  = DecodeCycles();
      profile_release = ReleaseTrace();
      profile_fence   = FenceCycles();
      fence_decode_index = i;
      profile_graph   = decode.graph;
      profile_on     = true;
      Observed seen;
      check(bench, decode, tally, &seen);
      profile_on = false;
      if (!seen.finished) continue;
      rows.push_back(summarize(profile_decode, seen));
      releases.push_back(profile_release);
      fences.push_back(profile_fence);
      indices.push_back(i);
      steps.insert(steps.end(), profile_decode.steps.begin(), profile_decode.steps.end());
    }

    auto figure = [&](const char* name, auto field) {
      std::vector<uint64_t> values = column(rows, field);
      std::printf("  %-34s  %8.1f  %6llu  %6llu\n", name, mean_of(values),
                  static_cast<unsigned long long>(rank_of(values, 0.999)),
                  static_cast<unsigned long long>(worst_of(values)));
    };
    auto per_step = [&](const char* name, auto field) {
      std::vector<uint64_t> values;
      for (const StepCycles& step : steps) values.push_back(field(step));
      std::printf("  %-34s  %8.2f  %6llu  %6llu\n", name, mean_of(values),
                  static_cast<unsigned long long>(rank_of(values, 0.999)),
                  static_cast<unsigned long long>(worst_of(values)));
    };

    std::printf("\n  profile %s, d 17, w 17, 34 layers, %zu windows\n", condition.label.c_str(), rows.size());
    std::printf("  per decode                          mean  p99.9   worst\n");
    figure("total cycles", [](const DecodeFigures& row) { return row.total; });
    figure("growth cycles", [](const DecodeFigures& row) { return row.grow; });
    figure("peel cycles", [](const DecodeFigures& row) { return row.peel; });
    figure("steps G", [](const DecodeFigures& row) { return static_cast<uint64_t>(row.steps); });
    figure("passes", [](const DecodeFigures& row) { return static_cast<uint64_t>(row.passes); });
    figure("idle and start", [](const DecodeFigures& row) { return row.start; });
    figure("defect load", [](const DecodeFigures& row) { return row.load; });
    figure("pass, popping", [](const DecodeFigures& row) { return row.sum.issue; });
    figure("pass, after the last pop", [](const DecodeFigures& row) { return row.sum.drain; });
    figure("fence state", [](const DecodeFigures& row) { return row.sum.unions(); });
    figure("a lane has a find in the root table", [](const DecodeFigures& row) { return row.lane_wait; });
    figure("drain state", [](const DecodeFigures& row) { return row.sum.check; });
    figure("recovery scan", [](const DecodeFigures& row) { return row.sum.scan; });
    figure("fence and drain, commit", [](const DecodeFigures& row) { return row.sum.commits(); });
    figure("fence and drain, head walking", [](const DecodeFigures& row) { return row.sum.waits(); });
    figure("fence and drain, commit held", [](const DecodeFigures& row) { return row.sum.held(); });
    figure("fence and drain, table empty", [](const DecodeFigures& row) { return row.sum.empties(); });
    figure("peel defect intake", [](const DecodeFigures& row) { return row.peel_run; });
    figure("last tree end to last release", [](const DecodeFigures& row) { return row.tail; });
    figure("first release to last release", [](const DecodeFigures& row) { return row.spread; });
    figure("layers released at last tree end", [](const DecodeFigures& row) { return row.early_layers; });
    figure("steps without a fill", [](const DecodeFigures& row) { return static_cast<uint64_t>(row.empty_steps); });
    figure("runs of steps without a fill", [](const DecodeFigures& row) { return static_cast<uint64_t>(row.empty_runs); });
    figure("pass cycles in such steps", [](const DecodeFigures& row) { return row.empty_pass; });
    {
      uint64_t pass = 0, empty = 0;
      for (const DecodeFigures& row : rows) {
        pass += row.pass;
        empty += row.empty_pass;
      }
      std::printf("  fraction of pass cycles in steps without a fill: %.3f\n",
                  pass ? static_cast<double>(empty) / static_cast<double>(pass) : 0.0);
    }

    // release during peeling, times from the first cycle of the run state
    auto release_figure = [&](const char* name, auto field) {
      std::vector<uint64_t> values;
      for (const ReleaseTrace& trace : releases) values.push_back(static_cast<uint64_t>(field(trace)));
      std::printf("  %-44s  %8.2f  %6llu  %6llu\n", name, mean_of(values),
                  static_cast<unsigned long long>(rank_of(values, 0.999)),
                  static_cast<unsigned long long>(worst_of(values)));
    };
    std::printf("  release during peeling (%zu peels)              mean  p99.9   worst\n", releases.size());
    release_figure("run to the last defect checked", [](const ReleaseTrace& t) { return t.stream_end; });
    release_figure("run to the floor term at the commit layers", [](const ReleaseTrace& t) { return t.floor_final; });
    release_figure("run to the count at the commit layers", [](const ReleaseTrace& t) { return t.candidate_final; });
    release_figure("run to final_layers at the commit layers", [](const ReleaseTrace& t) { return t.all_final; });
    release_figure("run to the last tree end", [](const ReleaseTrace& t) { return t.last_retire; });
    release_figure("run to the end of the run and finish states", [](const ReleaseTrace& t) { return t.end; });
    release_figure("final_layers at the last tree end", [](const ReleaseTrace& t) { return t.final_at_retire; });
    release_figure("lowest layer of the last tree", [](const ReleaseTrace& t) { return t.last_tree_low; });
    release_figure("lowest layer of any tree", [](const ReleaseTrace& t) { return t.lowest_start; });
    release_figure("reach R'", [](const ReleaseTrace& t) { return t.reach; });
    release_figure("start defect less lowest layer, largest", [](const ReleaseTrace& t) { return t.deepest_start; });
    release_figure("trees", [](const ReleaseTrace& t) { return t.trees; });
    release_figure("trees started after the floor term is final", [](const ReleaseTrace& t) { return t.trees_after_floor; });
    release_figure("most trees in flight", [](const ReleaseTrace& t) { return t.most_busy; });
    release_figure("cycles the check head waits for a slot", [](const ReleaseTrace& t) { return t.waits_slot; });
    release_figure("cycles the check head waits for start_ready", [](const ReleaseTrace& t) { return t.waits_start; });
    release_figure("cycles the intake yields to tree finds", [](const ReleaseTrace& t) { return t.intake_held; });
    release_figure("cycles the intake has no defect offered", [](const ReleaseTrace& t) { return t.intake_starved; });
    release_figure("cycles a marker waits behind toggles", [](const ReleaseTrace& t) { return t.marker_held; });
    release_figure("cycles short, held by the stream floor", [](const ReleaseTrace& t) { return t.held_by_floor; });
    release_figure("cycles short, held by the reach", [](const ReleaseTrace& t) { return t.held_by_reach; });
    release_figure("cycles short, held by a tree", [](const ReleaseTrace& t) { return t.held_by_tree; });
    release_figure("layer cycles short, held by the floor", [](const ReleaseTrace& t) { return t.layer_cycles_floor; });
    release_figure("layer cycles short, held by the reach", [](const ReleaseTrace& t) { return t.layer_cycles_reach; });
    release_figure("layer cycles short, held by a tree", [](const ReleaseTrace& t) { return t.layer_cycles_tree; });
    {
      std::map<int, int> reach_count;
      for (const ReleaseTrace& trace : releases) reach_count[trace.reach]++;
      std::printf("  reach R' by peel:");
      for (const auto& entry : reach_count) std::printf(" %d:%d", entry.first, entry.second);
      std::printf("\n");
    }
    {
      auto fence_figure = [&](const char* name, auto field) {
        std::vector<uint64_t> values;
        for (const FenceCycles& fence : fences) values.push_back(field(fence));
        std::printf("  %-40s  %8.1f  %6llu  %6llu\n", name, mean_of(values),
                    static_cast<unsigned long long>(rank_of(values, 0.999)),
                    static_cast<unsigned long long>(worst_of(values)));
      };
      std::printf("  fence and pass tail causes per decode       mean  p99.9   worst\n");
      for (int wait = 0; wait < FENCE_WAITS; wait++) {
        std::string name = std::string("fence, ") + FENCE_WAIT_NAMES[wait];
        fence_figure(name.c_str(), [wait](const FenceCycles& fence) { return fence.wait[wait]; });
      }
      for (int wait = 0; wait < TAIL_WAITS; wait++) {
        std::string name = std::string("after last pop, ") + TAIL_WAIT_NAMES[wait];
        fence_figure(name.c_str(), [wait](const FenceCycles& fence) { return fence.tail[wait]; });
      }
      fence_figure("first fence after the load", [](const FenceCycles& fence) { return fence.first_fence; });
      fence_figure("popping with tokens held by a tail", [](const FenceCycles& fence) { return fence.popping_held; });
      fence_figure("idle lane cycles in passes", [](const FenceCycles& fence) { return fence.pass_idle_lanes; });
      fence_figure("tokens granted", [](const FenceCycles& fence) { return fence.tokens; });
      fence_figure("cycles with a token granted", [](const FenceCycles& fence) { return fence.token_cycles; });
      fence_figure("growth cycles, load to drain", [](const FenceCycles& fence) { return fence.growth_cycles; });
      fence_figure("fence opens", [](const FenceCycles& fence) { return static_cast<uint64_t>(fence.restarts); });
      fence_figure("last token to fence open, sum", [](const FenceCycles& fence) { return fence.last_to_open; });
      fence_figure("fence open to last response, sum", [](const FenceCycles& fence) { return fence.open_to_response; });
      fence_figure("fence open to first token, sum", [](const FenceCycles& fence) { return fence.restart; });
      fence_figure("last response to first token, sum", [](const FenceCycles& fence) { return fence.response_to_token; });
      fence_figure("last pass, fence open to growth end", [](const FenceCycles& fence) { return fence.last_pass; });
      size_t longest = 0, typical = 0;
      std::vector<uint64_t> totals = column(rows, [](const DecodeFigures& row) { return row.total; });
      uint64_t median = rank_of(totals, 0.5);
      for (size_t row = 0; row < rows.size(); row++) {
        if (rows[row].total > rows[longest].total) longest = row;
        if (rows[row].total == median && typical == 0) typical = row;
      }
      if (!rows.empty()) {
        std::printf("  longest decode: window %d, %llu cycles; a median decode: window %d, %llu cycles\n",
                    indices[longest], static_cast<unsigned long long>(rows[longest].total), indices[typical],
                    static_cast<unsigned long long>(rows[typical].total));
      }
    }

    std::printf("  per step (%zu steps)                 mean  p99.9   worst\n", steps.size());
    per_step("pass, popping", [](const StepCycles& step) { return step.issue; });
    per_step("pass, after the last pop", [](const StepCycles& step) { return step.drain; });
    per_step("fence state", [](const StepCycles& step) { return step.unions(); });
    per_step("drain state", [](const StepCycles& step) { return step.check; });
    per_step("recovery scan", [](const StepCycles& step) { return step.scan; });
    per_step("fence and drain, commit", [](const StepCycles& step) { return step.commits(); });
    per_step("fence and drain, head walking", [](const StepCycles& step) { return step.waits(); });
    per_step("fence and drain, table empty", [](const StepCycles& step) { return step.empties(); });
    per_step("edge fills", [](const StepCycles& step) { return step.fills; });

    const TableLoad& table = profile_table;
    std::printf("  root table entries per cycle of growth (%llu cycles)\n",
                static_cast<unsigned long long>(table.cycles));
    std::printf("  entries      cycles  fraction\n");
    static const int edges[] = {0, 1, 5, 9, 17, 25, 33, 41, 49, 57, 65};
    for (size_t band = 0; band + 1 < sizeof(edges) / sizeof(edges[0]); band++) {
      uint64_t in_band = 0;
      for (int value = edges[band]; value < edges[band + 1]; value++)
        if (static_cast<size_t>(value) < table.histogram.size()) in_band += table.histogram[value];
      char label[16];
      if (edges[band + 1] - edges[band] == 1) std::snprintf(label, sizeof(label), "%d", edges[band]);
      else std::snprintf(label, sizeof(label), "%d-%d", edges[band], edges[band + 1] - 1);
      std::printf("  %-7s  %10llu  %8.4f\n", label, static_cast<unsigned long long>(in_band),
                  table.cycles ? static_cast<double>(in_band) / static_cast<double>(table.cycles) : 0.0);
    }
    uint64_t over_27 = 0, over_11 = 0;
    for (size_t value = 0; value < table.histogram.size(); value++) {
      if (value > 27) over_27 += table.histogram[value];
      if (value > 11) over_11 += table.histogram[value];
    }
    std::printf("  cycles above 27 entries %llu (%.4f), above 11 entries %llu (%.4f)\n",
                static_cast<unsigned long long>(over_27),
                table.cycles ? static_cast<double>(over_27) / static_cast<double>(table.cycles) : 0.0,
                static_cast<unsigned long long>(over_11),
                table.cycles ? static_cast<double>(over_11) / static_cast<double>(table.cycles) : 0.0);
    std::printf("  pass: mean %.2f entries, %.2f cycles from acceptance to commit\n",
                table.pass_cycles ? static_cast<double>(table.pass_sum) / table.pass_cycles : 0.0,
                table.pass_commits ? static_cast<double>(table.pass_sum) / table.pass_commits : 0.0);
    std::printf("  mean %.2f, median %llu, p99 %llu, p99.9 %llu, worst %llu (pass %d, union %d)\n",
                table.cycles ? static_cast<double>(table.sum) / static_cast<double>(table.cycles) : 0.0,
                static_cast<unsigned long long>(table.percentile(0.5)),
                static_cast<unsigned long long>(table.percentile(0.99)),
                static_cast<unsigned long long>(table.percentile(0.999)),
                static_cast<unsigned long long>(table.worst()), table.pass_worst, table.union_worst);
    std::printf("  pass: %.3f lane requests and %.3f commits per cycle, %.3f commits per cycle with a request in the "
                "table; fence and drain: %.3f commits per cycle; %llu cycles with a lane held by a full table\n",
                table.pass_cycles ? static_cast<double>(table.pass_requests) / table.pass_cycles : 0.0,
                table.pass_cycles ? static_cast<double>(table.pass_commits) / table.pass_cycles : 0.0,
                table.busy_cycles ? static_cast<double>(table.busy_commits) / table.busy_cycles : 0.0,
                table.union_cycles ? static_cast<double>(table.union_commits) / table.union_cycles : 0.0,
                static_cast<unsigned long long>(table.blocked));

    {
      const WalkLoad& grow = profile_grow_walks;
      const WalkLoad& peel = profile_peel_walks;
      std::printf("  root table walkers per cycle, growth %llu cycles, peeling %llu cycles\n",
                  static_cast<unsigned long long>(grow.walking.cycles),
                  static_cast<unsigned long long>(peel.walking.cycles));
      std::printf("  walks in progress    growth  peeling\n");
      static const int bins[] = {0, 1, 5, 9, 13, 17, 25, 33, 2 * 64 + 1};
      for (size_t bin = 0; bin + 1 < sizeof(bins) / sizeof(bins[0]); bin++) {
        int  low = bins[bin], high = bins[bin + 1] - 1;
        char label[16];
        if (low == high) std::snprintf(label, sizeof(label), "%d", low);
        else if (bin + 2 == sizeof(bins) / sizeof(bins[0])) std::snprintf(label, sizeof(label), "%d+", low);
        else std::snprintf(label, sizeof(label), "%d-%d", low, high);
        auto share = [&](const CycleHistogram& histogram) {
          return histogram.cycles ? static_cast<double>(histogram.between(low, high)) /
                                        static_cast<double>(histogram.cycles)
                                  : 0.0;
        };
        std::printf("  %-17s  %8.4f  %7.4f\n", label, share(grow.walking), share(peel.walking));
      }
      std::printf("  per cycle                   growth mean  p99.9    max  peeling mean  p99.9    max\n");
      auto walk_row = [](const char* name, const CycleHistogram& in_grow, const CycleHistogram& in_peel) {
        std::printf("  %-26s  %11.3f  %5llu  %5llu  %12.3f  %5llu  %5llu\n", name, in_grow.mean(),
                    static_cast<unsigned long long>(in_grow.percentile(0.999)),
                    static_cast<unsigned long long>(in_grow.worst()), in_peel.mean(),
                    static_cast<unsigned long long>(in_peel.percentile(0.999)),
                    static_cast<unsigned long long>(in_peel.worst()));
      };
      walk_row("walks in progress", grow.walking, peel.walking);
      walk_row("walks done, not committed", grow.finished, peel.finished);
      walk_row("in progress and starting", grow.demand, peel.demand);
      walk_row("in progress and done", grow.held, peel.held);
      walk_row("walks started", grow.starts, peel.starts);
      walk_row("sides waiting for a walker", grow.waiting, peel.waiting);
      std::printf("  walker cycles outside growth and peeling %llu\n",
                  static_cast<unsigned long long>(profile_other_walks));
    }

    std::printf("  %-56s  %8s  %10s  %6s  %11s\n", "estimated saving, not built", "mean", "mean after", "p99.9",
                "p99.9 after");
    saving_row("two commits per cycle, fence and drain commits halved", rows,
               [](const DecodeFigures& row) { return row.save_two_commits; });
    saving_row("finds ready at the head, no fence and drain head walks", rows,
               [](const DecodeFigures& row) { return row.save_short_finds; });
  }

  bool pass = tally.decodes > 0 && tally.failures == 0;
  std::printf("%s engine_profile (%d decodes, %d failing)\n", pass ? "PASS" : "FAIL", tally.decodes, tally.failures);
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}

}  // namespace

// Called by engine_release_probe in every cycle under +profile
extern "C" void cq_profile_release(int graph, int peel_state, int stream_floor, int reach, int slot_low, int floor_low,
                                   int candidate, int final_layers, int commit_layers, int sequence_done,
                                   int busy_slots, int head_waits_slot, int head_waits_start, int intake_held,
                                   int intake_starved, int marker_held, int start_valid, int start_low,
                                   int start_defect, int retire_valid, int retire_low) {
  release_cycle(graph, peel_state, stream_floor, reach, slot_low, floor_low, candidate, final_layers, commit_layers,
                sequence_done, busy_slots, head_waits_slot, head_waits_start, intake_held, intake_starved,
                marker_held, start_valid, start_low, start_defect, retire_valid, retire_low);
}

// Called by engine_profile_probe in every cycle under +profile, the walker
// counts of a graph just before its cycle
void cq_profile_walkers(int graph, int walking, int finished, int starts, int waiting) {
  profile_walkers(graph, walking, finished, starts, waiting);
}

// Called by engine_fence_probe in every cycle under +profile
void cq_profile_fence(int graph, int grow_state, int causes, int tokens, int idle_lanes, int ring_vertices,
                      int marks) {
  profile_fence_cycle(graph, grow_state, causes, tokens, idle_lanes, ring_vertices, marks);
}

// Called by engine_profile_probe in every cycle under +profile
void cq_profile_cycle(int graph, int grow_state, int pass_issuing, int fills, int requests, int request_blocked,
                      int uf_count, int uf_commits, int uf_head_valid, int uf_head_ready, int peel_state,
                      int peel_retire, int final_layers, int commit_layers, int lane_wait) {
  profile_cycle(graph, grow_state, pass_issuing, fills, requests, request_blocked, uf_count, uf_commits,
                uf_head_valid, uf_head_ready, peel_state, peel_retire, final_layers, commit_layers, lane_wait);
}

// -----------------------------------------------------------------------------
// Regression parts
// -----------------------------------------------------------------------------
// The regression runs every part in a process of its own, side by side, and
// tests keep the order of main within a part. Windows drawn from a stream
// shared between tests are drawn for the tests left out as well, so every
// test decodes the same windows in any part. The bench stream is drawn in
// every cycle and cannot be replayed, so a part that does not begin with the
// first test starts it from its seed. Its bank selections and ready
// patterns then differ from those of a run of every test.
const std::vector<std::pair<std::string, std::string>> TEST_PARTS = {
    {"engine_first_decode_d17",      "random"},
    {"engine_reverse_held",          "directed"},
    {"engine_random_d3",             "random"},
    {"engine_random_d5",             "random"},
    {"engine_random_d9",             "random"},
    {"engine_random_d17",            "random"},
    {"engine_dead",                  "directed"},
    {"engine_tops_d5",               "directed"},
    {"engine_all_events_d17",        "directed"},
    {"engine_boundary_d3",           "directed"},
    {"engine_dead_next_to_boundary", "directed"},
    {"engine_rooting_d9",            "directed"},
    {"engine_open_top_w1",           "directed"},
    {"engine_lanes_one_bank",        "directed"},
    {"engine_lanes_one_root",        "directed"},
    {"engine_edge_both_ends",        "directed"},
    {"engine_neighbor_same_group",   "directed"},
    {"engine_lane_order",            "directed"},
    {"engine_fusion_overflow",       "directed"},
    {"engine_noise_d17_0p1",         "noise"},
    {"engine_noise_d17_0p3",         "noise"},
    {"engine_sustained_range",       "noise"},
    {"engine_fence_union_tail",      "schedule"},
    {"engine_late_pop_link",         "schedule"},
    {"engine_pass_count_d17",        "schedule"},
    {"engine_release_reach",         "schedule"},
    {"engine_collapse_classes",      "schedule"},
    {"engine_collapse_no_active",    "schedule"},
    {"engine_random_classes_d3",     "classes"},
    {"engine_random_classes_d5",     "classes"},
    {"engine_random_classes_d9",     "classes"},
    {"engine_random_classes_d17",    "classes"},
    {"engine_overflow_overlap",      "events"},
    {"engine_growth_end_flush",      "schedule"},
    {"engine_overflow_next_pass",    "events"},
    {"engine_overflow_load",         "events"},
    {"engine_release_floor",         "schedule"},
    {"engine_generation_wait",       "schedule"},
};

// Tests of the events part run only on the bench built with the reduced
// fusion store, and every other test only on the full one
constexpr int FULL_EVENT_DEPTH = 512;

// Tests of the bench built at a reduced distance, whose every decode fits
// d = 5. The other tests do not run there, and a draw-only loop that would
// draw a larger window is skipped, so that the tests after it see other
// windows than on the full build.
const std::set<std::string> SMALL_TESTS = {
    "engine_random_d3",          "engine_random_d5",          "engine_tops_d5",
    "engine_boundary_d3",        "engine_dead_next_to_boundary", "engine_random_classes_d3",
    "engine_random_classes_d5",  "engine_generation_wait",
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Mutant runs stop at the first problem instead of finishing every case
  fail_fast = std::string(context->commandArgsPlusMatch("fail_fast")) == "+fail_fast";
  show_decodes = std::string(context->commandArgsPlusMatch("show_decodes")) == "+show_decodes";

  auto plusarg = [&](const std::string& name) {
    std::string match = context->commandArgsPlusMatch((name + "=").c_str());
    return match.empty() ? match : match.substr(name.size() + 2);
  };

  // part names for the regression
  if (std::string(context->commandArgsPlusMatch("parts")) == "+parts") {
    std::vector<std::string> parts;
    for (const auto& entry : TEST_PARTS)
      if (std::find(parts.begin(), parts.end(), entry.second) == parts.end()) parts.push_back(entry.second);
    for (const std::string& part : parts) std::printf("%s\n", part.c_str());
    return 0;
  }

  Bench bench(context.get());
  auto started = std::chrono::steady_clock::now();

  int passed = 0, failed = 0;

  // test selection by part or by name
  const std::string only_part = plusarg("part");
  const std::string only_test = plusarg("test");
  int picked = 0;
  const bool reduced_events = bench.event_depth() != FULL_EVENT_DEPTH;
  const bool reduced_distance = MAX_DISTANCE < 17;
  auto wanted = [&](const std::string& name) {
    if (reduced_distance && SMALL_TESTS.count(name) == 0) {
      if (name == only_test) {
        std::printf("FAIL %s (needs d = 17, the bench is built at d = %d)\n", name.c_str(), MAX_DISTANCE);
        failed++;
      }
      return false;
    }
    auto entry = std::find_if(TEST_PARTS.begin(), TEST_PARTS.end(),
                              [&](const auto& row) { return row.first == name; });
    if (entry == TEST_PARTS.end()) {
      std::printf("FAIL %s (in no regression part)\n", name.c_str());
      failed++;
      return only_part.empty() && only_test.empty();
    }
    if ((entry->second == "events") != reduced_events) return false;
    bool pick = (only_part.empty() || entry->second == only_part) && (only_test.empty() || name == only_test);
    if (pick) picked++;
    return pick;
  };
  auto verdict = [&](const std::string& name, const Tally& tally) {
    bool pass = tally.decodes > 0 && tally.failures == 0;
    std::printf("%s %s (%d decodes, %d failing, %llu toggles, %llu carries)\n", pass ? "PASS" : "FAIL", name.c_str(),
                tally.decodes, tally.failures, static_cast<unsigned long long>(tally.toggles),
                static_cast<unsigned long long>(tally.carries));
    (pass ? passed : failed)++;
    if (fail_fast && !pass)
      stop_early("test failure", name,
                 {std::to_string(tally.decodes) + " decodes, " + std::to_string(tally.failures) + " failing"});
  };

  if (!bench.reset()) {
    std::printf("FAIL engine_init (init_done never rose)\n");
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  // full sweep only on request
  if (std::string(context->commandArgsPlusMatch("sustain")).rfind("+sustain", 0) == 0) {
    std::set<int> distances;
    std::string only = context->commandArgsPlusMatch("sustain_distances=");
    if (only.empty()) {
      for (int distance = 3; distance <= MAX_DISTANCE; distance += 2) distances.insert(distance);
    } else {
      only = only.substr(only.find('=') + 1);
      for (size_t at = 0; at < only.size();) {
        size_t comma = only.find(',', at);
        if (comma == std::string::npos) comma = only.size();
        distances.insert(std::atoi(only.substr(at, comma - at).c_str()));
        at = comma + 1;
      }
    }
    std::string windows = context->commandArgsPlusMatch("sustain_windows=");
    int count = windows.empty() ? 0 : std::atoi(windows.substr(windows.find('=') + 1).c_str());
    int status = sustain_sweep(bench, distances, count);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %llu cycles in %.0f s\n", static_cast<unsigned long long>(bench.cycle), seconds);
    return status;
  }

  // growth schedule profile only on request, one condition per run
  if (std::string(context->commandArgsPlusMatch("profile")).rfind("+profile", 0) == 0) {
    const std::vector<Condition> conditions = {
        {"0.1 %, class 0", 0.001, false, 41, 2000},
        {"0.3 %, class 0", 0.003, false, 17170, 500},
        {"0.3 %, random classes", 0.003, true, 17171, 500},
    };
    std::string only    = context->commandArgsPlusMatch("profile_condition=");
    std::string windows = context->commandArgsPlusMatch("profile_windows=");
    int count = windows.empty() ? 0 : std::atoi(windows.substr(windows.find('=') + 1).c_str());
    std::string trace = context->commandArgsPlusMatch("profile_trace=");
    if (!trace.empty()) fence_trace_decode = std::atoi(trace.substr(trace.find('=') + 1).c_str());
    std::vector<Condition> chosen = conditions;
    if (!only.empty()) {
      int index = std::atoi(only.substr(only.find('=') + 1).c_str());
      if (index < 0 || index >= static_cast<int>(conditions.size())) {
        std::printf("FAIL engine_profile (no condition %d)\n0 passed, 1 failed\n", index);
        return 1;
      }
      chosen = {conditions[index]};
    }
    int status = profile_run(bench, chosen, count);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %llu cycles in %.0f s\n", static_cast<unsigned long long>(bench.cycle), seconds);
    return status;
  }

  // ---------------------------------------------------------------------------
  // First decode after reset
  // ---------------------------------------------------------------------------
  // The support table sweep is the longest reset sweep, and cq_grow is ready
  // 1,230 cycles after reset. A window with a few defects at d = 17, w = 17,
  // offered when init_done rises, must therefore be done within 1,230 cycles
  // of reset plus the cycles of the same window decoded again. The bench
  // random stream is put back afterwards so that the later tests see the
  // same stimulus as without this case.
  //
  // A part without this test still decodes its window, so that its first
  // test does not wait for the sweeps after reset and its cycle figures
  // match those of a run of every test. Only a decode that differs from the
  // model is reported there, without the cycle bound.
  if (!reduced_distance) {
    bool counted = wanted("engine_first_decode_d17");
    constexpr uint64_t SWEEP_CYCLES = 1230;
    Tally tally;
    Decode decode = directed("first decode", 0, 17, 17, make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false));
    Vertex low    = central_vertex(decode.bank, 0, 17, 5, 0);
    Vertex edge   = boundary_vertex(decode.bank, 0, 17, 8, 3);
    decode.defects = {low, Vertex{low.layer + 1, low.row, low.k}, edge};
    decode.limit   = 20000;

    std::mt19937_64 saved = bench.rng;
    uint64_t offered = bench.cycle - bench.reset_release;
    Observed first, again;
    check(bench, decode, tally, &first);
    check(bench, decode, tally, &again);
    bench.rng = saved;

    if (counted) {
      uint64_t done  = offered + first.cycles;
      uint64_t bound = SWEEP_CYCLES + again.cycles;
      std::printf("  first decode after reset, %zu defects: offered %llu cycles after reset, %llu cycles, done %llu "
                  "after reset against %llu (again %llu cycles)\n",
                  decode.defects.size(), static_cast<unsigned long long>(offered),
                  static_cast<unsigned long long>(first.cycles), static_cast<unsigned long long>(done),
                  static_cast<unsigned long long>(bound), static_cast<unsigned long long>(again.cycles));
      if (first.finished && again.finished && done > bound) {
        tally.failures++;
        if (fail_fast)
          stop_early("cycle bound", "engine_first_decode_d17",
                     {"done " + std::to_string(done) + " cycles after reset against " + std::to_string(bound)});
      }
      verdict("engine_first_decode_d17", tally);
    } else if (tally.failures > 0) {
      verdict("engine_first_decode_d17", tally);
    }
  }

  // ---------------------------------------------------------------------------
  // Reverse pass held by the correction port
  // ---------------------------------------------------------------------------
  // Lone defects two edges in from a boundary make more clusters than there
  // are peel slots, each a tree rooted at its anchor with the path to the
  // defect odd, and the correction port is seldom ready. The output FIFO then
  // stays full, so the reverse pass issues with gaps, and a tree that takes a
  // freed slot is expanded in those gaps while the parity of a vertex waits
  // for its parent. A parity lost there changes the corrections from its
  // parent up to the anchor edge, which the records show, while a lost
  // parity in an even cluster would stop the run at the root check of the
  // checker instead. The test draws the ready stream from a seed of its own
  // and puts the bench stream back afterwards, so that it sees the same
  // stream in any part and the later tests see the stream they would see
  // without it. It runs ahead of the random windows, which can stop a
  // mutant run at an assertion before a later test is reached.
  if (wanted("engine_reverse_held")) {
    Tally tally;
    std::mt19937_64 saved = bench.rng;
    bench.rng.seed(61);
    for (int graph = 0; graph < 2; graph++)
      for (double ready : {0.05, 0.1, 0.2, 0.3}) {
        Decode decode = directed("reverse held", graph, 17, 17, closed_window(17, 17));
        uniform_classes(decode.bank, 0, 3);
        for (int layer : {2, 5, 8, 11, 14})
          for (int inside : {3, 14})
            for (int along : {1, 9, 17}) {
              // X boundaries are columns, Z boundaries rows
              int i = graph == 0 ? along : inside;
              int j = graph == 0 ? inside : along;
              if (((i + j + graph) & 1) != 0) {
                if (graph == 0) i += i < 17 ? 1 : -1;
                else j += j < 17 ? 1 : -1;
              }
              if (plaquette_exists(graph, 17, i, j)) decode.defects.push_back(vertex_at(graph, layer, i, j));
            }
        decode.ready = ready;
        check(bench, decode, tally);
      }
    bench.rng = saved;
    verdict("engine_reverse_held", tally);
  }

  std::mt19937_64 rng(21);
  std::map<int, Tally> rates;

  // random windows per distance
  for (int distance : {3, 5, 9, 17}) {
    if (distance > MAX_DISTANCE) continue;
    std::string name = "engine_random_d" + std::to_string(distance);
    bool decoded = wanted(name);
    Tally tally;
    int count = distance == 17 ? 30 : distance == 9 ? 120 : 200;
    for (int i = 0; i < count; i++) {
      Decode decode = random_decode(rng, distance, i, false);
      decode.name = "random d" + std::to_string(distance) + " #" + std::to_string(i);
      if (decoded) check(bench, decode, tally);
    }
    rates[distance] = tally;
    if (decoded) verdict(name, tally);
  }

  // dead stabilizers and qubits
  if (!reduced_distance) {
    bool decoded = wanted("engine_dead");
    Tally tally;
    for (int i = 0; i < 120; i++) {
      int distance = 3 + 2 * static_cast<int>(rng() % 4);
      Decode decode = random_decode(rng, distance, i, true);
      decode.name = "dead #" + std::to_string(i);
      if (decoded) check(bench, decode, tally);
    }
    if (decoded) verdict("engine_dead", tally);
  }

  // every top and window kind at d = 5
  {
    bool decoded = wanted("engine_tops_d5");
    Tally tally;
    for (int i = 0; i < 80; i++) {
      Decode decode;
      int window = 1 + i % 5;
      decode.bank  = plain_bank(5, window);
      decode.graph = (i / 5) & 1;
      switch ((i / 10) % 4) {
        case 0: decode.geometry = make_geometry(5, 2 * window, window, cqm::TOP_OPEN_DISCARD, false); break;
        case 1: decode.geometry = make_geometry(5, window, window, cqm::TOP_CLOSED, true); break;
        case 2: decode.geometry = make_geometry(5, 2 * window, 2 * window, cqm::TOP_OPEN_CARRY, true); break;
        default: decode.geometry = make_geometry(5, 1 + i % (2 * window), 1 + i % (2 * window),
                                                 cqm::TOP_OPEN_DISCARD, true); break;
      }
      decode.defects = random_defects(rng, decode.bank, decode.graph, decode.geometry, 0.06);
      decode.name = "tops #" + std::to_string(i);
      if (decoded) check(bench, decode, tally);
    }
    if (decoded) verdict("engine_tops_d5", tally);
  }

  // every event set, normal window and closure at d = 17
  if (wanted("engine_all_events_d17")) {
    Tally tally;
    for (int i = 0; i < 2; i++) {
      Decode decode;
      decode.bank  = plain_bank(17, 17);
      decode.graph = i & 1;
      decode.geometry = i == 0 ? make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false)
                               : make_geometry(17, 34, 34, cqm::TOP_CLOSED, true);
      decode.defects = random_defects(rng, decode.bank, decode.graph, decode.geometry, 1.0);
      decode.name = "all events #" + std::to_string(i);
      decode.limit = 4000000;
      decode.ready = i == 1 ? 0.2 : 1.0;
      check(bench, decode, tally);
      std::printf("  all events %s: %llu cycles\n", describe(decode).c_str(),
                  static_cast<unsigned long long>(tally.cycles));
      tally.cycles = 0;
    }
    verdict("engine_all_events_d17", tally);
  }

  // single defects and pairs on boundary vertices at d = 3
  if (wanted("engine_boundary_d3")) {
    Tally tally;
    for (int graph = 0; graph < 2; graph++)
      for (int layers = 1; layers <= 2; layers++)
        for (int p = 0; p < SIZES.stab_max; p++) {
          if (!cqm::pos_present(SIZES, graph, 3, p)) continue;
          for (int kind = 0; kind < 2; kind++) {
            Decode decode;
            decode.bank  = plain_bank(3, 1);
            decode.graph = graph;
            decode.geometry = kind == 0 ? make_geometry(3, layers, layers, cqm::TOP_CLOSED, true)
                                        : make_geometry(3, 2, 1, cqm::TOP_OPEN_DISCARD, false);
            decode.defects.push_back(Vertex{0, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)});
            for (int q = p + 1; q < SIZES.stab_max && layers == 2; q++)
              if (cqm::pos_present(SIZES, graph, 3, q)) {
                decode.defects.push_back(Vertex{1, cqm::pos_row(SIZES, graph, q), cqm::pos_k(SIZES, graph, q)});
                break;
              }
            decode.name = "boundary d3";
            check(bench, decode, tally);
          }
        }
    verdict("engine_boundary_d3", tally);
  }

  // a dead stabilizer next to a boundary, with defects beside it
  if (wanted("engine_dead_next_to_boundary")) {
    Tally tally;
    for (int graph = 0; graph < 2; graph++)
      for (int distance : {3, 5}) {
        for (int p = 0; p < SIZES.stab_max; p++) {
          if (!cqm::pos_present(SIZES, graph, distance, p)) continue;
          int row = cqm::pos_row(SIZES, graph, p), k = cqm::pos_k(SIZES, graph, p);
          int col = cqm::stab_column(graph, row, k);
          if (!next_to_boundary(graph, distance, row, col)) continue;
          Decode decode;
          decode.bank  = plain_bank(distance, 2);
          decode.graph = graph;
          decode.bank.dead_stab[graph][p] = true;
          decode.geometry = make_geometry(distance, 3, 3, cqm::TOP_CLOSED, true);
          for (int q = 0; q < SIZES.stab_max; q++) {
            if (!live(decode.bank, graph, distance, q)) continue;
            int other_row = cqm::pos_row(SIZES, graph, q), other_k = cqm::pos_k(SIZES, graph, q);
            int other_col = cqm::stab_column(graph, other_row, other_k);
            if (std::abs(other_row - row) == 1 && std::abs(other_col - col) == 1)
              decode.defects.push_back(Vertex{1, other_row, other_k});
          }
          decode.name = "dead near boundary";
          check(bench, decode, tally);
        }
      }
    verdict("engine_dead_next_to_boundary", tally);
  }

  // two defects four edges apart at d = 9, split between time and space
  if (wanted("engine_rooting_d9")) {
    Tally tally;
    const int steps[][2] = {{4, 0}, {0, 4}, {2, 2}, {1, 3}, {3, 1}};
    for (int graph = 0; graph < 2; graph++)
      for (const auto& step : steps)
        for (int window : {4, 9}) {
          Decode decode;
          decode.bank  = plain_bank(9, window);
          decode.graph = graph;
          decode.geometry = make_geometry(9, 2 * window, window, cqm::TOP_OPEN_DISCARD, false);
          int row = 4, col = graph == 0 ? 4 : 5;
          decode.defects.push_back(vertex_at(graph, 2, row, col));
          for (int n = 1; n <= step[1]; n++) {
            row += 1;
            col += (n & 1) ? 1 : -1;
          }
          decode.defects.push_back(vertex_at(graph, 2 + step[0], row, col));
          decode.name = "apart " + std::to_string(step[0]) + "+" + std::to_string(step[1]);
          check(bench, decode, tally);
        }
    verdict("engine_rooting_d9", tally);
  }

  // a lone defect reaching the open top of a normal window at w = 1
  if (wanted("engine_open_top_w1")) {
    Tally tally;
    for (int distance : {3, 5, 9})
      for (int graph = 0; graph < 2; graph++)
        for (int p = 0; p < SIZES.stab_max; p++) {
          if (!cqm::pos_present(SIZES, graph, distance, p)) continue;
          Decode decode;
          decode.bank  = plain_bank(distance, 1);
          decode.graph = graph;
          for (int q = 0; q < SIZES.qubit_max; q++) decode.bank.spatial_class[graph][q] = 3;
          decode.geometry = make_geometry(distance, 2, 1, cqm::TOP_OPEN_DISCARD, false);
          decode.defects.push_back(Vertex{1, cqm::pos_row(SIZES, graph, p), cqm::pos_k(SIZES, graph, p)});
          decode.name = "open top w1";
          check(bench, decode, tally);
        }
    verdict("engine_open_top_w1", tally);
  }

  // ---------------------------------------------------------------------------
  // Four lanes on one root-table bank
  // ---------------------------------------------------------------------------
  // The four defects are the whole stream, so the first pass, and every pass
  // while they keep an edge that is not full, pops them as one group. Their
  // four lane requests then go to the same bank in one cycle.
  if (wanted("engine_lanes_one_bank")) {
    Tally tally;
    for (int distance : {5, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int bank_index = 0; bank_index < ROOT_BANKS; bank_index++)
          for (int weight : {0, 2}) {
            Decode decode = directed("one bank " + std::to_string(bank_index), graph, distance, 3,
                                     closed_window(distance, 6));
            uniform_classes(decode.bank, weight, weight);

            // spread them out first, fall back to any vertices of the bank
            for (bool spread : {true, false}) {
              decode.defects.clear();
              std::set<Vertex> near;
              for (const Vertex& v : all_vertices(decode.bank, graph, decode.geometry)) {
                if (decode.defects.size() == 4) break;
                if (root_bank(vertex_address(graph, v)) != bank_index) continue;
                if (spread && near.count(v)) continue;
                decode.defects.push_back(v);
                for (const Vertex& n : neighbors(decode.bank, graph, decode.geometry, v)) {
                  near.insert(n);
                  for (const Vertex& m : neighbors(decode.bank, graph, decode.geometry, n)) near.insert(m);
                }
              }
              if (decode.defects.size() == 4) break;
            }
            check(bench, decode, tally);
          }
    verdict("engine_lanes_one_bank", tally);
  }

  // ---------------------------------------------------------------------------
  // Four requests ending at one root
  // ---------------------------------------------------------------------------
  // Five defects joined by class-0 edges form one odd cluster in the first
  // step while every other edge is class 1. All five stay in the FIFO in
  // ascending order, so the next pass pops four members of the one cluster
  // together and each lane's find walks to the same root. The cluster starts
  // at the patch edge so that it stops at the boundary within a few steps.
  if (wanted("engine_lanes_one_root")) {
    Tally tally;
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int index : {0, 3, 6})
          for (int shape = 0; shape < 2; shape++) {
            Decode decode = directed(shape ? "one root chain" : "one root column", graph, distance, 4,
                                     closed_window(distance, 8));
            Vertex start = boundary_vertex(decode.bank, graph, distance, 1, index);
            decode.steps = shape == 0 ? 4 : 2;
            if (shape == 0) {
              uniform_classes(decode.bank, 1, 0);
              for (int t = 0; t < 5; t++) decode.defects.push_back(Vertex{1 + t, start.row, start.k});
            } else {
              uniform_classes(decode.bank, 0, 1);
              start.layer = 3;
              decode.defects.push_back(start);

              // diagonal chain, turning where the patch ends
              Vertex at = start;
              while (decode.defects.size() < 5) {
                Vertex next;
                int direction = SE;
                for (int turn : {SE, SW, NE, NW}) {
                  direction = turn;
                  if (neighbor(decode.bank, graph, decode.geometry, at, turn, next) &&
                      std::find(decode.defects.begin(), decode.defects.end(), next) == decode.defects.end())
                    break;
                  direction = -1;
                }
                if (direction < 0) break;
                decode.defects.push_back(next);
                at = next;
              }
            }
            check(bench, decode, tally);
          }
    verdict("engine_lanes_one_root", tally);
  }

  // ---------------------------------------------------------------------------
  // One edge grown from both ends
  // ---------------------------------------------------------------------------
  // The two ends of one edge are the only defects, so they are popped
  // together and two lanes add support to that edge in the same cycle. At
  // class 3 this repeats for four passes before the edge is full. A dead
  // qubit on the shared edge makes it full from both lanes at once.
  if (wanted("engine_edge_both_ends")) {
    Tally tally;
    for (int distance : {5, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int direction = NW; direction <= DOWN; direction++)
          for (int variant = 0; variant < 3; variant++) {
            bool dead = variant == 2;
            if (dead && direction == DOWN) continue;
            Decode decode = directed("both ends", graph, distance, 3, closed_window(distance, 6));
            int weight_class = variant == 0 ? 1 : variant == 1 ? 3 : 2;
            uniform_classes(decode.bank, weight_class, weight_class);
            Vertex v = central_vertex(decode.bank, graph, distance, 3, 0);
            Vertex other;
            if (!neighbor(decode.bank, graph, decode.geometry, v, direction, other)) continue;
            if (dead) decode.bank.dead_qubit[edge_qubit(graph, v, direction)] = true;
            decode.defects = {v, other};
            decode.steps   = dead ? 1 : weight_class + 1;
            check(bench, decode, tally);
          }
    verdict("engine_edge_both_ends", tally);
  }

  // ---------------------------------------------------------------------------
  // Vertex and neighbor in one pop group
  // ---------------------------------------------------------------------------
  // Defects v and w pair up over a class-0 edge in the first step and go
  // inactive. Defect u is a neighbor of v across a class-1 edge. The three
  // defects are popped as one group, so in the second and third pass the lane
  // of u grows the u-v edge while the lane of v reads the inactive cluster of
  // v, and in the third pass that edge becomes full and joins the clusters.
  // A vertex at the patch edge ends growth at the boundary soon after.
  if (wanted("engine_neighbor_same_group")) {
    Tally tally;
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int index : {0, 4})
          for (int direction = NW; direction <= UP; direction++) {
            if (direction == DOWN) continue;
            Decode decode = directed("neighbor group", graph, distance, 4, closed_window(distance, 7));
            Vertex u, v, w;
            if (direction == UP) {
              // pair across a spatial edge, u above v across a time edge
              uniform_classes(decode.bank, 1, 1);
              v = boundary_vertex(decode.bank, graph, distance, 3, index);
              int pair = NW;
              while (pair <= SE && !neighbor(decode.bank, graph, decode.geometry, v, pair, w)) pair++;
              if (pair > SE) continue;
              decode.bank.spatial_class[graph][edge_qubit(graph, v, pair)] = 0;
              u = Vertex{v.layer + 1, v.row, v.k};
            } else {
              uniform_classes(decode.bank, 1, 0);
              u = boundary_vertex(decode.bank, graph, distance, 3, index);
              if (!neighbor(decode.bank, graph, decode.geometry, u, direction, v)) continue;
              w = Vertex{v.layer + 1, v.row, v.k};
            }
            decode.defects = {u, v, w};
            decode.steps   = 4;
            check(bench, decode, tally);
          }
    verdict("engine_neighbor_same_group", tally);
  }

  // ---------------------------------------------------------------------------
  // Lane order of a group that is not ascending
  // ---------------------------------------------------------------------------
  // Defect a sits at the patch edge in layer 1 with class-0 edges, and a
  // pair of high defects in layers 4 and 5 has class-3 edges. In the second
  // pass every edge of a becomes full, so a leaves the FIFO, its cluster
  // reaches the boundary, and its neighbors join behind the high pair. The
  // third pass then pops the high pair followed by two lower joined vertices,
  // and the lanes must take that group in ascending address. The high pair
  // meets in the fourth step, which ends growth.
  if (wanted("engine_lane_order")) {
    Tally tally;
    for (int distance : {5, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int index : {0, 2})
          for (int shape = 0; shape < 2; shape++) {
            Decode decode = directed("lane order", graph, distance, 3, closed_window(distance, 7));
            uniform_classes(decode.bank, 3, 3);
            Vertex low = boundary_vertex(decode.bank, graph, distance, 1, index);
            int low_pos = cqm::stab_pos(SIZES, graph, low.row, low.k);
            decode.bank.time_class[graph][low_pos] = 0;
            for (int direction = NW; direction <= SE; direction++)
              if (edge_present(graph, distance, low, direction))
                decode.bank.spatial_class[graph][edge_qubit(graph, low, direction)] = 0;

            // high pair in time or in space, away from the column of a
            Vertex high = central_vertex(decode.bank, graph, distance, 4, 0), partner;
            if (cqm::stab_pos(SIZES, graph, high.row, high.k) == low_pos)
              high = central_vertex(decode.bank, graph, distance, 4, 1);
            if (shape == 0) {
              partner = Vertex{5, high.row, high.k};
            } else {
              // skip qubits that a shares, as they are class 0
              int direction = NW;
              while (direction <= SE && (!neighbor(decode.bank, graph, decode.geometry, high, direction, partner) ||
                                         decode.bank.spatial_class[graph][edge_qubit(graph, high, direction)] == 0))
                direction++;
              if (direction > SE || cqm::stab_pos(SIZES, graph, partner.row, partner.k) == low_pos) continue;
            }
            decode.defects = {low, high, partner};
            decode.steps   = 4;
            check(bench, decode, tally);
          }
    verdict("engine_lane_order", tally);
  }

  // ---------------------------------------------------------------------------
  // Fusion store overflow
  // ---------------------------------------------------------------------------
  // Every event set keeps the four lanes busy in every group, and the first
  // step fills every class-0 edge at once, so fusions arrive from four lanes
  // faster than the union phase drains them and the store overflows. The
  // 34-layer windows at d = 17 are in engine_all_events_d17.
  if (wanted("engine_fusion_overflow")) {
    Tally tally;
    struct Case {
      int      distance;
      int      window;
      int      layers;
      int      commit;
      cqm::Top top;
      bool     closure;
      bool     mixed;
      uint64_t limit;
    };
    const Case cases[] = {
        {17, 3, 6, 3, cqm::TOP_OPEN_DISCARD, false, true, 400000},
        {5, 17, 34, 17, cqm::TOP_OPEN_DISCARD, false, false, 200000},
        {5, 5, 10, 5, cqm::TOP_OPEN_DISCARD, false, true, 200000},
        {3, 17, 34, 34, cqm::TOP_CLOSED, true, false, 200000},
        {3, 3, 6, 6, cqm::TOP_OPEN_CARRY, true, false, 200000},
    };
    std::mt19937_64 local(31);
    int index = 0;
    for (const Case& item : cases) {
      int graph = index++ & 1;
      Decode decode = directed("fusion overflow", graph, item.distance, item.window,
                               make_geometry(item.distance, item.layers, item.commit, item.top, item.closure));
      if (item.mixed) random_classes(local, decode.bank);
      decode.defects = all_vertices(decode.bank, graph, decode.geometry);
      decode.limit   = item.limit;
      if (!item.mixed) decode.steps = 1;
      Observed seen;
      check(bench, decode, tally, &seen);
      std::printf("  fusion overflow %s: %llu cycles\n", describe(decode).c_str(),
                  static_cast<unsigned long long>(seen.cycles));
    }
    verdict("engine_fusion_overflow", tally);
  }

  // ---------------------------------------------------------------------------
  // Noise figures at d = 17, w = 17
  // ---------------------------------------------------------------------------
  Figures full_window;
  if (!reduced_distance) {
    std::mt19937_64 local(41);
    bool low  = wanted("engine_noise_d17_0p1");
    bool high = wanted("engine_noise_d17_0p3");
    if (low || high) {
      std::printf("  noise at d 17, w 17, 34 layers, cycles per decode and root-table requests per cycle\n");
      std::printf("  p        windows  growth mean  worst  peel mean  worst  total mean  worst  requests mean  worst\n");
    }
    std::vector<std::pair<double, Figures>> rows;
    for (double rate : {0.001, 0.003}) {
      bool    decoded = rate < 0.002 ? low : high;
      Tally   tally;
      Figures figures;
      for (int i = 0; i < 200; i++) {
        Decode decode = directed("noise", i & 1, 17, 17, make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false));
        decode.defects = noise_defects(local, decode.graph, 17, 34, rate);
        if (!decoded) continue;
        Observed seen;
        check(bench, decode, tally, &seen);
        figures.add(seen);
      }
      if (!decoded) continue;
      std::printf("  %.1f %%    %7d  %11.1f  %5llu  %9.1f  %5llu  %10.1f  %5llu  %13.3f  %5.3f\n",
                  rate * 100, figures.windows, figures.mean(figures.grow),
                  static_cast<unsigned long long>(figures.grow_worst), figures.mean(figures.peel),
                  static_cast<unsigned long long>(figures.peel_worst), figures.mean(figures.total),
                  static_cast<unsigned long long>(figures.total_worst), figures.rate(), figures.rate_worst);
      if (rate > 0.002) full_window = figures;
      verdict(rate < 0.002 ? "engine_noise_d17_0p1" : "engine_noise_d17_0p3", tally);
    }
  }

  // ---------------------------------------------------------------------------
  // Cycles per decode over the sustained range
  // ---------------------------------------------------------------------------
  // A normal window commits w rounds, so a graph keeps up with one round per
  // 96 cycles while its mean decode takes at most 96 w cycles. Every point
  // runs 20 to 100 windows and stops past 15,000 cycles, and d = 17 at w = 17
  // reuses the 0.3 % windows above.
  if (wanted("engine_sustained_range")) {
    std::mt19937_64 local(43);
    Tally tally;
    std::printf("  sustained range at 0.3 %%, total cycles per decode against 96 w\n");
    std::printf("   d   w  windows     mean  worst  budget  keeps up\n");
    for (int distance = 3; distance <= 17; distance += 2)
      for (int window : std::set<int>{3, 5, distance}) {
        if (window > distance) continue;
        bool reuse = distance == 17 && window == 17;
        if (reuse && full_window.windows == 0) {
          std::printf("  %2d  %2d  in engine_noise_d17_0p3\n", distance, window);
          continue;
        }
        Figures figures = reuse ? full_window : Figures();
        for (int i = 0; !reuse; i++) {
          if (i == 100 || (i >= 20 && figures.total >= 15000)) break;
          Decode decode = directed("sustained", i & 1, distance, window,
                                   make_geometry(distance, 2 * window, window, cqm::TOP_OPEN_DISCARD, false));
          decode.defects = noise_defects(local, decode.graph, distance, 2 * window, 0.003);
          Observed seen;
          check(bench, decode, tally, &seen);
          figures.add(seen);
        }
        double mean = figures.mean(figures.total);
        std::printf("  %2d  %2d  %7d  %7.1f  %5llu  %6d  %s\n", distance, window, figures.windows, mean,
                    static_cast<unsigned long long>(figures.total_worst), ROUND_CYCLES * window,
                    mean <= ROUND_CYCLES * window ? "yes" : "no");
      }
    verdict("engine_sustained_range", tally);
  }

  // ---------------------------------------------------------------------------
  // Union tail at the step fence
  // ---------------------------------------------------------------------------
  if (wanted("engine_fence_union_tail")) {
    Tally tally;
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int offset : {0, 2})
          for (int pairs : {3, 5}) check(bench, fence_union_tail(distance, graph, offset, pairs), tally);
    verdict("engine_fence_union_tail", tally);
  }

  // ---------------------------------------------------------------------------
  // Late pop behind a union that links its root
  // ---------------------------------------------------------------------------
  if (wanted("engine_late_pop_link")) {
    Tally tally;
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (bool inactive : {false, true})
          for (bool large : {false, true})
            for (int fillers : {0, 1, 2, 4, 6})
              check(bench, late_pop_link(distance, graph, inactive, large, fillers), tally);
    verdict("engine_late_pop_link", tally);
  }

  // ---------------------------------------------------------------------------
  // Passes of the longest growth at d = 17
  // ---------------------------------------------------------------------------
  // G of the model must itself stay within G_MAX = 4*(d-1), as the pass tag
  // relies on it.
  if (wanted("engine_pass_count_d17")) {
    constexpr int G_MAX = 4 * (17 - 1);
    Tally tally;
    for (int graph = 0; graph < 2; graph++)
      for (int layers : {17, 34}) {
        Decode decode = pass_count(graph, layers);
        EngineResult expect = cqm::decode_window(decode.bank, graph, decode.geometry, decode.defects);
        Observed seen;
        check(bench, decode, tally, &seen);
        std::printf("  pass count %s: G %d of the model, %d seen, G_MAX %d\n", describe(decode).c_str(),
                    expect.steps, seen.steps, G_MAX);
        if (expect.steps > G_MAX) tally.failures++;
      }
    verdict("engine_pass_count_d17", tally);
  }

  // ---------------------------------------------------------------------------
  // Release beside a tree in flight
  // ---------------------------------------------------------------------------
  if (wanted("engine_release_reach")) {
    Tally tally;
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (double ready : {1.0, 0.3}) {
          Decode decode = release_reach(distance, graph, ready);
          std::string clusters;
          if (!release_shape(decode, clusters)) {
            std::printf("  release reach %s: the model gives no clusters of the planned shape, G %d,%s\n",
                        describe(decode).c_str(),
                        cqm::decode_window(decode.bank, graph, decode.geometry, decode.defects).steps,
                        clusters.c_str());
            tally.failures++;
          }
          check(bench, decode, tally);
        }
    verdict("engine_release_reach", tally);
  }

  // ---------------------------------------------------------------------------
  // Collapsed passes over every weight class
  // ---------------------------------------------------------------------------
  if (wanted("engine_collapse_classes")) {
    Tally tally;
    for (int graph = 0; graph < 2; graph++)
      for (int nearest = 0; nearest < 4; nearest++)
        for (int chain = 0; chain < 3; chain++)
          for (bool both_ends : {false, true}) check(bench, collapse_classes(graph, nearest, chain, both_ends), tally);
    verdict("engine_collapse_classes", tally);
  }

  // ---------------------------------------------------------------------------
  // Random windows with random weight classes
  // ---------------------------------------------------------------------------
  for (int distance : {3, 5, 9, 17}) {
    std::string name = "engine_random_classes_d" + std::to_string(distance);
    if (!wanted(name)) continue;
    std::mt19937_64 local(static_cast<uint64_t>(500 + distance));
    Tally tally;
    int count = distance == 17 ? 20 : distance == 9 ? 60 : 100;
    for (int i = 0; i < count; i++) {
      Decode decode = random_decode(local, distance, i, false);
      random_classes(local, decode.bank);
      decode.name = "random classes d" + std::to_string(distance) + " #" + std::to_string(i);
      check(bench, decode, tally);
    }
    verdict(name, tally);
  }

  // ---------------------------------------------------------------------------
  // Fusion store overflow in an overlapped step
  // ---------------------------------------------------------------------------
  if (wanted("engine_overflow_overlap")) {
    Tally tally;
    for (int distance : {5, 9})
      for (int graph = 0; graph < 2; graph++)
        for (bool collapsed : {false, true}) {
          Decode decode = overflow_overlap(distance, graph, collapsed);
          Observed seen;
          check(bench, decode, tally, &seen);
          std::printf("  %s %s: G %d, %llu cycles\n", decode.name.c_str(), describe(decode).c_str(), seen.steps,
                      static_cast<unsigned long long>(seen.cycles));
        }
    verdict("engine_overflow_overlap", tally);
  }

  // ---------------------------------------------------------------------------
  // Collapse after a step whose responses report no active root
  // ---------------------------------------------------------------------------
  // Defect u fills its boundary edges of class c in the second pass, and the
  // boundary responses of that step report a root on the boundary. The third
  // pass must then apply the smallest need left, 6 - 2c steps, up to the
  // class-3 edges of t. This case is placed last so that the bench stream of
  // the other tests stays as it was.
  if (wanted("engine_collapse_no_active")) {
    Tally tally;
    for (int graph = 0; graph < 2; graph++)
      for (int nearest = 0; nearest < 4; nearest++) {
        Decode decode = collapse_classes(graph, nearest, 0, false);
        decode.name  = "collapse no active root, class " + std::to_string(nearest);
        decode.steps = 8;
        std::vector<int> expected = {1, 2 * nearest + 1};
        if (nearest < 3) expected.push_back(6 - 2 * nearest);

        Observed seen;
        if (!check(bench, decode, tally, &seen)) continue;
        if (seen.step_rises == expected) continue;
        auto text = [](const std::vector<int>& rises) {
          std::string list;
          for (int rise : rises) list += " " + std::to_string(rise);
          return list;
        };
        std::string line = "steps per pass" + text(seen.step_rises) + " against" + text(expected);
        tally.failures++;
        std::printf("  %s: %s\n    %s\n", decode.name.c_str(), describe(decode).c_str(), line.c_str());
        if (fail_fast) stop_early("pass schedule", decode.name + ", " + describe(decode), {line});
      }
    verdict("engine_collapse_no_active", tally);
  }

  // ---------------------------------------------------------------------------
  // Growth end with the next pass in flight, then a back-to-back decode
  // ---------------------------------------------------------------------------
  // A noisy window at d = 17 ends growth while the pass that will not run has
  // groups in the dispatch buffers and the collector, finds in the root table
  // and graph queries out. The next window is offered as soon as the peel is
  // done, with a change of distance and graph in every second pair, so any
  // group, edge list or find answer left from the flush reaches it.
  if (wanted("engine_growth_end_flush")) {
    std::mt19937_64 local(61);
    Tally tally;
    const int follow[] = {17, 5, 17, 9, 3, 17};
    for (int i = 0; i < 12; i++) {
      int graph = i & 1;
      Decode noisy = directed("flush noisy", graph, 17, 17, make_geometry(17, 34, 17, cqm::TOP_OPEN_DISCARD, false));
      if (i % 3 == 2) random_classes(local, noisy.bank);
      noisy.defects = noise_defects(local, graph, 17, 34, i % 2 ? 0.003 : 0.006);
      check(bench, noisy, tally);

      int distance = follow[i % 6];
      int next_graph = i % 4 < 2 ? graph : 1 - graph;
      Decode next = directed("flush next", next_graph, distance, distance,
                             make_geometry(distance, 2 * distance, distance, cqm::TOP_OPEN_DISCARD, false));
      next.defects = noise_defects(local, next_graph, distance, 2 * distance, 0.01);
      check(bench, next, tally);
    }
    verdict("engine_growth_end_flush", tally);
  }

  // ---------------------------------------------------------------------------
  // Fusion store overflow in a later pass
  // ---------------------------------------------------------------------------
  // Every vertex of the even layers is a defect and the time edges take one
  // or two steps, so the store of 64 events overflows in the second or third
  // pass while the vertices of the next pass wait in the boundary FIFO.
  if (wanted("engine_overflow_next_pass")) {
    Tally tally;
    for (int distance : {5, 9})
      for (int graph = 0; graph < 2; graph++)
        for (int time_class : {1, 2}) {
          Decode decode = directed("overflow next pass", graph, distance, 4, closed_window(distance, 8));
          uniform_classes(decode.bank, 3, time_class);
          for (const Vertex& v : all_vertices(decode.bank, graph, decode.geometry))
            if (v.layer % 2 == 0) decode.defects.push_back(v);
          decode.limit = 400000;
          Observed seen;
          check(bench, decode, tally, &seen);
          std::printf("  %s time class %d %s: G %d, %llu cycles\n", decode.name.c_str(), time_class,
                      describe(decode).c_str(), seen.steps, static_cast<unsigned long long>(seen.cycles));
        }
    verdict("engine_overflow_next_pass", tally);
  }

  // ---------------------------------------------------------------------------
  // Fusion store overflow while the defects load
  // ---------------------------------------------------------------------------
  // Every vertex is a defect and every edge is of class 0, so pass 1 fills
  // every edge while the load runs. A time edge waits in the store until the
  // load has passed its upper vertex a layer later, so the store of 64 events
  // overflows during the load with every lane ring full.
  if (wanted("engine_overflow_load")) {
    Tally tally;
    for (int distance : {5, 9})
      for (int graph = 0; graph < 2; graph++)
        for (int layers : {4, 8}) {
          Decode decode = directed("overflow in the load", graph, distance, layers / 2, closed_window(distance, layers));
          uniform_classes(decode.bank, 0, 0);
          decode.defects = all_vertices(decode.bank, graph, decode.geometry);
          decode.limit   = 400000;
          Observed seen;
          check(bench, decode, tally, &seen);
          std::printf("  %s %s: G %d, %llu cycles\n", decode.name.c_str(), describe(decode).c_str(), seen.steps,
                      static_cast<unsigned long long>(seen.cycles));
        }
    verdict("engine_overflow_load", tally);
  }

  // ---------------------------------------------------------------------------
  // Union held by the release floor of the load
  // ---------------------------------------------------------------------------
  // The gaps of the defect stream come from a seed of their own, and the
  // bench stream is put back afterwards. The case is placed last so that
  // the stimulus of every other test stays as it was.
  if (wanted("engine_release_floor")) {
    Tally tally;
    std::mt19937_64 saved = bench.rng;
    bench.rng.seed(73);
    for (int distance : {9, 17})
      for (int graph = 0; graph < 2; graph++)
        for (int direction : {SW, SE})
          for (bool defect_b : {false, true}) {
            Decode decode = release_floor(distance, graph, direction, defect_b);
            if (decode.defects.empty()) {
              std::printf("  %s %s: no neighbor in direction %d\n", decode.name.c_str(), describe(decode).c_str(),
                          direction);
              tally.failures++;
              continue;
            }
            check(bench, decode, tally);
          }
    bench.rng = saved;
    verdict("engine_release_floor", tally);
  }

  // ---------------------------------------------------------------------------
  // Root table generation wait
  // ---------------------------------------------------------------------------
  // Empty windows at d = 3, w = 1 are offered back to back, so the root table
  // reaches its limit of 63 generations well before its scrub has passed the
  // banks once. Every 64th window holds two neighboring defects, and as the
  // scrub pass does not divide into whole windows, one of them meets the limit
  // in every few rounds. The pair on graph X is the one of the sustain sweep
  // window (d = 3, w = 1, random classes) whose defects waited in the lanes
  // for more than 512 cycles. The longest pair window shows the wait.
  if (wanted("engine_generation_wait")) {
    Tally tally;
    uint64_t longest_empty = 0;
    uint64_t longest_pair  = 0;
    for (int graph = 0; graph < 2; graph++)
      for (int i = 0; i < 16 * 64; i++) {
        Decode decode = directed("generation wait", graph, 3, 1, make_geometry(3, 2, 1, cqm::TOP_OPEN_DISCARD, false));
        bool pair = i % 64 == 63;
        if (pair) {
          Vertex first  = graph == 0 ? Vertex{0, 1, 0} : central_vertex(decode.bank, graph, 3, 0, 0);
          Vertex second = graph == 0 ? Vertex{0, 2, 0} : neighbors(decode.bank, graph, decode.geometry, first).front();
          decode.defects = {first, second};
          std::sort(decode.defects.begin(), decode.defects.end());
        }
        Observed seen;
        check(bench, decode, tally, &seen);
        uint64_t& longest = pair ? longest_pair : longest_empty;
        longest = std::max(longest, seen.cycles);
      }
    std::printf("  longest window: %llu cycles empty, %llu cycles with the pair\n",
                static_cast<unsigned long long>(longest_empty), static_cast<unsigned long long>(longest_pair));
    verdict("engine_generation_wait", tally);
  }

  for (int distance : {3, 5, 17}) {
    const Tally& tally = rates[distance];
    if (tally.decodes == 0 || tally.cycles == 0) continue;
    std::printf("  d %2d: %.1f cycles per decode, %.3f root-table requests per cycle\n", distance,
                static_cast<double>(tally.cycles) / tally.decodes,
                static_cast<double>(tally.requests) / static_cast<double>(tally.cycles));
  }

  if (picked == 0) {
    std::printf("FAIL engine_selection (no test in part '%s' named '%s')\n", only_part.c_str(), only_test.c_str());
    failed++;
  }

  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("  %llu cycles in %.0f s\n", static_cast<unsigned long long>(bench.cycle), seconds);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed || passed == 0 ? 1 : 0;
}
