// =============================================================================
// axis.h  AXI4-Stream round source and record sink
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "noise.h"

namespace tb {

// -----------------------------------------------------------------------------
// Round source
// -----------------------------------------------------------------------------
struct Packet {
  std::vector<uint64_t> beats;
  uint32_t round = 0;
  bool final = false;
  bool erasure_free = false;
  std::vector<int> gaps;       // idle cycles before each beat
  uint64_t not_before = 0;     // earliest cycle of the first beat
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;

  uint64_t tuser() const;
};

struct SourcePins {
  uint8_t valid = 0;
  uint64_t data = 0;
  uint8_t last = 0;
  uint64_t user = 0;
};

class AxisSource {
 public:
  std::function<void(const Packet&)> on_first_beat;
  std::function<void(const Packet&)> on_last_beat;

  void push(const Packet& packet) { queue_.push_back(packet); }
  bool idle() const { return queue_.empty() && !active_; }
  bool in_packet() const { return active_ && beat_ > 0; }
  size_t queued() const { return queue_.size() + (active_ ? 1 : 0); }

  // Pins for this cycle, with valid low in reset unless a beat is held
  SourcePins drive(uint64_t cycle, bool in_reset);

  // Keeps TVALID high through reset with the next beat of the packet in
  // flight, as a master outside the reset would
  void set_hold_in_reset(bool hold) { hold_in_reset_ = hold; }

  // Handshake of this cycle, sampled before the clock edge
  void sample(uint64_t cycle, bool ready);

  // Reset drops the packet in flight and everything queued
  void flush();

 private:
  std::deque<Packet> queue_;
  bool active_ = false;
  Packet current_;
  size_t beat_ = 0;
  int wait_ = 0;
  bool presenting_ = false;
  bool hold_in_reset_ = false;
  bool holding_ = false;
  SourcePins held_;
};

// -----------------------------------------------------------------------------
// Record sink
// -----------------------------------------------------------------------------
struct SinkRecord {
  std::vector<uint64_t> beats;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

class AxisSink {
 public:
  std::function<void(const SinkRecord&)> on_record;
  std::function<void(const std::string&)> on_error;

  // Probability that TREADY is low in a cycle; hold forces it low
  void set_stall(double probability) { stall_ = probability; }
  void set_hold(bool hold) { hold_ = hold; }

  // TREADY driven in reset as outside it, in place of low
  void set_ready_in_reset(bool ready) { ready_in_reset_ = ready; }
  bool receiving() const { return !partial_.beats.empty(); }

  uint8_t drive(Random& random, bool in_reset);
  void sample(uint64_t cycle, uint8_t valid, uint64_t data, uint8_t last);
  void flush();

  uint64_t stall_cycles() const { return stall_cycles_; }

 private:
  double stall_ = 0.0;
  bool hold_ = false;
  bool ready_in_reset_ = false;
  uint8_t ready_ = 0;
  bool waiting_ = false;
  uint64_t waiting_data_ = 0;
  uint8_t waiting_last_ = 0;
  SinkRecord partial_;
  uint64_t stall_cycles_ = 0;
};

}  // namespace tb
