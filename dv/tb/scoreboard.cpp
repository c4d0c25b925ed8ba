// =============================================================================
// scoreboard.cpp  Record checks against the model and ground truth
// =============================================================================

#include "scoreboard.h"

#include <cstdio>
#include <sstream>

namespace tb {

namespace {

int record_bit(const std::vector<uint64_t>& beats, int bit) {
  const size_t beat = static_cast<size_t>(bit / 64);
  if (beat >= beats.size()) return 0;
  return static_cast<int>((beats[beat] >> (bit % 64)) & 1);
}

uint32_t header_round(const std::vector<uint64_t>& beats) {
  return beats.empty() ? 0 : static_cast<uint32_t>(beats[0] & 0xFFFFFFFFu);
}

uint8_t header_status(const std::vector<uint64_t>& beats) {
  return beats.empty() ? 0 : static_cast<uint8_t>((beats[0] >> 40) & 0xFF);
}

bool serial_after(uint32_t round, uint32_t last) {
  const uint32_t distance = round - last;
  return distance >= 1 && distance < 0x80000000u;
}

}  // namespace

std::string hex_beats(const std::vector<uint64_t>& beats) {
  std::string text;
  char word[24];
  for (size_t i = 0; i < beats.size(); i++) {
    std::snprintf(word, sizeof word, "%s%016llx", i ? " " : "", static_cast<unsigned long long>(beats[i]));
    text += word;
  }
  return text;
}

std::string describe_header(uint64_t beat0) {
  static const char* names[8] = {"GAP", "DISCARD", "HOLE", "SPAN", "TRANSITION", "CLOSURE", "FINAL", "BIT7"};
  char text[160];
  const unsigned status = static_cast<unsigned>((beat0 >> 40) & 0xFF);
  std::snprintf(text, sizeof text, "round %u epoch %u lx %u lz %u status 0x%02x",
                static_cast<unsigned>(beat0 & 0xFFFFFFFFu), static_cast<unsigned>((beat0 >> 32) & 0xFF),
                static_cast<unsigned>((beat0 >> 48) & 1), static_cast<unsigned>((beat0 >> 49) & 1), status);
  std::string result = text;
  for (int bit = 0; bit < 8; bit++) {
    if (status & (1u << bit)) result += std::string(" ") + names[bit];
  }
  return result;
}

Cuts default_cuts(const Patch& patch, int distance) {
  Cuts cuts;
  cuts.frame[0].assign(patch.qubit_max(), 0);
  cuts.frame[1].assign(patch.qubit_max(), 0);
  for (int i = 0; i < distance; i++) {
    cuts.frame[0][patch.fixed_index(0, i)] = 1;
    cuts.frame[1][patch.fixed_index(i, 0)] = 1;
  }
  return cuts;
}

// -----------------------------------------------------------------------------
// Judge
// -----------------------------------------------------------------------------
void Judge::clear() {
  frame_[0].assign(patch_.qubit_max(), 0);
  frame_[1].assign(patch_.qubit_max(), 0);
  finals_expected_.clear();
}

void Judge::expect_final(uint32_t round, const Truth& truth, const Cuts& cuts, bool check_syndrome) {
  finals_expected_[round] = Expectation{truth, cuts, check_syndrome};
}

std::string Judge::add_record(const cqm::Record& record) {
  const int distance = record.distance;
  const int qubits = distance * distance;
  for (int q = 0; q < qubits; q++) {
    const int index = patch_.fixed_index(q / distance, q % distance);
    frame_[0][index] ^= record_bit(record.beats, 50 + q);
    frame_[1][index] ^= record_bit(record.beats, 50 + qubits + q);
  }
  if (!(record.status & (1u << cqm::STATUS_FINAL))) return "";

  // Finals whose packets never made it are stale now
  for (auto it = finals_expected_.begin(); it != finals_expected_.end();) {
    if (serial_after(record.round, it->first)) {
      unjudged_++;
      it = finals_expected_.erase(it);
    } else {
      ++it;
    }
  }

  // a dropped final readout was never decoded
  std::string error;
  auto found = finals_expected_.find(record.round);
  if (found == finals_expected_.end() || (record.status & (1u << cqm::STATUS_HOLE))) {
    unjudged_++;
    if (found != finals_expected_.end()) finals_expected_.erase(found);
  } else {
    const Expectation& expected = found->second;
    const std::vector<uint8_t>* truth[2] = {&expected.truth.x_error, &expected.truth.z_error};
    std::vector<uint8_t> residual[2];
    for (int frame = 0; frame < 2; frame++) {
      residual[frame].assign(patch_.qubit_max(), 0);
      int parity = 0;
      for (int n = 0; n < patch_.qubit_max(); n++) {
        residual[frame][n] = frame_[frame][n] ^ (*truth[frame])[n];
        parity ^= residual[frame][n] & expected.cuts.frame[frame][n];
      }
      failures_[frame] += parity;
    }
    finals_++;

    // residual must be free of syndrome: X residual under Z stabilizers and Z under X
    if (expected.check_syndrome) {
      const int truth_distance = expected.truth.distance;
      for (int graph = 0; graph < 2 && error.empty(); graph++) {
        const std::vector<uint8_t>& errors = residual[graph == GRAPH_X ? 1 : 0];
        for (int pos = 0; pos < patch_.stab_max(); pos++) {
          if (!patch_.present(graph, truth_distance, pos)) continue;
          int parity = 0;
          for (const Qubit& qubit : patch_.qubits(graph, truth_distance, pos))
            parity ^= errors[patch_.fixed_index(qubit.row, qubit.col)];
          if (parity) {
            char text[200];
            std::snprintf(text, sizeof text,
                          "residual error after final round %u leaves a %s syndrome at position %d "
                          "(row %d, column %d)",
                          record.round, graph == GRAPH_X ? "X" : "Z", pos, patch_.row_of(graph, pos),
                          patch_.column_of(graph, pos));
            error = text;
            break;
          }
        }
      }
    }
    finals_expected_.erase(found);
  }

  frame_[0].assign(patch_.qubit_max(), 0);
  frame_[1].assign(patch_.qubit_max(), 0);
  return error;
}

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
Scoreboard::Scoreboard(cqm::Model& model, const Patch& patch, Judge& judge)
    : model_(model), patch_(patch), judge_(judge) {}

void Scoreboard::dut_record(const SinkRecord& record) {
  const uint32_t round = header_round(record.beats);
  const uint8_t status = header_status(record.beats);
  dut_.push_back(record);

  // drop oracle
  const bool hole = status & (1u << cqm::STATUS_HOLE);
  if (hole) holes_++;
  if (hole && !allow_drops_) {
    throw TestFailure("record of round " + std::to_string(round) +
                      " has HOLE set in a test that must not overrun: " + describe_header(record.beats[0]) +
                      " (cycle " + std::to_string(record.last_cycle) + ")");
  }
  if (allow_drops_) {
    try {
      if (hole) model_.set_dropped(round);
      else model_.set_stored(round);
    } catch (const std::exception& error) {
      throw TestFailure("model refused the drop status of DUT record " + describe_header(record.beats[0]) +
                        ": " + error.what());
    }
  }
  compare_available();
}

void Scoreboard::compare_available() {
  while (!dut_.empty() && model_.expected_available()) {
    const cqm::Record expected = model_.pop_expected();
    const SinkRecord dut = dut_.front();
    dut_.pop_front();

    // field by field, first difference reported
    record_bad_ = false;
    const std::vector<uint64_t>& got = dut.beats;
    const int distance = expected.distance;
    const int qubits = distance * distance;
    if (header_round(got) != expected.round) mismatch(dut, expected, "round number");
    if (got.empty() || static_cast<uint8_t>(got[0] >> 32) != expected.epoch) mismatch(dut, expected, "epoch");
    if (header_status(got) != expected.status) mismatch(dut, expected, "status byte");
    if (record_bit(got, 48) != expected.logical_x) mismatch(dut, expected, "logical X flip");
    if (record_bit(got, 49) != expected.logical_z) mismatch(dut, expected, "logical Z flip");
    for (int frame = 0; frame < 2; frame++) {
      std::string differing;
      for (int q = 0; q < qubits; q++) {
        const int bit = 50 + frame * qubits + q;
        if (record_bit(got, bit) != record_bit(expected.beats, bit)) {
          differing += " (" + std::to_string(q / distance) + "," + std::to_string(q % distance) + ")";
        }
      }
      if (!differing.empty()) mismatch(dut, expected, std::string(frame ? "Z" : "X") + " frame at qubits" + differing);
    }
    if (got.size() != expected.beats.size()) {
      mismatch(dut, expected,
               "beat count " + std::to_string(got.size()) + ", expected " + std::to_string(expected.beats.size()));
    }
    if (!record_bad_ && got != expected.beats) mismatch(dut, expected, "padding above the Z frame");

    // order and uniqueness
    if (have_last_ && !serial_after(expected.round, last_round_)) {
      mismatch(dut, expected, "round not after the previous record " + std::to_string(last_round_));
    }
    have_last_ = true;
    last_round_ = expected.round;

    if (trace_) std::printf("record %s (cycle %llu)\n", describe_header(expected.beats[0]).c_str(),
                            static_cast<unsigned long long>(dut.last_cycle));
    compared_++;
    for (int bit = 0; bit < 8; bit++) {
      if (expected.status & (1u << bit)) status_seen_[bit]++;
    }
    history_.push_back(expected);
    if (history_.size() > 4) history_.pop_front();

    // ground truth is judged on what the DUT sent
    cqm::Record observed = expected;
    observed.beats = got;
    observed.status = header_status(got);
    const std::string judged = judge_.add_record(observed);
    if (!judged.empty()) throw TestFailure(judged);
  }
}

void Scoreboard::mismatch(const SinkRecord& dut, const cqm::Record& expected, const std::string& what) {
  std::ostringstream text;
  text << "record mismatch in " << what << " (record " << compared_ << ", cycles " << dut.first_cycle << " to "
       << dut.last_cycle << ")\n";
  text << "  observed: " << (dut.beats.empty() ? std::string("no beats") : describe_header(dut.beats[0])) << "\n";
  text << "  expected: " << (expected.beats.empty() ? std::string("no beats") : describe_header(expected.beats[0]))
       << " distance " << expected.distance << "\n";
  text << "  observed beats: " << hex_beats(dut.beats) << "\n";
  text << "  expected beats: " << hex_beats(expected.beats) << "\n";
  for (const cqm::Record& previous : history_) {
    text << "  earlier record: " << (previous.beats.empty() ? std::string("-") : describe_header(previous.beats[0]))
         << "\n";
  }
  if (!keep_going_) throw TestFailure(text.str());
  if (record_bad_) return;
  record_bad_ = true;
  if (mismatches_++ == 0) first_mismatch_ = text.str();
  std::printf("mismatch %llu: round %u, %s\n", static_cast<unsigned long long>(mismatches_), expected.round,
              what.c_str());
}

void Scoreboard::reset() {
  // Records sent before reset were compared already; partial ones are lost
  dut_.clear();
  have_last_ = false;
}

bool Scoreboard::drained() const { return dut_.empty() && !model_.expected_available() && model_.outstanding() == 0; }

std::string Scoreboard::pending_summary() const {
  std::ostringstream text;
  text << dut_.size() << " DUT records waiting for the model, model outstanding " << model_.outstanding()
       << ", undeclared " << model_.undeclared() << ", compared " << compared_;
  if (!dut_.empty()) text << ", oldest waiting " << describe_header(dut_.front().beats[0]);
  return text.str();
}

}  // namespace tb
