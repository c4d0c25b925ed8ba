// =============================================================================
// axis.cpp  AXI4-Stream round source and record sink
// =============================================================================

#include "axis.h"

#include <cstdio>

namespace tb {

// -----------------------------------------------------------------------------
// Round source
// -----------------------------------------------------------------------------
uint64_t Packet::tuser() const {
  return uint64_t{round} | (uint64_t{final} << 32) | (uint64_t{erasure_free} << 33);
}

SourcePins AxisSource::drive(uint64_t cycle, bool in_reset) {
  SourcePins pins;
  if (in_reset) return holding_ ? held_ : pins;
  holding_ = false;

  if (!active_) {
    if (queue_.empty() || cycle < queue_.front().not_before) return pins;
    current_ = queue_.front();
    queue_.pop_front();
    current_.gaps.resize(current_.beats.size(), 0);
    active_ = true;
    beat_ = 0;
    wait_ = current_.gaps[0];
    presenting_ = false;
  }

  if (!presenting_) {
    if (wait_ > 0) {
      wait_--;
      return pins;
    }
    presenting_ = true;
  }

  pins.valid = 1;
  pins.data = current_.beats[beat_];
  pins.last = beat_ + 1 == current_.beats.size() ? 1 : 0;
  pins.user = current_.tuser();
  return pins;
}

void AxisSource::sample(uint64_t cycle, bool ready) {
  if (!active_ || !presenting_ || !ready) return;

  if (beat_ == 0) {
    current_.first_cycle = cycle;
    if (on_first_beat) on_first_beat(current_);
  }

  if (beat_ + 1 == current_.beats.size()) {
    current_.last_cycle = cycle;
    active_ = false;
    presenting_ = false;
    if (on_last_beat) on_last_beat(current_);
    return;
  }

  beat_++;
  wait_ = current_.gaps[beat_];
  presenting_ = false;
}

// A held beat is the next one of the packet in flight, shown through every
// reset cycle even when the source was still waiting out its gap
void AxisSource::flush() {
  holding_ = hold_in_reset_ && active_;
  if (holding_) {
    held_.valid = 1;
    held_.data = current_.beats[beat_];
    held_.last = beat_ + 1 == current_.beats.size() ? 1 : 0;
    held_.user = current_.tuser();
  }
  queue_.clear();
  active_ = false;
  presenting_ = false;
}

// -----------------------------------------------------------------------------
// Record sink
// -----------------------------------------------------------------------------
uint8_t AxisSink::drive(Random& random, bool in_reset) {
  if (in_reset && !ready_in_reset_) {
    ready_ = 0;
  } else if (hold_) {
    ready_ = 0;
  } else {
    ready_ = random.chance(stall_) ? 0 : 1;
  }
  return ready_;
}

void AxisSink::sample(uint64_t cycle, uint8_t valid, uint64_t data, uint8_t last) {
  // beat held while stalled
  if (waiting_) {
    char text[160];
    if (!valid) {
      std::snprintf(text, sizeof text, "m_axis_tvalid dropped while stalled");
      if (on_error) on_error(text);
    } else if (data != waiting_data_ || last != waiting_last_) {
      std::snprintf(text, sizeof text,
                    "m_axis beat changed while stalled: data %016llx last %u, was %016llx last %u",
                    static_cast<unsigned long long>(data), last,
                    static_cast<unsigned long long>(waiting_data_), waiting_last_);
      if (on_error) on_error(text);
    }
  }

  waiting_ = valid && !ready_;
  waiting_data_ = data;
  waiting_last_ = last;
  if (valid && !ready_) stall_cycles_++;
  if (!valid || !ready_) return;

  if (partial_.beats.empty()) partial_.first_cycle = cycle;
  partial_.beats.push_back(data);
  if (!last) return;

  partial_.last_cycle = cycle;
  SinkRecord record = partial_;
  partial_ = SinkRecord();
  if (on_record) on_record(record);
}

void AxisSink::flush() {
  waiting_ = false;
  partial_ = SinkRecord();
}

}  // namespace tb
