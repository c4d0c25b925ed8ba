// =============================================================================
// scoreboard.h  Record checks against the model and ground truth
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "axis.h"
#include "cq_model.h"
#include "noise.h"
#include "patch.h"

namespace tb {

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Cuts of one patch by fixed qubit index, X frame first
struct Cuts {
  std::vector<uint8_t> frame[2];
};

Cuts default_cuts(const Patch& patch, int distance);

// -----------------------------------------------------------------------------
// Logical failures from ground truth
// -----------------------------------------------------------------------------
class Judge {
 public:
  explicit Judge(const Patch& patch) : patch_(patch) { clear(); }

  // Truth after a final readout, to be compared with the frames up to it
  void expect_final(uint32_t round, const Truth& truth, const Cuts& cuts, bool check_syndrome);

  // Returns an error text when the residual does not clear the syndrome
  std::string add_record(const cqm::Record& record);

  void clear();

  int finals() const { return finals_; }
  int failures(int frame) const { return failures_[frame]; }
  int unjudged() const { return unjudged_; }

 private:
  struct Expectation {
    Truth truth;
    Cuts cuts;
    bool check_syndrome = false;
  };

  const Patch& patch_;
  std::vector<uint8_t> frame_[2];
  std::map<uint32_t, Expectation> finals_expected_;
  int finals_ = 0;
  int failures_[2] = {0, 0};
  int unjudged_ = 0;
};

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
class Scoreboard {
 public:
  Scoreboard(cqm::Model& model, const Patch& patch, Judge& judge);

  // Any HOLE is a failure unless drops are expected
  void allow_drops(bool allow) { allow_drops_ = allow; }

  // Debug aid: count mismatches and go on, failing only at the end
  void keep_going(bool enable) { keep_going_ = enable; }
  void trace(bool enable) { trace_ = enable; }
  uint64_t mismatches() const { return mismatches_; }
  const std::string& first_mismatch() const { return first_mismatch_; }

  void dut_record(const SinkRecord& record);
  void compare_available();
  void reset();

  bool drained() const;
  size_t waiting() const { return dut_.size(); }
  std::string pending_summary() const;

  uint64_t compared() const { return compared_; }
  uint64_t holes() const { return holes_; }
  uint64_t status_seen(int bit) const { return status_seen_[bit]; }

 private:
  void mismatch(const SinkRecord& dut, const cqm::Record& expected, const std::string& what);

  cqm::Model& model_;
  const Patch& patch_;
  Judge& judge_;
  bool allow_drops_ = false;
  bool keep_going_ = false;
  bool trace_ = false;
  bool record_bad_ = false;
  uint64_t mismatches_ = 0;
  std::string first_mismatch_;
  std::deque<SinkRecord> dut_;
  std::deque<cqm::Record> history_;
  uint64_t compared_ = 0;
  uint64_t holes_ = 0;
  uint64_t status_seen_[8] = {};
  bool have_last_ = false;
  uint32_t last_round_ = 0;
};

std::string hex_beats(const std::vector<uint64_t>& beats);
std::string describe_header(uint64_t beat0);

}  // namespace tb
