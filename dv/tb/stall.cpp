// =============================================================================
// stall.cpp  Output stall of every record against one window
// =============================================================================

#include "stall.h"

#include <algorithm>

#include "cq_regs.h"
#include "harness.h"

namespace tb {

namespace {

constexpr uint64_t ROUND_CYCLES = 96;
constexpr size_t CASES_KEPT = 5;

}  // namespace

StallMeter::StallMeter(Harness& harness, double low_chance) : h_(harness), low_chance_(low_chance) {
  saved_cycle_ = h_.on_cycle;
  saved_last_beat_ = h_.source.on_last_beat;
  saved_decode_ = h_.model.on_decode;
  saved_record_ = h_.sink.on_record;

  h_.on_cycle = [this] {
    const bool low = h_.random.chance(low_chance_);
    h_.sink.set_hold(low);
    if (low) low_cycles_++;
    if (saved_cycle_) saved_cycle_();
  };

  h_.source.on_last_beat = [this](const Packet& packet) {
    accepted_.emplace(packet.round, Sent{packet.last_cycle, low_cycles_});
    if (saved_last_beat_) saved_last_beat_(packet);
  };

  // Epoch closures become decodable with the first round of the next epoch,
  // every other window with its own last round
  h_.model.on_decode = [this](const cqm::Model::Decode& decode) {
    if (saved_decode_) saved_decode_(decode);
    if (decode.graph != cqm::GRAPH_X) return;

    const uint32_t last_round = decode.rounds[static_cast<size_t>(decode.geometry.layers - 1)];
    auto found = accepted_.find(last_round);
    if (found != accepted_.end() && decode.geometry.top == cqm::TOP_OPEN_CARRY) found = std::next(found);
    if (found == accepted_.end()) h_.fail("stall meter: decode of a round never sent");

    const int window = std::max(decode.bank.window, closed_window_);
    closed_window_ = decode.geometry.closure ? decode.bank.window : 0;
    Window entry;
    entry.decodable = found->second.cycle;
    entry.low_cycles = found->second.low_cycles;
    entry.bound = 2 * static_cast<uint64_t>(window) * ROUND_CYCLES;
    entry.window = decode.bank.window;
    entry.distance = decode.bank.distance;
    for (int t = 0; t < decode.geometry.commit_layers; t++) {
      const uint32_t round = decode.rounds[static_cast<size_t>(t)];
      auto early = early_.find(round);
      if (early != early_.end()) {
        judge(round, entry, early->second);
        early_.erase(early);
      } else {
        waiting_[round] = entry;
      }
    }
    accepted_.erase(accepted_.begin(), accepted_.lower_bound(decode.rounds.front()));
  };

  // With drops declared from the records, a record can leave before the
  // model has decoded its window
  h_.sink.on_record = [this](const SinkRecord& record) {
    const uint32_t round = static_cast<uint32_t>(record.beats[0] & CQ_RECORD_ROUND_MASK);
    const uint8_t status = static_cast<uint8_t>((record.beats[0] & CQ_RECORD_STATUS_MASK) >> CQ_RECORD_STATUS_SHIFT);
    if (have_last_ && static_cast<uint32_t>(round - last_round_ - 1) >= 0x7FFFFFFFu) misordered_++;
    if (!seen_.insert(round).second) duplicated_++;
    if (status & CQ_STATUS_HOLE) holes_++;
    have_last_ = true;
    last_round_ = round;

    const Sent last_beat{record.last_cycle, low_cycles_};
    auto found = waiting_.find(round);
    if (found != waiting_.end()) {
      judge(round, found->second, last_beat);
      waiting_.erase(found);
    } else {
      early_[round] = last_beat;
    }
    if (saved_record_) saved_record_(record);
  };
}

StallMeter::~StallMeter() {
  h_.on_cycle = saved_cycle_;
  h_.source.on_last_beat = saved_last_beat_;
  h_.model.on_decode = saved_decode_;
  h_.sink.on_record = saved_record_;
  h_.sink.set_hold(false);
}

void StallMeter::judge(uint32_t round, const Window& window, const Sent& last_beat) {
  const uint64_t low = last_beat.low_cycles - window.low_cycles;
  const uint64_t span = last_beat.cycle - window.decodable;
  const uint64_t stall = span > low ? span - low : 0;
  const double share = static_cast<double>(stall) / static_cast<double>(window.bound);
  if (share > worst_share_) {
    worst_share_ = share;
    worst_stall_ = stall;
    worst_bound_ = window.bound;
  }

  auto& counts = windows_[window.window];
  counts.first++;
  checked_++;
  if (stall <= window.bound) return;

  counts.second++;
  over_++;
  if (first_over_.size() < CASES_KEPT) first_over_.push_back(StallCase{round, window.distance, window.window, stall, window.bound});
}

std::string StallMeter::by_window() const {
  std::string text;
  for (const auto& entry : windows_) {
    text += (text.empty() ? "" : ", ") + std::string("w = ") + std::to_string(entry.first) + " " +
            std::to_string(entry.second.second) + " of " + std::to_string(entry.second.first);
  }
  return text.empty() ? "none" : text;
}

std::string StallMeter::worst() const {
  return std::to_string(worst_stall_) + " of " + std::to_string(worst_bound_) + " cycles";
}

void StallMeter::require_bound(const std::string& what) {
  if (unmatched() != 0)
    h_.fail(what + ": " + std::to_string(unmatched()) + " records or windows left without a stall measurement");
  if (checked_ == 0) h_.fail(what + ": no record was measured");
  if (over_ == 0) return;

  std::string cases;
  for (const StallCase& item : first_over_) {
    cases += "\n    round " + std::to_string(item.round) + " (d = " + std::to_string(item.distance) + ", w = " +
             std::to_string(item.window) + "): " + std::to_string(item.stall) + " cycles against " +
             std::to_string(item.bound);
  }
  h_.fail(what + ": " + std::to_string(over_) + " of " + std::to_string(checked_) +
          " records over the stall bound, by window " + by_window() + ", first:" + cases);
}

}  // namespace tb
