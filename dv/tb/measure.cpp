// =============================================================================
// measure.cpp  Throughput, latency, accuracy and reconfiguration runs
// =============================================================================

#include "measure.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cq_regs.h"
#include "harness.h"

namespace tb {
namespace {

constexpr int ROUND_CYCLES = 96;
constexpr double OPERATING_RATE = 0.003;

// Bound on memory initialization after reset at full size
constexpr uint64_t INIT_CYCLES = 8000;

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

// Poisson mean at which count or fewer events have the given probability
double poisson_mean(uint64_t count, double probability) {
  auto at_most = [count](double mean) {
    const double largest =
        -mean + static_cast<double>(count) * std::log(mean) - std::lgamma(static_cast<double>(count) + 1);
    double sum = 0.0;
    for (uint64_t i = 0; i <= count; i++) {
      const double term = -mean + static_cast<double>(i) * std::log(mean) - std::lgamma(static_cast<double>(i) + 1);
      sum += std::exp(term - largest);
    }
    return std::exp(largest) * sum;
  };
  double low = 1e-9;
  double high = static_cast<double>(count) + 10.0 + 10.0 * std::sqrt(static_cast<double>(count) + 1.0);
  for (int step = 0; step < 100; step++) {
    const double middle = 0.5 * (low + high);
    if (at_most(middle) > probability) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high);
}

// One-sided 95% bounds on a Poisson mean after count events
double poisson_upper(uint64_t count) { return poisson_mean(count, 0.05); }
double poisson_lower(uint64_t count) { return count == 0 ? 0.0 : poisson_mean(count - 1, 0.95); }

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
void latency_d17(Harness& h, int part) {
  start(h);
  Noise noise(h.patch, 4172 + static_cast<uint64_t>(part));
  noise.set_rates(0.001, 0.001);
  noise.set_junk(true);

  std::map<uint32_t, uint64_t> accepted;
  std::map<uint32_t, std::pair<uint64_t, bool>> waiting;
  std::vector<uint64_t> samples;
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
    waiting[commit_round] = {found->second, decode.geometry.closure};
    accepted.erase(accepted.begin(), accepted.lower_bound(decode.rounds.front()));
  };
  const auto record = h.sink.on_record;
  h.sink.on_record = [&, record](const SinkRecord& sink_record) {
    auto found = waiting.find(record_round(sink_record));
    if (found != waiting.end()) {
      (found->second.second ? closure_samples : samples).push_back(sink_record.last_cycle - found->second.first);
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

  if (const char* path = std::getenv("CQ_LATENCY_SAMPLES")) {
    FILE* file = std::fopen(path, "w");
    if (!file) h.fail(std::string("cannot write ") + path);
    for (uint64_t sample : samples) std::fprintf(file, "%llu\n", static_cast<unsigned long long>(sample));
    std::fclose(file);
  }

  std::vector<uint64_t> sorted = samples;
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
}

void latency_d17_part1(Harness& h) { latency_d17(h, 1); }
void latency_d17_part2(Harness& h) { latency_d17(h, 2); }

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
struct Rate {
  int distance = 0;
  uint64_t rounds = 0;
  uint64_t failures = 0;

  double value() const { return static_cast<double>(failures) / static_cast<double>(rounds); }
  double upper() const { return poisson_upper(failures) / static_cast<double>(rounds); }
  double lower() const { return poisson_lower(failures) / static_cast<double>(rounds); }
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
  rate.rounds = total;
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
  if (static_cast<uint64_t>(judge.finals()) != total / patch_rounds) h.fail("not every readout was judged");
  return rate;
}

void accuracy_model(Harness& h) {
  const int distances[3] = {5, 9, 13};
  const uint64_t rounds[3] = {setting("CQ_ACCURACY_ROUNDS_D5", 300000), setting("CQ_ACCURACY_ROUNDS_D9", 3000000),
                              setting("CQ_ACCURACY_ROUNDS_D13", 4000000)};
  Rate rates[3];
  for (int i = 0; i < 3; i++) {
    const auto begin = std::chrono::steady_clock::now();
    rates[i] = model_rate(h, distances[i], rounds[i], 900 + static_cast<uint64_t>(distances[i]));
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::printf("failure rate d = %d: %.3g per round, %llu failures in %llu rounds, 95%% bounds %.3g to %.3g (%.0f s)\n",
                distances[i], rates[i].value(), static_cast<unsigned long long>(rates[i].failures),
                static_cast<unsigned long long>(rates[i].rounds), rates[i].lower(), rates[i].upper(), seconds);
    std::fflush(stdout);
  }

  // A fall is shown when the upper bound of the larger patch lies below the
  // lower bound of the smaller one, and a rise the other way round
  std::string verdict;
  bool shown = true;
  bool risen = false;
  for (int i = 0; i + 1 < 3; i++) {
    std::string step = std::to_string(distances[i]) + " to " + std::to_string(distances[i + 1]) + " ";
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
void rtl_accuracy(Harness& h, int distance) {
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
  const uint64_t rounds = setting("CQ_RTL_ACCURACY_ROUNDS", 60 * static_cast<uint64_t>(distance));
  const uint64_t patch_rounds = 4 * static_cast<uint64_t>(distance);
  for (uint64_t sent = 1; sent <= rounds || (sent - 1) % patch_rounds != 0; sent++) {
    h.send_noisy(noise, round++, sent % patch_rounds == 0);
    keep_fed(h);
  }
  h.drain(400000);
  std::printf("rtl run d = %d: %llu records bit-exact with the model, %llu rounds dropped, %d logical failures "
              "over %d readouts\n",
              distance, static_cast<unsigned long long>(h.scoreboard.compared()),
              static_cast<unsigned long long>(h.scoreboard.holes()), h.judge.failures(0) + h.judge.failures(1),
              h.judge.finals());
}

void accuracy_d9(Harness& h) { rtl_accuracy(h, 9); }
void accuracy_d13(Harness& h) { rtl_accuracy(h, 13); }

// -----------------------------------------------------------------------------
// Reconfiguration
// -----------------------------------------------------------------------------
// Steady streams at every window of distances 3 and 5, TREADY high, first
// with every weight class 0 and then with random classes as the
// reconfiguration run draws them, to find the windows that keep up
void window_sweep_d5(Harness& h) {
  allow_drops(h);
  const int rounds = static_cast<int>(setting("CQ_SWEEP_ROUNDS", 1000));
  for (bool random_classes : {false, true}) {
    for (int distance : {3, 5}) {
      for (int window = 1; window <= distance; window++) {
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

// Random banks armed under traffic with random TREADY. Every record is held
// to the output stall bound: from the cycle its window became decodable to its
// last beat, less the cycles with TREADY low, against 2w rounds of its epoch,
// or of the closed epoch when that is longer for the first window after a
// closure.
void reconfig_d5(Harness& h) {
  start(h);
  h.check_syndrome = false;
  Noise noise(h.patch, 4300);
  noise.set_rates(OPERATING_RATE, OPERATING_RATE);
  noise.set_junk(true);

  uint64_t low_cycles = 0;
  h.on_cycle = [&] {
    const bool low = h.random.chance(0.2);
    h.sink.set_hold(low);
    if (low) low_cycles++;
  };

  struct Window {
    uint64_t decodable = 0;
    uint64_t low_cycles = 0;
    uint64_t bound = 0;
    int window = 0;
  };
  std::map<uint32_t, Window> waiting;
  int closed_window = 0;
  const auto decoded = h.model.on_decode;
  h.model.on_decode = [&, decoded](const cqm::Model::Decode& decode) {
    decoded(decode);
    if (decode.graph != GRAPH_X) return;
    const int window = std::max(decode.bank.window, closed_window);
    closed_window = decode.geometry.closure ? decode.bank.window : 0;
    for (int t = 0; t < decode.geometry.commit_layers; t++) {
      waiting[decode.rounds[static_cast<size_t>(t)]] =
          Window{h.cycle(), low_cycles, static_cast<uint64_t>(2 * window * ROUND_CYCLES), decode.bank.window};
    }
  };

  uint64_t checked = 0;
  uint64_t over = 0;
  uint64_t checked_by_window[6] = {};
  uint64_t over_by_window[6] = {};
  double worst_share = 0.0;
  uint64_t worst_stall = 0;
  uint64_t worst_bound = 0;
  uint64_t misordered = 0;
  uint64_t duplicated = 0;
  std::set<uint32_t> seen;
  bool have_last = false;
  uint32_t last_round = 0;
  const auto record = h.sink.on_record;
  h.sink.on_record = [&, record](const SinkRecord& sink_record) {
    const uint32_t round = record_round(sink_record);
    if (have_last && static_cast<uint32_t>(round - last_round - 1) >= 0x7FFFFFFFu) misordered++;
    if (!seen.insert(round).second) duplicated++;
    have_last = true;
    last_round = round;

    auto found = waiting.find(round);
    if (found != waiting.end()) {
      const uint64_t stall = sink_record.last_cycle - found->second.decodable - (low_cycles - found->second.low_cycles);
      const double share = static_cast<double>(stall) / static_cast<double>(found->second.bound);
      if (share > worst_share) {
        worst_share = share;
        worst_stall = stall;
        worst_bound = found->second.bound;
      }
      const int window = std::min(found->second.window, 5);
      if (stall > found->second.bound) {
        over++;
        over_by_window[window]++;
      }
      checked++;
      checked_by_window[window]++;
      waiting.erase(found);
    }
    record(sink_record);
  };

  const int changes = static_cast<int>(setting("CQ_RECONFIG_CHANGES", 200));
  int distance = h.patch.max_distance();
  int windows_used[6][6] = {};
  uint32_t round = 1;
  for (int i = 0; i < 12; i++) h.send_noisy(noise, round++, false);

  for (int change = 0; change < changes; change++) {
    wait_shadow_free(h, 100000);
    const int next_distance = h.random.chance(0.5) ? 3 : 5;
    const int window = h.random.range(static_cast<int>(cq_sustain_window_min(next_distance)), next_distance);
    windows_used[next_distance][window]++;
    cqm::Bank bank = h.default_bank(next_distance, window);
    mask_activation(h, bank, distance);
    for (int graph = 0; graph < 2; graph++) {
      for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = h.random.below(4);
      for (int pos = 0; pos < h.patch.stab_max(); pos++) {
        bank.time_class[graph][pos] = h.random.below(4);
        bank.dead_stab[graph][pos] = h.patch.present(graph, next_distance, pos) && h.random.chance(0.03);
      }
    }
    for (int row = 0; row < next_distance; row++) {
      for (int col = 0; col < next_distance; col++) {
        const int index = h.patch.fixed_index(row, col);
        bank.dead_qubit[index] = h.random.chance(0.02);
        bank.cut[0][index] = h.random.chance(0.3);
        bank.cut[1][index] = h.random.chance(0.3);
      }
    }

    const uint32_t switch_round = round + static_cast<uint32_t>(h.random.range(2, 20));
    arm_bank(h, bank, switch_round);
    while (round != switch_round) h.send_noisy(noise, round++, h.random.chance(0.05));
    distance = next_distance;
    noise.set_distance(distance);
    h.cuts = default_cuts(h.patch, distance);
    const int after = h.random.range(1, 10);
    for (int i = 0; i < after; i++) h.send_noisy(noise, round++, h.random.chance(0.05));
  }
  for (int i = 0; i < 20; i++) h.send_noisy(noise, round++, i == 19);
  h.drain(400000);
  h.on_cycle = nullptr;
  h.sink.set_hold(false);

  const uint32_t accepted = h.read(CQ_REG_CNT_ACCEPTED);
  const uint32_t epoch = h.read(CQ_REG_EPOCH) & CQ_EPOCH_NUMBER_MASK;
  const uint64_t lost = accepted > seen.size() ? accepted - seen.size() : 0;
  if (static_cast<int>(epoch) != changes % 256) h.fail("EPOCH reads " + std::to_string(epoch) + " after every change");

  std::string used;
  for (int d : {3, 5}) {
    used += (used.empty() ? "" : "; ") + std::string("d = ") + std::to_string(d) + " windows";
    for (int w = 1; w <= d; w++)
      if (windows_used[d][w]) used += " " + std::to_string(w) + " (" + std::to_string(windows_used[d][w]) + ")";
  }
  std::printf("reconfiguration run: %d activations, %llu records, %llu cycles with TREADY low, %s\n", changes,
              static_cast<unsigned long long>(seen.size()), static_cast<unsigned long long>(low_cycles), used.c_str());
  figure("lost, duplicated, misordered records",
         std::to_string(lost) + ", " + std::to_string(duplicated) + ", " + std::to_string(misordered), "0, 0, 0",
         lost + duplicated + misordered == 0);
  std::string by_window;
  for (int w = 1; w <= 5; w++) {
    if (!checked_by_window[w]) continue;
    by_window += (by_window.empty() ? "" : ", ") + std::string("w = ") + std::to_string(w) + " " +
                 std::to_string(over_by_window[w]) + " of " + std::to_string(checked_by_window[w]);
  }
  std::printf("records over the stall bound by window of their epoch: %s\n", by_window.c_str());
  figure("output stall over one window",
         std::to_string(over) + " of " + std::to_string(checked) + " records, worst " + std::to_string(worst_stall) +
             " of " + std::to_string(worst_bound) + " cycles",
         "0", over == 0);
}

}  // namespace

const std::vector<TestCase>& measurement_list() {
  static const std::vector<TestCase> runs = {
      {"throughput_d17",    17, 200, 4000000000ULL, throughput_d17},
      {"latency_d17_part1", 17, 201, 4000000000ULL, latency_d17_part1},
      {"latency_d17_part2", 17, 207, 4000000000ULL, latency_d17_part2},
      {"accuracy_model",    17, 202, 1000,          accuracy_model},
      {"accuracy_d9",       17, 203, 2000000,       accuracy_d9},
      {"accuracy_d13",      17, 204, 2000000,       accuracy_d13},
      {"window_sweep_d5",   5,  205, 20000000,      window_sweep_d5},
      {"reconfig_d5",       5,  206, 40000000,      reconfig_d5},
  };
  return runs;
}

}  // namespace tb
