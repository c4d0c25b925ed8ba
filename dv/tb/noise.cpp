// =============================================================================
// noise.cpp  Phenomenological noise and ground truth
// =============================================================================

#include "noise.h"

namespace tb {

Noise::Noise(const Patch& patch, uint64_t seed)
    : patch_(patch), random_(seed), distance_(patch.max_distance()) {
  truth_.distance = distance_;
  truth_.x_error.assign(patch.qubit_max(), 0);
  truth_.z_error.assign(patch.qubit_max(), 0);
}

void Noise::set_rates(double data_rate, double measurement_rate) {
  set_graph_rates(GRAPH_X, data_rate, measurement_rate);
  set_graph_rates(GRAPH_Z, data_rate, measurement_rate);
}

void Noise::set_graph_rates(int graph, double data_rate, double measurement_rate) {
  data_rate_[graph] = data_rate;
  measurement_rate_[graph] = measurement_rate;
}

// Qubits outside a smaller patch are dropped, and qubits added by a larger
// one start without error.
void Noise::set_distance(int distance) {
  for (int row = 0; row < patch_.max_distance(); row++) {
    for (int col = 0; col < patch_.max_distance(); col++) {
      if (row < distance && col < distance) continue;
      truth_.x_error[patch_.fixed_index(row, col)] = 0;
      truth_.z_error[patch_.fixed_index(row, col)] = 0;
    }
  }
  distance_ = distance;
  truth_.distance = distance;
}

void Noise::force_measurement_flips(int graph, const std::vector<int>& positions) {
  for (int pos : positions) forced_[graph].insert(pos);
}

void Noise::force_data_flip(int row, int col, bool x_error, bool z_error) {
  const int index = patch_.fixed_index(row, col);
  truth_.x_error[index] ^= x_error ? 1 : 0;
  truth_.z_error[index] ^= z_error ? 1 : 0;
}

void Noise::new_patch() {
  truth_.x_error.assign(patch_.qubit_max(), 0);
  truth_.z_error.assign(patch_.qubit_max(), 0);
  forced_[0].clear();
  forced_[1].clear();
}

// X stabilizers see Z errors and Z stabilizers see X errors
int Noise::syndrome(int graph, int pos) const {
  int parity = 0;
  for (const Qubit& qubit : patch_.qubits(graph, distance_, pos)) {
    const int index = patch_.fixed_index(qubit.row, qubit.col);
    parity ^= graph == GRAPH_X ? truth_.z_error[index] : truth_.x_error[index];
  }
  return parity;
}

NoisyRound Noise::next(bool final) {
  NoisyRound round;
  round.final = final;

  // data flips
  for (int row = 0; row < distance_; row++) {
    for (int col = 0; col < distance_; col++) {
      const int index = patch_.fixed_index(row, col);
      if (random_.chance(data_rate_[GRAPH_Z])) {
        truth_.x_error[index] ^= 1;
        round.data_flips++;
      }
      if (random_.chance(data_rate_[GRAPH_X])) {
        truth_.z_error[index] ^= 1;
        round.data_flips++;
      }
    }
  }

  // measurement
  round.beats.assign(patch_.packet_beats(), 0);
  for (int graph = 0; graph < 2; graph++) {
    const int bits = patch_.stab_beats() * 64;
    for (int pos = 0; pos < bits; pos++) {
      uint64_t& beat = round.beats[graph * patch_.stab_beats() + pos / 64];
      if (!patch_.present(graph, distance_, pos)) {
        if (junk_ && random_.chance(0.5)) beat |= uint64_t{1} << (pos % 64);
        continue;
      }
      int value = syndrome(graph, pos);
      const bool flip = !final && (random_.chance(measurement_rate_[graph]) || forced_[graph].count(pos));
      if (flip) {
        value ^= 1;
        round.measurement_flips++;
      }
      if (value) beat |= uint64_t{1} << (pos % 64);
    }
    forced_[graph].clear();
  }

  round.truth = truth_;
  if (final) new_patch();
  return round;
}

}  // namespace tb
