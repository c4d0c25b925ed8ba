// =============================================================================
// measure.cpp  Throughput, latency, accuracy and reconfiguration runs
// =============================================================================

#include "measure.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cq_regs.h"
#include "harness.h"
#include "stall.h"

namespace tb {
namespace {

constexpr int ROUND_CYCLES = 96;
constexpr double OPERATING_RATE = 0.003;

// Bound on memory initialization after reset at full size
constexpr uint64_t INIT_CYCLES = 8000;

// Decode events reported by cq_latency_probe, by graph, in decode order
struct DecodeEvents {
  const Harness* harness = nullptr;
  std::vector<uint64_t> dispatched[2];
  std::vector<uint64_t> grown[2];
  std::vector<uint64_t> peeled[2];
  std::vector<uint64_t> peel_started[2];
  std::vector<uint64_t> finalized[2];
};
DecodeEvents decode_events;

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Run lengths can be changed from the environment without a rebuild
uint64_t setting(const char* name, uint64_t fallback) {
  const char* text = std::getenv(name);
  return text && *text ? std::strtoull(text, nullptr, 0) : fallback;
}

void figure(const std::string& name, const std::string& value, const std::string& target, bool met) {
  std::printf("%s: %s (target %s)%s\n", name.c_str(), value.c_str(), target.c_str(), met ? "" : ", MISSED");
  std::fflush(stdout);
}

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

void start(Harness& h) {
  h.reset(4);
  h.wait(INIT_CYCLES);
  h.set_next_slot(h.cycle());
}

void allow_drops(Harness& h) {
  h.scoreboard.allow_drops(true);
  h.model.set_drop_mode(cqm::DropMode::DECLARED);
}

void arm_bank(Harness& h, const cqm::Bank& bank, uint32_t act_round) {
  if (h.write_bank(bank) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_ACT_ROUND, act_round)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  h.wait_arm_state(CQ_ARM_PENDING, 100);
}

void wait_shadow_free(Harness& h, uint64_t limit) {
  const uint64_t start_cycle = h.cycle();
  while (true) {
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    const bool active_one = status & CQ_ARM_STATUS_ACTIVE_BANK;
    const bool locked = status & (active_one ? CQ_ARM_STATUS_BANK0_LOCKED : CQ_ARM_STATUS_BANK1_LOCKED);
    const uint32_t state = (status & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT;
    if (!locked && state == CQ_ARM_IDLE) return;
    if (h.cycle() - start_cycle > limit) h.fail("shadow bank still locked, ARM_STATUS " + std::to_string(status));
    h.wait(16);
  }
}

// Reference valid after a change of distance only where the plaquette keeps its qubits
void mask_activation(Harness& h, cqm::Bank& bank, int old_distance) {
  const int smaller = std::min(old_distance, bank.distance);
  for (int graph = 0; graph < 2; graph++) {
    for (int pos = 0; pos < h.patch.stab_max(); pos++)
      bank.valid_act[graph][pos] = h.patch.present(graph, bank.distance, pos) && h.patch.inside(graph, pos, smaller);
  }
}

// Keeps the source a little ahead of the DUT, so that a long run never holds
// all of its packets at once
void keep_fed(Harness& h) {
  if (h.source.queued() > 48) h.run_until([&h] { return h.source.queued() <= 16; }, 100000, "source queue to drain");
}

// Shadow-window writes of a whole bank, as (address, data)
std::vector<std::pair<uint32_t, uint32_t>> bank_writes(const Patch& patch, const cqm::Bank& bank) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  const uint32_t qubits = static_cast<uint32_t>(patch.qubit_max());
  const uint32_t stabs = static_cast<uint32_t>(patch.stab_max());
  writes.emplace_back(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY,
                      (static_cast<uint32_t>(bank.distance) << CQ_GEOMETRY_DISTANCE_SHIFT) |
                          (static_cast<uint32_t>(bank.window) << CQ_GEOMETRY_WINDOW_SHIFT));
  auto classes = [&](uint32_t field, const uint8_t* values, uint32_t entries) {
    for (uint32_t e = 0; e < entries; e += CQ_CLASS_PER_WORD) {
      uint32_t data = 0;
      for (uint32_t i = e; i < entries && i < e + CQ_CLASS_PER_WORD; i++) data |= (values[i] & 3u) << cq_class_shift(i);
      writes.emplace_back(cq_class_addr(CQ_SHADOW_BASE, field, e), data);
    }
  };
  auto flags = [&](uint32_t field, const bool* values, uint32_t entries) {
    for (uint32_t e = 0; e < entries; e += CQ_FLAG_PER_WORD) {
      uint32_t data = 0;
      for (uint32_t i = e; i < entries && i < e + CQ_FLAG_PER_WORD; i++) data |= (values[i] ? 1u : 0u) << cq_flag_shift(i);
      writes.emplace_back(cq_flag_addr(CQ_SHADOW_BASE, field, e), data);
    }
  };
  classes(CQ_BANK_SPATIAL_X, bank.spatial_class[0], qubits);
  classes(CQ_BANK_SPATIAL_Z, bank.spatial_class[1], qubits);
  classes(CQ_BANK_TIME_X, bank.time_class[0], stabs);
  classes(CQ_BANK_TIME_Z, bank.time_class[1], stabs);
  flags(CQ_BANK_DEAD_STAB_X, bank.dead_stab[0], stabs);
  flags(CQ_BANK_DEAD_STAB_Z, bank.dead_stab[1], stabs);
  flags(CQ_BANK_DEAD_QUBIT, bank.dead_qubit, qubits);
  flags(CQ_BANK_CUT_X, bank.cut[0], qubits);
  flags(CQ_BANK_CUT_Z, bank.cut[1], qubits);
  flags(CQ_BANK_VALID_ACT_X, bank.valid_act[0], stabs);
  flags(CQ_BANK_VALID_ACT_Z, bank.valid_act[1], stabs);
  flags(CQ_BANK_VALID_PREP_X, bank.valid_prep[0], stabs);
  flags(CQ_BANK_VALID_PREP_Z, bank.valid_prep[1], stabs);
  return writes;
}

uint32_t record_round(const SinkRecord& record) { return static_cast<uint32_t>(record.beats[0] & CQ_RECORD_ROUND_MASK); }

uint8_t record_status(const SinkRecord& record) {
  return static_cast<uint8_t>((record.beats[0] & CQ_RECORD_STATUS_MASK) >> CQ_RECORD_STATUS_SHIFT);
}

// Probability of at most count failures in trials, each failing with probability p
double binomial_at_most(uint64_t count, uint64_t trials, double p) {
  if (p <= 0.0) return 1.0;
  if (p >= 1.0) return count >= trials ? 1.0 : 0.0;
  const double n = static_cast<double>(trials);
  double sum = 0.0;
  for (uint64_t i = 0; i <= count && i <= trials; i++) {
    const double k = static_cast<double>(i);
    sum += std::exp(std::lgamma(n + 1) - std::lgamma(k + 1) - std::lgamma(n - k + 1) + k * std::log(p) +
                    (n - k) * std::log1p(-p));
  }
  return std::min(sum, 1.0);
}

// Failure probability at which at most count failures have the given probability
double binomial_bound(uint64_t count, uint64_t trials, double probability) {
  double low = 0.0;
  double high = 1.0;
  for (int step = 0; step < 200; step++) {
    const double middle = 0.5 * (low + high);
    if (binomial_at_most(count, trials, middle) > probability) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high);
}

// Two-sided 95% Clopper-Pearson interval on a failure probability
double clopper_pearson_upper(uint64_t failures, uint64_t trials) {
  return failures >= trials ? 1.0 : binomial_bound(failures, trials, 0.025);
}
double clopper_pearson_lower(uint64_t failures, uint64_t trials) {
  return failures == 0 ? 0.0 : binomial_bound(failures - 1, trials, 0.975);
}

// -----------------------------------------------------------------------------
// Throughput
// -----------------------------------------------------------------------------
// Full size, one round per 96 cycles at the operating noise, TREADY high.
// Drops are taken from the records, so an overrun is counted and not fatal.
void throughput_d17(Harness& h) {
  start(h);
  allow_drops(h);
  Noise noise(h.patch, 4171);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);

  // backlog as the harness sees it, against WORST_BACKLOG
  uint64_t accepted = 0;
  uint64_t retired = 0;
  uint64_t worst_seen = 0;
  uint64_t first_accept = 0;
  const auto last_beat = h.source.on_last_beat;
  h.source.on_last_beat = [&, last_beat](const Packet& packet) {
    if (accepted++ == 0) first_accept = packet.last_cycle;
    worst_seen = std::max(worst_seen, accepted - retired);
    last_beat(packet);
  };
  const auto record = h.sink.on_record;
  h.sink.on_record = [&, record](const SinkRecord& sink_record) {
    retired++;
    record(sink_record);
  };

  const uint64_t rounds = setting("CQ_THROUGHPUT_ROUNDS", 20000);
  const uint64_t patch_rounds = 1000;
  const auto begin = std::chrono::steady_clock::now();
  uint32_t round = 1;
  for (uint64_t sent = 1; sent <= rounds; sent++) {
    h.send_noisy(noise, round++, sent % patch_rounds == 0 || sent == rounds);
    keep_fed(h);
    if (sent % 2000 == 0) {
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
      h.note(std::to_string(sent) + " rounds sent, " + std::to_string(h.scoreboard.holes()) + " dropped so far, " +
             format("%.0f s", seconds));
      std::fflush(stdout);
    }
  }
  h.drain(2000000);
  const uint64_t last_record = h.cycle();

  const uint32_t dropped = h.read(CQ_REG_CNT_DROPPED);
  const uint32_t errors = h.read(CQ_REG_ERR_STATUS);
  const uint32_t worst_backlog = h.read(CQ_REG_WORST_BACKLOG);
  if (dropped != h.scoreboard.holes()) h.fail("CNT_DROPPED differs from the records with HOLE");
  if (((errors & CQ_ERR_OVERRUN) != 0) != (dropped != 0)) h.fail("OVERRUN does not match the dropped rounds");

  std::printf("throughput run: %llu rounds at d = 17, %.1f%% noise, %llu records bit-exact, %.1f%% of rounds stored, "
              "records at one per %.0f cycles, largest backlog %llu rounds, WORST_BACKLOG %u\n",
              static_cast<unsigned long long>(rounds), 100.0 * OPERATING_RATE,
              static_cast<unsigned long long>(h.scoreboard.compared()),
              100.0 * static_cast<double>(rounds - dropped) / static_cast<double>(rounds),
              static_cast<double>(last_record - first_accept) / static_cast<double>(rounds),
              static_cast<unsigned long long>(worst_seen), worst_backlog);
  figure("overruns", std::to_string(dropped) + " dropped rounds in " + std::to_string(rounds), "0", dropped == 0);
}

// -----------------------------------------------------------------------------
// Latency
// -----------------------------------------------------------------------------
// Per normal window, the cycles from the last beat of its last round to the
// last beat of the record of its last commit round, TREADY high. Closures are
// counted apart, because they commit up to twice as many rounds. The run comes
// in two parts with their own noise, so that both fit side by side; each part
// writes its samples to the file named by CQ_LATENCY_SAMPLES, if set.
//
// Each sample is split at the first defect beat of its decode on either graph
// (dispatch), the later grow done of the two graphs (growth) and the later
// peel done (peeling). The record part is negative when the last record
// leaves before peeling ends. The release parts split the same span at the
// first peel beat, the cycle in which both graphs have every commit layer
// final and the first beat of the first record.
int64_t percentile(std::vector<int64_t> values, double share) {
  std::sort(values.begin(), values.end());
  const size_t rank = static_cast<size_t>(std::ceil(share * static_cast<double>(values.size())));
  return values[rank > 0 ? rank - 1 : 0];
}

int64_t median(std::vector<int64_t> values) {
  std::sort(values.begin(), values.end());
  return values[(values.size() - 1) / 2];
}

void latency_d17(Harness& h, int part) {
  decode_events = DecodeEvents();
  decode_events.harness = &h;
  start(h);
  Noise noise(h.patch, 4172 + static_cast<uint64_t>(part));
  noise.set_rates(0.001, 0.001);
  noise.set_junk(true);

  struct Waiting {
    uint64_t accepted = 0;
    uint64_t decode = 0;
    bool closure = false;
  };
  struct Sample {
    uint64_t accepted = 0;
    uint64_t decode = 0;
    uint64_t last_beat = 0;
  };
  std::map<uint32_t, uint64_t> accepted;
  std::map<uint32_t, Waiting> waiting;
  std::map<uint32_t, uint64_t> first_waiting;
  std::map<uint64_t, uint64_t> first_beat;
  std::vector<Sample> samples;
  std::vector<uint64_t> closure_samples;

  const auto last_beat = h.source.on_last_beat;
  h.source.on_last_beat = [&, last_beat](const Packet& packet) {
    accepted[packet.round] = packet.last_cycle;
    last_beat(packet);
  };
  const auto decoded = h.model.on_decode;
  h.model.on_decode = [&, decoded](const cqm::Model::Decode& decode) {
    decoded(decode);
    if (decode.graph != GRAPH_X) return;
    const uint32_t last_round = decode.rounds[static_cast<size_t>(decode.geometry.layers - 1)];
    const uint32_t commit_round = decode.rounds[static_cast<size_t>(decode.geometry.commit_layers - 1)];
    auto found = accepted.find(last_round);
    if (found == accepted.end()) h.fail("decode of a round never accepted");
    waiting[commit_round] = Waiting{found->second, decode.index, decode.geometry.closure};
    first_waiting[decode.rounds.front()] = decode.index;
    accepted.erase(accepted.begin(), accepted.lower_bound(decode.rounds.front()));
  };
  const auto record = h.sink.on_record;
  h.sink.on_record = [&, record](const SinkRecord& sink_record) {
    auto first = first_waiting.find(record_round(sink_record));
    if (first != first_waiting.end()) {
      first_beat[first->second] = sink_record.first_cycle;
      first_waiting.erase(first);
    }
    auto found = waiting.find(record_round(sink_record));
    if (found != waiting.end()) {
      if (found->second.closure) closure_samples.push_back(sink_record.last_cycle - found->second.accepted);
      else samples.push_back(Sample{found->second.accepted, found->second.decode, sink_record.last_cycle});
      waiting.erase(found);
    }
    record(sink_record);
  };

  // 5,100 windows of 17 rounds a part
  const uint64_t rounds = setting("CQ_LATENCY_ROUNDS", 86700);
  const auto begin = std::chrono::steady_clock::now();
  uint32_t round = 1;
  for (uint64_t sent = 1; sent <= rounds; sent++) {
    h.send_noisy(noise, round++, sent == rounds);
    keep_fed(h);
    if (sent % 10000 == 0) {
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
      h.note(std::to_string(sent) + " rounds sent, " + std::to_string(samples.size()) + " windows, " +
             format("%.0f s", seconds));
      std::fflush(stdout);
    }
  }
  h.drain(200000);
  const uint32_t worst_register = h.read(CQ_REG_WORST_LATENCY);
  if (samples.empty()) h.fail("no window was measured");

  // decode events of the probe, one of each per graph and decode; the done
  // pulses of the last decode can follow its last record
  const uint64_t decodes = h.decodes_checked() / 2;
  h.run_until([&] {
    for (int graph = 0; graph < 2; graph++)
      if (decode_events.grown[graph].size() < decodes || decode_events.peeled[graph].size() < decodes) return false;
    return true;
  }, 100000, "done pulses of the last decode");
  for (int graph = 0; graph < 2; graph++) {
    if (decode_events.dispatched[graph].size() != decodes || decode_events.grown[graph].size() != decodes ||
        decode_events.peeled[graph].size() != decodes || decode_events.peel_started[graph].size() != decodes ||
        decode_events.finalized[graph].size() != decodes)
      h.fail("probe of graph " + std::to_string(graph) + " saw " +
             std::to_string(decode_events.dispatched[graph].size()) + " dispatches, " +
             std::to_string(decode_events.grown[graph].size()) + " grow and " +
             std::to_string(decode_events.peeled[graph].size()) + " peel done pulses, " +
             std::to_string(decode_events.peel_started[graph].size()) + " peel starts and " +
             std::to_string(decode_events.finalized[graph].size()) + " final releases for " +
             std::to_string(decodes) + " decodes of the model");
  }

  std::vector<uint64_t> totals;
  std::vector<int64_t> parts[8];
  for (const Sample& sample : samples) {
    const size_t k = static_cast<size_t>(sample.decode);
    const uint64_t dispatch = std::min(decode_events.dispatched[0][k], decode_events.dispatched[1][k]);
    const uint64_t grown = std::max(decode_events.grown[0][k], decode_events.grown[1][k]);
    const uint64_t peeled = std::max(decode_events.peeled[0][k], decode_events.peeled[1][k]);
    totals.push_back(sample.last_beat - sample.accepted);
    parts[0].push_back(static_cast<int64_t>(dispatch) - static_cast<int64_t>(sample.accepted));
    parts[1].push_back(static_cast<int64_t>(grown) - static_cast<int64_t>(dispatch));
    parts[2].push_back(static_cast<int64_t>(peeled) - static_cast<int64_t>(grown));
    parts[3].push_back(static_cast<int64_t>(sample.last_beat) - static_cast<int64_t>(peeled));

    // release split: peel start on either graph, every commit layer final on
    // both graphs, first beat of the first record of the window
    const uint64_t peel_start = std::min(decode_events.peel_started[0][k], decode_events.peel_started[1][k]);
    const uint64_t finalized = std::max(decode_events.finalized[0][k], decode_events.finalized[1][k]);
    auto first = first_beat.find(sample.decode);
    if (first == first_beat.end()) h.fail("no first record seen for a measured window");
    parts[4].push_back(static_cast<int64_t>(finalized) - static_cast<int64_t>(peel_start));
    parts[5].push_back(static_cast<int64_t>(peeled) - static_cast<int64_t>(finalized));
    parts[6].push_back(static_cast<int64_t>(first->second) - static_cast<int64_t>(peel_start));
    parts[7].push_back(static_cast<int64_t>(sample.last_beat) - static_cast<int64_t>(finalized));
  }

  if (const char* path = std::getenv("CQ_LATENCY_SAMPLES")) {
    FILE* file = std::fopen(path, "w");
    if (!file) h.fail(std::string("cannot write ") + path);
    for (size_t i = 0; i < totals.size(); i++) {
      std::fprintf(file, "%llu", static_cast<unsigned long long>(totals[i]));
      for (const auto& values : parts) std::fprintf(file, " %lld", static_cast<long long>(values[i]));
      std::fprintf(file, "\n");
    }
    std::fclose(file);
  }

  std::vector<uint64_t> sorted = totals;
  std::sort(sorted.begin(), sorted.end());
  const size_t rank = static_cast<size_t>(std::ceil(0.999 * static_cast<double>(sorted.size()))) - 1;
  double sum = 0.0;
  for (uint64_t sample : sorted) sum += static_cast<double>(sample);
  const uint64_t closure_worst =
      closure_samples.empty() ? 0 : *std::max_element(closure_samples.begin(), closure_samples.end());

  std::printf("latency part %d: %llu rounds at d = 17, 0.1%% noise, %zu normal windows, mean %.1f, 99.9th "
              "percentile %llu, max %llu cycles; %zu closures, max %llu cycles; WORST_LATENCY %u cycles\n",
              part, static_cast<unsigned long long>(rounds), sorted.size(), sum / static_cast<double>(sorted.size()),
              static_cast<unsigned long long>(sorted[rank]), static_cast<unsigned long long>(sorted.back()),
              closure_samples.size(), static_cast<unsigned long long>(closure_worst), worst_register);
  static const char* names[8] = {"dispatch", "growth", "peeling", "record output after the last peel",
                                 "peel start to every layer final", "every layer final to the last peel",
                                 "peel start to the first record beat", "every layer final to the last record beat"};
  for (int i = 0; i < 8; i++) {
    std::printf("latency part %d, %s: median %lld, 99.9th percentile %lld cycles\n", part, names[i],
                static_cast<long long>(median(parts[i])), static_cast<long long>(percentile(parts[i], 0.999)));
  }
  decode_events.harness = nullptr;
}

void latency_d17_part1(Harness& h) { latency_d17(h, 1); }
void latency_d17_part2(Harness& h) { latency_d17(h, 2); }

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
// Each patch is one trial, and the rate per round is its failure
// probability over the rounds of a patch.
struct Rate {
  int distance = 0;
  uint64_t seed = 0;
  uint64_t rounds = 0;
  uint64_t patches = 0;
  uint64_t failures = 0;

  double per_patch() const { return static_cast<double>(rounds) / static_cast<double>(patches); }
  double value() const { return static_cast<double>(failures) / static_cast<double>(rounds); }
  double upper() const { return clopper_pearson_upper(failures, patches) / per_patch(); }
  double lower() const { return clopper_pearson_lower(failures, patches) / per_patch(); }
};

// The reference model alone, banked and fed like the DUT. A patch counts as
// one failure when either frame disagrees with the truth at its readout.
Rate model_rate(Harness& h, int distance, uint64_t rounds, uint64_t seed) {
  const Patch& patch = h.patch;
  cqm::Model model(patch.max_distance());
  model.reset(0);
  uint64_t cycle = 1;
  for (const auto& write : bank_writes(patch, h.default_bank(distance, distance))) {
    if (model.apb(cycle++, true, write.first, write.second, 0xF).pslverr) h.fail("model refused a bank write");
  }
  model.apb(cycle++, true, CQ_REG_ACT_ROUND, 1, 0xF);
  model.apb(cycle++, true, CQ_REG_CTRL, CQ_CTRL_ARM, 0xF);
  cycle += 8;
  if (model.arm_state(cycle) != static_cast<int>(CQ_ARM_PENDING)) h.fail("model did not take the bank");

  Judge judge(patch);
  const Cuts cuts = default_cuts(patch, distance);
  Noise noise(patch, seed);
  noise.set_distance(distance);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  const uint64_t patch_rounds = 10 * static_cast<uint64_t>(distance);
  const uint64_t total = (rounds + patch_rounds - 1) / patch_rounds * patch_rounds;
  const int beats = patch.packet_beats();

  Rate rate;
  rate.distance = distance;
  rate.seed = seed;
  rate.rounds = total;
  rate.patches = total / patch_rounds;
  for (uint64_t index = 1; index <= total; index++) {
    const bool final = index % patch_rounds == 0;
    NoisyRound noisy = noise.next(final);
    const uint32_t number = static_cast<uint32_t>(index);
    if (final) judge.expect_final(number, noisy.truth, cuts, true);
    model.packet(cycle, cycle + static_cast<uint64_t>(beats) - 1, beats, number, final, noisy.beats);
    cycle += ROUND_CYCLES;
    while (model.expected_available()) {
      const cqm::Record record = model.pop_expected();
      const int before = judge.failures(0) + judge.failures(1);
      const std::string error = judge.add_record(record);
      if (!error.empty()) h.fail("model at d = " + std::to_string(distance) + ": " + error);
      if (judge.failures(0) + judge.failures(1) > before) rate.failures++;
      model.record_retired(cycle++);
    }
  }
  if (static_cast<uint64_t>(judge.finals()) != rate.patches) h.fail("not every readout was judged");
  return rate;
}

// CQ_ACCURACY_DISTANCES picks some of the three distances and
// CQ_ACCURACY_SEED moves every seed, so that a long run can be split over
// processes of their own. Their counts are combined by accuracy_long.py.
void accuracy_model(Harness& h) {
  const int distances[3] = {5, 9, 13};
  const uint64_t rounds[3] = {setting("CQ_ACCURACY_ROUNDS_D5", 300000), setting("CQ_ACCURACY_ROUNDS_D9", 3000000),
                              setting("CQ_ACCURACY_ROUNDS_D13", 4000000)};
  const uint64_t seed_base = setting("CQ_ACCURACY_SEED", 900);
  std::set<int> selected;
  if (const char* text = std::getenv("CQ_ACCURACY_DISTANCES")) {
    std::string list = text;
    for (char& c : list) c = c == ',' ? ' ' : c;
    size_t at = 0;
    while (at < list.size()) {
      size_t used = 0;
      const int distance = std::stoi(list.substr(at), &used);
      if (distance != 5 && distance != 9 && distance != 13) h.fail("CQ_ACCURACY_DISTANCES holds " + list);
      selected.insert(distance);
      at += used;
      while (at < list.size() && list[at] == ' ') at++;
    }
    if (selected.empty()) h.fail("CQ_ACCURACY_DISTANCES is empty");
  } else {
    selected = {5, 9, 13};
  }

  std::vector<Rate> rates;
  for (int i = 0; i < 3; i++) {
    if (!selected.count(distances[i])) continue;
    const auto begin = std::chrono::steady_clock::now();
    const Rate rate = model_rate(h, distances[i], rounds[i], seed_base + static_cast<uint64_t>(distances[i]));
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    if (rate.failures == 0) {
      std::printf("failure rate d = %d: no failure in %llu rounds (%llu patches), below %.3g at 95%%, seed %llu "
                  "(%.0f s)\n",
                  rate.distance, static_cast<unsigned long long>(rate.rounds),
                  static_cast<unsigned long long>(rate.patches), rate.upper(),
                  static_cast<unsigned long long>(rate.seed), seconds);
    } else {
      std::printf("failure rate d = %d: %.3g per round, %llu failure%s in %llu rounds (%llu patches), 95%% interval "
                  "%.3g to %.3g, seed %llu (%.0f s)\n",
                  rate.distance, rate.value(), static_cast<unsigned long long>(rate.failures),
                  rate.failures == 1 ? "" : "s",
                  static_cast<unsigned long long>(rate.rounds), static_cast<unsigned long long>(rate.patches),
                  rate.lower(), rate.upper(), static_cast<unsigned long long>(rate.seed), seconds);
    }
    std::fflush(stdout);
    rates.push_back(rate);
  }
  if (rates.size() < 2) return;

  // A fall is shown when the upper bound of the larger patch lies below the
  // lower bound of the smaller one, and a rise the other way round
  std::string verdict;
  bool shown = rates.size() == 3;
  bool risen = false;
  for (size_t i = 0; i + 1 < rates.size(); i++) {
    std::string step = std::to_string(rates[i].distance) + " to " + std::to_string(rates[i + 1].distance) + " ";
    if (rates[i + 1].upper() < rates[i].lower()) {
      step += "falls";
    } else if (rates[i + 1].lower() > rates[i].upper()) {
      step += "rises";
      risen = true;
    } else {
      step += rates[i + 1].value() < rates[i].value() ? "lower but not shown at 95%" : "not shown at 95%";
      shown = false;
    }
    verdict += (i ? ", " : "") + step;
  }
  std::printf("failure rate with distance: %s (target falls from 5 to 9 to 13)%s\n", verdict.c_str(),
              risen ? ", MISSED" : shown ? "" : ", NOT SHOWN");
}

// Short full-size RTL run at one distance, bit-exact with the model. Rounds
// the DUT drops are declared from its records and counted.
void rtl_accuracy(Harness& h, int distance, uint64_t default_rounds) {
  start(h);
  allow_drops(h);
  h.sink.set_stall(0.1);
  Noise noise(h.patch, 4100 + static_cast<uint64_t>(distance));
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);
  noise.set_distance(distance);
  h.cuts = default_cuts(h.patch, distance);

  uint32_t round = 1;
  arm_bank(h, h.default_bank(distance, distance), round);
  const uint64_t rounds = setting("CQ_RTL_ACCURACY_ROUNDS", default_rounds);
  const uint64_t patch_rounds = 4 * static_cast<uint64_t>(distance);
  for (uint64_t sent = 1; sent <= rounds || (sent - 1) % patch_rounds != 0; sent++) {
    h.send_noisy(noise, round++, sent % patch_rounds == 0);
    keep_fed(h);
  }
  h.drain(400000);
  std::printf("rtl run d = %d: %llu rounds sent, %llu records bit-exact with the model, %llu rounds dropped, %d "
              "logical failures over %d readouts, %d readouts not judged\n",
              distance, static_cast<unsigned long long>(round - 1),
              static_cast<unsigned long long>(h.scoreboard.compared()),
              static_cast<unsigned long long>(h.scoreboard.holes()), h.judge.failures(0) + h.judge.failures(1),
              h.judge.finals(), h.judge.unjudged());
  if (h.judge.finals() == 0) h.fail("no readout was judged");
}

void accuracy_d9(Harness& h) { rtl_accuracy(h, 9, 540); }
void accuracy_d13(Harness& h) { rtl_accuracy(h, 13, 780); }

// At least 2,000 rounds, in whole patches of 68
void accuracy_d17(Harness& h) { rtl_accuracy(h, 17, 2040); }

// -----------------------------------------------------------------------------
// Reconfiguration
// -----------------------------------------------------------------------------
// Steady streams at every accepted window of distances 3 and 5, TREADY high,
// first with every weight class 0 and then with random classes as the
// reconfiguration run draws them. Windows below the sustained range are
// rejected, so they are not armed here.
void window_sweep_d5(Harness& h) {
  allow_drops(h);
  const int rounds = static_cast<int>(setting("CQ_SWEEP_ROUNDS", 1000));
  for (bool random_classes : {false, true}) {
    for (int distance : {3, 5}) {
      for (int window = SUSTAIN_WINDOW_MIN[distance]; window <= distance; window++) {
        start(h);
        Noise noise(h.patch, 4200 + static_cast<uint64_t>(10 * distance + window));
        noise.set_rates(OPERATING_RATE, OPERATING_RATE);
        noise.set_junk(true);
        noise.set_distance(distance);
        h.cuts = default_cuts(h.patch, distance);
        uint32_t round = 1;
        cqm::Bank bank = h.default_bank(distance, window);
        for (int graph = 0; graph < 2 && random_classes; graph++) {
          for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = h.random.below(4);
          for (int pos = 0; pos < h.patch.stab_max(); pos++) bank.time_class[graph][pos] = h.random.below(4);
        }
        arm_bank(h, bank, round);

        const uint64_t holes = h.scoreboard.holes();
        for (int sent = 1; sent <= rounds; sent++) {
          h.send_noisy(noise, round++, sent % 100 == 0);
          keep_fed(h);
        }
        h.drain(400000);
        const uint32_t worst = h.read(CQ_REG_WORST_BACKLOG);
        const uint64_t dropped = h.scoreboard.holes() - holes;
        std::printf("window d = %d, w = %d, %s classes: worst backlog %u rounds (2w = %d), %llu of %d rounds dropped\n",
                    distance, window, random_classes ? "random" : "zero", worst, 2 * window,
                    static_cast<unsigned long long>(dropped), rounds);
        std::fflush(stdout);
      }
    }
  }
}

// Random banks armed under traffic with random TREADY, every record held to
// the output stall bound
void reconfig_d5(Harness& h) {
  start(h);
  h.check_syndrome = false;
  Noise noise(h.patch, 4300);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);
  StallMeter meter(h, 0.2);

  // Arms, banks and rounds come from a stream of their own, as in reconfig_d17
  Random draws(0xd5d5d5);

  const int changes = static_cast<int>(setting("CQ_RECONFIG_CHANGES", 200));
  int distance = h.patch.max_distance();
  int windows_used[6][6] = {};
  uint32_t round = 1;
  for (int i = 0; i < 12; i++) h.send_noisy(noise, round++, false);

  for (int change = 0; change < changes; change++) {
    wait_shadow_free(h, 100000);
    const int next_distance = draws.chance(0.5) ? 3 : 5;
    const int window = draws.range(SUSTAIN_WINDOW_MIN[next_distance], next_distance);
    windows_used[next_distance][window]++;
    cqm::Bank bank = h.default_bank(next_distance, window);
    mask_activation(h, bank, distance);
    for (int graph = 0; graph < 2; graph++) {
      for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = draws.below(4);
      for (int pos = 0; pos < h.patch.stab_max(); pos++) {
        bank.time_class[graph][pos] = draws.below(4);
        bank.dead_stab[graph][pos] = h.patch.present(graph, next_distance, pos) && draws.chance(0.03);
      }
    }
    for (int row = 0; row < next_distance; row++) {
      for (int col = 0; col < next_distance; col++) {
        const int index = h.patch.fixed_index(row, col);
        bank.dead_qubit[index] = draws.chance(0.02);
        bank.cut[0][index] = draws.chance(0.3);
        bank.cut[1][index] = draws.chance(0.3);
      }
    }

    const uint32_t switch_round = round + static_cast<uint32_t>(draws.range(2, 20));
    arm_bank(h, bank, switch_round);
    while (round != switch_round) h.send_noisy(noise, round++, draws.chance(0.05));
    distance = next_distance;
    noise.set_distance(distance);
    h.cuts = default_cuts(h.patch, distance);
    const int after = draws.range(1, 10);
    for (int i = 0; i < after; i++) h.send_noisy(noise, round++, draws.chance(0.05));
  }
  for (int i = 0; i < 20; i++) h.send_noisy(noise, round++, i == 19);
  h.drain(400000);

  const uint32_t accepted = h.read(CQ_REG_CNT_ACCEPTED);
  const uint32_t epoch = h.read(CQ_REG_EPOCH) & CQ_EPOCH_NUMBER_MASK;
  const uint64_t lost = accepted > meter.distinct() ? accepted - meter.distinct() : 0;
  if (static_cast<int>(epoch) != changes % 256) h.fail("EPOCH reads " + std::to_string(epoch) + " after every change");

  std::string used;
  for (int d : {3, 5}) {
    used += (used.empty() ? "" : "; ") + std::string("d = ") + std::to_string(d) + " windows";
    for (int w = 1; w <= d; w++)
      if (windows_used[d][w]) used += " " + std::to_string(w) + " (" + std::to_string(windows_used[d][w]) + ")";
  }
  std::printf("reconfiguration run: %d activations, %llu records, %llu cycles with TREADY low, %s\n", changes,
              static_cast<unsigned long long>(meter.distinct()), static_cast<unsigned long long>(meter.low_cycles()),
              used.c_str());
  figure("lost, duplicated, misordered records",
         std::to_string(lost) + ", " + std::to_string(meter.duplicated()) + ", " + std::to_string(meter.misordered()),
         "0, 0, 0", lost + meter.duplicated() + meter.misordered() == 0);
  std::printf("records over the stall bound by window of their epoch: %s\n", meter.by_window().c_str());
  figure("output stall over one window",
         std::to_string(meter.over()) + " of " + std::to_string(meter.checked()) + " records, worst " + meter.worst(),
         "0", meter.over() == 0);
}

// Full size, every odd distance, windows drawn from the accepted range, and
// banks that fail every check mixed in. Each arm's outcome is read back and
// compared with the plan.
enum class Plan { ACTIVATE, PENDING, BUSY, DISARM, DISTANCE, WINDOW, SUSTAIN, MASK, CUT, LATE };

void reconfig_d17(Harness& h) {
  start(h);
  allow_drops(h);
  h.check_syndrome = false;
  Noise noise(h.patch, 4310);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);
  StallMeter meter(h, 0.2);

  // Arms, banks and rounds come from a stream of their own. The harness stream
  // is drawn in every cycle, so a revision with other cycle counts would
  // otherwise run another sequence of arms.
  Random draws(0xd17d17);

  const int target = static_cast<int>(setting("CQ_RECONFIG_D17_CHANGES", 200));
  const int max_distance = h.patch.max_distance();
  std::map<int, int> activations;
  std::map<uint32_t, int> rejections;
  int arms = 0;
  int disarms = 0;
  int finals = 0;
  int activated = 0;
  int distance = max_distance;
  uint32_t round = 1;
  const auto begin = std::chrono::steady_clock::now();

  auto send = [&](bool final) {
    finals += final ? 1 : 0;
    h.send_noisy(noise, round++, final);
  };
  auto arm_status = [&h] { return h.read(CQ_REG_ARM_STATUS); };
  auto expect = [&](uint32_t reason, const std::string& what) {
    const uint32_t status = arm_status();
    const uint32_t seen = (status & CQ_ARM_STATUS_REASON_MASK) >> CQ_ARM_STATUS_REASON_SHIFT;
    if (seen != reason)
      h.fail(what + ": reason " + std::to_string(seen) + ", expected " + std::to_string(reason) + ", ARM_STATUS " +
             std::to_string(status));
    rejections[reason]++;
  };

  for (int i = 0; i < 12; i++) send(false);
  while (activated < target) {
    h.run_until([&h] { return h.source.idle(); }, 400000, "source idle");
    wait_shadow_free(h, 4000000);

    // plan of this arm
    const double draw = draws.unit();
    Plan plan = Plan::ACTIVATE;
    if (draw >= 0.62) {
      static const Plan others[] = {Plan::PENDING, Plan::BUSY,   Plan::DISARM, Plan::DISTANCE, Plan::WINDOW,
                                    Plan::SUSTAIN, Plan::MASK,   Plan::CUT,    Plan::LATE};
      plan = others[draws.below(9)];
    }

    // distance and bank
    int next_distance = 3 + 2 * static_cast<int>(draws.below(static_cast<uint32_t>((max_distance - 1) / 2)));
    if ((plan == Plan::MASK || plan == Plan::CUT) && next_distance == max_distance) next_distance -= 2;
    const int window = draws.range(SUSTAIN_WINDOW_MIN[next_distance], next_distance);
    cqm::Bank bank = h.default_bank(next_distance, window);
    mask_activation(h, bank, distance);
    for (int graph = 0; graph < 2; graph++) {
      for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = draws.below(4);
      for (int pos = 0; pos < h.patch.stab_max(); pos++) {
        bank.time_class[graph][pos] = draws.below(4);
        const bool present = h.patch.present(graph, next_distance, pos);
        bank.dead_stab[graph][pos] = present && draws.chance(0.03);
        bank.valid_act[graph][pos] = bank.valid_act[graph][pos] && !draws.chance(0.05);
        bank.valid_prep[graph][pos] = present && !draws.chance(0.05);
      }
    }
    for (int row = 0; row < next_distance; row++) {
      for (int col = 0; col < next_distance; col++) {
        const int index = h.patch.fixed_index(row, col);
        bank.dead_qubit[index] = draws.chance(0.02);
        bank.cut[0][index] = draws.chance(0.3);
        bank.cut[1][index] = draws.chance(0.3);
      }
    }

    // the fault of an invalid bank
    switch (plan) {
      case Plan::DISTANCE:
        bank.distance = draws.chance(0.5) ? 2 * draws.range(0, 8) : draws.range(max_distance + 1, 31);
        break;
      case Plan::WINDOW:
        bank.window = draws.chance(0.5) ? 0 : draws.range(max_distance + 1, 31);
        break;
      case Plan::SUSTAIN:
        bank.window = draws.range(1, SUSTAIN_WINDOW_MIN[next_distance] - 1);
        break;
      case Plan::MASK: {
        const int graph = static_cast<int>(draws.below(2));
        int pos = static_cast<int>(draws.below(static_cast<uint32_t>(h.patch.stab_max())));
        while (h.patch.present(graph, next_distance, pos)) pos = (pos + 1) % h.patch.stab_max();
        const int which = static_cast<int>(draws.below(3));
        if (which == 0) bank.dead_stab[graph][pos] = true;
        else if (which == 1) bank.valid_act[graph][pos] = true;
        else bank.valid_prep[graph][pos] = true;
        break;
      }
      case Plan::CUT:
        bank.cut[draws.below(2)][h.patch.fixed_index(next_distance, draws.range(0, max_distance - 1))] = true;
        break;
      default:
        break;
    }

    if (h.write_bank(bank) != 0) h.fail("shadow bank write met PSLVERR");
    const bool late = plan == Plan::LATE;
    const uint32_t switch_round = late ? round - 1 - draws.below(3) : round + static_cast<uint32_t>(draws.range(2, 20));
    if (h.write(CQ_REG_ACT_ROUND, switch_round)) h.fail("ACT_ROUND write met PSLVERR");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
    h.wait(8);

    arms++;
    const std::string what = "arm " + std::to_string(arms) + " (d = " +
                             std::to_string(bank.distance) + ", w = " + std::to_string(bank.window) + ")";
    switch (plan) {
      case Plan::DISTANCE: expect(CQ_REJECT_DISTANCE, what); continue;
      case Plan::WINDOW:   expect(CQ_REJECT_WINDOW, what);   continue;
      case Plan::SUSTAIN:  expect(CQ_REJECT_SUSTAIN, what);  continue;
      case Plan::MASK:     expect(CQ_REJECT_MASK, what);     continue;
      case Plan::CUT:      expect(CQ_REJECT_CUT, what);      continue;
      default:             break;
    }
    const uint32_t armed = arm_status();
    if (((armed & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT) != CQ_ARM_PENDING)
      h.fail(what + ": not PENDING, ARM_STATUS " + std::to_string(armed));

    if (late) {
      send(false);
      h.run_until([&h] { return h.source.idle(); }, 400000, "round after a late arm");
      h.wait(8);
      expect(CQ_REJECT_LATE, what + " named a round already accepted");
      continue;
    }
    if (plan == Plan::PENDING) {
      if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("second CTRL.ARM write met PSLVERR");
      h.wait(2);
      expect(CQ_REJECT_PENDING, what + " armed twice");
    }
    if (plan == Plan::DISARM) {
      if (h.write(CQ_REG_CTRL, CQ_CTRL_DISARM)) h.fail("CTRL.DISARM write met PSLVERR");
      h.wait(2);
      const uint32_t status = arm_status();
      if (((status & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT) != CQ_ARM_IDLE)
        h.fail(what + ": still armed after CTRL.DISARM, ARM_STATUS " + std::to_string(status));
      disarms++;
      while (static_cast<int32_t>(round - switch_round) <= 2) send(draws.chance(0.05));
      continue;
    }

    // A BUSY arm is written in the cycles after the activation, while the
    // epoch closure of the old bank is still undecoded. Its last round must
    // not be a final readout, whose closure could leave no record owed.
    const bool busy = plan == Plan::BUSY;
    while (round != switch_round) send(!(busy && round + 1 == switch_round) && draws.chance(0.05));
    noise.set_distance(next_distance);
    h.cuts = default_cuts(h.patch, next_distance);
    send(false);
    const int epoch_before = h.model.epoch();
    h.run_until([&] { return h.model.epoch() != epoch_before; }, 400000, "activation");
    if (busy) {
      if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
      h.wait(2);
      expect(CQ_REJECT_BUSY, what + " armed while the old bank owes records");
    }
    activations[next_distance]++;
    activated++;
    distance = next_distance;
    const int after = draws.range(1, 10);
    for (int i = 0; i < after; i++) send(draws.chance(0.05));
    if (activated % 20 == 0) {
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
      h.note(std::to_string(activated) + " activations, " + std::to_string(meter.distinct()) + " records, " +
             format("%.0f s", seconds));
      std::fflush(stdout);
    }
  }
  for (int i = 0; i < 20; i++) send(i == 19);
  h.drain(4000000);

  const uint32_t accepted = h.read(CQ_REG_CNT_ACCEPTED);
  const uint64_t lost = accepted > meter.distinct() ? accepted - meter.distinct() : 0;

  std::string by_distance;
  for (const auto& entry : activations)
    by_distance += (by_distance.empty() ? "" : ", ") + std::string("d = ") + std::to_string(entry.first) + " " +
                   std::to_string(entry.second);
  static const char* reason_names[9] = {"NONE", "DISTANCE", "WINDOW", "MASK",   "CUT",
                                        "PENDING", "LATE",  "BUSY",   "SUSTAIN"};
  std::string by_reason;
  for (const auto& entry : rejections)
    by_reason += (by_reason.empty() ? "" : ", ") + std::string(reason_names[entry.first]) + " " +
                 std::to_string(entry.second);
  std::printf("activations by distance: %s (%d in all)\n", by_distance.c_str(), activated);
  std::printf("rejections by reason: %s\n", by_reason.c_str());
  std::printf("disarms %d, final readouts %d, records %llu (%llu with HOLE), cycles with TREADY low %llu\n", disarms,
              finals, static_cast<unsigned long long>(meter.distinct()), static_cast<unsigned long long>(meter.holes()),
              static_cast<unsigned long long>(meter.low_cycles()));
  std::printf("records over the stall bound by window of their epoch: %s\n", meter.by_window().c_str());
  figure("lost, duplicated, misordered records",
         std::to_string(lost) + ", " + std::to_string(meter.duplicated()) + ", " + std::to_string(meter.misordered()),
         "0, 0, 0", lost + meter.duplicated() + meter.misordered() == 0);
  figure("output stall over one window",
         std::to_string(meter.over()) + " of " + std::to_string(meter.checked()) + " records, worst " + meter.worst(),
         "0", meter.over() == 0);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("reconfiguration run at d = 17: %.0f s\n", seconds);

  if (lost + meter.duplicated() + meter.misordered() != 0) h.fail("records lost, duplicated or misordered");
  if (rejections.size() != 8) h.fail("not every reason code was drawn, raise CQ_RECONFIG_D17_CHANGES");
  meter.require_bound("reconfiguration at d = 17");
}

// -----------------------------------------------------------------------------
// Sustained windows at the top level
// -----------------------------------------------------------------------------
// Rounds every 96 cycles with no jitter and no gaps, TREADY high, one bank of
// random weight classes armed for the first round. Drops are taken from the
// records, so that a run that falls behind is measured to its end.
struct SustainSetup {
  std::string name;
  int bank = 0;
  int distance = 0;
  int window = 0;
  bool random_time = true;
  uint64_t seed = 0;
  uint64_t rounds = 0;
};

// Hooks of the harness put back when a run ends or fails, because the run's
// own hooks refer to its locals
struct SavedHooks {
  Harness& h;
  std::function<void()> cycle;
  std::function<void(const Packet&)> last_beat;
  std::function<void(const SinkRecord&)> record;
  std::function<void(const Harness::PortLevels&)> levels;
  std::function<void(const Packet&)> packet_start;

  explicit SavedHooks(Harness& harness)
      : h(harness),
        cycle(harness.on_cycle),
        last_beat(harness.source.on_last_beat),
        record(harness.sink.on_record),
        levels(harness.on_levels),
        packet_start(harness.on_packet_start) {}
  ~SavedHooks() {
    h.on_cycle = cycle;
    h.source.on_last_beat = last_beat;
    h.sink.on_record = record;
    h.on_levels = levels;
    h.on_packet_start = packet_start;
    decode_events.harness = nullptr;
  }
};

int plusarg_number(Harness& h, const char* prefix, int low, int high, int fallback) {
  const std::string text = h.plusarg(prefix);
  if (text.empty()) return fallback;
  char* end = nullptr;
  const long value = std::strtol(text.c_str(), &end, 10);
  if (*end != '\0' || value < low || value > high)
    h.fail(std::string(prefix) + text + " is outside " + std::to_string(low) + " to " + std::to_string(high));
  return static_cast<int>(value);
}

// Random spatial classes, and random or zero time classes, drawn from the
// seed of the bank
cqm::Bank class_bank(const Harness& h, const SustainSetup& setup) {
  Random draws(setup.seed);
  cqm::Bank bank = h.default_bank(setup.distance, setup.window);
  for (int graph = 0; graph < 2; graph++) {
    for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = draws.below(4);
    for (int pos = 0; pos < h.patch.stab_max(); pos++)
      bank.time_class[graph][pos] = setup.random_time ? draws.below(4) : 0;
  }
  return bank;
}

// Reset, no jitter and no gaps, the bank armed for the first round, and the
// noise of the bank
Noise paced_start(Harness& h, const SustainSetup& setup, uint32_t first_round) {
  start(h);
  allow_drops(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  arm_bank(h, class_bank(h, setup), first_round);

  Noise noise(h.patch, setup.seed + 1000);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);
  noise.set_distance(setup.distance);
  h.cuts = default_cuts(h.patch, setup.distance);
  return noise;
}

void sustain_run(Harness& h, const SustainSetup& setup) {
  uint32_t round = 1;
  Noise noise = paced_start(h, setup, round);

  // backlog after every cycle, by quarter of the rounds accepted
  SavedHooks saved(h);
  decode_events = DecodeEvents();
  decode_events.harness = &h;
  const uint64_t rounds = setup.rounds;
  uint64_t accepted = 0;
  uint64_t retired = 0;
  uint64_t quarter_worst[4] = {0, 0, 0, 0};
  uint64_t input_stalls = 0;
  h.source.on_last_beat = [&, last_beat = saved.last_beat](const Packet& packet) {
    accepted++;
    last_beat(packet);
  };
  h.sink.on_record = [&, record = saved.record](const SinkRecord& sink_record) {
    retired++;
    record(sink_record);
  };
  h.on_cycle = [&, cycle = saved.cycle] {
    const uint64_t backlog = accepted > retired ? accepted - retired : 0;
    const uint64_t quarter = accepted == 0 ? 0 : std::min<uint64_t>(3, (accepted - 1) * 4 / rounds);
    quarter_worst[quarter] = std::max(quarter_worst[quarter], backlog);
    if (cycle) cycle();
  };
  h.on_levels = [&, levels = saved.levels](const Harness::PortLevels& port) {
    if (!port.reset && port.in_valid && !port.in_ready) input_stalls++;
    if (levels) levels(port);
  };
  StallMeter meter(h, 0.0);

  // first beat of round r in cycle begin + 96 * r
  const uint64_t begin = h.cycle();
  h.set_next_slot(begin + ROUND_CYCLES);
  const auto wall = std::chrono::steady_clock::now();
  for (uint64_t sent = 1; sent <= rounds; sent++) {
    h.send_noisy(noise, round++, sent % 1000 == 0 || sent == rounds);
    keep_fed(h);
    if (sent % 600 == 0) {
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
      h.note(std::to_string(sent) + " rounds sent, " + std::to_string(meter.holes()) + " dropped, " +
             std::to_string(meter.over()) + " records over the stall bound so far, " + format("%.0f s", seconds));
    }
  }
  h.drain(4000000);

  const uint32_t cnt_accepted = h.read(CQ_REG_CNT_ACCEPTED);
  const uint32_t dropped = h.read(CQ_REG_CNT_DROPPED);
  const uint32_t errors = h.read(CQ_REG_ERR_STATUS);
  const uint32_t worst_backlog = h.read(CQ_REG_WORST_BACKLOG);
  const uint32_t worst_latency = h.read(CQ_REG_WORST_LATENCY);
  const bool overrun = (errors & CQ_ERR_OVERRUN) != 0;
  const uint64_t lost = cnt_accepted > meter.distinct() ? cnt_accepted - meter.distinct() : 0;
  const uint64_t largest = *std::max_element(quarter_worst, quarter_worst + 4);

  // window dispatches, the earlier graph of each decode
  const size_t decodes = std::min(decode_events.dispatched[0].size(), decode_events.dispatched[1].size());
  uint64_t gap_sum = 0;
  uint64_t gap_max = 0;
  for (size_t k = 1; k < decodes; k++) {
    const uint64_t previous = std::min(decode_events.dispatched[0][k - 1], decode_events.dispatched[1][k - 1]);
    const uint64_t current = std::min(decode_events.dispatched[0][k], decode_events.dispatched[1][k]);
    gap_sum += current - previous;
    gap_max = std::max(gap_max, current - previous);
  }
  const double gap_mean = decodes > 1 ? static_cast<double>(gap_sum) / static_cast<double>(decodes - 1) : 0.0;

  std::printf("%s bank %d: d = %d, w = %d, random spatial%s classes, bank seed %llu\n", setup.name.c_str(),
              setup.bank, setup.distance, setup.window, setup.random_time ? " and time" : " and zero time",
              static_cast<unsigned long long>(setup.seed));
  std::printf("rounds %llu, records %llu (%llu bit-exact with the model), dropped rounds %llu, OVERRUN %d, "
              "input stall cycles %llu\n",
              static_cast<unsigned long long>(rounds), static_cast<unsigned long long>(meter.distinct()),
              static_cast<unsigned long long>(h.scoreboard.compared()),
              static_cast<unsigned long long>(meter.holes()), overrun ? 1 : 0,
              static_cast<unsigned long long>(input_stalls));
  std::printf("backlog: largest %llu rounds, by quarter %llu %llu %llu %llu, WORST_BACKLOG %u, WORST_LATENCY %u "
              "cycles\n",
              static_cast<unsigned long long>(largest), static_cast<unsigned long long>(quarter_worst[0]),
              static_cast<unsigned long long>(quarter_worst[1]), static_cast<unsigned long long>(quarter_worst[2]),
              static_cast<unsigned long long>(quarter_worst[3]), worst_backlog, worst_latency);
  // per graph, first grow beat to peel done, and the wait before the next
  // decode, from the probe of the measurement builds
  for (int graph = 0; graph < 2 && decodes > 0; graph++) {
    const std::vector<uint64_t>& starts = decode_events.dispatched[graph];
    const std::vector<uint64_t>& ends = decode_events.peeled[graph];
    const size_t count = std::min(starts.size(), ends.size());
    uint64_t busy = 0;
    uint64_t idle = 0;
    for (size_t k = 0; k < count; k++) {
      busy += ends[k] - starts[k];
      if (k + 1 < starts.size()) idle += starts[k + 1] - ends[k];
    }
    const double decodes_done = count > 0 ? static_cast<double>(count) : 1.0;
    std::printf("graph %s: %zu decodes, mean decode %.1f cycles, mean wait before the next %.1f cycles\n",
                graph == 0 ? "X" : "Z", count, static_cast<double>(busy) / decodes_done,
                static_cast<double>(idle) / decodes_done);
  }
  if (decodes > 0)
    std::printf("window dispatch: %zu decodes, mean %.1f, longest %llu cycles between consecutive ones\n", decodes,
                gap_mean, static_cast<unsigned long long>(gap_max));
  for (const StallCase& item : meter.first_over())
    std::printf("over the stall bound: round %u, %llu cycles against %llu\n", item.round,
                static_cast<unsigned long long>(item.stall), static_cast<unsigned long long>(item.bound));
  figure("dropped rounds", std::to_string(meter.holes()) + " of " + std::to_string(rounds), "0", meter.holes() == 0);
  figure("output stall over one window",
         std::to_string(meter.over()) + " of " + std::to_string(meter.checked()) + " records, worst " + meter.worst(),
         "0", meter.over() == 0);
  figure("lost, duplicated, misordered records",
         std::to_string(lost) + ", " + std::to_string(meter.duplicated()) + ", " + std::to_string(meter.misordered()),
         "0, 0, 0", lost + meter.duplicated() + meter.misordered() == 0);

  const bool passed = meter.holes() == 0 && !overrun && meter.over() == 0 && meter.unmatched() == 0 &&
                      meter.checked() > 0 && lost + meter.duplicated() + meter.misordered() == 0 &&
                      h.scoreboard.compared() == meter.records();
  std::printf("sustain result: run=%s bank=%d d=%d w=%d rounds=%llu records=%llu exact=%llu dropped=%llu overrun=%d "
              "over=%llu checked=%llu stall=%llu bound=%llu backlog=%llu q1=%llu q2=%llu q3=%llu q4=%llu "
              "worst_backlog=%u worst_latency=%u dispatch_mean=%.1f dispatch_max=%llu input_stalls=%llu pass=%d\n",
              setup.name.c_str(), setup.bank, setup.distance, setup.window, static_cast<unsigned long long>(rounds),
              static_cast<unsigned long long>(meter.distinct()),
              static_cast<unsigned long long>(h.scoreboard.compared()),
              static_cast<unsigned long long>(meter.holes()), overrun ? 1 : 0,
              static_cast<unsigned long long>(meter.over()), static_cast<unsigned long long>(meter.checked()),
              static_cast<unsigned long long>(meter.worst_stall()), static_cast<unsigned long long>(meter.worst_bound()),
              static_cast<unsigned long long>(largest), static_cast<unsigned long long>(quarter_worst[0]),
              static_cast<unsigned long long>(quarter_worst[1]), static_cast<unsigned long long>(quarter_worst[2]),
              static_cast<unsigned long long>(quarter_worst[3]), worst_backlog, worst_latency, gap_mean,
              static_cast<unsigned long long>(gap_max), static_cast<unsigned long long>(input_stalls), passed ? 1 : 0);
  std::fflush(stdout);

  if (dropped != meter.holes()) h.fail("CNT_DROPPED differs from the records with HOLE");
  if (overrun != (dropped != 0)) h.fail("OVERRUN does not match the dropped rounds");
  if (!passed) h.fail(setup.name + " bank " + std::to_string(setup.bank) + " did not sustain one round per 96 cycles");
}

// +bank_seed=N draws the classes and noise from a seed outside the listed
// banks, as when new banks are sought
uint64_t bank_seed(Harness& h, uint64_t fallback) {
  return static_cast<uint64_t>(plusarg_number(h, "+bank_seed=", 1, 0x7FFFFFFF, static_cast<int>(fallback)));
}

// Banks of a configuration chosen with +bank=N, four unless given, and the
// run length from the environment
SustainSetup sustain_setup(Harness& h, const char* name, int distance, bool random_time, uint64_t seed_base,
                           int banks = 4, const char* length = "CQ_SUSTAIN_ROUNDS", uint64_t rounds = 2400) {
  SustainSetup setup;
  setup.name = name;
  setup.bank = plusarg_number(h, "+bank=", 0, banks - 1, 0);
  setup.distance = distance;
  setup.window = distance;
  setup.random_time = random_time;
  setup.seed = bank_seed(h, seed_base + static_cast<uint64_t>(setup.bank));
  setup.rounds = setting(length, rounds);
  return setup;
}

void sustain_classes_d17(Harness& h) { sustain_run(h, sustain_setup(h, "sustain_classes_d17", 17, true, 4401)); }
void sustain_classes_d15(Harness& h) { sustain_run(h, sustain_setup(h, "sustain_classes_d15", 15, true, 4501)); }
void sustain_spatial_d15(Harness& h) { sustain_run(h, sustain_setup(h, "sustain_spatial_d15", 15, false, 4601)); }

// Bank 0 of the reduced build came from a search for a bank over the stall
// bound at d = w = 5, and the three seeds after it were kept beside it
constexpr uint64_t SUSTAIN_D5_SEED = 5403;

// Long runs, six banks at d = 17 and four at d = 15 with time class 0
void sustain_long_d17(Harness& h) {
  sustain_run(h, sustain_setup(h, "sustain_long_d17", 17, true, 5101, 6, "CQ_SUSTAIN_LONG_ROUNDS", 10000));
}
void sustain_long_spatial_d15(Harness& h) {
  sustain_run(h, sustain_setup(h, "sustain_long_spatial_d15", 15, false, 5201, 4, "CQ_SUSTAIN_LONG_ROUNDS", 10000));
}

// Every odd distance at w = d, chosen with +distance=D and +bank=N. A window
// below SUSTAIN_WINDOW_MIN is rejected by validation and cannot be armed.
void sustain_sweep(Harness& h) {
  const int distance = plusarg_number(h, "+distance=", 3, h.patch.max_distance(), h.patch.max_distance());
  if (distance % 2 == 0) h.fail("+distance=" + std::to_string(distance) + " is even");
  SustainSetup setup = sustain_setup(h, "sustain_sweep", distance, true, 4700 + 10 * static_cast<uint64_t>(distance));
  setup.rounds = setting("CQ_SUSTAIN_SWEEP_ROUNDS", 2000);
  sustain_run(h, setup);
}

// -----------------------------------------------------------------------------
// Overrun recovery
// -----------------------------------------------------------------------------
// Pool of the interface parameters, the depth checked against PARAM. After a
// dropped round, ingress stores again only once POOL_RESUME slots are free.
constexpr uint64_t POOL_DEPTH = 64;
constexpr uint64_t POOL_RESUME = POOL_DEPTH / 2;

// TREADY is held low for four pool depths of rounds. The hold outlasts the
// pool, the ring of 4 * MAX_DISTANCE slices and both record buffers, so the
// pool overruns, and it ends long before the pieces of the dropped run fill
// the words of the descriptor queue and the input has to wait.
constexpr uint32_t LEAD_ROUNDS = 400;
constexpr uint32_t HOLD_ROUNDS = 4 * POOL_DEPTH;
constexpr uint64_t RELEASE_ROUNDS_MIN = 6000;

// The bank drops no round in 10,000 rounds with TREADY high throughout, as
// recovery_steady_d17 shows, so a drop after the hold comes from the overrun
constexpr uint64_t RECOVERY_SEED = 5301;

// Full size with random spatial and time classes, rounds 0 to N - 1 one per
// 96 cycles and a final readout at the last. With a hold, TREADY is low from
// the first beat of round LEAD_ROUNDS for hold_rounds rounds, and OVERRUN is
// cleared when it rises. OVERRUN is cleared again at the first round of the
// last third, in which nothing may be dropped.
void recovery_run(Harness& h, const char* name, uint32_t hold_rounds) {
  SustainSetup setup;
  setup.name = name;
  setup.distance = h.patch.max_distance();
  setup.window = setup.distance;
  setup.random_time = true;
  setup.seed = bank_seed(h, RECOVERY_SEED);
  setup.rounds = setting("CQ_RECOVERY_ROUNDS", 10000);
  const uint64_t rounds = setup.rounds;
  if (rounds < LEAD_ROUNDS + HOLD_ROUNDS + RELEASE_ROUNDS_MIN)
    h.fail("CQ_RECOVERY_ROUNDS of " + std::to_string(rounds) + " leaves fewer than " +
           std::to_string(RELEASE_ROUNDS_MIN) + " rounds after the hold");

  Noise noise = paced_start(h, setup, 0);
  const uint32_t param = h.read(CQ_REG_PARAM);
  const uint64_t pool = (param & CQ_PARAM_POOL_DEPTH_MASK) >> CQ_PARAM_POOL_DEPTH_SHIFT;
  if (pool != POOL_DEPTH)
    h.fail("PARAM gives a pool of " + std::to_string(pool) + " rounds, expected " + std::to_string(POOL_DEPTH));

  // phases by round number
  const bool held = hold_rounds > 0;
  const uint32_t hold_first = LEAD_ROUNDS;
  const uint32_t release_first = LEAD_ROUNDS + hold_rounds;
  const uint32_t quiet_first = static_cast<uint32_t>(2 * rounds / 3);
  const uint64_t quiet_rounds = rounds - quiet_first;
  auto phase = [&](uint32_t number) {
    if (number >= quiet_first) return 3;
    if (number >= release_first) return 2;
    return number >= hold_first ? 1 : 0;
  };

  // A record within its stall bound leaves fewer than 4w rounds behind it,
  // the 2w of its window and the 2w of the bound
  const uint64_t window_rounds = 2 * static_cast<uint64_t>(setup.window);
  const uint64_t backlog_limit = 4 * static_cast<uint64_t>(setup.window);

  // backlog at every first beat, and the dropped rounds by phase
  SavedHooks saved(h);
  uint64_t accepted = 0;
  uint64_t retired = 0;
  uint32_t started = 0;
  uint64_t input_stalls = 0;
  uint64_t largest = 0;
  uint64_t end_backlog = 0;
  uint64_t dropped_by_phase[4] = {0, 0, 0, 0};
  uint64_t drop_runs = 0;
  uint32_t last_hole = 0;
  h.source.on_last_beat = [&, last_beat = saved.last_beat](const Packet& packet) {
    accepted++;
    last_beat(packet);
  };

  // Pool slots are held only by stored rounds that still owe their records,
  // so their count bounds the pool from above. The first dropped round of a
  // run met a full pool and has at least POOL_DEPTH of them ahead. A round
  // dropped while ingress sheds met fewer than POOL_RESUME free slots, so it
  // has more than POOL_DEPTH - POOL_RESUME ahead, and the full pool no longer
  // holds for it. Records leave in round order, so the count is taken when
  // the record of the dropped round leaves.
  std::vector<uint32_t> oldest_owing(rounds, 0);
  std::vector<uint64_t> stored_before(rounds + 1, 0);
  std::vector<bool> dropped(rounds, false);
  uint32_t next_record = 0;
  uint64_t short_of_full = 0;
  uint64_t short_of_resume = 0;
  uint64_t fewest_full = UINT64_MAX;
  uint64_t fewest_shedding = UINT64_MAX;
  h.sink.on_record = [&, forward = saved.record](const SinkRecord& sink_record) {
    retired++;
    const uint32_t number = record_round(sink_record);
    const bool hole = record_status(sink_record) & CQ_STATUS_HOLE;
    if (hole) {
      dropped_by_phase[phase(number)]++;
      last_hole = std::max(last_hole, number);
      if (number > started) h.fail("record of dropped round " + std::to_string(number) + " before its first beat");
    }
    if (number == next_record && number < rounds) {
      dropped[number] = hole;
      stored_before[number + 1] = stored_before[number] + (hole ? 0 : 1);
      next_record = number + 1;
      if (hole) {
        const uint64_t ahead = stored_before[number] - stored_before[oldest_owing[number]];
        const bool shedding = number > 0 && dropped[number - 1];
        if (shedding) {
          fewest_shedding = std::min(fewest_shedding, ahead);
          if (ahead <= POOL_DEPTH - POOL_RESUME) short_of_resume++;
        } else {
          drop_runs++;
          fewest_full = std::min(fewest_full, ahead);
          if (ahead < POOL_DEPTH) short_of_full++;
        }
      }
    }
    forward(sink_record);
  };
  h.on_cycle = [&, cycle = saved.cycle] {
    const uint64_t backlog = accepted > retired ? accepted - retired : 0;
    largest = std::max(largest, backlog);
    if (accepted + window_rounds > rounds) end_backlog = std::max(end_backlog, backlog);
    if (cycle) cycle();
  };
  h.on_levels = [&, levels = saved.levels](const Harness::PortLevels& port) {
    if (!port.reset && port.in_valid && !port.in_ready) input_stalls++;
    if (levels) levels(port);
  };
  StallMeter meter(h, 0.0);

  h.on_packet_start = [&](const Packet& packet) {
    if (packet.round < rounds) oldest_owing[packet.round] = next_record;
    started = packet.round;
    if (held && packet.round == hold_first) meter.set_low_chance(1.0);
    if (held && packet.round == release_first) meter.set_low_chance(0.0);
  };
  auto reach = [&](uint32_t number) {
    h.run_until([&] { return started >= number; }, 400000, "first beat of round " + std::to_string(number));
  };

  // first beat of round r in cycle begin + 96 * r
  const uint64_t begin = h.cycle();
  h.set_next_slot(begin);
  const auto wall = std::chrono::steady_clock::now();
  uint32_t errors_released = 0;
  uint32_t dropped_released = 0;
  uint32_t errors_cleared = 0;
  for (uint32_t number = 0; number < rounds; number++) {
    h.send_noisy(noise, number, number + 1 == rounds);

    // OVERRUN set by the hold, then cleared
    if (held && number == release_first) {
      reach(release_first);
      dropped_released = h.read(CQ_REG_CNT_DROPPED);
      errors_released = h.read(CQ_REG_ERR_STATUS);
      if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_OVERRUN)) h.fail("ERR_STATUS write met PSLVERR");
      h.note("TREADY high from round " + std::to_string(release_first) + ", CNT_DROPPED " +
             std::to_string(dropped_released) + ", OVERRUN " + std::to_string(errors_released & CQ_ERR_OVERRUN) +
             ", cleared");
    }

    // cleared again, and it must stay clear
    if (number == quiet_first) {
      reach(quiet_first);
      if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_OVERRUN)) h.fail("ERR_STATUS write met PSLVERR");
      h.wait(8);
      errors_cleared = h.read(CQ_REG_ERR_STATUS);
      h.note("OVERRUN cleared at round " + std::to_string(quiet_first) + ", reads " +
             std::to_string(errors_cleared & CQ_ERR_OVERRUN) + " after the clear");
    }

    keep_fed(h);
    if ((number + 1) % 600 == 0) {
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
      h.note(std::to_string(number + 1) + " rounds sent, " + std::to_string(meter.holes()) + " dropped, backlog " +
             std::to_string(accepted - retired) + ", " + format("%.0f s", seconds));
    }
  }
  h.drain(4000000);

  const uint32_t cnt_accepted = h.read(CQ_REG_CNT_ACCEPTED);
  const uint32_t dropped_count = h.read(CQ_REG_CNT_DROPPED);
  const uint32_t errors = h.read(CQ_REG_ERR_STATUS);
  const uint32_t worst_backlog = h.read(CQ_REG_WORST_BACKLOG);
  const uint64_t lost = cnt_accepted > meter.distinct() ? cnt_accepted - meter.distinct() : 0;
  const uint64_t spans = h.scoreboard.status_seen(cqm::STATUS_SPAN);
  const bool overrun_released = errors_released & CQ_ERR_OVERRUN;
  const bool overrun_cleared = errors_cleared & CQ_ERR_OVERRUN;
  const bool overrun_end = errors & CQ_ERR_OVERRUN;
  const uint64_t held_drops = dropped_by_phase[1] + dropped_by_phase[2] + dropped_by_phase[3];

  std::vector<std::string> faults;
  if (held && (held_drops == 0 || dropped_released == 0 || !overrun_released))
    faults.push_back("the hold did not overrun the pool, case not reached");
  if (!held && meter.holes() != 0)
    faults.push_back(std::to_string(meter.holes()) + " rounds dropped with TREADY high throughout");
  if (dropped_by_phase[3] != 0)
    faults.push_back(std::to_string(dropped_by_phase[3]) + " rounds dropped in the last " +
                     std::to_string(quiet_rounds));
  if (overrun_cleared || overrun_end)
    faults.push_back("OVERRUN set again after its clear at round " + std::to_string(quiet_first));
  if (held && end_backlog >= backlog_limit)
    faults.push_back("backlog of " + std::to_string(end_backlog) + " rounds in the last " +
                     std::to_string(window_rounds) + " rounds, limit below " + std::to_string(backlog_limit));
  if (dropped_count != meter.holes()) faults.push_back("CNT_DROPPED differs from the records with HOLE");
  if (short_of_full != 0)
    faults.push_back(std::to_string(short_of_full) + " rounds dropped after a stored round with fewer than " +
                     std::to_string(POOL_DEPTH) + " stored rounds owing records at their first beat");
  if (short_of_resume != 0)
    faults.push_back(std::to_string(short_of_resume) + " rounds dropped after a dropped round with at most " +
                     std::to_string(POOL_DEPTH - POOL_RESUME) + " stored rounds owing records at their first beat");
  if (meter.holes() != 0 && spans == 0) faults.push_back("no stored round after a drop carries SPAN");
  if (lost + meter.duplicated() + meter.misordered() != 0 || meter.unmatched() != 0 || next_record != rounds)
    faults.push_back("records lost, duplicated, misordered or unmatched");
  if (h.scoreboard.compared() != meter.records() || meter.records() != rounds)
    faults.push_back("not every record was compared with the model");

  const auto shown = [](uint64_t value) { return static_cast<unsigned long long>(value == UINT64_MAX ? 0 : value); };
  std::printf("%s: d = %d, w = %d, random spatial and time classes, bank seed %llu\n", setup.name.c_str(),
              setup.distance, setup.window, static_cast<unsigned long long>(setup.seed));
  if (held)
    std::printf("rounds 0 to %llu, TREADY low for rounds %u to %u, records %llu (%llu bit-exact with the model), "
                "input stall cycles %llu\n",
                static_cast<unsigned long long>(rounds - 1), hold_first, release_first - 1,
                static_cast<unsigned long long>(meter.distinct()),
                static_cast<unsigned long long>(h.scoreboard.compared()),
                static_cast<unsigned long long>(input_stalls));
  else
    std::printf("rounds 0 to %llu, TREADY high throughout, records %llu (%llu bit-exact with the model), "
                "input stall cycles %llu\n",
                static_cast<unsigned long long>(rounds - 1), static_cast<unsigned long long>(meter.distinct()),
                static_cast<unsigned long long>(h.scoreboard.compared()),
                static_cast<unsigned long long>(input_stalls));
  std::printf("dropped rounds: %llu before the hold, %llu in it, %llu after it, %llu in the last %llu from round "
              "%u; %llu runs, last dropped round %u, records with SPAN %llu\n",
              static_cast<unsigned long long>(dropped_by_phase[0]), static_cast<unsigned long long>(dropped_by_phase[1]),
              static_cast<unsigned long long>(dropped_by_phase[2] + dropped_by_phase[3]),
              static_cast<unsigned long long>(dropped_by_phase[3]), static_cast<unsigned long long>(quiet_rounds),
              quiet_first, static_cast<unsigned long long>(drop_runs), last_hole,
              static_cast<unsigned long long>(spans));
  std::printf("fewest stored rounds owing records at a dropped first beat: %llu after a stored round (at least %llu), "
              "%llu after a dropped round (more than %llu)\n",
              shown(fewest_full), static_cast<unsigned long long>(POOL_DEPTH), shown(fewest_shedding),
              static_cast<unsigned long long>(POOL_DEPTH - POOL_RESUME));
  std::printf("OVERRUN: %d when TREADY rose, %d after the clear at round %u, %d at the end\n", overrun_released ? 1 : 0,
              overrun_cleared ? 1 : 0, quiet_first, overrun_end ? 1 : 0);
  std::printf("backlog: largest %llu rounds, %llu in the last %llu rounds, WORST_BACKLOG %u\n",
              static_cast<unsigned long long>(largest), static_cast<unsigned long long>(end_backlog),
              static_cast<unsigned long long>(window_rounds), worst_backlog);
  std::printf("stall with the hold cycles left out, not judged: %llu of %llu records over the bound, worst %s\n",
              static_cast<unsigned long long>(meter.over()), static_cast<unsigned long long>(meter.checked()),
              meter.worst().c_str());
  if (!held)
    figure("dropped rounds", std::to_string(meter.holes()) + " of " + std::to_string(rounds), "0", meter.holes() == 0);
  figure("dropped rounds in the last " + std::to_string(quiet_rounds), std::to_string(dropped_by_phase[3]), "0",
         dropped_by_phase[3] == 0);
  if (held)
    figure("backlog in the last " + std::to_string(window_rounds) + " rounds", std::to_string(end_backlog) + " rounds",
           "below " + std::to_string(backlog_limit), end_backlog < backlog_limit);

  const bool passed = faults.empty();
  std::printf("recovery result: run=%s seed=%llu d=%d w=%d rounds=%llu records=%llu exact=%llu dropped=%llu "
              "lead=%llu hold=%llu after=%llu quiet=%llu quiet_from=%u last_drop=%u runs=%llu fewest_full=%llu "
              "fewest_shedding=%llu span=%llu overrun_released=%d overrun_cleared=%d overrun_end=%d backlog=%llu "
              "end_backlog=%llu limit=%llu worst_backlog=%u over=%llu checked=%llu input_stalls=%llu pass=%d\n",
              setup.name.c_str(), static_cast<unsigned long long>(setup.seed), setup.distance, setup.window,
              static_cast<unsigned long long>(rounds), static_cast<unsigned long long>(meter.distinct()),
              static_cast<unsigned long long>(h.scoreboard.compared()),
              static_cast<unsigned long long>(meter.holes()), static_cast<unsigned long long>(dropped_by_phase[0]),
              static_cast<unsigned long long>(dropped_by_phase[1]),
              static_cast<unsigned long long>(dropped_by_phase[2]),
              static_cast<unsigned long long>(dropped_by_phase[3]), quiet_first, last_hole,
              static_cast<unsigned long long>(drop_runs), shown(fewest_full), shown(fewest_shedding),
              static_cast<unsigned long long>(spans), overrun_released ? 1 : 0, overrun_cleared ? 1 : 0,
              overrun_end ? 1 : 0, static_cast<unsigned long long>(largest),
              static_cast<unsigned long long>(end_backlog), static_cast<unsigned long long>(backlog_limit),
              worst_backlog, static_cast<unsigned long long>(meter.over()),
              static_cast<unsigned long long>(meter.checked()), static_cast<unsigned long long>(input_stalls),
              passed ? 1 : 0);
  std::fflush(stdout);

  if (!passed) {
    std::string text;
    for (const std::string& fault : faults) text += (text.empty() ? "" : "; ") + fault;
    h.fail(setup.name + ": " + text);
  }
}

void overrun_recovery_d17(Harness& h) { recovery_run(h, "overrun_recovery_d17", HOLD_ROUNDS); }
void recovery_steady_d17(Harness& h) { recovery_run(h, "recovery_steady_d17", 0); }

}  // namespace

// Reduced build at d = w = 5, four banks. Bank 0 is also a test of the
// regression.
void sustain_classes_d5(Harness& h) {
  sustain_run(h, sustain_setup(h, "sustain_classes_d5", 5, true, SUSTAIN_D5_SEED, 4, "CQ_SUSTAIN_D5_ROUNDS", 1000));
}

const std::vector<TestCase>& measurement_list() {
  static const std::vector<TestCase> runs = {
      {"throughput_d17",    17, 200, 4000000000ULL, throughput_d17},
      {"latency_d17_part1", 17, 201, 4000000000ULL, latency_d17_part1},
      {"latency_d17_part2", 17, 207, 4000000000ULL, latency_d17_part2},
      {"accuracy_model",    17, 202, 1000,          accuracy_model},
      {"accuracy_d9",       17, 203, 2000000,       accuracy_d9},
      {"accuracy_d13",      17, 204, 2000000,       accuracy_d13},
      {"accuracy_d17",      17, 209, 4000000,       accuracy_d17},
      {"window_sweep_d5",   5,  205, 20000000,      window_sweep_d5},
      {"reconfig_d5",       5,  206, 40000000,      reconfig_d5},
      {"reconfig_d17",      17, 208, 4000000000ULL, reconfig_d17},
      {"sustain_classes_d17", 17, 210, 4000000000ULL, sustain_classes_d17},
      {"sustain_classes_d15", 17, 211, 4000000000ULL, sustain_classes_d15},
      {"sustain_spatial_d15", 17, 212, 4000000000ULL, sustain_spatial_d15},
      {"sustain_sweep",       17, 213, 4000000000ULL, sustain_sweep},
      {"sustain_long_d17",         17, 214, 4000000000ULL, sustain_long_d17},
      {"sustain_long_spatial_d15", 17, 215, 4000000000ULL, sustain_long_spatial_d15},
      {"overrun_recovery_d17",     17, 216, 4000000000ULL, overrun_recovery_d17},
      {"recovery_steady_d17",      17, 217, 4000000000ULL, recovery_steady_d17},
  };
  return runs;
}

}  // namespace tb

// Called by cq_latency_probe in the clock edge of the cycle being sampled
extern "C" void cq_latency_event(int kind, int graph) {
  tb::DecodeEvents& events = tb::decode_events;
  if (!events.harness || graph < 0 || graph > 1) return;
  const uint64_t cycle = events.harness->cycle();
  if (kind == 0) events.dispatched[graph].push_back(cycle);
  else if (kind == 1) events.grown[graph].push_back(cycle);
  else if (kind == 2) events.peeled[graph].push_back(cycle);
  else if (kind == 3) events.peel_started[graph].push_back(cycle);
  else events.finalized[graph].push_back(cycle);
}
