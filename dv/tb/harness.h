// =============================================================================
// harness.h  Cycle driver of cq_top with model and checks
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb.h"
#include "axis.h"
#include "cq_model.h"
#include "noise.h"
#include "patch.h"
#include "scoreboard.h"
#include "status_meter.h"

class Vcq_top;
class VerilatedContext;

namespace tb {

// Smallest accepted window by distance, for the windows that tests draw
using cqm::SUSTAIN_WINDOW_MIN;

// A transfer acts in its first access cycle and completes in the next one
constexpr uint64_t APB_WAIT_STATES = 1;

// Round pacing of the source
struct Pacing {
  int period = 96;           // cycles from one round to the next
  int jitter = 6;            // random delay added to each round start
  int inside_gap = 2;        // largest idle gap between beats
  double inside_chance = 0.2;
  bool back_to_back = false; // no pacing and no gaps at all
};

class Harness {
 public:
  Harness(int argc, char** argv, uint64_t seed, uint64_t cycle_limit);
  ~Harness();

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  void step();
  void wait(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t cycle() const { return cycle_; }

  // Holds rst_n low for a number of cycles starting with the next one
  void assert_reset(int cycles);
  void reset(int cycles);
  bool in_reset() const { return reset_remaining_ > 0; }

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  std::shared_ptr<ApbTransfer> queue_read(uint32_t addr, uint64_t not_before = 0);
  std::shared_ptr<ApbTransfer> queue_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF,
                                           uint64_t not_before = 0);
  uint32_t read(uint32_t addr);
  bool write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void wait_transfer(const std::shared_ptr<ApbTransfer>& transfer);

  // Whole shadow bank, every word of every field; returns the number of
  // writes that met PSLVERR
  int write_bank(const cqm::Bank& bank);

  // Arm state field of ARM_STATUS
  uint32_t arm_state();
  void wait_arm_state(uint32_t state, uint64_t limit);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  Pacing pacing;

  // Packet of one round with pacing applied
  Packet make_packet(uint32_t round, const std::vector<uint64_t>& beats, bool final);
  void send(Packet packet);

  // Next noisy round from the generator, with its truth registered at a final
  void send_noisy(Noise& noise, uint32_t round, bool final);
  Cuts cuts;
  bool check_syndrome = true;

  void drain(uint64_t limit);
  void set_next_slot(uint64_t cycle) { next_slot_ = cycle; }

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  const Patch patch;
  cqm::Model model;
  Judge judge;
  Scoreboard scoreboard;
  StatusMeter status;
  AxisSource source;
  AxisSink sink;
  ApbMaster apb;
  Random random;

  bool irq() const;
  uint64_t decodes_checked() const { return decodes_checked_; }
  uint64_t packets_sent() const { return packets_sent_; }
  uint64_t records_seen() const { return records_seen_; }
  uint64_t apb_transfers() const { return apb_transfers_; }
  uint64_t apb_reads_checked() const { return apb_reads_checked_; }

  // Prints every packet and register transfer
  bool trace = false;

  // Hooks for tests: after every clock edge, and at every first beat taken
  std::function<void()> on_cycle;
  std::function<void(const Packet&)> on_packet_start;

  // Handshake signals of one cycle, sampled before its clock edge
  struct PortLevels {
    uint64_t cycle = 0;
    bool reset = false;
    bool in_valid = false;
    bool in_ready = false;
    bool out_valid = false;
    bool out_ready = false;
    bool apb_access = false;
    bool pready = false;
  };
  std::function<void(const PortLevels&)> on_levels;

  // Builds a bank of this build with every field present set as at reset
  cqm::Bank default_bank(int distance, int window) const;

  void fail(const std::string& message);

  // Value of a plusarg such as +bank=2, empty when absent
  std::string plusarg(const std::string& prefix) const;

  // Status registers and port levels for a failure report
  std::string register_snapshot();
  void note(const std::string& message);

 private:
  void check_reset_levels(bool resetting);
  void dispatch();
  std::string decode_context(const std::string& failure) const;
  void clear_events();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_top> top_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;
  int reset_remaining_ = 0;
  bool reset_started_ = false;
  uint64_t last_reset_cycle_ = 0;
  bool after_reset_edge_ = false;
  bool apb_acting_ = false;
  bool input_stall_ = false;
  bool diagnosing_ = false;
  uint64_t next_slot_ = 0;
  uint64_t decodes_checked_ = 0;
  uint64_t packets_sent_ = 0;
  uint64_t records_seen_ = 0;
  uint64_t apb_transfers_ = 0;
  uint64_t apb_reads_checked_ = 0;

  // events of the cycle being sampled
  std::vector<Packet> first_beats_;
  std::vector<Packet> last_beats_;
  std::vector<ApbTransfer> transfers_;
  std::deque<std::shared_ptr<ApbTransfer>> apb_queued_;
  struct ApbExpected {
    cqm::ApbResult result;
    uint64_t acting_cycle = 0;
    StatusExpectation status;
  };
  std::deque<ApbExpected> apb_expected_;
  std::vector<SinkRecord> records_;
  std::vector<std::string> errors_;
  std::deque<cqm::Model::Decode> decodes_;
};

}  // namespace tb
