// =============================================================================
// status_meter.h  Backlog and commit latency measured at the ports
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <string>

#include "cq_model.h"

namespace tb {

// A read that acts in cycle R shows the transfers of cycles up to R - 4
constexpr uint64_t STATUS_DELAY = 4;

struct StatusExpectation {
  const char* name = nullptr;  // null for other registers
  uint32_t value = 0;
  std::string basis;           // how the value was reached, for a failure
};

// Acceptances and records come from the handshake cycles of their TLAST
// beats, and the window of each record from the model's window plan
class StatusMeter {
 public:
  // Prints every acceptance and record with the state after it
  bool trace = false;

  void reset();
  void accepted(uint64_t cycle, uint32_t round);
  void window(const cqm::Model::Window& window);

  // Returns an error text when the record has no formed window
  std::string record_sent(uint64_t cycle);

  StatusExpectation expect(uint32_t addr, uint64_t read_cycle) const;

  // Reads that act exactly STATUS_DELAY cycles after a change of the value
  // they return (edge 0), or one cycle earlier (edge 1), by register in the
  // order BACKLOG, WORST_BACKLOG, WORST_LATENCY
  void note_read(uint32_t addr, uint64_t read_cycle);
  uint64_t edge_reads(int reg, int edge) const { return edge_reads_[reg][edge]; }

  uint64_t backlog() const { return points_.empty() ? 0 : points_.back().backlog; }
  uint64_t worst_backlog() const { return points_.empty() ? 0 : points_.back().worst_backlog; }
  uint64_t worst_latency() const { return points_.empty() ? 0 : points_.back().worst_latency; }

  // Record that set the worst latency, and the last round of its window
  uint32_t worst_round() const { return points_.empty() ? 0 : points_.back().worst_round; }
  uint32_t worst_last_round() const { return points_.empty() ? 0 : points_.back().worst_last_round; }

 private:
  // State after the transfers of one cycle; cycles without a transfer keep
  // the state of the point before them
  struct Point {
    uint64_t cycle = 0;
    uint64_t backlog = 0;
    uint64_t worst_before = 0;
    uint64_t worst_before_cycle = 0;
    uint64_t worst_backlog = 0;
    uint64_t worst_backlog_cycle = 0;
    uint64_t worst_latency = 0;
    uint32_t worst_round = 0;         // record that set worst_latency
    uint64_t worst_sent = 0;
    uint32_t worst_last_round = 0;    // last round of its window
    uint64_t worst_accepted = 0;
  };

  struct Acceptance {
    uint64_t cycle = 0;
    uint32_t round = 0;
  };

  Point& at(uint64_t cycle);
  static uint64_t value_of(int reg, const Point& point);
  static void take_peak(Point& point);
  const Point* seen_by(uint64_t read_cycle) const;

  std::deque<Point> points_;
  std::deque<Acceptance> accepted_;    // by accepted index since reset
  uint64_t accepted_base_ = 0;         // index of the front entry
  uint64_t accepted_count_ = 0;
  std::deque<cqm::Model::Window> windows_;
  uint64_t records_ = 0;
  uint64_t edge_reads_[3][2] = {};
};

}  // namespace tb
