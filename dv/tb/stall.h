// =============================================================================
// stall.h  Output stall of every record against one window
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axis.h"
#include "cq_model.h"

namespace tb {

class Harness;

struct StallCase {
  uint32_t round = 0;
  int distance = 0;
  int window = 0;
  uint64_t stall = 0;
  uint64_t bound = 0;
};

// The stall of a record is counted from the cycle its window became decodable
// to its last beat, less the cycles with TREADY low. The bound is 2w rounds of
// 96 cycles for the window of its epoch, or of the closed epoch when that is
// longer for the first window after a closure.
class StallMeter {
 public:
  StallMeter(Harness& harness, double low_chance);
  ~StallMeter();
  StallMeter(const StallMeter&) = delete;
  StallMeter& operator=(const StallMeter&) = delete;

  void set_low_chance(double chance) { low_chance_ = chance; }

  uint64_t checked() const { return checked_; }
  uint64_t over() const { return over_; }
  uint64_t unmatched() const { return waiting_.size() + early_.size(); }
  uint64_t low_cycles() const { return low_cycles_; }
  uint64_t worst_stall() const { return worst_stall_; }
  uint64_t worst_bound() const { return worst_bound_; }
  const std::vector<StallCase>& first_over() const { return first_over_; }

  // Rounds of the records, in the order they left
  uint64_t records() const { return seen_.size() + duplicated_; }
  uint64_t distinct() const { return seen_.size(); }
  uint64_t duplicated() const { return duplicated_; }
  uint64_t misordered() const { return misordered_; }
  uint64_t holes() const { return holes_; }

  // "w = 3 1 of 40, ..." over the windows seen
  std::string by_window() const;
  std::string worst() const;

  // Fails the test on a record over the bound, or one never matched to a window
  void require_bound(const std::string& what);

 private:
  struct Window {
    uint64_t decodable = 0;
    uint64_t low_cycles = 0;
    uint64_t bound = 0;
    int window = 0;
    int distance = 0;
  };
  struct Sent {
    uint64_t cycle = 0;
    uint64_t low_cycles = 0;
  };

  void judge(uint32_t round, const Window& window, const Sent& last_beat);

  Harness& h_;
  double low_chance_;
  uint64_t low_cycles_ = 0;

  std::function<void()> saved_cycle_;
  std::function<void(const Packet&)> saved_last_beat_;
  std::function<void(const cqm::Model::Decode&)> saved_decode_;
  std::function<void(const SinkRecord&)> saved_record_;

  std::map<uint32_t, Sent> accepted_;
  std::map<uint32_t, Window> waiting_;
  std::map<uint32_t, Sent> early_;
  int closed_window_ = 0;

  uint64_t checked_ = 0;
  uint64_t over_ = 0;
  uint64_t worst_stall_ = 0;
  uint64_t worst_bound_ = 0;
  double worst_share_ = 0.0;
  std::map<int, std::pair<uint64_t, uint64_t>> windows_;
  std::vector<StallCase> first_over_;

  std::set<uint32_t> seen_;
  bool have_last_ = false;
  uint32_t last_round_ = 0;
  uint64_t duplicated_ = 0;
  uint64_t misordered_ = 0;
  uint64_t holes_ = 0;
};

}  // namespace tb
