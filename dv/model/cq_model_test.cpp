// =============================================================================
// cq_model_test.cpp  Self-test of the reference model
// =============================================================================

#include <cstdio>
#include <map>
#include <set>
#include <random>
#include <sstream>

#include "cq_model.h"

using namespace cqm;

namespace {

// -----------------------------------------------------------------------------
// Check helpers
// -----------------------------------------------------------------------------
struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

#define EXPECT(cond)                                                                   \
  do {                                                                                 \
    if (!(cond)) {                                                                     \
      std::ostringstream where_;                                                       \
      where_ << __FILE__ << ":" << __LINE__ << ": " << #cond;                          \
      throw Failure(where_.str());                                                     \
    }                                                                                  \
  } while (0)

#define EXPECT_EQ(a, b)                                                                \
  do {                                                                                 \
    auto va_ = (a);                                                                    \
    auto vb_ = (b);                                                                    \
    if (!(va_ == vb_)) {                                                               \
      std::ostringstream where_;                                                       \
      where_ << __FILE__ << ":" << __LINE__ << ": " << #a << " = " << va_ << ", "      \
             << #b << " = " << vb_;                                                    \
      throw Failure(where_.str());                                                     \
    }                                                                                  \
  } while (0)

Bank bank_at(int max_distance, int distance, int window) {
  Bank bank = Bank::make_default(max_distance);
  Sizes sizes(max_distance);
  bank.distance = distance;
  bank.window   = window;
  for (int g = 0; g < 2; g++)
    for (int pos = 0; pos < sizes.stab_max; pos++) {
      bool present = pos_present(sizes, g, distance, pos);
      bank.valid_act[g][pos]  = present;
      bank.valid_prep[g][pos] = present;
    }
  for (int n = 0; n < sizes.qubit_max; n++) {
    int r = n / max_distance;
    int c = n % max_distance;
    bank.cut[XFRAME][n] = r == 0 && c < distance;
    bank.cut[ZFRAME][n] = c == 0 && r < distance;
  }
  return bank;
}


// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
void test_geometry_counts() {
  Sizes sizes(17);
  EXPECT_EQ(sizes.stab_max, 144);
  EXPECT_EQ(sizes.qubit_max, 289);
  EXPECT_EQ(sizes.stab_beats, 3);
  EXPECT_EQ(sizes.packet_beats, 6);
  EXPECT_EQ(record_beats(17), 10);
  EXPECT_EQ(record_beats(3), 2);
  EXPECT_EQ(Sizes(5).packet_beats, 2);

  for (int max_distance : {5, 17}) {
    Sizes build(max_distance);
    for (int d = 3; d <= max_distance; d += 2) {
      for (int g = 0; g < 2; g++) {
        int count = 0;
        std::vector<int> cover(d * d, 0);
        for (int pos = 0; pos < build.stab_max; pos++) {
          if (!pos_present(build, g, d, pos)) continue;
          count++;
          int i = pos_row(build, g, pos);
          int k = pos_k(build, g, pos);
          EXPECT_EQ(stab_pos(build, g, i, k), pos);
          int j = stab_column(g, i, k);
          EXPECT_EQ((i + j) & 1, g == GRAPH_X ? 0 : 1);
          EXPECT(j >= 0 && j <= d);
          int weight = 0;
          for (int dr = -1; dr <= 0; dr++)
            for (int dc = -1; dc <= 0; dc++) {
              int r = i + dr, c = j + dc;
              if (r < 0 || r >= d || c < 0 || c >= d) continue;
              cover[r * d + c]++;
              weight++;
            }
          EXPECT(weight == 2 || weight == 4);
        }
        EXPECT_EQ(count, stab_count(d));
        int boundary = 0;
        for (int q = 0; q < d * d; q++) {
          EXPECT(cover[q] == 1 || cover[q] == 2);
          if (cover[q] == 1) boundary++;
        }
        EXPECT_EQ(boundary, 2 * d);
      }
    }
  }
}

void test_default_bank() {
  for (int max_distance : {5, 17}) {
    Bank bank = Bank::make_default(max_distance);
    EXPECT_EQ(bank.validate(), 0);
    Bank bad = bank;
    bad.distance = 4;
    EXPECT_EQ(bad.validate(), 1);
    bad = bank;
    bad.window = 0;
    EXPECT_EQ(bad.validate(), 2);
    bad = bank_at(max_distance, 3, 3);
    EXPECT_EQ(bad.validate(), 0);
    bad.valid_act[GRAPH_X][Sizes(max_distance).stab_max - 1] = true;
    EXPECT_EQ(bad.validate(), 3);
    bad = bank_at(max_distance, 3, 3);
    bad.cut[XFRAME][3] = true;
    EXPECT_EQ(bad.validate(), 4);
  }
}

// Windows below the sustained range are rejected after the window range check
// and before the mask and cut checks
void test_sustain_window() {
  for (int max_distance : {5, 17}) {
    const Sizes sizes(max_distance);
    for (int d = 3; d <= max_distance; d += 2) {
      const int low = SUSTAIN_WINDOW_MIN[d];
      EXPECT(low >= 1 && low <= d);
      for (int w = 1; w <= max_distance; w++) {
        Bank bank = bank_at(max_distance, d, w);
        EXPECT_EQ(bank.validate(), w < low ? REJECT_SUSTAIN : REJECT_NONE);
      }
      EXPECT_EQ(bank_at(max_distance, d, d).validate(), REJECT_NONE);

      Bank masked = bank_at(max_distance, d, low - 1);
      for (int pos = 0; pos < sizes.stab_max; pos++)
        if (!pos_present(sizes, GRAPH_X, d, pos)) masked.valid_act[GRAPH_X][pos] = true;
      EXPECT_EQ(masked.validate(), low > 1 ? REJECT_SUSTAIN : REJECT_WINDOW);
      masked.window = 0;
      EXPECT_EQ(masked.validate(), REJECT_WINDOW);
      masked.distance = d + 1;
      masked.window   = 1;
      EXPECT_EQ(masked.validate(), REJECT_DISTANCE);
    }
  }
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[3], 3);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[5], 5);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[7], 7);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[9], 9);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[11], 11);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[13], 13);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[15], 15);
  EXPECT_EQ(SUSTAIN_WINDOW_MIN[17], 17);
}


// -----------------------------------------------------------------------------
// Hand-worked decodes at d = 3
// -----------------------------------------------------------------------------
Geometry closed(int layers) {
  Geometry geometry;
  geometry.distance      = 3;
  geometry.layers        = layers;
  geometry.commit_layers = layers;
  geometry.top           = TOP_CLOSED;
  geometry.closure       = true;
  return geometry;
}

Geometry normal(int window) {
  Geometry geometry;
  geometry.distance      = 3;
  geometry.layers        = 2 * window;
  geometry.commit_layers = window;
  geometry.top           = TOP_OPEN_DISCARD;
  geometry.closure       = false;
  return geometry;
}

void test_single_defect_to_boundary() {
  Bank bank = bank_at(5, 3, 3);
  std::vector<Vertex> defects = {Vertex{0, 0, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, closed(1), defects);
  EXPECT_EQ(result.steps, 2);
  EXPECT_EQ(result.toggles.size(), 1u);
  EXPECT((result.toggles.count(Toggle{0, 0, 2})));
  EXPECT(result.carries.empty());
  EXPECT_EQ(result.clusters.size(), 1u);
  EXPECT(result.clusters[0].boundary);
  EXPECT_EQ(result.clusters[0].anchor_edge, 3);
  EXPECT_EQ(result.clusters[0].size, 2);
  check_cancellation(bank, GRAPH_X, closed(1), defects, result);
}

void test_pair_in_one_step() {
  Bank bank = bank_at(5, 3, 3);
  std::vector<Vertex> defects = {Vertex{0, 0, 0}, Vertex{0, 1, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, closed(1), defects);
  EXPECT_EQ(result.steps, 1);
  EXPECT_EQ(result.toggles.size(), 1u);
  EXPECT((result.toggles.count(Toggle{0, 0, 1})));
  EXPECT(!result.clusters[0].boundary);
  EXPECT_EQ(result.schedule.size(), 1u);
}

void test_z_graph_boundary() {
  // Z plaquette (1,0) has a boundary edge on qubit (0,0) and a neighbour (2,1)
  Bank bank = bank_at(5, 3, 3);
  std::vector<Vertex> defects = {Vertex{0, 1, 0}};
  EngineResult result = decode_window(bank, GRAPH_Z, closed(1), defects);
  EXPECT_EQ(result.steps, 2);
  EXPECT_EQ(result.toggles.size(), 1u);
  EXPECT((result.toggles.count(Toggle{0, 0, 0})));
  check_cancellation(bank, GRAPH_Z, closed(1), defects, result);
}

void test_open_top_at_window_one() {
  Bank bank = bank_at(5, 3, 1);
  std::vector<Vertex> defects = {Vertex{1, 0, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, normal(1), defects);
  EXPECT_EQ(result.steps, 2);
  EXPECT(result.toggles.empty());
  EXPECT(result.carries.empty());
  EXPECT_EQ(result.clusters.size(), 1u);
  EXPECT(result.clusters[0].peeled);
  EXPECT((result.clusters[0].anchor == Vertex{1, 0, 0}));
  EXPECT_EQ(result.clusters[0].anchor_edge, 3);
  check_cancellation(bank, GRAPH_X, normal(1), defects, result);
}

void test_time_edge_carry() {
  Bank bank = bank_at(5, 3, 1);
  for (int n = 0; n < 25; n++) bank.spatial_class[GRAPH_X][n] = 3;
  std::vector<Vertex> defects = {Vertex{0, 1, 0}, Vertex{1, 1, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, normal(1), defects);
  EXPECT_EQ(result.steps, 1);
  EXPECT(result.toggles.empty());
  EXPECT_EQ(result.carries.size(), 1u);
  EXPECT(result.carries.count(2));
  check_cancellation(bank, GRAPH_X, normal(1), defects, result);
}

void test_dead_stabilizer_is_boundary() {
  // Dead X plaquette (1,1) turns the SW edge of (0,2) into a boundary edge
  Bank bank = bank_at(5, 3, 3);
  bank.dead_stab[GRAPH_X][stab_pos(Sizes(5), GRAPH_X, 1, 0)] = true;
  std::vector<Vertex> defects = {Vertex{0, 0, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, closed(1), defects);
  EXPECT_EQ(result.steps, 2);
  EXPECT_EQ(result.clusters[0].size, 1);
  EXPECT_EQ(result.clusters[0].anchor_edge, 2);
  EXPECT((result.toggles.count(Toggle{0, 0, 1})));
}

void test_dead_qubit_fills_at_once() {
  Bank bank = bank_at(5, 3, 3);
  for (int n = 0; n < 25; n++) bank.spatial_class[GRAPH_X][n] = 3;
  bank.dead_qubit[qubit_index(Sizes(5), 0, 2)] = true;
  std::vector<Vertex> defects = {Vertex{0, 0, 0}};
  EngineResult result = decode_window(bank, GRAPH_X, closed(1), defects);
  EXPECT_EQ(result.steps, 1);
  EXPECT((result.toggles.count(Toggle{0, 0, 2})));
}

void test_closed_top_has_no_time_boundary() {
  Bank bank = bank_at(5, 3, 3);
  for (int n = 0; n < 25; n++) bank.spatial_class[GRAPH_X][n] = 3;
  std::vector<Vertex> defects = {Vertex{1, 1, 0}};
  Geometry geometry = closed(2);
  EngineResult closed_result = decode_window(bank, GRAPH_X, geometry, defects);
  geometry.top = TOP_OPEN_CARRY;
  EngineResult carry_result = decode_window(bank, GRAPH_X, geometry, defects);
  EXPECT_EQ(carry_result.steps, 2);
  EXPECT(carry_result.carries.count(2));
  EXPECT(carry_result.toggles.empty());
  EXPECT(closed_result.steps > 2);
  EXPECT(closed_result.carries.empty());
  check_cancellation(bank, GRAPH_X, geometry, defects, carry_result);
}

void test_lowest_defect_rooting() {
  // Two defects four time edges apart at d = 9 meet in the middle, and the
  // tree is rooted at the lower defect
  Bank bank = bank_at(17, 9, 9);
  std::vector<Vertex> defects = {Vertex{2, 4, 1}, Vertex{6, 4, 1}};
  Geometry geometry;
  geometry.distance      = 9;
  geometry.layers        = 12;
  geometry.commit_layers = 12;
  geometry.top           = TOP_CLOSED;
  geometry.closure       = true;
  EngineResult result = decode_window(bank, GRAPH_X, geometry, defects);
  EXPECT(!result.clusters.empty());
  const ClusterInfo& cluster = result.clusters[0];
  EXPECT((cluster.lowest_defect == Vertex{2, 4, 1}));
  EXPECT(!cluster.boundary);
  EXPECT((cluster.root == Vertex{2, 4, 1}));
  EXPECT(result.toggles.empty());
  EXPECT_EQ(result.steps, 4);
  check_cancellation(bank, GRAPH_X, geometry, defects, result);
}

// -----------------------------------------------------------------------------
// Random windows against the invariant
// -----------------------------------------------------------------------------
void test_random_invariant() {
  std::mt19937_64 rng(7);
  int decodes = 0;
  for (int trial = 0; trial < 1500; trial++) {
    int max_distance = trial % 3 == 0 ? 5 : 17;
    Sizes sizes(max_distance);
    int d = 3 + 2 * static_cast<int>(rng() % ((max_distance - 1) / 2));
    int w = 1 + static_cast<int>(rng() % d);
    Bank bank = bank_at(max_distance, d, w);
    int flavour = static_cast<int>(rng() % 4);
    for (int g = 0; g < 2; g++) {
      for (int n = 0; n < sizes.qubit_max; n++) bank.spatial_class[g][n] = flavour == 0 ? 0 : rng() % 4;
      for (int p = 0; p < sizes.stab_max; p++) bank.time_class[g][p] = flavour == 0 ? 0 : rng() % 4;
      for (int p = 0; p < sizes.stab_max; p++)
        bank.dead_stab[g][p] = flavour == 3 && pos_present(sizes, g, d, p) && rng() % 16 == 0;
    }
    for (int r = 0; r < d; r++)
      for (int c = 0; c < d; c++) bank.dead_qubit[qubit_index(sizes, r, c)] = flavour == 3 && rng() % 20 == 0;

    Geometry geometry;
    geometry.distance = d;
    int kind = static_cast<int>(rng() % 4);
    if (kind == 0) {
      geometry.layers = 2 * w;
      geometry.commit_layers = w;
      geometry.top = TOP_OPEN_DISCARD;
      geometry.closure = false;
    } else {
      geometry.layers = 1 + static_cast<int>(rng() % (2 * w));
      geometry.commit_layers = geometry.layers;
      geometry.closure = true;
      geometry.top = kind == 1 ? TOP_CLOSED : kind == 2 ? TOP_OPEN_CARRY : TOP_OPEN_DISCARD;
    }
    double density = (rng() % 5 == 0) ? 0.5 : 0.03;
    for (int g = 0; g < 2; g++) {
      std::vector<Vertex> defects;
      for (int t = 0; t < geometry.layers; t++)
        for (int p = 0; p < sizes.stab_max; p++) {
          if (!pos_present(sizes, g, d, p) || bank.dead_stab[g][p]) continue;
          if (std::uniform_real_distribution<double>(0, 1)(rng) < density)
            defects.push_back(Vertex{t, pos_row(sizes, g, p), pos_k(sizes, g, p)});
        }
      EngineResult result = decode_window(bank, g, geometry, defects);
      check_cancellation(bank, g, geometry, defects, result);
      for (size_t i = 1; i < result.schedule.size(); i++) EXPECT(result.schedule[i - 1] <= result.schedule[i]);
      for (const Toggle& toggle : result.toggles) EXPECT(toggle.layer < geometry.commit_layers);
      decodes++;
    }
  }
  EXPECT_EQ(decodes, 3000);
}

// -----------------------------------------------------------------------------
// Block model: registers and arming
// -----------------------------------------------------------------------------
struct Bench {
  Model    model;
  uint64_t cycle = 10;
  std::mt19937_64 rng{3};

  explicit Bench(int max_distance) : model(max_distance) { model.reset(cycle); }

  ApbResult write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    return model.apb(++cycle, true, addr, data, strb);
  }
  ApbResult read(uint32_t addr) { return model.apb(++cycle, false, addr, 0, 0); }

  Outcome send(uint32_t round, bool final, const std::vector<uint64_t>& data, int beats = -1) {
    int count = beats < 0 ? model.sizes().packet_beats : beats;
    uint64_t first = ++cycle;
    model.packet_start(first, round, final);
    cycle += count - 1;
    return model.packet(first, cycle, count, round, final, data);
  }

  void retire_all() {
    while (model.outstanding() > 0) model.record_retired(++cycle);
  }
};

// An arm below the sustained range is rejected after validation with reason 8
// in ARM_STATUS and the REJECT error, and the reset bank stays active
void test_sustain_reject() {
  Bench bench(5);
  bench.write(0x400, 3u | (2u << 8));
  bench.write(0x00C, 10);
  bench.write(0x008, 1);
  bench.cycle += 8;
  const uint32_t status = bench.read(0x010).rdata;
  EXPECT_EQ(status & 3u, 0u);
  EXPECT_EQ((status >> 4) & 0xFu, static_cast<uint32_t>(REJECT_SUSTAIN));
  EXPECT_EQ((status >> 8) & 1u, 0u);
  bench.cycle += 8;
  EXPECT_EQ(bench.read(0x020).rdata & (1u << 4), 1u << 4);
}

void test_registers() {
  Bench bench(5);
  EXPECT_EQ(bench.read(0x000).rdata, 0x43514543u);
  EXPECT_EQ(bench.read(0x004).rdata, 5u | (64u << 8) | (80u << 16) | (4u << 24));
  EXPECT(bench.write(0x000, 1).pslverr);
  EXPECT(bench.read(0x002).pslverr);
  EXPECT(bench.read(0x018).pslverr);
  EXPECT(bench.read(0xC00).pslverr);
  EXPECT(bench.write(0x008, 3).pslverr);
  EXPECT(bench.write(0x800, 0x303).pslverr);
  EXPECT_EQ(bench.read(0x800).rdata, 0x505u);
  EXPECT_EQ(bench.read(0x400).rdata, 0x505u);

  // default masks of MAX_DISTANCE 5: 12 positions, cut on row 0 and column 0
  EXPECT_EQ(bench.read(0x400 + 0x2C0).rdata, 0xFFFu);
  EXPECT_EQ(bench.read(0x400 + 0x240).rdata, 0x1Fu);
  EXPECT_EQ(bench.read(0x400 + 0x280).rdata, 0x108421u);
  EXPECT(bench.read(0x400 + 0x2C4).pslverr);
  EXPECT(!bench.read(0x400 + 0x044).pslverr);
  EXPECT(bench.read(0x400 + 0x048).pslverr);

  // strobes and ignored bits
  EXPECT(!bench.write(0x400, 0xFFFF0303, 0x1).pslverr);
  EXPECT_EQ(bench.read(0x400).rdata, 0x503u);
  EXPECT(!bench.write(0x400 + 0x140, 0xFFFFFFFF).pslverr);
  EXPECT_EQ(bench.read(0x400 + 0x140).rdata, 0xFFFFFFu);

  // irq enable and error clear
  EXPECT(!bench.write(0x024, 0xFFFFFFFF).pslverr);
  EXPECT_EQ(bench.read(0x024).rdata, 0x7Fu);
  EXPECT_EQ(bench.read(0x020).rdata, 0u);
}

void test_arm_timing() {
  Bench bench(5);
  Sizes sizes(5);
  bench.write(0x400, 0x303);
  // masks of d = 3 in the MAX_DISTANCE 5 layout
  bench.write(0x400 + 0x2C0, 0x55);
  bench.write(0x400 + 0x2E0, 0x1B);
  bench.write(0x400 + 0x300, 0x55);
  bench.write(0x400 + 0x320, 0x1B);
  bench.write(0x400 + 0x240, 0x7);
  bench.write(0x400 + 0x280, 0x421);
  EXPECT(!bench.write(0x00C, 100).pslverr);
  uint64_t t = ++bench.cycle;
  EXPECT(!bench.model.apb(t, true, 0x008, 1, 0xF).pslverr);
  for (uint64_t c = t + 1; c <= t + 4; c++) {
    ApbResult status = bench.model.apb(c, false, 0x010, 0, 0);
    EXPECT_EQ(status.rdata & 3u, 1u);
    EXPECT(status.rdata & (1u << 10));
  }
  ApbResult status = bench.model.apb(t + 5, false, 0x010, 0, 0);
  EXPECT_EQ(status.rdata & 3u, 2u);
  bench.cycle = t + 5;
  EXPECT(bench.write(0x00C, 5).pslverr);
  EXPECT(bench.write(0x400, 0x303).pslverr);
  EXPECT(!bench.write(0x008, 1).pslverr);
  bench.cycle += 10;
  status = bench.read(0x010);
  EXPECT_EQ((status.rdata >> 4) & 0xFu, 5u);
  EXPECT_EQ(status.rdata & 3u, 2u);

  // rounds before the activation round run under bank 0
  std::vector<uint64_t> zero(sizes.packet_beats, 0);
  EXPECT((bench.send(98, false, zero) == Outcome::ACCEPTED));
  EXPECT((bench.send(99, false, zero) == Outcome::ACCEPTED));
  EXPECT((bench.send(101, false, zero) == Outcome::ACCEPTED_GAP));
  bench.cycle += 2;
  status = bench.read(0x014);
  EXPECT_EQ(status.rdata, 0x101u);
  status = bench.read(0x010);
  EXPECT_EQ(status.rdata & 3u, 0u);
  EXPECT(status.rdata & (1u << 8));

  // records: the closure of epoch 0 commits 98 and 99 once 101 is present
  EXPECT(bench.model.expected_available());
  Record first = bench.model.pop_expected();
  EXPECT_EQ(first.round, 98u);
  EXPECT_EQ(first.status, static_cast<uint8_t>((1 << STATUS_TRANSITION) | (1 << STATUS_CLOSURE)));
  EXPECT_EQ(first.beats.size(), 2u);
  Record second = bench.model.pop_expected();
  EXPECT_EQ(second.round, 99u);
  EXPECT_EQ(second.status, static_cast<uint8_t>(1 << STATUS_CLOSURE));
  EXPECT(!bench.model.expected_available());

  // the old bank stays locked until its records retire
  EXPECT(bench.write(0x400, 0x505).pslverr);
  bench.model.record_retired(++bench.cycle);
  uint64_t last_retire = ++bench.cycle;
  bench.model.record_retired(last_retire);
  EXPECT(bench.model.apb(last_retire, true, 0x400, 0x505, 0xF).pslverr);
  EXPECT(!bench.model.apb(last_retire + 1, true, 0x400, 0x505, 0xF).pslverr);
  bench.cycle = last_retire + 1;
}

void test_late_and_disarm() {
  Bench bench(5);
  std::vector<uint64_t> zero(2, 0);
  bench.send(10, false, zero);
  bench.write(0x00C, 8);
  bench.write(0x008, 1);
  bench.cycle += 6;
  EXPECT_EQ(bench.read(0x010).rdata & 3u, 2u);
  bench.send(11, false, zero);
  bench.cycle += 1;
  ApbResult status = bench.read(0x010);
  EXPECT_EQ(status.rdata & 3u, 0u);
  EXPECT_EQ((status.rdata >> 4) & 0xFu, 6u);
  bench.cycle += 8;
  EXPECT(bench.read(0x020).rdata & (1u << 4));

  // disarm held by a claim, claim then discarded as malformed
  bench.write(0x00C, 20);
  bench.write(0x008, 1);
  bench.cycle += 6;
  uint64_t first = ++bench.cycle;
  bench.model.packet_start(first, 25, false);
  bench.model.apb(first, true, 0x008, 2, 0xF);
  status = bench.model.apb(first + 1, false, 0x010, 0, 0);
  EXPECT_EQ(status.rdata & 0xFu, 2u | 4u | 8u);
  EXPECT((bench.model.packet(first, first + 1, 2 - 1, 25, false, zero) == Outcome::MALFORMED));
  bench.cycle = first + 2;
  status = bench.model.apb(bench.cycle, false, 0x010, 0, 0);
  EXPECT_EQ(status.rdata & 0xFu, 0u);
}

// -----------------------------------------------------------------------------
// Block model: noisy stream against ground truth
// -----------------------------------------------------------------------------
struct Patch {
  int d;
  Sizes sizes;
  std::vector<uint8_t> xerr, zerr;

  Patch(int max_distance, int distance) : d(distance), sizes(max_distance), xerr(d * d, 0), zerr(d * d, 0) {}

  // Syndrome of stabilizer (g, pos): X stabilizers see Z errors
  int syndrome(int g, int pos) const {
    int i = pos_row(sizes, g, pos), k = pos_k(sizes, g, pos);
    int j = stab_column(g, i, k);
    const std::vector<uint8_t>& err = g == GRAPH_X ? zerr : xerr;
    int value = 0;
    for (int dr = -1; dr <= 0; dr++)
      for (int dc = -1; dc <= 0; dc++) {
        int r = i + dr, c = j + dc;
        if (r < 0 || r >= d || c < 0 || c >= d) continue;
        value ^= err[r * d + c];
      }
    return value;
  }
};

std::vector<uint64_t> encode(const Sizes& sizes, const std::vector<uint8_t> bits[2]) {
  std::vector<uint64_t> data(sizes.packet_beats, 0);
  for (int g = 0; g < 2; g++)
    for (int pos = 0; pos < sizes.stab_max; pos++)
      if (bits[g][pos]) data[g * sizes.stab_beats + pos / 64] |= 1ull << (pos % 64);
  return data;
}

struct StreamStats {
  int records = 0;
  int logical_failures = 0;
  int residual_syndrome = 0;
};

StreamStats run_stream(int max_distance, int distance, int window, double p, int rounds, uint64_t seed) {
  Bench bench(max_distance);
  Sizes sizes(max_distance);
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> uniform(0, 1);
  if (distance != max_distance || window != max_distance) {
    Bank bank = bank_at(max_distance, distance, window);
    bench.write(0x400, static_cast<uint32_t>(distance) | (static_cast<uint32_t>(window) << 8));
    auto put_mask = [&](uint32_t base, auto getter, int entries) {
      for (int word = 0; word * 32 < entries; word++) {
        uint32_t value = 0;
        for (int b = 0; b < 32 && word * 32 + b < entries; b++)
          if (getter(word * 32 + b)) value |= 1u << b;
        EXPECT(!bench.write(0x400 + base + 4 * word, value).pslverr);
      }
    };
    put_mask(0x240, [&](int n) { return bank.cut[XFRAME][n]; }, sizes.qubit_max);
    put_mask(0x280, [&](int n) { return bank.cut[ZFRAME][n]; }, sizes.qubit_max);
    put_mask(0x2C0, [&](int p) { return bank.valid_act[GRAPH_X][p]; }, sizes.stab_max);
    put_mask(0x2E0, [&](int p) { return bank.valid_act[GRAPH_Z][p]; }, sizes.stab_max);
    put_mask(0x300, [&](int p) { return bank.valid_prep[GRAPH_X][p]; }, sizes.stab_max);
    put_mask(0x320, [&](int p) { return bank.valid_prep[GRAPH_Z][p]; }, sizes.stab_max);
    bench.write(0x00C, 0);
    bench.write(0x008, 1);
    bench.cycle += 8;
    EXPECT_EQ(bench.read(0x010).rdata & 3u, 2u);
  }

  Patch patch(max_distance, distance);
  std::vector<uint8_t> xframe(distance * distance, 0), zframe(distance * distance, 0);
  StreamStats stats;
  auto consume = [&]() {
    while (bench.model.expected_available()) {
      Record record = bench.model.pop_expected();
      stats.records++;
      for (int q = 0; q < distance * distance; q++) {
        int bit = HEADER_BITS + q;
        xframe[q] ^= (record.beats[bit / 64] >> (bit % 64)) & 1;
        bit += distance * distance;
        zframe[q] ^= (record.beats[bit / 64] >> (bit % 64)) & 1;
      }
    }
  };

  for (int round = 0; round < rounds; round++) {
    bool final = round == rounds - 1;
    if (!final)
      for (int q = 0; q < distance * distance; q++) {
        if (uniform(rng) < p) patch.xerr[q] ^= 1;
        if (uniform(rng) < p) patch.zerr[q] ^= 1;
      }
    std::vector<uint8_t> bits[2];
    for (int g = 0; g < 2; g++) {
      bits[g].assign(sizes.stab_max, 0);
      for (int pos = 0; pos < sizes.stab_max; pos++) {
        if (!pos_present(sizes, g, distance, pos)) continue;
        bits[g][pos] = static_cast<uint8_t>(patch.syndrome(g, pos) ^ (!final && uniform(rng) < p ? 1 : 0));
      }
    }
    EXPECT((bench.send(static_cast<uint32_t>(round), final, encode(sizes, bits)) == Outcome::ACCEPTED));
    consume();
  }
  bench.retire_all();
  consume();
  EXPECT_EQ(stats.records, rounds);

  // residual error after the final readout must be a stabilizer
  Patch residual(max_distance, distance);
  for (int q = 0; q < distance * distance; q++) {
    residual.xerr[q] = patch.xerr[q] ^ xframe[q];
    residual.zerr[q] = patch.zerr[q] ^ zframe[q];
  }
  for (int g = 0; g < 2; g++)
    for (int pos = 0; pos < sizes.stab_max; pos++)
      if (pos_present(sizes, g, distance, pos) && residual.syndrome(g, pos)) stats.residual_syndrome++;
  int xcut = 0, zcut = 0;
  for (int c = 0; c < distance; c++) xcut ^= residual.xerr[c];
  for (int r = 0; r < distance; r++) zcut ^= residual.zerr[r * distance];
  stats.logical_failures = xcut + zcut;
  return stats;
}

// Windows from the sustained minimum of each distance up to MAX_DISTANCE
void test_stream_ground_truth() {
  for (uint64_t seed = 1; seed <= 20; seed++) {
    StreamStats stats = run_stream(5, 5, 5, 0.004, 60, seed);
    EXPECT_EQ(stats.residual_syndrome, 0);
  }
  for (int window : {3, 4, 5}) {
    for (uint64_t seed = 1; seed <= 20; seed++) {
      StreamStats stats = run_stream(5, 3, window, 0.004, 60, seed);
      EXPECT_EQ(stats.residual_syndrome, 0);
    }
  }
  for (int window : {9, 12}) {
    for (uint64_t seed = 1; seed <= 4; seed++) {
      StreamStats stats = run_stream(17, 9, window, 0.003, 40, seed);
      EXPECT_EQ(stats.residual_syndrome, 0);
    }
  }
}

// -----------------------------------------------------------------------------
// Block model: epochs, segments, sequence flags and holes
// -----------------------------------------------------------------------------
struct Plan {
  int                 max_distance = 5;
  int                 distance     = 5;
  int                 window       = 5;
  double              p            = 0.01;
  int                 rounds       = 60;
  uint64_t            seed         = 1;
  std::set<int>       finals;           // sequence indices of final readouts
  std::map<int, int>  switches;         // sequence index -> window of the new epoch
  std::set<int>       drops;            // dropped sequence indices
  std::set<int>       repeats;          // a repeat of the previous packet goes before
  std::set<int>       skips;            // one round number is skipped before
};

struct PlanResult {
  int records          = 0;
  int residual         = 0;   // segments whose residual has a syndrome
  int residual_lost    = 0;   // the same, for segments whose final readout was dropped
  int logical          = 0;
  int segments         = 0;
  int flag_errors      = 0;
  int hole_toggles     = 0;   // toggles the model routed into dropped rounds
  std::string first_flag_error;
};

void write_bank(Bench& bench, const Bank& bank) {
  Sizes sizes(bank.max_distance);
  bench.write(0x400, static_cast<uint32_t>(bank.distance) | (static_cast<uint32_t>(bank.window) << 8));
  auto put = [&](uint32_t base, int entries, auto getter) {
    for (int word = 0; word * 32 < entries; word++) {
      uint32_t value = 0;
      for (int b = 0; b < 32 && word * 32 + b < entries; b++)
        if (getter(word * 32 + b)) value |= 1u << b;
      EXPECT(!bench.write(0x400 + base + 4 * word, value).pslverr);
    }
  };
  put(0x240, sizes.qubit_max, [&](int n) { return bank.cut[XFRAME][n]; });
  put(0x280, sizes.qubit_max, [&](int n) { return bank.cut[ZFRAME][n]; });
  put(0x2C0, sizes.stab_max, [&](int p) { return bank.valid_act[GRAPH_X][p]; });
  put(0x2E0, sizes.stab_max, [&](int p) { return bank.valid_act[GRAPH_Z][p]; });
  put(0x300, sizes.stab_max, [&](int p) { return bank.valid_prep[GRAPH_X][p]; });
  put(0x320, sizes.stab_max, [&](int p) { return bank.valid_prep[GRAPH_Z][p]; });
}

PlanResult run_plan(const Plan& plan) {
  Bench bench(plan.max_distance);
  Sizes sizes(plan.max_distance);
  std::mt19937_64 rng(plan.seed);
  std::uniform_real_distribution<double> uniform(0, 1);
  int d = plan.distance;
  if (!plan.drops.empty()) bench.model.set_drop_mode(DropMode::DECLARED);

  PlanResult result;
  bench.model.on_decode = [&result](const Model::Decode& decode) {
    for (const Toggle& toggle : decode.result.toggles)
      if (decode.holes[toggle.layer]) result.hole_toggles++;
  };

  if (d != plan.max_distance || plan.window != plan.max_distance) {
    write_bank(bench, bank_at(plan.max_distance, d, plan.window));
    bench.write(0x00C, 0);
    bench.write(0x008, 1);
    bench.cycle += 8;
  }

  // expected flags per round, checked independently of the model
  std::map<uint32_t, uint8_t> flags;
  std::map<uint32_t, int>     segment_of;
  std::vector<std::vector<uint8_t>> segment_error;   // x then z errors at each final readout
  std::vector<bool> segment_lost;

  Patch patch(plan.max_distance, d);
  uint32_t round = 100;
  bool transition_pending = true, hole_pending = false, discard_pending = false;
  int segment = 0;
  std::vector<std::vector<uint8_t>> frames;   // per segment, x then z

  auto consume = [&]() {
    while (bench.model.expected_available()) {
      Record record = bench.model.pop_expected();
      bench.model.record_retired(++bench.cycle);
      result.records++;
      uint8_t want = flags[record.round];
      uint8_t got  = record.status & ~(1u << STATUS_CLOSURE);
      if (want != got) {
        if (result.flag_errors++ == 0) {
          std::ostringstream text;
          text << "round " << record.round << " status " << int(got) << " expected " << int(want);
          result.first_flag_error = text.str();
        }
      }
      int seg = segment_of[record.round];
      if (static_cast<int>(frames.size()) <= seg) frames.resize(seg + 1, std::vector<uint8_t>(2 * d * d, 0));
      for (int q = 0; q < 2 * d * d; q++) {
        int bit = HEADER_BITS + q;
        frames[seg][q] ^= (record.beats[bit / 64] >> (bit % 64)) & 1;
      }
    }
  };

  for (int index = 0; index < plan.rounds; index++) {
    bool final = index == plan.rounds - 1 || plan.finals.count(index);

    // epoch switch at this round
    auto change = plan.switches.find(index);
    if (change != plan.switches.end()) {
      write_bank(bench, bank_at(plan.max_distance, d, change->second));
      EXPECT(!bench.write(0x00C, round).pslverr);
      EXPECT(!bench.write(0x008, 1).pslverr);
      bench.cycle += 8;
      EXPECT_EQ(bench.read(0x010).rdata & 3u, 2u);
    }
    if (plan.repeats.count(index)) {
      std::vector<uint64_t> junk(sizes.packet_beats, 0);
      EXPECT((bench.send(round - 1, false, junk) == Outcome::DISCARD));
      discard_pending = true;
    }
    bool gap = false;
    if (plan.skips.count(index)) {
      round++;
      gap = true;
    }

    if (!final)
      for (int q = 0; q < d * d; q++) {
        if (uniform(rng) < plan.p) patch.xerr[q] ^= 1;
        if (uniform(rng) < plan.p) patch.zerr[q] ^= 1;
      }
    std::vector<uint8_t> bits[2];
    for (int g = 0; g < 2; g++) {
      bits[g].assign(sizes.stab_max, 0);
      for (int pos = 0; pos < sizes.stab_max; pos++)
        if (pos_present(sizes, g, d, pos))
          bits[g][pos] = static_cast<uint8_t>(patch.syndrome(g, pos) ^ (!final && uniform(rng) < plan.p ? 1 : 0));
    }

    bool dropped = plan.drops.count(index) != 0;
    if (change != plan.switches.end()) transition_pending = true;
    uint8_t want = 0;
    if (gap) want |= 1u << STATUS_GAP;
    if (discard_pending) want |= 1u << STATUS_DISCARD;
    if (final) want |= 1u << STATUS_FINAL;
    if (dropped) want |= 1u << STATUS_HOLE;
    if (!dropped && transition_pending) want |= 1u << STATUS_TRANSITION;
    if (!dropped && hole_pending) want |= 1u << STATUS_SPAN;
    flags[round] = want;
    segment_of[round] = segment;
    discard_pending = false;
    if (dropped) {
      hole_pending = !final;
      transition_pending = transition_pending || final;
    } else {
      hole_pending = false;
      transition_pending = final;
    }

    EXPECT((bench.send(round, final, encode(sizes, bits)) ==
            (gap ? Outcome::ACCEPTED_GAP : Outcome::ACCEPTED)));
    if (!plan.drops.empty()) {
      if (dropped) bench.model.set_dropped(round);
      else bench.model.set_stored(round);
    }
    if (final) {
      std::vector<uint8_t> error(2 * d * d);
      for (int q = 0; q < d * d; q++) {
        error[q] = patch.xerr[q];
        error[d * d + q] = patch.zerr[q];
      }
      segment_error.push_back(error);
      segment_lost.push_back(dropped);
      std::fill(patch.xerr.begin(), patch.xerr.end(), 0);
      std::fill(patch.zerr.begin(), patch.zerr.end(), 0);
      segment++;
    }
    round++;
    consume();
  }
  consume();

  result.segments = segment;
  frames.resize(segment, std::vector<uint8_t>(2 * d * d, 0));
  for (int seg = 0; seg < segment; seg++) {
    Patch residual(plan.max_distance, d);
    for (int q = 0; q < d * d; q++) {
      residual.xerr[q] = segment_error[seg][q] ^ frames[seg][q];
      residual.zerr[q] = segment_error[seg][d * d + q] ^ frames[seg][d * d + q];
    }
    bool syndrome = false;
    for (int g = 0; g < 2; g++)
      for (int pos = 0; pos < sizes.stab_max; pos++)
        if (pos_present(sizes, g, d, pos) && residual.syndrome(g, pos)) syndrome = true;
    if (syndrome) (segment_lost[seg] ? result.residual_lost : result.residual)++;
    int xcut = 0, zcut = 0;
    for (int c = 0; c < d; c++) xcut ^= residual.xerr[c];
    for (int r = 0; r < d; r++) zcut ^= residual.zerr[r * d];
    result.logical += xcut + zcut;
  }
  return result;
}

void test_plan_epochs() {
  for (uint64_t seed = 1; seed <= 12; seed++) {
    Plan plan;
    plan.seed     = seed;
    plan.distance = 3;
    plan.rounds   = 70;
    plan.window   = 3;
    plan.switches = {{9, 4}, {23, 3}, {40, 5}, {52, 3}};
    PlanResult result = run_plan(plan);
    EXPECT_EQ(result.records, plan.rounds);
    EXPECT_EQ(result.residual, 0);
    if (result.flag_errors) throw Failure(result.first_flag_error);
  }
}

void test_plan_segments() {
  for (uint64_t seed = 1; seed <= 12; seed++) {
    Plan plan;
    plan.seed   = seed;
    plan.distance = 3;
    plan.rounds = 80;
    plan.window = 3;
    plan.finals = {0, 5, 6, 17, 40};
    plan.switches = {{20, 5}, {41, 4}};
    PlanResult result = run_plan(plan);
    EXPECT_EQ(result.records, plan.rounds);
    EXPECT_EQ(result.segments, 6);
    EXPECT_EQ(result.residual, 0);
    if (result.flag_errors) throw Failure(result.first_flag_error);
  }
}

void test_plan_sequence_flags() {
  for (uint64_t seed = 1; seed <= 6; seed++) {
    Plan plan;
    plan.seed    = seed;
    plan.rounds  = 50;
    plan.window  = 3;
    plan.repeats = {4, 11, 12, 30};
    plan.skips   = {7, 20, 31};
    PlanResult result = run_plan(plan);
    EXPECT_EQ(result.records, plan.rounds);
    EXPECT_EQ(result.residual, 0);
    if (result.flag_errors) throw Failure(result.first_flag_error);
  }
}

void test_plan_holes() {
  int residual = 0, lost = 0, hole_toggles = 0;
  for (uint64_t seed = 1; seed <= 40; seed++) {
    Plan plan;
    plan.seed   = seed;
    plan.distance = 3;
    plan.p      = 0.03;
    plan.rounds = 60;
    plan.window = 3;
    plan.drops  = {5, 6, 13, 30, 31, 32, 44, 50};
    plan.finals = {31};
    plan.switches = {{50, 4}};
    PlanResult result = run_plan(plan);
    EXPECT_EQ(result.records, plan.rounds);
    if (result.flag_errors) throw Failure(result.first_flag_error);
    residual += result.residual;
    lost += result.residual_lost;
    hole_toggles += result.hole_toggles;
  }
  std::printf("  holes: %d toggles routed into dropped rounds, %d segments with a residual syndrome"
              " (%d more behind a dropped final readout)\n", hole_toggles, residual, lost);
  EXPECT_EQ(residual, 0);
}

}  // namespace

// -----------------------------------------------------------------------------
// Runner
// -----------------------------------------------------------------------------
int main() {
  struct Case {
    const char* name;
    void (*run)();
  };
  const Case cases[] = {
      {"geometry_counts", test_geometry_counts},
      {"default_bank", test_default_bank},
      {"sustain_window", test_sustain_window},
      {"sustain_reject", test_sustain_reject},
      {"single_defect_to_boundary", test_single_defect_to_boundary},
      {"pair_in_one_step", test_pair_in_one_step},
      {"z_graph_boundary", test_z_graph_boundary},
      {"open_top_at_window_one", test_open_top_at_window_one},
      {"time_edge_carry", test_time_edge_carry},
      {"dead_stabilizer_is_boundary", test_dead_stabilizer_is_boundary},
      {"dead_qubit_fills_at_once", test_dead_qubit_fills_at_once},
      {"closed_top_has_no_time_boundary", test_closed_top_has_no_time_boundary},
      {"lowest_defect_rooting", test_lowest_defect_rooting},
      {"random_invariant", test_random_invariant},
      {"registers", test_registers},
      {"arm_timing", test_arm_timing},
      {"late_and_disarm", test_late_and_disarm},
      {"stream_ground_truth", test_stream_ground_truth},
      {"plan_epochs", test_plan_epochs},
      {"plan_segments", test_plan_segments},
      {"plan_sequence_flags", test_plan_sequence_flags},
      {"plan_holes", test_plan_holes},
  };
  int passed = 0, failed = 0;
  for (const Case& entry : cases) {
    try {
      entry.run();
      std::printf("PASS %s\n", entry.name);
      passed++;
    } catch (const std::exception& error) {
      std::printf("FAIL %s: %s\n", entry.name, error.what());
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed || passed == 0 ? 1 : 0;
}
