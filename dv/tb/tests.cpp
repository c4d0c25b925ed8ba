// =============================================================================
// tests.cpp  Top-level tests of cq_top
// =============================================================================

#include "tests.h"

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "cq_regs.h"
#include "harness.h"
#include "measure.h"
#include "stall.h"

namespace tb {
namespace {

// Cycles from a CTRL.ARM write until the arm state is decided
constexpr int VALIDATE_WAIT = 8;

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
void power_up(Harness& h) {
  h.reset(4);
  h.set_next_slot(h.cycle() + 2);
}

void check_identity(Harness& h) {
  const uint32_t id = h.read(CQ_REG_ID);
  if (id != CQ_ID_VALUE) h.fail("ID reads " + std::to_string(id));
  const uint32_t param = h.read(CQ_REG_PARAM);
  const uint32_t max_distance = (param & CQ_PARAM_MAX_DISTANCE_MASK) >> CQ_PARAM_MAX_DISTANCE_SHIFT;
  if (max_distance != TB_MAX_DISTANCE) h.fail("PARAM gives MAX_DISTANCE " + std::to_string(max_distance));
}

void arm(Harness& h, const cqm::Bank& bank, uint32_t act_round) {
  if (h.write_bank(bank) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_ACT_ROUND, act_round)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  h.wait_arm_state(CQ_ARM_PENDING, 100);
}

// Reference valid after a change of distance only where the plaquette keeps its qubits
void mask_activation(Harness& h, cqm::Bank& bank, int old_distance) {
  const int smaller = old_distance < bank.distance ? old_distance : bank.distance;
  for (int graph = 0; graph < 2; graph++) {
    for (int pos = 0; pos < h.patch.stab_max(); pos++) {
      bank.valid_act[graph][pos] = h.patch.present(graph, bank.distance, pos) && h.patch.inside(graph, pos, smaller);
    }
  }
}

// Random weight classes, so a record decoded under the wrong bank differs
void random_classes(Harness& h, cqm::Bank& bank) {
  for (int graph = 0; graph < 2; graph++) {
    for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = h.random.below(4);
    for (int pos = 0; pos < h.patch.stab_max(); pos++) bank.time_class[graph][pos] = h.random.below(4);
  }
}

void wait_shadow_free(Harness& h, uint64_t limit) {
  const uint64_t start = h.cycle();
  while (true) {
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    const bool active_one = status & CQ_ARM_STATUS_ACTIVE_BANK;
    const bool locked = status & (active_one ? CQ_ARM_STATUS_BANK0_LOCKED : CQ_ARM_STATUS_BANK1_LOCKED);
    const uint32_t state = (status & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT;
    if (!locked && state == CQ_ARM_IDLE) return;
    if (h.cycle() - start > limit) h.fail("shadow bank still locked or arm not idle, ARM_STATUS " + std::to_string(status));
    h.wait(16);
  }
}

// Rounds from round on, the last of them a final readout
void send_segment(Harness& h, Noise& noise, uint32_t& round, int length) {
  for (int i = 0; i < length; i++) h.send_noisy(noise, round++, i == length - 1);
}

void send_rounds(Harness& h, Noise& noise, uint32_t& round, int count) {
  for (int i = 0; i < count; i++) h.send_noisy(noise, round++, false);
}

// Registers the model can predict, read at the end of a test
void read_status(Harness& h) {
  const uint32_t registers[] = {CQ_REG_ERR_STATUS,    CQ_REG_CNT_ACCEPTED, CQ_REG_CNT_RECORDS,
                                CQ_REG_CNT_DROPPED,   CQ_REG_CNT_DISCARDED, CQ_REG_BACKLOG,
                                CQ_REG_WORST_BACKLOG, CQ_REG_WORST_LATENCY, CQ_REG_EPOCH,
                                CQ_REG_ARM_STATUS};
  for (uint32_t addr : registers) h.read(addr);
}

void report(Harness& h) {
  std::printf("logical failures: X frame %d, Z frame %d over %d final readouts (%d not judged)\n",
              h.judge.failures(0), h.judge.failures(1), h.judge.finals(), h.judge.unjudged());
  static const char* names[7] = {"gap", "discard", "hole", "span", "transition", "closure", "final"};
  std::string flags;
  for (int bit = 0; bit < 7; bit++)
    flags += std::string(bit ? ", " : "") + names[bit] + " " + std::to_string(h.scoreboard.status_seen(bit));
  std::printf("status flags seen: %s\n", flags.c_str());
  std::printf("WORST_BACKLOG %u, WORST_LATENCY %u cycles\n", h.read(CQ_REG_WORST_BACKLOG),
              h.read(CQ_REG_WORST_LATENCY));
}

// Rounds may be dropped; the drop status of each comes from its record
void allow_drops(Harness& h) {
  h.scoreboard.allow_drops(true);
  h.model.set_drop_mode(cqm::DropMode::DECLARED);
}

void finish(Harness& h, uint64_t limit) {
  h.drain(limit);
  read_status(h);
  report(h);
}

// Packet of a round with every stabilizer bit taken from a noisy round
Packet noisy_packet(Harness& h, Noise& noise, uint32_t number, bool final) {
  NoisyRound noisy = noise.next(final);
  return h.make_packet(number, noisy.beats, final);
}

// Waits until the record count grows, then holds TREADY low again
void release_one_record(Harness& h) {
  const uint64_t seen = h.records_seen();
  h.on_cycle = [&h, seen] {
    if (h.records_seen() > seen) h.sink.set_hold(true);
  };
  h.sink.set_hold(false);
  h.run_until([&h, seen] { return h.records_seen() > seen; }, 20000, "one record released");
  h.on_cycle = nullptr;
  h.sink.set_hold(true);
}

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------
// Strobes, read-only and unmapped addresses, both commands at once, W1C and
// a random walk over the shadow window; every response is the model's
void registers_d5(Harness& h) {
  power_up(h);
  check_identity(h);

  for (uint8_t strobe = 0; strobe < 16; strobe++) {
    h.write(CQ_REG_ACT_ROUND, 0x01234567u * (strobe + 1), strobe);
    h.read(CQ_REG_ACT_ROUND);
  }
  h.write(CQ_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  h.read(CQ_REG_IRQ_ENABLE);

  // refused accesses
  h.write(CQ_REG_ID, 1);
  h.write(CQ_REG_EPOCH, 1);
  h.write(CQ_REG_ACT_ROUND + 2, 1);
  h.read(CQ_REG_PARAM + 1);
  h.read(0x018);
  h.write(0x04C, 1);
  h.write(CQ_ACTIVE_BASE + CQ_BANK_DEAD_QUBIT, 1);
  h.write(CQ_REG_CTRL, CQ_CTRL_ARM | CQ_CTRL_DISARM);
  h.read(CQ_REG_CTRL);
  h.read(CQ_REG_ERR_STATUS);
  h.write(CQ_REG_ERR_STATUS, CQ_ERR_ALL);
  h.read(CQ_REG_ERR_STATUS);

  // shadow and active windows, mapped and unmapped words alike
  for (int i = 0; i < 300; i++) {
    const uint32_t offset = 4u * h.random.below(0x400 / 4);
    if (h.random.chance(0.5)) {
      h.write(CQ_SHADOW_BASE + offset, static_cast<uint32_t>(h.random.bits()),
              static_cast<uint8_t>(h.random.below(16)));
    }
    h.read((h.random.chance(0.7) ? CQ_SHADOW_BASE : CQ_ACTIVE_BASE) + offset);
  }

  // a bank left with random contents is rejected or taken as a whole
  h.write(CQ_REG_ACT_ROUND, 5);
  h.write(CQ_REG_CTRL, CQ_CTRL_ARM);
  h.write(CQ_REG_CTRL, CQ_CTRL_ARM);
  h.wait(VALIDATE_WAIT);
  h.read(CQ_REG_ARM_STATUS);
  h.write(CQ_REG_CTRL, CQ_CTRL_DISARM);
  h.read(CQ_REG_ARM_STATUS);
  read_status(h);
}

// -----------------------------------------------------------------------------
// Noisy streams
// -----------------------------------------------------------------------------
// Overrun is allowed at this noise level, and the records show where
void noisy_d5(Harness& h) {
  power_up(h);
  check_identity(h);
  allow_drops(h);
  h.sink.set_stall(0.2);

  Noise noise(h.patch, 11);
  noise.set_rates(0.02, 0.02);
  noise.set_junk(true);
  uint32_t round = 1000;
  for (int segment = 0; segment < 40; segment++) send_segment(h, noise, round, h.random.range(20, 50));
  finish(h, 400000);
}

// Distance 3 with window 3, then the smallest accepted window with random
// weight classes from an activation in mid-patch
void noisy_d3(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.sink.set_stall(0.2);

  Noise noise(h.patch, 12);
  noise.set_rates(0.03, 0.03);
  noise.set_distance(3);
  noise.set_junk(true);
  h.cuts = default_cuts(h.patch, 3);

  uint32_t round = 0;
  arm(h, h.default_bank(3, 3), round);
  for (int segment = 0; segment < 25; segment++) send_segment(h, noise, round, h.random.range(15, 40));
  send_rounds(h, noise, round, 10);

  wait_shadow_free(h, 60000);
  cqm::Bank smallest = h.default_bank(3, SUSTAIN_WINDOW_MIN[3]);
  random_classes(h, smallest);
  arm(h, smallest, round);
  for (int segment = 0; segment < 15; segment++) send_segment(h, noise, round, h.random.range(15, 40));
  finish(h, 400000);
}

// Short enough for a gate-level build. TREADY is held low for stretches
// while rounds come back to back, so the pool overruns. The input is never
// stalled, because only a full descriptor queue lowers s_axis_tready.
void gate_d3(Harness& h) {
  power_up(h);
  check_identity(h);
  allow_drops(h);
  h.sink.set_stall(0.25);

  Noise noise(h.patch, 13);
  noise.set_rates(0.03, 0.03);
  noise.set_distance(3);
  h.cuts = default_cuts(h.patch, 3);

  uint64_t phase = 0;
  h.on_cycle = [&h, &phase] {
    phase++;
    h.sink.set_hold(phase % 3000 < 1200);
  };

  uint32_t round = 0;
  arm(h, h.default_bank(3, 3), round);
  for (int segment = 0; segment < 12; segment++) {
    h.pacing.back_to_back = segment % 2 == 1;
    send_segment(h, noise, round, h.random.range(15, 35));
    h.run_until([&h] { return h.source.queued() < 8; }, 100000, "source below 8 packets");
  }
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  h.on_cycle = nullptr;
  h.sink.set_hold(false);
  h.pacing.back_to_back = false;
  finish(h, 200000);
  if (h.scoreboard.holes() == 0) h.fail("the pool never overran");
}

// Traffic starts once the memories are initialized, because at full size
// the bound on initialization is longer than the pool holds at one round
// per 96 cycles
void noisy_d17(Harness& h) {
  power_up(h);
  check_identity(h);
  h.wait(2 * 2 * h.patch.max_distance() * h.patch.stab_max());
  h.set_next_slot(h.cycle());
  h.sink.set_stall(0.1);

  Noise noise(h.patch, 17);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);
  uint32_t round = 77;
  for (int segment = 0; segment < 5; segment++) send_segment(h, noise, round, 40);
  finish(h, 200000);
}

// Traffic from the first cycles after reset backs up in the pool while the
// memories are initialized, so drops are declared from the records
void backlog_d17(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.check_syndrome = false;
  h.sink.set_stall(0.1);

  Noise noise(h.patch, 17);
  noise.set_rates(0.004, 0.004);
  noise.set_junk(true);
  uint32_t round = 77;
  for (int segment = 0; segment < 3; segment++) send_segment(h, noise, round, 40);
  finish(h, 200000);
  h.note("records with HOLE " + std::to_string(h.scoreboard.holes()));
}

// -----------------------------------------------------------------------------
// Boundaries and dead stabilizers
// -----------------------------------------------------------------------------
// One data or measurement error per patch on the boundary of a distance-3
// patch must never give a logical failure.
void boundary_d3(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 13);
  noise.set_distance(3);
  h.cuts = default_cuts(h.patch, 3);

  uint32_t round = 40;
  arm(h, h.default_bank(3, 3), round);

  const int when[4] = {0, 2, 4, 7};
  int segments = 0;
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      if (row == 1 && col == 1) continue;
      for (int type = 0; type < 2; type++) {
        const int at = when[h.random.below(4)];
        for (int i = 0; i < 8; i++) {
          if (i == at) noise.force_data_flip(row, col, type == 0, type == 1);
          h.send_noisy(noise, round++, i == 7);
        }
        segments++;
      }
    }
  }

  // measurement errors on boundary stabilizers, in the first and last layers too
  const int positions[2][2] = {{h.patch.position(GRAPH_X, 0, 0), h.patch.position(GRAPH_X, 3, 0)},
                               {h.patch.position(GRAPH_Z, 1, 0), h.patch.position(GRAPH_Z, 2, 1)}};
  for (int graph = 0; graph < 2; graph++) {
    for (int which = 0; which < 2; which++) {
      for (int at : {0, 3, 6}) {
        for (int i = 0; i < 8; i++) {
          if (i == at) noise.force_measurement_flips(graph, {positions[graph][which]});
          h.send_noisy(noise, round++, i == 7);
        }
        segments++;
      }
    }
  }

  finish(h, 300000);
  if (h.judge.failures(0) + h.judge.failures(1) != 0) h.fail("logical failure from a single boundary error at d = 3");
  if (h.judge.finals() != segments) h.fail("not every final readout was judged");
}

void dead_stabilizer_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.2);
  h.check_syndrome = false;

  cqm::Bank bank = h.default_bank(5, 5);
  bank.dead_stab[GRAPH_X][h.patch.position(GRAPH_X, 1, 0)] = true;   // plaquette (1, 1)
  bank.dead_stab[GRAPH_Z][h.patch.position(GRAPH_Z, 1, 0)] = true;   // plaquette (1, 0)

  Noise noise(h.patch, 14);
  noise.set_rates(0.015, 0.015);
  noise.set_junk(true);
  uint32_t round = 3;
  arm(h, bank, round);
  for (int segment = 0; segment < 10; segment++) send_segment(h, noise, round, h.random.range(15, 40));
  finish(h, 300000);
}

// -----------------------------------------------------------------------------
// Sequence errors
// -----------------------------------------------------------------------------
// Rounds skipped by 1, 3, 64 (largest gap) and 65 (a jump the next round confirms)
void missing_round_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 15);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 0x7FFFFFF0u;

  for (int skip : {1, 3, 64, 65}) {
    send_rounds(h, noise, round, 12);
    for (int i = 0; i < skip; i++) {
      noise.next(false);
      round++;
    }
    send_segment(h, noise, round, 20);
  }

  finish(h, 300000);
}

// Exact repeat, repeat with other data, stale number and a repeated final
void repeat_round_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 16);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 5000;

  send_rounds(h, noise, round, 12);
  Packet last = noisy_packet(h, noise, round++, false);
  h.send(last);
  Packet copy = h.make_packet(last.round, last.beats, false);
  h.send(copy);
  Packet other = h.make_packet(last.round, std::vector<uint64_t>(h.patch.packet_beats(), ~0ULL), false);
  h.send(other);
  send_rounds(h, noise, round, 6);
  h.send(h.make_packet(round - 5, std::vector<uint64_t>(h.patch.packet_beats(), 0x5555555555555555ULL), false));
  send_segment(h, noise, round, 15);
  h.send(h.make_packet(round - 1, std::vector<uint64_t>(h.patch.packet_beats(), 0), true));
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// A round number with bit 20 flipped, then one with bit 31 flipped
void corrupt_round_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 18);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 300;

  send_rounds(h, noise, round, 15);
  h.send(noisy_packet(h, noise, round ^ (1u << 20), false));
  round++;
  send_segment(h, noise, round, 20);

  send_rounds(h, noise, round, 7);
  h.send(noisy_packet(h, noise, round ^ (1u << 31), false));
  round++;
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// The corrupted number claims the pending bank and is discarded; the next
// genuine round activates it. Then a pending bank named ten rounds ahead.
void corrupt_round_pending_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 19);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 900;

  send_rounds(h, noise, round, 4);
  arm(h, h.default_bank(5, SUSTAIN_WINDOW_MIN[5]), round + 8);
  send_rounds(h, noise, round, 7);
  h.send(noisy_packet(h, noise, round ^ (1u << 20), false));
  round++;
  send_segment(h, noise, round, 25);

  wait_shadow_free(h, 60000);
  send_rounds(h, noise, round, 2);
  arm(h, h.default_bank(5, SUSTAIN_WINDOW_MIN[5]), round + 12);
  send_rounds(h, noise, round, 4);
  h.send(noisy_packet(h, noise, round ^ (1u << 20), false));
  round++;
  send_segment(h, noise, round, 30);
  finish(h, 200000);
}

// Short and long packets, and the interrupt of MALFORMED
void malformed_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 20);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 70;
  const int beats = h.patch.packet_beats();

  if (h.write(CQ_REG_IRQ_ENABLE, CQ_ERR_MALFORMED)) h.fail("IRQ_ENABLE write met PSLVERR");
  send_rounds(h, noise, round, 10);
  h.run_until([&h] { return h.source.idle(); }, 5000, "source idle");
  if (h.irq()) h.fail("irq high before any enabled error");

  // short packet carrying the next round number
  Packet short_packet = h.make_packet(round, std::vector<uint64_t>(beats - 1, 0x0F0F0F0F0F0F0F0FULL), false);
  h.send(short_packet);
  h.run_until([&h] { return h.source.idle(); }, 5000, "short packet sent");
  h.wait(3);
  if (!h.irq()) h.fail("irq low after a malformed packet with MALFORMED enabled");
  h.wait(20);
  if (!h.irq()) h.fail("irq dropped without a clearing write");
  if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_ALL)) h.fail("ERR_STATUS write met PSLVERR");
  h.wait(3);
  if (h.irq()) h.fail("irq still high after ERR_STATUS was cleared");

  send_rounds(h, noise, round, 5);

  // long packet, then the same number again at the right length
  std::vector<uint64_t> long_beats = noise.next(false).beats;
  long_beats.push_back(0xFFFFFFFFFFFFFFFFULL);
  h.send(h.make_packet(round, long_beats, false));
  send_rounds(h, noise, round, 5);

  // one-beat packet and two malformed in a row
  h.send(h.make_packet(round, std::vector<uint64_t>(1, 0), false));
  h.send(h.make_packet(round, std::vector<uint64_t>(beats + 3, 0), false));
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// -----------------------------------------------------------------------------
// Reconfiguration
// -----------------------------------------------------------------------------
// 5 to 3 and back to 5 with new windows, measurement errors in the last round
// of each old epoch
void reconfig_distance_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 21);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);
  uint32_t round = 500;

  send_segment(h, noise, round, 25);
  send_rounds(h, noise, round, 20);
  cqm::Bank small = h.default_bank(3, SUSTAIN_WINDOW_MIN[3]);
  mask_activation(h, small, 5);
  arm(h, small, round + 1);
  send_rounds(h, noise, round, 1);
  noise.force_measurement_flips(GRAPH_X, {h.patch.position(GRAPH_X, 1, 0), h.patch.position(GRAPH_X, 3, 0)});
  noise.force_measurement_flips(GRAPH_Z, {h.patch.position(GRAPH_Z, 1, 0), h.patch.position(GRAPH_Z, 2, 1)});
  send_rounds(h, noise, round, 1);

  // distance 3 from here
  noise.set_distance(3);
  h.cuts = default_cuts(h.patch, 3);
  h.check_syndrome = false;
  send_segment(h, noise, round, 20);
  h.check_syndrome = true;
  send_segment(h, noise, round, 20);
  send_rounds(h, noise, round, 30);

  wait_shadow_free(h, 60000);
  cqm::Bank large = h.default_bank(5, SUSTAIN_WINDOW_MIN[5]);
  mask_activation(h, large, 3);
  const uint32_t switch_round = round + 3;
  arm(h, large, switch_round);
  send_rounds(h, noise, round, 2);
  noise.force_measurement_flips(GRAPH_X, {h.patch.position(GRAPH_X, 2, 0)});
  noise.force_measurement_flips(GRAPH_Z, {h.patch.position(GRAPH_Z, 2, 1), h.patch.position(GRAPH_Z, 1, 1)});
  send_rounds(h, noise, round, 1);

  noise.set_distance(5);
  h.cuts = default_cuts(h.patch, 5);
  h.check_syndrome = false;
  send_segment(h, noise, round, 30);
  h.check_syndrome = true;
  send_segment(h, noise, round, 30);
  finish(h, 300000);
}

// Random banks armed under traffic, some of them invalid
void reconfig_random_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.3);
  h.check_syndrome = false;
  Noise noise(h.patch, 26);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);
  uint32_t round = 1;
  int distance = h.patch.max_distance();
  int activations = 0;
  int rejections = 0;

  send_rounds(h, noise, round, 12);
  for (int change = 0; change < 40; change++) {
    wait_shadow_free(h, 100000);
    const int next_distance = h.random.chance(0.5) ? 3 : 5;
    cqm::Bank bank =
        h.default_bank(next_distance, h.random.range(SUSTAIN_WINDOW_MIN[next_distance], h.patch.max_distance()));
    mask_activation(h, bank, distance);
    for (int graph = 0; graph < 2; graph++) {
      for (int n = 0; n < h.patch.qubit_max(); n++) bank.spatial_class[graph][n] = h.random.below(4);
      for (int pos = 0; pos < h.patch.stab_max(); pos++) {
        bank.time_class[graph][pos] = h.random.below(4);
        bank.dead_stab[graph][pos] = h.patch.present(graph, next_distance, pos) && h.random.chance(0.03);
      }
    }
    for (int row = 0; row < next_distance; row++) {
      for (int col = 0; col < next_distance; col++)
        bank.dead_qubit[h.patch.fixed_index(row, col)] = h.random.chance(0.02);
    }

    // an invalid bank now and then, rejected whole
    const bool invalid = h.random.chance(0.15);
    if (invalid) {
      if (h.random.chance(0.5)) bank.distance = 4;
      else bank.window = 0;
    }

    if (h.write_bank(bank) != 0) h.fail("shadow bank write met PSLVERR");
    const uint32_t switch_round = round + static_cast<uint32_t>(h.random.range(2, 20));
    if (h.write(CQ_REG_ACT_ROUND, switch_round)) h.fail("ACT_ROUND write met PSLVERR");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
    h.wait(VALIDATE_WAIT);
    const uint32_t state = h.arm_state();
    if (invalid != (state == CQ_ARM_IDLE)) h.fail("arm state " + std::to_string(state) + " after arming");
    rejections += invalid ? 1 : 0;

    // rounds up to the switch, a final readout now and then
    while (round != switch_round) h.send_noisy(noise, round++, h.random.chance(0.05));
    if (!invalid) {
      distance = next_distance;
      noise.set_distance(distance);
      h.cuts = default_cuts(h.patch, distance);
      activations++;
    }
    send_rounds(h, noise, round, h.random.range(1, 10));
  }
  send_segment(h, noise, round, 20);
  finish(h, 400000);
  h.note(std::to_string(activations) + " activations, " + std::to_string(rejections) + " rejections");
}

// Epoch closures that carry into the first slice of the new epoch. The
// engines are idle when the activation round arrives, so the closure is
// formed and dispatched as that slice is allocated, while its pool copy is
// still landing. Every other activation round is also a final readout, whose
// window of one layer is formed on allocation as well and takes the carries
// on its only layer.
void reconfig_closure_carry_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 32);
  const double rate = 0.004;
  noise.set_rates(rate, rate);
  const int window = SUSTAIN_WINDOW_MIN[5];
  uint32_t round = 3000;
  int carrying = 0;

  const auto decoded = h.model.on_decode;
  h.model.on_decode = [&carrying, decoded](const cqm::Model::Decode& decode) {
    decoded(decode);
    if (decode.geometry.top == cqm::TOP_OPEN_CARRY && !decode.result.carries.empty()) carrying++;
  };

  // Interior plaquettes, one time edge below the open top
  const std::vector<int> flips[2] = {
      {h.patch.position(GRAPH_X, 1, 1), h.patch.position(GRAPH_X, 3, 0)},
      {h.patch.position(GRAPH_Z, 2, 0), h.patch.position(GRAPH_Z, 2, 1)}};

  send_segment(h, noise, round, 2 * window + 3);
  for (int change = 0; change < 12; change++) {
    wait_shadow_free(h, 100000);
    cqm::Bank bank = h.default_bank(5, window);
    random_classes(h, bank);
    const uint32_t switch_round = round + 3 + static_cast<uint32_t>(change % 4);
    arm(h, bank, switch_round);

    noise.set_rates(0.0, 0.0);
    while (round + 1 != switch_round) h.send_noisy(noise, round++, false);
    noise.force_measurement_flips(GRAPH_X, flips[GRAPH_X]);
    noise.force_measurement_flips(GRAPH_Z, flips[GRAPH_Z]);
    h.send_noisy(noise, round++, false);

    // engines idle, then the activation round at once
    h.run_until([&h] { return h.source.idle(); }, 20000, "last round of the old epoch");
    h.wait(3000);
    h.set_next_slot(h.cycle());
    noise.set_rates(rate, rate);
    h.send_noisy(noise, round++, change % 2 == 0);
    send_rounds(h, noise, round, 2 * window + change % 3);
  }
  send_segment(h, noise, round, 2 * window);
  finish(h, 300000);
  h.model.on_decode = decoded;

  if (h.model.epoch() != 12) h.fail("expected 12 activations, epoch " + std::to_string(h.model.epoch()));
  if (carrying == 0) h.fail("no epoch closure carried");
  h.note(std::to_string(carrying) + " carrying epoch closures");
}

// Writes to a locked bank fail; the old bank is rewritten in the first
// transfer after its last record leaves, with TREADY low
void locked_bank_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 22);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 200;

  send_rounds(h, noise, round, 10);
  const uint32_t switch_round = round + 14;
  arm(h, h.default_bank(5, SUSTAIN_WINDOW_MIN[5]), switch_round);

  // pending bank and ACT_ROUND are locked
  if (!h.write(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY, 0x0303)) h.fail("write to the pending bank was accepted");
  if (!h.write(CQ_REG_ACT_ROUND, 1)) h.fail("ACT_ROUND write accepted while PENDING");
  if (!h.write(CQ_ACTIVE_BASE + CQ_BANK_GEOMETRY, 0x0303)) h.fail("write to the active window was accepted");

  h.sink.set_hold(true);
  send_rounds(h, noise, round, 24);
  h.run_until([&h] { return h.model.epoch() == 1; }, 20000, "activation of epoch 1");

  // release the old epoch one record at a time
  int attempts = 0;
  while (h.write(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY, 0x0303)) {
    if (++attempts > 200) h.fail("old bank never unlocked");
    release_one_record(h);
  }
  h.note("old bank unlocked after " + std::to_string(attempts) + " refused writes");

  cqm::Bank small = h.default_bank(3, 3);
  mask_activation(h, small, 5);
  if (h.write_bank(small) != 0) h.fail("rewrite of the unlocked bank met PSLVERR");
  const uint32_t geometry = h.read(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY);
  if (geometry != 0x0303u) h.fail("shadow geometry reads " + std::to_string(geometry) + " after the rewrite");
  h.wait(50);
  h.sink.set_hold(false);
  h.sink.set_stall(0.3);

  if (h.write(CQ_REG_ACT_ROUND, round + 4)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  send_rounds(h, noise, round, 4);
  noise.set_distance(3);
  h.cuts = default_cuts(h.patch, 3);
  h.check_syndrome = false;
  send_segment(h, noise, round, 20);
  h.check_syndrome = true;
  send_segment(h, noise, round, 20);
  finish(h, 300000);
}

// Sweeps the completion of CTRL.ARM, then of CTRL.DISARM, across the first
// beat of the named round
void arm_race_d5(Harness& h) {
  power_up(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 23);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 10;
  send_rounds(h, noise, round, 12);

  auto named_round = [&](int inside_gap) {
    send_rounds(h, noise, round, 2);
    Packet packet = noisy_packet(h, noise, round++, false);
    if (inside_gap > 0 && packet.gaps.size() > 1) packet.gaps[1] = inside_gap;
    h.send(packet);
    return packet;
  };

  std::map<uint32_t, uint64_t> first_cycles;
  h.on_packet_start = [&first_cycles](const Packet& packet) { first_cycles[packet.round] = packet.first_cycle; };

  // The write must act exactly offset cycles after the first beat
  auto check_timing = [&](const Packet& packet, const std::shared_ptr<ApbTransfer>& transfer, int offset) {
    h.run_until([&] { return transfer->done && first_cycles.count(packet.round); }, 5000, "named round and write");
    if (first_cycles[packet.round] != packet.not_before)
      h.fail("named round started in cycle " + std::to_string(first_cycles[packet.round]) + ", planned " +
             std::to_string(packet.not_before));
    const uint64_t acted = transfer->cycle - APB_WAIT_STATES;
    if (acted != packet.not_before + static_cast<uint64_t>(offset))
      h.fail("control write acted in cycle " + std::to_string(acted) + ", planned " +
             std::to_string(packet.not_before + offset));
  };

  for (int offset = -8; offset <= 2; offset++) {
    wait_shadow_free(h, 60000);
    h.run_until([&h] { return h.apb.idle(); }, 1000, "APB idle");
    const uint32_t epoch_before = static_cast<uint32_t>(h.model.epoch());
    Packet packet = named_round(0);
    h.write(CQ_REG_ACT_ROUND, packet.round);
    auto transfer = h.queue_write(CQ_REG_CTRL, CQ_CTRL_ARM, 0xF, packet.not_before + offset - 1);
    check_timing(packet, transfer, offset);
    send_rounds(h, noise, round, 3);
    h.run_until([&h] { return h.source.idle(); }, 5000, "rounds after the named round");
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    h.note("ARM at offset " + std::to_string(offset) + ": epoch " + std::to_string(epoch_before) + " -> " +
           std::to_string(h.model.epoch()) + ", reason " +
           std::to_string((status & CQ_ARM_STATUS_REASON_MASK) >> CQ_ARM_STATUS_REASON_SHIFT));
  }

  for (int offset = -3; offset <= 6; offset++) {
    wait_shadow_free(h, 60000);
    const uint32_t epoch_before = static_cast<uint32_t>(h.model.epoch());
    const uint32_t act_round = round + 2;
    if (h.write(CQ_REG_ACT_ROUND, act_round)) h.fail("ACT_ROUND write met PSLVERR");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
    h.wait_arm_state(CQ_ARM_PENDING, 100);
    h.run_until([&h] { return h.apb.idle(); }, 1000, "APB idle");
    Packet packet = named_round(3);
    if (packet.round != act_round) h.fail("named round out of step");
    auto transfer = h.queue_write(CQ_REG_CTRL, CQ_CTRL_DISARM, 0xF, packet.not_before + offset - 1);
    check_timing(packet, transfer, offset);
    send_rounds(h, noise, round, 3);
    h.run_until([&h] { return h.source.idle(); }, 5000, "rounds after the named round");
    h.read(CQ_REG_ARM_STATUS);
    h.note("DISARM at offset " + std::to_string(offset) + ": epoch " + std::to_string(epoch_before) + " -> " +
           std::to_string(h.model.epoch()));
  }

  h.on_packet_start = nullptr;
  send_segment(h, noise, round, 12);
  finish(h, 200000);
}

// -----------------------------------------------------------------------------
// Reset and backpressure
// -----------------------------------------------------------------------------
// Reset with an APB read and a first beat as early as the ports allow. The
// read acts in the first cycle after reset and completes in the second. The
// first beat is taken in the second, because TREADY leaves a flop.
void reset_into_traffic(Harness& h, Noise& noise, uint32_t first_round, int cycles) {
  const uint64_t first_after = h.cycle() + static_cast<uint64_t>(cycles);
  const uint64_t first_beat = first_after + 1;
  h.assert_reset(cycles);
  h.step();
  noise.new_patch();
  h.set_next_slot(first_beat);
  auto transfer = h.queue_read(CQ_REG_ID, first_after - 1);
  Packet packet = noisy_packet(h, noise, first_round, false);
  packet.not_before = first_beat;
  packet.gaps.assign(packet.beats.size(), 0);
  h.send(packet);
  h.set_next_slot(first_beat + 96);

  bool first_beat_seen = false;
  h.on_packet_start = [&h, &first_beat_seen, first_beat](const Packet& sent) {
    if (sent.first_cycle != first_beat) h.fail("first beat after reset taken in cycle " + std::to_string(sent.first_cycle));
    first_beat_seen = true;
  };
  h.wait_transfer(transfer);
  h.run_until([&first_beat_seen] { return first_beat_seen; }, 1000, "first beat after reset");
  h.on_packet_start = nullptr;
  if (transfer->cycle != first_after + APB_WAIT_STATES)
    h.fail("APB read after reset completed in cycle " + std::to_string(transfer->cycle) + ", wanted " +
           std::to_string(first_after + APB_WAIT_STATES));
  if (transfer->rdata != CQ_ID_VALUE) h.fail("ID read in the first cycle after reset returned " + std::to_string(transfer->rdata));
}

void reset_mid_traffic_d5(Harness& h) {
  Noise noise(h.patch, 24);
  noise.set_rates(0.015, 0.015);
  h.sink.set_stall(0.5);

  // power-up reset straight into traffic
  reset_into_traffic(h, noise, 1, 6);
  uint32_t round = 2;
  send_segment(h, noise, round, 30);
  send_rounds(h, noise, round, 40);

  // reset while a record is half sent and rounds are queued
  h.run_until([&h] { return h.source.queued() < 20; }, 20000, "first segment sent");
  h.run_until([&h] { return h.sink.receiving(); }, 20000, "record half sent");
  h.note("reset with a record half sent, " + std::to_string(h.records_seen()) + " records so far");
  round = 0xFFFFFFF0u;
  reset_into_traffic(h, noise, round++, 3);
  h.read(CQ_REG_CNT_ACCEPTED);
  h.read(CQ_REG_ERR_STATUS);
  send_segment(h, noise, round, 30);
  send_segment(h, noise, round, 25);
  send_rounds(h, noise, round, 30);

  // reset between the beats of a packet
  h.run_until([&h] { return h.source.queued() < 10; }, 20000, "second run sent");
  h.run_until([&h] { return h.source.in_packet(); }, 20000, "packet in flight");
  h.note("reset inside a packet, " + std::to_string(h.records_seen()) + " records so far");
  round = 42;
  reset_into_traffic(h, noise, round++, 2);
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// Reset cycles of one reset, counted from its first
struct ResetWindow {
  uint64_t first = 0;
  int cycles = 0;

  uint64_t first_after() const { return first + static_cast<uint64_t>(cycles); }
  std::string where(uint64_t cycle) const {
    return "reset cycle " + std::to_string(cycle - first) + " of " + std::to_string(cycles) + " (cycle " +
           std::to_string(cycle) + ")";
  }
};

// Steps up to the cycle before first, then holds rst_n low from first on
void reset_at(Harness& h, ResetWindow& reset, uint64_t first, int cycles) {
  if (h.cycle() > first) h.fail("reset planned for cycle " + std::to_string(first) + " already passed");
  while (h.cycle() < first) h.step();
  reset.first = first;
  reset.cycles = cycles;
  h.assert_reset(cycles);
  h.step();
}

// Resets that find the source with TVALID high, its beat held through every
// reset cycle by a master outside the reset. Either the last beat of a packet
// whose first beat was taken just before reset, or the first beat of a packet
// whose TVALID rises in the first reset cycle. The next packet is offered from
// the first cycle after reset, where TREADY is still low, and its first beat
// is taken in the second.
void reset_source_held_d5(Harness& h) {
  power_up(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  h.sink.set_stall(0.2);
  h.source.set_hold_in_reset(true);
  Noise noise(h.patch, 38);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);
  const int beats = h.patch.packet_beats();

  ResetWindow reset;
  int offered = 0;
  h.on_levels = [&](const Harness::PortLevels& levels) {
    if (!levels.reset) return;
    if (levels.in_valid) offered++;
    if (levels.in_valid && levels.in_ready) h.fail("input beat taken in " + reset.where(levels.cycle));
  };

  std::map<uint32_t, uint64_t> first_cycles;
  h.on_packet_start = [&first_cycles](const Packet& packet) { first_cycles[packet.round] = packet.first_cycle; };

  uint32_t round = 100;
  send_segment(h, noise, round, 20);

  const struct {
    int held_beat;
    int cycles;
  } cases[4] = {{beats - 1, 1}, {0, 1}, {beats - 1, 3}, {0, 2}};
  for (const auto& entry : cases) {
    send_rounds(h, noise, round, 8);
    h.run_until([&h] { return h.source.idle(); }, 5000, "rounds before the reset");

    // the packet cut by reset, with its earlier beats taken back to back
    const uint64_t first = h.cycle() + 10;
    Packet cut = noisy_packet(h, noise, round++, false);
    cut.gaps.assign(cut.beats.size(), 0);
    cut.not_before = first - static_cast<uint64_t>(entry.held_beat);
    if (entry.held_beat == 0) {
      cut.not_before = first - 1;
      cut.gaps[0] = 1;
    }
    h.send(cut);

    offered = 0;
    reset_at(h, reset, first, entry.cycles);
    const std::string what = "beat " + std::to_string(entry.held_beat) + " held through " +
                             std::to_string(entry.cycles) + " reset cycles";
    if (entry.held_beat > 0 && first_cycles[cut.round] != cut.not_before)
      h.fail(what + ": first beat of the cut packet taken in cycle " + std::to_string(first_cycles[cut.round]) +
             ", planned " + std::to_string(cut.not_before) + ", case not reached");

    // first beat of the next packet offered in the first cycle after reset
    noise.new_patch();
    const uint64_t first_after = reset.first_after();
    Packet next = noisy_packet(h, noise, round++, false);
    next.not_before = first_after;
    next.gaps.assign(next.beats.size(), 0);
    h.send(next);
    h.set_next_slot(first_after + 96);
    send_segment(h, noise, round, 12);
    h.run_until([&] { return first_cycles.count(next.round) != 0; }, 1000, "first beat after reset");
    if (offered != entry.cycles)
      h.fail(what + ": TVALID high in " + std::to_string(offered) + " of the reset cycles, case not reached");
    if (first_cycles[next.round] != first_after + 1)
      h.fail(what + ": first beat after reset taken in cycle " + std::to_string(first_cycles[next.round]) +
             ", expected " + std::to_string(first_after + 1) + ", the second cycle after reset");

    // the stall of the first cycle after reset sets BACKPRESSURE
    const uint32_t errors = h.read(CQ_REG_ERR_STATUS);
    if (!(errors & CQ_ERR_BACKPRESSURE))
      h.fail(what + ": BACKPRESSURE clear after TVALID met TREADY low in the first cycle after reset");
    if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_ALL)) h.fail("ERR_STATUS write met PSLVERR");
    h.note(what + ": no beat taken in reset, first beat after reset in cycle " +
           std::to_string(first_cycles[next.round]));
  }

  h.on_packet_start = nullptr;
  h.on_levels = nullptr;
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// APB transfers with their setup cycle at a given offset from the first
// reset cycle, in resets of one and three cycles. pready must stay low in
// every reset cycle, and every transfer must act in the first cycle after
// reset and complete in the second. Writes and reads of ACT_ROUND alternate,
// so a write that acted only before reset and a read that sampled the
// register before reset both show.
void reset_apb_held(Harness& h, const std::vector<int>& offsets, uint64_t noise_seed) {
  power_up(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, noise_seed);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);

  ResetWindow reset;
  uint64_t access_from = 0;
  bool was_access = false;
  h.on_levels = [&](const Harness::PortLevels& levels) {
    if (levels.apb_access && !was_access) access_from = levels.cycle;
    was_access = levels.apb_access;
    if (levels.reset && levels.pready) h.fail("pready high in " + reset.where(levels.cycle));
  };

  uint32_t round = 200;
  send_segment(h, noise, round, 15);

  int index = 0;
  for (int cycles : {1, 3}) {
    for (int offset : offsets) {
      if (offset >= cycles) continue;
      const bool write = index % 2 == 0;
      const uint32_t before = 0x1000u + static_cast<uint32_t>(index);
      const uint32_t value = 0xA5000000u + static_cast<uint32_t>(index);
      index++;

      send_rounds(h, noise, round, 6);
      if (h.write(CQ_REG_ACT_ROUND, before)) h.fail("ACT_ROUND write met PSLVERR");
      const uint64_t first = h.cycle() + 200;
      const int64_t setup = static_cast<int64_t>(first) + offset;
      auto transfer = write ? h.queue_write(CQ_REG_ACT_ROUND, value, 0xF, static_cast<uint64_t>(setup))
                            : h.queue_read(CQ_REG_ACT_ROUND, static_cast<uint64_t>(setup));
      const std::string what = std::string(write ? "write" : "read") + " with setup " + std::to_string(offset) +
                               " cycles from the first of " + std::to_string(cycles) + " reset cycles";
      h.note(what + ", setup in cycle " + std::to_string(setup) + ", reset from cycle " + std::to_string(first));
      reset_at(h, reset, first, cycles);

      noise.new_patch();
      h.set_next_slot(reset.first_after());
      send_segment(h, noise, round, 12);
      h.wait_transfer(transfer);
      if (static_cast<int64_t>(access_from) != setup + 1)
        h.fail(what + ": first access cycle " + std::to_string(access_from) + ", planned " +
               std::to_string(setup + 1) + ", case not reached");
      if (transfer->cycle != reset.first_after() + APB_WAIT_STATES)
        h.fail(what + ": completed in cycle " + std::to_string(transfer->cycle) + ", expected " +
               std::to_string(reset.first_after() + APB_WAIT_STATES) + ", the second cycle after reset");
      if (transfer->pslverr) h.fail(what + ": PSLVERR");

      // ACT_ROUND is 0 after reset, and the held write acts after it
      if (write) {
        const uint32_t seen = h.read(CQ_REG_ACT_ROUND);
        if (seen != value) h.fail(what + ": ACT_ROUND reads " + std::to_string(seen) + " after the transfer");
      } else if (transfer->rdata != 0) {
        h.fail(what + ": returned " + std::to_string(transfer->rdata) + ", the value before reset");
      }
      h.note(what + ": completed in cycle " + std::to_string(transfer->cycle) + ", the second cycle after reset");
    }
  }

  h.on_levels = nullptr;
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// Setup one cycle before reset up to the last reset cycle
void reset_apb_held_d5(Harness& h) { reset_apb_held(h, {-1, 0, 1, 2}, 39); }

// Setup two cycles before reset, so the transfer acts before reset and its
// second access cycle is the first reset cycle
void reset_apb_cut_d5(Harness& h) { reset_apb_held(h, {-2}, 42); }

// Resets while a record is half sent. The sink either holds TREADY low with
// the next beat waiting, or keeps TREADY high through reset, so a beat shown
// in reset would be taken. m_axis_tvalid must be low in every reset cycle.
// The record cut off never completes, the counters and the backlog read
// zero from the first cycle after reset, and the first record after reset
// is that of the first round sent after it.
void reset_record_held_d5(Harness& h) {
  power_up(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 40);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);

  ResetWindow reset;
  bool waiting = false;
  h.on_levels = [&](const Harness::PortLevels& levels) {
    waiting = levels.out_valid && !levels.out_ready;
    if (levels.reset && levels.out_valid) h.fail("m_axis_tvalid high in " + reset.where(levels.cycle));
    if (levels.cycle == reset.first_after() && levels.out_valid)
      h.fail("m_axis_tvalid high in the first cycle after reset");
  };

  bool after_reset = false;
  uint32_t first_after_reset = 0;
  const auto forward = h.sink.on_record;
  h.sink.on_record = [&](const SinkRecord& record) {
    if (after_reset) {
      first_after_reset = static_cast<uint32_t>(record.beats[0] & CQ_RECORD_ROUND_MASK);
      after_reset = false;
    }
    forward(record);
  };

  uint32_t round = 300;
  send_segment(h, noise, round, 20);

  const struct {
    bool ready_in_reset;
    int cycles;
  } cases[4] = {{false, 1}, {true, 1}, {false, 3}, {true, 2}};
  for (const auto& entry : cases) {
    send_rounds(h, noise, round, 14);
    h.run_until([&h] { return h.source.queued() < 4; }, 5000, "rounds before the reset");

    // the first beat of a record taken, then the reset point
    h.run_until([&h] { return h.sink.receiving(); }, 20000, "record half sent");
    if (!entry.ready_in_reset) {
      h.sink.set_hold(true);
      h.run_until([&waiting] { return waiting; }, 200, "record beat waiting for TREADY");
    }
    const uint64_t records = h.records_seen();
    h.sink.set_ready_in_reset(entry.ready_in_reset);

    // the first read sets up in the last reset cycle and acts in the first after
    const uint64_t first_after = h.cycle() + static_cast<uint64_t>(entry.cycles);
    auto sent = h.queue_read(CQ_REG_CNT_RECORDS, first_after - 1);
    auto backlog = h.queue_read(CQ_REG_BACKLOG, first_after);
    auto latency = h.queue_read(CQ_REG_WORST_LATENCY, first_after);
    reset_at(h, reset, h.cycle(), entry.cycles);

    const std::string what = std::string(entry.ready_in_reset ? "TREADY high" : "beat waiting") + " into " +
                             std::to_string(entry.cycles) + " reset cycles";
    noise.new_patch();
    const uint32_t first_round = round;
    Packet next = noisy_packet(h, noise, round++, false);
    next.not_before = first_after;
    h.send(next);
    h.set_next_slot(first_after + 96);
    send_segment(h, noise, round, 12);

    while (h.in_reset()) h.step();
    h.sink.set_hold(false);
    h.sink.set_ready_in_reset(false);
    after_reset = true;
    h.wait_transfer(latency);
    if (h.records_seen() != records) h.fail(what + ": a record completed in reset");
    if (sent->cycle != first_after + APB_WAIT_STATES)
      h.fail(what + ": CNT_RECORDS read completed in cycle " + std::to_string(sent->cycle) + ", expected " +
             std::to_string(first_after + APB_WAIT_STATES));
    if (sent->rdata != 0 || backlog->rdata != 0 || latency->rdata != 0)
      h.fail(what + ": CNT_RECORDS " + std::to_string(sent->rdata) + ", BACKLOG " + std::to_string(backlog->rdata) +
             ", WORST_LATENCY " + std::to_string(latency->rdata) + " after reset, expected zero");
    h.run_until([&after_reset] { return !after_reset; }, 20000, "first record after reset");
    if (first_after_reset != first_round)
      h.fail(what + ": first record after reset is of round " + std::to_string(first_after_reset) + ", expected " +
             std::to_string(first_round));
    h.note(what + ": record cut off, first record after reset of round " + std::to_string(first_round));
  }

  h.on_levels = nullptr;
  h.sink.on_record = forward;
  send_segment(h, noise, round, 20);
  finish(h, 200000);
}

// Bursts with long TREADY stalls fill the pool, and paced rounds after each
// burst let it drain, so holes end both inside a patch and at a final
void backpressure_pool_d5(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.check_syndrome = false;
  h.sink.set_stall(0.6);

  Noise noise(h.patch, 25);
  noise.set_rates(0.02, 0.02);
  noise.set_junk(true);
  uint32_t round = 64;

  // TREADY held low for long stretches now and then
  uint64_t phase = 0;
  h.on_cycle = [&h, &phase] {
    phase++;
    h.sink.set_hold(phase % 3000 < 1200);
  };

  for (int segment = 0; segment < 10; segment++) {
    const int burst = h.random.range(10, 60);
    const int paced = segment % 3 == 2 ? 0 : h.random.range(10, 30);
    h.pacing.back_to_back = true;
    for (int i = 0; i < burst + paced; i++) {
      if (i == burst) h.pacing.back_to_back = false;
      h.send_noisy(noise, round++, i == burst + paced - 1);
    }
    h.run_until([&h] { return h.source.queued() < 10; }, 100000, "source below 10 packets");
  }
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  h.on_cycle = nullptr;
  h.sink.set_hold(false);
  finish(h, 400000);
  h.note("records with HOLE " + std::to_string(h.scoreboard.holes()) + ", with SPAN " +
         std::to_string(h.scoreboard.status_seen(cqm::STATUS_SPAN)) + ", sink stall cycles " +
         std::to_string(h.sink.stall_cycles()));
  if (h.scoreboard.holes() == 0 || h.scoreboard.status_seen(cqm::STATUS_SPAN) == 0)
    h.fail("the pool never overran into a stored round, so the backlog case was not reached");
}

// -----------------------------------------------------------------------------
// Activation, masks and overrun
// -----------------------------------------------------------------------------
// Every position present at a distance, as a packet bit mask
std::vector<uint64_t> all_present(Harness& h, int distance) {
  std::vector<uint64_t> mask(h.patch.packet_beats(), 0);
  for (int graph = 0; graph < 2; graph++) {
    for (int pos = 0; pos < h.patch.stab_max(); pos++) {
      if (h.patch.present(graph, distance, pos))
        mask[graph * h.patch.stab_beats() + pos / 64] |= uint64_t{1} << (pos % 64);
    }
  }
  return mask;
}

// Noisy round with some measured bits inverted on top of the truth
void send_offset(Harness& h, Noise& noise, uint32_t round, bool final, const std::vector<uint64_t>& offset) {
  NoisyRound noisy = noise.next(final);
  for (size_t beat = 0; beat < noisy.beats.size() && beat < offset.size(); beat++) noisy.beats[beat] ^= offset[beat];
  if (final) h.judge.expect_final(round, noisy.truth, h.cuts, h.check_syndrome);
  h.send(h.make_packet(round, noisy.beats, final));
}

// TREADY is held low around each activation, so the activation round arrives
// while earlier windows still wait to be decoded. At the first switch the old
// epoch holds exactly 2w slices (a normal window, then a closure of the other
// w), at the second 2w - 1 (one closure).
void activation_stalled_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 27);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);
  const int window = 5;
  const uint32_t first = 2000;
  const uint32_t first_switch = first + 4 * window + 2 * window;
  const uint32_t second_switch = first_switch + 5 * window + 2 * window - 1;
  uint32_t round = first;

  // hold from the first beat of one round to the first beat of another
  uint32_t hold_from = first_switch - 14;
  uint32_t hold_to = first_switch + 10;
  size_t backlog[2] = {0, 0};
  h.on_packet_start = [&](const Packet& packet) {
    if (packet.round == hold_from) h.sink.set_hold(true);
    if (packet.round == hold_to) h.sink.set_hold(false);
    if (packet.round == first_switch) backlog[0] = h.model.outstanding();
    if (packet.round == second_switch) backlog[1] = h.model.outstanding();
  };

  // epoch 0 runs on the reset bank, d = w = 5
  cqm::Bank next = h.default_bank(5, window);
  random_classes(h, next);
  arm(h, next, first_switch);
  send_rounds(h, noise, round, static_cast<int>(first_switch - first) + 20);

  wait_shadow_free(h, 60000);
  if (h.model.epoch() != 1) h.fail("first activation did not take place");
  cqm::Bank last = h.default_bank(5, SUSTAIN_WINDOW_MIN[5]);
  random_classes(h, last);
  hold_from = second_switch - 12;
  hold_to = second_switch + 8;
  arm(h, last, second_switch);
  send_rounds(h, noise, round, static_cast<int>(second_switch - round) + 30);
  for (int segment = 0; segment < 4; segment++) send_segment(h, noise, round, 20);
  finish(h, 300000);
  h.on_packet_start = nullptr;

  if (h.model.epoch() != 2) h.fail("second activation did not take place");
  for (int which = 0; which < 2; which++) {
    h.note("switch " + std::to_string(which + 1) + ": " + std::to_string(backlog[which]) +
           " rounds awaiting records at the activation round");
    if (backlog[which] < static_cast<size_t>(2 * window))
      h.fail("egress was not backed up at activation " + std::to_string(which + 1) + ", case not reached");
  }
}

// One epoch whose bank masks some Z references at activation and some X
// references at preparation. The masked bits carry a fixed offset for as long
// as the mask covers them, so a wrong mask choice gives false defects, and a
// data error in the first round after each readout must be corrected.
void prep_mask_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 28);
  const int distance = 5;
  const int stab_beats = h.patch.stab_beats();

  // Z plaquettes of qubit (2, 2) lose their reference at activation
  std::vector<int> act_masked;
  std::vector<Qubit> act_qubits;
  for (int pos = 0; pos < h.patch.stab_max(); pos++) {
    if (!h.patch.present(GRAPH_Z, distance, pos)) continue;
    bool touches = false;
    for (const Qubit& qubit : h.patch.qubits(GRAPH_Z, distance, pos)) touches |= qubit.row == 2 && qubit.col == 2;
    if (!touches) continue;
    act_masked.push_back(pos);
    for (const Qubit& qubit : h.patch.qubits(GRAPH_Z, distance, pos)) act_qubits.push_back(qubit);
  }

  // X plaquettes of row 0 lose theirs at preparation
  std::vector<int> prep_masked;
  for (int k = 0; k < (distance - 1) / 2; k++) prep_masked.push_back(h.patch.position(GRAPH_X, 0, k));

  cqm::Bank bank = h.default_bank(distance, distance);
  for (int pos : act_masked) bank.valid_act[GRAPH_Z][pos] = false;
  for (int pos : prep_masked) bank.valid_prep[GRAPH_X][pos] = false;

  auto offset_on = [&](int graph, const std::vector<int>& positions) {
    std::vector<uint64_t> offset(h.patch.packet_beats(), 0);
    bool any = false;
    while (!any) {
      for (int pos : positions) {
        if (!h.random.chance(0.5)) continue;
        offset[graph * stab_beats + pos / 64] |= uint64_t{1} << (pos % 64);
        any = true;
      }
    }
    return offset;
  };
  // patch with an offset on the masked bits; place() runs before round at
  auto send_patch = [&](uint32_t& round, int length, const std::vector<uint64_t>& offset, int at,
                        const std::function<void()>& place) {
    for (int i = 0; i < length; i++) {
      if (i == at) place();
      send_offset(h, noise, round, i == length - 1, offset);
      round++;
    }
  };

  uint32_t round = 600;
  int segments = 0;
  send_segment(h, noise, round, 15);
  segments++;
  send_rounds(h, noise, round, 6);

  // activation in mid-patch, with the Z offset until the next readout; an
  // error in the activation round itself would be hidden by the mask
  arm(h, bank, round);
  send_patch(round, 14, offset_on(GRAPH_Z, act_masked), 4, [&] { noise.force_data_flip(1, 3, true, false); });
  segments++;

  // preparations in the same epoch, with the X offset until the next readout
  for (int patch = 0; patch < 8; patch++) {
    send_patch(round, h.random.range(8, 16), offset_on(GRAPH_X, prep_masked), 0, [&] {
      if (patch % 2 == 0) {
        const Qubit qubit = act_qubits[h.random.below(static_cast<uint32_t>(act_qubits.size()))];
        noise.force_data_flip(qubit.row, qubit.col, true, false);
      } else {
        noise.force_data_flip(h.random.range(2, distance - 1), h.random.range(0, distance - 1), false, true);
      }
    });
    segments++;
  }

  // activation straight after a readout takes the preparation mask
  wait_shadow_free(h, 60000);
  if (h.model.epoch() != 1) h.fail("activation did not take place");
  cqm::Bank again = bank;
  again.window = SUSTAIN_WINDOW_MIN[again.distance];
  arm(h, again, round);
  send_patch(round, 12, offset_on(GRAPH_X, prep_masked), 0,
             [&] { noise.force_data_flip(act_qubits.front().row, act_qubits.front().col, true, false); });
  segments++;
  send_segment(h, noise, round, 10);
  segments++;

  finish(h, 300000);
  if (h.model.epoch() != 2) h.fail("second activation did not take place");
  if (h.judge.failures(0) + h.judge.failures(1) != 0) h.fail("a placed error was not corrected");
  if (h.judge.finals() != segments || h.judge.unjudged() != 0) h.fail("not every final readout was judged");
}

// Every detector fires for several rounds while TREADY is held low, so the
// pool overruns with a final readout among the dropped rounds, and the
// stream must come back to clean decoding once the output moves again
void burst_overrun_d5(Harness& h) {
  power_up(h);
  allow_drops(h);
  Noise noise(h.patch, 29);
  noise.set_rates(0.005, 0.005);
  noise.set_junk(true);
  const int distance = 5;
  const int burst = 6;
  const int held_rounds = 170;
  const int dropped_final = 110;

  bool final_dropped = false;
  uint32_t holes_after_recovery = 0;
  bool recovered = false;
  const auto forward = h.sink.on_record;
  h.sink.on_record = [&](const SinkRecord& record) {
    const uint8_t status = static_cast<uint8_t>(record.beats[0] >> CQ_RECORD_STATUS_SHIFT);
    if ((status & CQ_STATUS_FINAL) && (status & CQ_STATUS_HOLE)) final_dropped = true;
    if (recovered && (status & CQ_STATUS_HOLE)) holes_after_recovery++;
    forward(record);
  };

  uint32_t round = 10;
  arm(h, h.default_bank(distance, SUSTAIN_WINDOW_MIN[distance]), round);
  send_segment(h, noise, round, 30);

  // burst inside a patch whose final readout falls while the pool is full
  const std::vector<uint64_t> every = all_present(h, distance);
  const std::vector<uint64_t> none(h.patch.packet_beats(), 0);
  const uint32_t burst_start = round + 8;
  h.on_packet_start = [&](const Packet& packet) {
    if (packet.round == burst_start) h.sink.set_hold(true);
    if (packet.round == burst_start + held_rounds) h.sink.set_hold(false);
  };
  const uint32_t patch_end = burst_start + dropped_final;
  while (round <= patch_end) {
    const int index = static_cast<int>(round - burst_start);
    const bool in_burst = index >= 0 && index < burst;
    noise.set_rates(in_burst ? 0.0 : 0.005, in_burst ? 0.0 : 0.005);
    send_offset(h, noise, round, round == patch_end, in_burst && index % 2 == 0 ? every : none);
    round++;
  }
  while (round < burst_start + held_rounds + 40) send_segment(h, noise, round, 25);

  // wait for the backlog to clear, then clean segments
  h.run_until([&h] { return h.source.idle() && h.scoreboard.drained() && !h.sink.receiving(); }, 400000,
              "backlog cleared after the burst");
  h.on_packet_start = nullptr;
  const uint32_t err_status = h.read(CQ_REG_ERR_STATUS);
  const uint32_t dropped = h.read(CQ_REG_CNT_DROPPED);
  recovered = true;
  for (int segment = 0; segment < 3; segment++) send_segment(h, noise, round, 25);
  finish(h, 300000);

  h.note("records with HOLE " + std::to_string(h.scoreboard.holes()) + ", CNT_DROPPED " + std::to_string(dropped));
  if (h.scoreboard.holes() == 0) h.fail("the pool never overran");
  if (!final_dropped) h.fail("no final readout was dropped, case not reached");
  if (!(err_status & CQ_ERR_OVERRUN)) h.fail("OVERRUN not set after dropped rounds");
  if (dropped != h.scoreboard.holes()) h.fail("CNT_DROPPED differs from the records with HOLE");
  if (holes_after_recovery != 0) h.fail(std::to_string(holes_after_recovery) + " rounds dropped after recovery");
}

// With the output held, the pool overruns and the dropped run is split into a
// piece at every window top. The pieces fill the words of the descriptor
// queue long before its descriptors, so TREADY must fall on the words alone.
void desc_words_full_d3(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.check_syndrome = false;
  Noise noise(h.patch, 37);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);
  const int distance = 3;
  const int window = SUSTAIN_WINDOW_MIN[distance];
  const int held_rounds = 256 * window + 300;

  uint32_t round = 10;
  arm(h, h.default_bank(distance, window), round);
  send_segment(h, noise, round, 30);

  // queue every held round, give the input the time to take all of them,
  // then release the output
  h.sink.set_hold(true);
  send_rounds(h, noise, round, held_rounds);
  send_segment(h, noise, round, 20);
  h.wait(static_cast<uint64_t>(held_rounds) * h.pacing.period * 2);
  const uint32_t err_status = h.read(CQ_REG_ERR_STATUS);
  h.sink.set_hold(false);

  for (int segment = 0; segment < 3; segment++) send_segment(h, noise, round, 25);
  finish(h, 600000);

  h.note("records with HOLE " + std::to_string(h.scoreboard.holes()));
  if (h.scoreboard.holes() == 0) h.fail("the pool never overran");
  if (!(err_status & CQ_ERR_BACKPRESSURE)) h.fail("TREADY never fell, descriptor queue words not filled");
}

// DISARM lands while the activation round holds its claim and the packet
// waits between beats. The packet is then accepted (the bank activates and
// the disarm is dropped) or turns out too long (discarded, and the disarm
// completes).
void disarm_claim_d5(Harness& h) {
  power_up(h);
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 30);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 3000;
  const int beats = h.patch.packet_beats();

  std::vector<std::shared_ptr<ApbTransfer>> disarm;
  std::vector<std::shared_ptr<ApbTransfer>> status_reads;
  uint32_t claiming = 0;
  h.on_packet_start = [&](const Packet& packet) {
    if (packet.round != claiming || !disarm.empty()) return;
    disarm.push_back(h.queue_write(CQ_REG_CTRL, CQ_CTRL_DISARM, 0xF, h.cycle() + 4));
    for (int after : {12, 150, 380}) status_reads.push_back(h.queue_read(CQ_REG_ARM_STATUS, h.cycle() + after));
  };

  auto check_held = [&](const char* which) {
    h.run_until([&] { return status_reads.size() == 3; }, 20000, "first beat of the claiming round");
    for (const auto& read : status_reads) {
      h.wait_transfer(read);
      const uint32_t state = (read->rdata & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT;
      if (state != CQ_ARM_PENDING || !(read->rdata & CQ_ARM_STATUS_DISARM_HELD) || !(read->rdata & CQ_ARM_STATUS_CLAIM))
        h.fail(std::string(which) + ": ARM_STATUS " + std::to_string(read->rdata) +
               " while the disarm is held, expected PENDING with DISARM_HELD and the claim");
    }
    if (disarm.empty() || disarm.front()->pslverr) h.fail(std::string(which) + ": DISARM not written or refused");
  };

  // activation round cut to length, waiting 600 cycles after its first beat
  auto stalled_packet = [&](int length) {
    Packet packet = noisy_packet(h, noise, round, false);
    packet.beats.resize(static_cast<size_t>(length), 0x00FF00FF00FF00FFULL);
    packet.gaps.assign(packet.beats.size(), 0);
    packet.gaps[1] = 600;
    h.send(packet);
  };

  send_segment(h, noise, round, 20);
  send_rounds(h, noise, round, 5);

  // case A: accepted
  h.sink.set_hold(true);
  cqm::Bank first = h.default_bank(5, SUSTAIN_WINDOW_MIN[5]);
  random_classes(h, first);
  claiming = round + 3;
  arm(h, first, claiming);
  send_rounds(h, noise, round, 3);
  stalled_packet(beats);
  round++;
  send_rounds(h, noise, round, 3);
  check_held("accepted claim");
  h.run_until([&h] { return h.source.idle(); }, 5000, "rounds after the claim");
  const uint32_t after_accept = h.read(CQ_REG_ARM_STATUS);
  if ((after_accept & (CQ_ARM_STATUS_STATE_MASK | CQ_ARM_STATUS_DISARM_HELD | CQ_ARM_STATUS_CLAIM)) != 0)
    h.fail("ARM_STATUS " + std::to_string(after_accept) + " after the claiming packet was accepted");
  if ((h.read(CQ_REG_EPOCH) & CQ_EPOCH_NUMBER_MASK) != 1) h.fail("claiming packet did not activate the bank");
  if (!h.write(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY, 0x0303)) h.fail("old bank writable while its records wait");
  h.sink.set_hold(false);
  send_segment(h, noise, round, 15);
  wait_shadow_free(h, 60000);

  // case B: the claiming packet turns out too long
  disarm.clear();
  status_reads.clear();
  h.sink.set_stall(0.3);
  cqm::Bank second = h.default_bank(5, 5);
  random_classes(h, second);
  claiming = round + 2;
  arm(h, second, claiming);
  send_rounds(h, noise, round, 2);
  stalled_packet(beats + 1);
  send_rounds(h, noise, round, 4);
  check_held("discarded claim");
  h.run_until([&h] { return h.source.idle(); }, 5000, "rounds after the claim");
  const uint32_t after_discard = h.read(CQ_REG_ARM_STATUS);
  if ((after_discard & (CQ_ARM_STATUS_STATE_MASK | CQ_ARM_STATUS_DISARM_HELD | CQ_ARM_STATUS_CLAIM)) != 0)
    h.fail("ARM_STATUS " + std::to_string(after_discard) + " after the claiming packet was discarded");
  if ((h.read(CQ_REG_EPOCH) & CQ_EPOCH_NUMBER_MASK) != 1) h.fail("discarded packet switched the epoch");
  h.on_packet_start = nullptr;

  // the disarmed bank is free again
  cqm::Bank small = h.default_bank(3, 3);
  mask_activation(h, small, 5);
  if (h.write_bank(small) != 0) h.fail("rewrite of the disarmed bank met PSLVERR");
  if (h.read(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY) != 0x0303u) h.fail("disarmed bank did not take the rewrite");
  if (h.write(CQ_REG_ACT_ROUND, round + 3)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  send_rounds(h, noise, round, 3);
  noise.set_distance(3);
  h.cuts = default_cuts(h.patch, 3);
  h.check_syndrome = false;
  send_segment(h, noise, round, 15);
  h.check_syndrome = true;
  send_segment(h, noise, round, 15);
  finish(h, 300000);
  if (h.model.epoch() != 2) h.fail("rewritten bank did not activate");
}

// -----------------------------------------------------------------------------
// Reconfiguration at full size
// -----------------------------------------------------------------------------
// Rounds at the old distance up to the switch, the last of them with
// measurement errors, then a patch at the new distance. No random error falls
// within three rounds of the switch, because a data error next to a masked
// reference there goes unseen and would fail the ground-truth check.
void switch_distance(Harness& h, Noise& noise, uint32_t& round, int from, int to, int window,
                     const std::vector<int> (&flips)[2], double rate) {
  wait_shadow_free(h, 100000);
  cqm::Bank bank = h.default_bank(to, window);
  mask_activation(h, bank, from);
  const uint32_t switch_round = round + 3;
  arm(h, bank, switch_round);
  noise.set_rates(0.0, 0.0);
  send_rounds(h, noise, round, 2);
  noise.force_measurement_flips(GRAPH_X, flips[GRAPH_X]);
  noise.force_measurement_flips(GRAPH_Z, flips[GRAPH_Z]);
  send_rounds(h, noise, round, 1);

  noise.set_distance(to);
  h.cuts = default_cuts(h.patch, to);
  send_rounds(h, noise, round, 3);
  noise.set_rates(rate, rate);
  send_segment(h, noise, round, 3 * to);
}

// 5 to 7 and back to 5. The measurement errors of the last old round sit on
// plaquettes that keep their reference and on plaquettes that change or
// vanish, each two edges from a spatial boundary and three from the others,
// so every one of them must leave through the open top of the closure and
// never reach a frame.
void reconfig_distance_d17(Harness& h) {
  power_up(h);
  h.wait(2 * 2 * h.patch.max_distance() * h.patch.stab_max());   // memories initialized
  h.set_next_slot(h.cycle());
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 31);
  const double rate = 0.002;
  noise.set_rates(rate, rate);
  noise.set_junk(true);
  noise.set_distance(5);
  h.cuts = default_cuts(h.patch, 5);
  uint32_t round = 40000;

  arm(h, h.default_bank(5, SUSTAIN_WINDOW_MIN[5]), round);
  send_segment(h, noise, round, 20);
  send_segment(h, noise, round, 20);
  send_rounds(h, noise, round, 12);

  // X (1, 1) and Z (2, 0) keep their reference, X (5, 1) and Z (2, 2) change
  const std::vector<int> grow_flips[2] = {
      {h.patch.position(GRAPH_X, 1, 1), h.patch.position(GRAPH_X, 5, 1)},
      {h.patch.position(GRAPH_Z, 2, 0), h.patch.position(GRAPH_Z, 2, 2)}};
  switch_distance(h, noise, round, 5, 7, 7, grow_flips, rate);
  send_segment(h, noise, round, 25);
  send_rounds(h, noise, round, 9);

  // X (2, 0) and Z (3, 1) keep their reference, X (5, 1) changes, and
  // X (1, 2), Z (5, 3) and Z (2, 3) vanish
  const std::vector<int> shrink_flips[2] = {
      {h.patch.position(GRAPH_X, 2, 0), h.patch.position(GRAPH_X, 5, 1), h.patch.position(GRAPH_X, 1, 2)},
      {h.patch.position(GRAPH_Z, 3, 1), h.patch.position(GRAPH_Z, 5, 3), h.patch.position(GRAPH_Z, 2, 3)}};
  switch_distance(h, noise, round, 7, 5, SUSTAIN_WINDOW_MIN[5], shrink_flips, rate);
  send_segment(h, noise, round, 20);
  send_segment(h, noise, round, 20);
  finish(h, 300000);

  if (h.model.epoch() != 3) h.fail("expected three activations");
  if (h.judge.failures(0) + h.judge.failures(1) != 0) h.fail("logical failure across a change of distance");
  if (h.judge.unjudged() != 0) h.fail("not every final readout was judged");
}

// -----------------------------------------------------------------------------
// Rejections and clears
// -----------------------------------------------------------------------------
// Arms rejected for a mask bit and a cut bit outside a smaller code and for a
// shadow bank that still owes records, then clearing writes swept across the
// cycle in which a malformed packet sets its error bit
void reject_reasons_d5(Harness& h) {
  power_up(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 24);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 300;
  send_rounds(h, noise, round, 6);

  auto expect_reason = [&h](uint32_t reason, const std::string& what) {
    h.wait(VALIDATE_WAIT);
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    const uint32_t seen = (status & CQ_ARM_STATUS_REASON_MASK) >> CQ_ARM_STATUS_REASON_SHIFT;
    if (seen != reason) h.fail(what + " gave reason " + std::to_string(seen));
    if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_ALL)) h.fail("ERR_STATUS write met PSLVERR");
  };

  // geometry out of range
  cqm::Bank even = h.default_bank(3, 3);
  even.distance = 4;
  if (h.write_bank(even) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_ACT_ROUND, round + 50)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  expect_reason(CQ_REJECT_DISTANCE, "even distance");

  cqm::Bank no_window = h.default_bank(3, 3);
  no_window.window = 0;
  if (h.write_bank(no_window) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  expect_reason(CQ_REJECT_WINDOW, "window of zero");

  // a stabilizer and a qubit present at 5 but absent at 3
  int absent_pos = -1;
  for (int pos = 0; pos < h.patch.stab_max() && absent_pos < 0; pos++)
    if (h.patch.present(0, 5, pos) && !h.patch.present(0, 3, pos)) absent_pos = pos;
  if (absent_pos < 0) h.fail("no X position absent at distance 3");

  cqm::Bank masked = h.default_bank(3, 3);
  masked.valid_prep[0][absent_pos] = true;
  if (h.write_bank(masked) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_ACT_ROUND, round + 50)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  expect_reason(CQ_REJECT_MASK, "preparation mask bit outside the code");

  cqm::Bank cut = h.default_bank(3, 3);
  cut.cut[0][4 * TB_MAX_DISTANCE + 4] = true;
  if (h.write_bank(cut) != 0) h.fail("shadow bank write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  expect_reason(CQ_REJECT_CUT, "cut bit outside the code");

  // activate, then arm the old bank while its records are held back
  h.sink.set_hold(true);
  arm(h, h.default_bank(5, SUSTAIN_WINDOW_MIN[5]), round + 2);
  send_rounds(h, noise, round, 6);
  h.run_until([&h] { return h.model.epoch() == 1; }, 20000, "activation of epoch 1");
  h.run_until([&h] { return h.source.idle(); }, 5000, "source idle");
  if (h.write(CQ_REG_ACT_ROUND, round + 50)) h.fail("ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
  expect_reason(CQ_REJECT_BUSY, "arm of a bank that still owes records");
  h.sink.set_hold(false);

  // clearing writes swept across the setting of MALFORMED
  const int beats = h.patch.packet_beats();
  for (int offset = 0; offset <= 8; offset++) {
    h.run_until([&h] { return h.source.idle() && h.apb.idle(); }, 5000, "source and APB idle");
    Packet short_packet = h.make_packet(round, std::vector<uint64_t>(beats - 1, 0), false);
    const uint64_t last_beat = short_packet.not_before + static_cast<uint64_t>(beats - 2);
    h.send(short_packet);
    auto clear = h.queue_write(CQ_REG_ERR_STATUS, CQ_ERR_MALFORMED, 0xF, last_beat + offset - 1);
    h.wait_transfer(clear);
    h.wait(8);
    h.read(CQ_REG_ERR_STATUS);
    send_rounds(h, noise, round, 1);
  }

  send_segment(h, noise, round, 12);
  finish(h, 200000);
}


// -----------------------------------------------------------------------------
// Sustained window range
// -----------------------------------------------------------------------------
uint32_t reason_of(uint32_t status) { return (status & CQ_ARM_STATUS_REASON_MASK) >> CQ_ARM_STATUS_REASON_SHIFT; }

uint32_t state_of(uint32_t status) { return (status & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT; }

uint32_t epoch_number(Harness& h) { return h.read(CQ_REG_EPOCH) & CQ_EPOCH_NUMBER_MASK; }

// Writes a bank and arms it, then expects the rejection with its reason
void expect_rejected(Harness& h, const cqm::Bank& bank, uint32_t act_round, uint32_t reason, const std::string& what) {
  if (h.write_bank(bank) != 0) h.fail(what + ": shadow bank write met PSLVERR");
  if (h.write(CQ_REG_ACT_ROUND, act_round)) h.fail(what + ": ACT_ROUND write met PSLVERR");
  if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail(what + ": CTRL.ARM write met PSLVERR");
  h.wait(VALIDATE_WAIT);
  const uint32_t status = h.read(CQ_REG_ARM_STATUS);
  if (state_of(status) != CQ_ARM_IDLE || reason_of(status) != reason)
    h.fail(what + ": ARM_STATUS state " + std::to_string(state_of(status)) + " reason " +
           std::to_string(reason_of(status)) + ", expected IDLE with reason " + std::to_string(reason));
  if (!(h.read(CQ_REG_ERR_STATUS) & CQ_ERR_REJECT)) h.fail(what + ": REJECT not set in ERR_STATUS");
}

// Banks below the sustained range of their distance are rejected with
// SUSTAIN while the reset epoch runs on, and the order of the window checks
// against the distance and mask checks holds
void reject_sustain_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 33);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);
  uint32_t round = 700;
  send_rounds(h, noise, round, 8);

  // below the range at distance 5 and 3
  const int cases[3][2] = {{5, SUSTAIN_WINDOW_MIN[5] - 1}, {3, 1}, {3, SUSTAIN_WINDOW_MIN[3] - 1}};
  for (const auto& entry : cases) {
    cqm::Bank bank = h.default_bank(entry[0], entry[1]);
    mask_activation(h, bank, 5);
    random_classes(h, bank);
    const std::string what = "d = " + std::to_string(entry[0]) + ", w = " + std::to_string(entry[1]);
    expect_rejected(h, bank, round + 4, CQ_REJECT_SUSTAIN, what);
    send_rounds(h, noise, round, 8);
    h.run_until([&h] { return h.source.idle(); }, 5000, "rounds past the named round");
    if (epoch_number(h) != 0) h.fail(what + ": a rejected bank switched the epoch");
    if (!(h.read(CQ_REG_ERR_STATUS) & CQ_ERR_REJECT)) h.fail(what + ": REJECT did not stay set");
    if (reason_of(h.read(CQ_REG_ARM_STATUS)) != CQ_REJECT_SUSTAIN) h.fail(what + ": reason did not stay");
    if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_REJECT)) h.fail("ERR_STATUS write met PSLVERR");
  }

  // order of the checks: distance, window, sustained range, mask
  int absent_pos = -1;
  for (int pos = 0; pos < h.patch.stab_max() && absent_pos < 0; pos++)
    if (!h.patch.present(GRAPH_X, 3, pos)) absent_pos = pos;
  cqm::Bank masked = h.default_bank(3, SUSTAIN_WINDOW_MIN[3] - 1);
  masked.valid_prep[GRAPH_X][absent_pos] = true;
  expect_rejected(h, masked, round + 50, CQ_REJECT_SUSTAIN, "window below the range with a mask bit outside");
  masked.window = 0;
  expect_rejected(h, masked, round + 50, CQ_REJECT_WINDOW, "window 0 with a mask bit outside");
  masked.distance = 4;
  masked.window = 1;
  expect_rejected(h, masked, round + 50, CQ_REJECT_DISTANCE, "distance 4 with window 1");
  if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_ALL)) h.fail("ERR_STATUS write met PSLVERR");
  h.wait(VALIDATE_WAIT);
  if (h.read(CQ_REG_ERR_STATUS) & CQ_ERR_REJECT) h.fail("REJECT still set after its clearing write");

  // the smallest window inside the range is taken
  send_rounds(h, noise, round, 4);
  cqm::Bank smallest = h.default_bank(5, SUSTAIN_WINDOW_MIN[5]);
  random_classes(h, smallest);
  arm(h, smallest, round + 3);
  send_segment(h, noise, round, 25);
  send_segment(h, noise, round, 20);
  finish(h, 300000);
  if (h.model.epoch() != 1) h.fail("bank at the smallest accepted window did not activate");
}

// Smallest sustained window by distance as the Interface Specification
// tables it, checked against the register header and the model. At every odd
// distance the window below it is rejected with SUSTAIN and the window itself
// is taken and then disarmed, with random weight classes in both banks.
void reject_sustain_d17(Harness& h) {
  static const int specified[8][2] = {{3, 3}, {5, 5}, {7, 7}, {9, 9}, {11, 11}, {13, 13}, {15, 15}, {17, 17}};
  for (const auto& entry : specified) {
    const int distance = entry[0];
    if (distance > h.patch.max_distance()) continue;
    if (static_cast<int>(cq_sustain_window_min(static_cast<uint32_t>(distance))) != entry[1])
      h.fail("cq_sustain_window_min(" + std::to_string(distance) + ") is " +
             std::to_string(cq_sustain_window_min(static_cast<uint32_t>(distance))) + ", specified " +
             std::to_string(entry[1]));
    if (SUSTAIN_WINDOW_MIN[distance] != entry[1])
      h.fail("model SUSTAIN_WINDOW_MIN[" + std::to_string(distance) + "] is " +
             std::to_string(SUSTAIN_WINDOW_MIN[distance]) + ", specified " + std::to_string(entry[1]));
  }

  power_up(h);
  Noise noise(h.patch, 36);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);
  uint32_t round = 300;
  send_rounds(h, noise, round, 4);

  int rejected = 0;
  int taken = 0;
  for (const auto& entry : specified) {
    const int distance = entry[0];
    const int smallest = entry[1];
    if (distance > h.patch.max_distance()) continue;
    h.run_until([&h] { return h.source.idle(); }, 5000, "source idle");

    // one below the range
    if (smallest - 1 >= 1) {
      cqm::Bank below = h.default_bank(distance, smallest - 1);
      random_classes(h, below);
      const std::string what = "d = " + std::to_string(distance) + ", w = " + std::to_string(smallest - 1);
      expect_rejected(h, below, round + 200, CQ_REJECT_SUSTAIN, what);
      if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_REJECT)) h.fail("ERR_STATUS write met PSLVERR");
      rejected++;
    }

    // the smallest window of the range
    cqm::Bank inside = h.default_bank(distance, smallest);
    random_classes(h, inside);
    const std::string what = "d = " + std::to_string(distance) + ", w = " + std::to_string(smallest);
    if (h.write_bank(inside) != 0) h.fail(what + ": shadow bank write met PSLVERR");
    if (h.write(CQ_REG_ACT_ROUND, round + 200)) h.fail(what + ": ACT_ROUND write met PSLVERR");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail(what + ": CTRL.ARM write met PSLVERR");
    h.wait(VALIDATE_WAIT);
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    if (state_of(status) != CQ_ARM_PENDING)
      h.fail(what + ": ARM_STATUS state " + std::to_string(state_of(status)) + " reason " +
             std::to_string(reason_of(status)) + ", expected PENDING");
    if (h.read(CQ_REG_ERR_STATUS) & CQ_ERR_REJECT) h.fail(what + ": REJECT set by a bank inside the range");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_DISARM)) h.fail(what + ": CTRL.DISARM write met PSLVERR");
    h.wait(2);
    if (state_of(h.read(CQ_REG_ARM_STATUS)) != CQ_ARM_IDLE) h.fail(what + ": still armed after CTRL.DISARM");
    taken++;
    send_rounds(h, noise, round, 2);
  }

  send_segment(h, noise, round, 2 * h.patch.max_distance() + 4);
  finish(h, 300000);
  if (epoch_number(h) != 0) h.fail("a rejected or disarmed bank switched the epoch");
  h.note(std::to_string(rejected) + " banks rejected with SUSTAIN, " + std::to_string(taken) + " taken");
}

// Reconfigures into the smallest accepted window of a distance and back out,
// with TREADY low in a fifth of the cycles and in half of them around every
// switch, and holds every record to the stall bound. TREADY is never held
// low for long, because a decode backlog built up behind a long hold is
// worked off with TREADY high and would exceed the bound on any design.
void stall_smallest_window(Harness& h, const std::vector<std::pair<int, int>>& epochs, uint64_t noise_seed,
                           bool wait_for_memories) {
  power_up(h);
  if (wait_for_memories) {
    h.wait(2 * 2 * h.patch.max_distance() * h.patch.stab_max());
    h.set_next_slot(h.cycle());
  }
  allow_drops(h);
  h.check_syndrome = false;
  StallMeter meter(h, 0.2);
  Noise noise(h.patch, noise_seed);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);
  int distance = h.patch.max_distance();
  uint32_t round = 100;

  uint32_t slow_from = 0;
  uint32_t slow_to = 0;
  h.on_packet_start = [&](const Packet& packet) {
    if (packet.round == slow_from) meter.set_low_chance(0.5);
    if (packet.round == slow_to) meter.set_low_chance(0.2);
  };

  send_segment(h, noise, round, 20);
  send_rounds(h, noise, round, 14);
  for (const auto& epoch : epochs) {
    wait_shadow_free(h, 400000);
    cqm::Bank bank = h.default_bank(epoch.first, epoch.second);
    mask_activation(h, bank, distance);
    random_classes(h, bank);
    const uint32_t switch_round = round + 4;
    slow_from = round + 1;
    slow_to = switch_round + 12;
    arm(h, bank, switch_round);
    send_rounds(h, noise, round, 4);
    distance = epoch.first;
    noise.set_distance(distance);
    h.cuts = default_cuts(h.patch, distance);
    send_rounds(h, noise, round, 3 * epoch.second + 5);
    send_segment(h, noise, round, 30);
    send_rounds(h, noise, round, 2 * epoch.second + 3);
  }
  send_segment(h, noise, round, 20);
  finish(h, 2000000);
  h.on_packet_start = nullptr;

  h.note(std::to_string(meter.checked()) + " records measured, " + std::to_string(meter.holes()) +
         " with HOLE, by window " + meter.by_window() + ", worst " + meter.worst());
  if (h.model.epoch() != static_cast<int>(epochs.size())) h.fail("not every bank activated");
  meter.require_bound("stall bound");
}

void stall_smallest_window_d3(Harness& h) {
  const int smallest = SUSTAIN_WINDOW_MIN[3];
  stall_smallest_window(h, {{3, smallest}, {5, SUSTAIN_WINDOW_MIN[5]}, {3, smallest}}, 34, false);
}

void stall_smallest_window_d17(Harness& h) {
  stall_smallest_window(h, {{17, SUSTAIN_WINDOW_MIN[17]}}, 35, true);
}

// -----------------------------------------------------------------------------
// Port timing
// -----------------------------------------------------------------------------
// ARM_STATUS read with its access phase one cycle before, in, and one cycle
// after the first beat that claims the pending bank. The read must return the
// value from before the claim or the one from after it, and the bank must
// still activate.
void arm_status_claim_d5(Harness& h) {
  power_up(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 36);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 1200;
  send_rounds(h, noise, round, 10);

  std::map<uint32_t, uint64_t> first_cycles;
  h.on_packet_start = [&first_cycles](const Packet& packet) { first_cycles[packet.round] = packet.first_cycle; };

  const int windows[3] = {SUSTAIN_WINDOW_MIN[5], 5, SUSTAIN_WINDOW_MIN[5]};
  for (int offset = -1; offset <= 1; offset++) {
    wait_shadow_free(h, 60000);
    h.run_until([&h] { return h.source.idle() && h.apb.idle(); }, 5000, "source and APB idle");
    const uint32_t epoch_before = epoch_number(h);
    cqm::Bank bank = h.default_bank(5, windows[offset + 1]);
    random_classes(h, bank);
    arm(h, bank, round + 1);
    h.run_until([&h] { return h.apb.idle(); }, 1000, "APB idle");

    send_rounds(h, noise, round, 1);
    Packet named = noisy_packet(h, noise, round++, false);
    named.gaps[1] = 40;
    h.send(named);
    auto before = h.queue_read(CQ_REG_ARM_STATUS, named.not_before - 6);
    auto at = h.queue_read(CQ_REG_ARM_STATUS, named.not_before + offset - 1);
    auto after = h.queue_read(CQ_REG_ARM_STATUS, named.not_before + 12);
    h.wait_transfer(after);
    h.run_until([&] { return first_cycles.count(named.round) != 0; }, 5000, "first beat of the named round");
    if (first_cycles[named.round] != named.not_before)
      h.fail("named round started in cycle " + std::to_string(first_cycles[named.round]) + ", planned " +
             std::to_string(named.not_before) + ", case not reached");

    const std::string where = "read at offset " + std::to_string(offset);
    if (state_of(before->rdata) != CQ_ARM_PENDING || (before->rdata & (CQ_ARM_STATUS_CLAIM | CQ_ARM_STATUS_DISARM_HELD)))
      h.fail(where + ": ARM_STATUS " + std::to_string(before->rdata) + " before the claim, expected PENDING alone");
    if (after->rdata != (before->rdata | CQ_ARM_STATUS_CLAIM))
      h.fail(where + ": ARM_STATUS " + std::to_string(after->rdata) + " during the claim, expected " +
             std::to_string(before->rdata | CQ_ARM_STATUS_CLAIM));
    if (at->rdata != before->rdata && at->rdata != after->rdata)
      h.fail(where + ": ARM_STATUS " + std::to_string(at->rdata) + " in the claim cycle, neither " +
             std::to_string(before->rdata) + " before nor " + std::to_string(after->rdata) + " after the claim");
    h.note(where + " completed " + std::to_string(static_cast<int64_t>(at->cycle - named.not_before)) +
           " cycles from the first beat and read the value from " + (at->rdata == after->rdata ? "after" : "before") +
           " the claim");

    send_rounds(h, noise, round, 2);
    h.run_until([&h] { return h.source.idle(); }, 5000, "rounds after the named round");
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    if (epoch_number(h) != ((epoch_before + 1) & 0xFF)) h.fail(where + ": the claiming round did not activate the bank");
    if (state_of(status) != CQ_ARM_IDLE || (status & CQ_ARM_STATUS_CLAIM))
      h.fail(where + ": ARM_STATUS " + std::to_string(status) + " after the activation");
  }

  h.on_packet_start = nullptr;
  send_segment(h, noise, round, 20);
  finish(h, 200000);
  if (h.model.epoch() != 3) h.fail("expected three activations");
}

// A stream at d = 17 and 0.3% noise whose first beat is offered in the
// first cycle after reset, one round per 96 cycles, must lose no round while
// the memories are initialized
void start_after_reset_d17(Harness& h) {
  allow_drops(h);
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 37);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);

  h.assert_reset(4);
  h.step();
  const uint64_t first_after = h.cycle() + 3;
  h.set_next_slot(first_after);

  // TVALID rises in the first cycle after reset, where s_axis_tready is
  // still low, so the beat is taken in the cycle after
  const uint64_t first_taken = first_after + 1;
  bool first_beat_seen = false;
  h.on_packet_start = [&](const Packet& packet) {
    if (first_beat_seen) return;
    first_beat_seen = true;
    if (packet.first_cycle != first_taken)
      h.fail("first beat taken in cycle " + std::to_string(packet.first_cycle) + ", the first cycle with TREADY "
             "after reset is " + std::to_string(first_taken));
  };

  uint32_t round = 1;
  for (int segment = 0; segment < 4; segment++) send_segment(h, noise, round, 40);
  h.run_until([&] { return first_beat_seen; }, 1000, "first beat after reset");
  h.on_packet_start = nullptr;

  uint32_t first_hole = 0;
  uint32_t last_hole = 0;
  const auto forward = h.sink.on_record;
  h.sink.on_record = [&](const SinkRecord& record) {
    const uint8_t status = static_cast<uint8_t>((record.beats[0] & CQ_RECORD_STATUS_MASK) >> CQ_RECORD_STATUS_SHIFT);
    if (status & CQ_STATUS_HOLE) {
      const uint32_t number = static_cast<uint32_t>(record.beats[0] & CQ_RECORD_ROUND_MASK);
      if (first_hole == 0) first_hole = number;
      last_hole = number;
    }
    forward(record);
  };
  h.drain(2000000);
  h.sink.on_record = forward;
  const uint32_t errors = h.read(CQ_REG_ERR_STATUS);
  const uint32_t dropped = h.read(CQ_REG_CNT_DROPPED);
  h.read(CQ_REG_BACKLOG);
  report(h);

  if (h.scoreboard.holes() != 0)
    h.fail(std::to_string(h.scoreboard.holes()) + " of " + std::to_string(round - 1) +
           " rounds dropped, records with HOLE from round " + std::to_string(first_hole) + " to " +
           std::to_string(last_hole) + ", CNT_DROPPED " + std::to_string(dropped));
  if (errors & CQ_ERR_OVERRUN) h.fail("OVERRUN set with no record flagged as a hole");
  if (dropped != 0) h.fail("CNT_DROPPED reads " + std::to_string(dropped));
}

// -----------------------------------------------------------------------------
// Status registers
// -----------------------------------------------------------------------------
// BACKLOG, WORST_BACKLOG and WORST_LATENCY read from two to five cycles after
// acceptances and records, so that reads fall on both sides of the cycle in
// which a transfer first shows. Three runs end in a reset with rounds and a
// record in flight, and each restarts the worst values from zero.
void status_timing_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.3);

  Noise noise(h.patch, 33);
  noise.set_rates(0.01, 0.01);
  noise.set_junk(true);

  // After each transfer, one read when the bus is free. WORST_LATENCY
  // changes at records only, so half of the reads after a record go to it.
  const uint32_t after_accept[2] = {CQ_REG_BACKLOG, CQ_REG_WORST_BACKLOG};
  const uint32_t after_record[4] = {CQ_REG_BACKLOG, CQ_REG_WORST_BACKLOG, CQ_REG_WORST_LATENCY,
                                    CQ_REG_WORST_LATENCY};
  uint64_t packets = 0;
  uint64_t records = 0;
  uint64_t phase = 0;
  bool polling = true;
  h.on_cycle = [&] {
    phase++;
    h.sink.set_hold(phase % 5000 >= 3500);
    const bool accepted = h.packets_sent() != packets;
    const bool sent = h.records_seen() != records;
    packets = h.packets_sent();
    records = h.records_seen();
    if (!polling || h.in_reset() || !h.apb.idle() || !(accepted || sent)) return;

    // the transfer was in the cycle before this one, and a read acts in the
    // cycle after its setup
    const uint64_t offset = h.random.chance(0.8) ? 3 + h.random.below(2) : (h.random.chance(0.5) ? 2 : 5);
    const uint32_t addr = sent ? after_record[h.random.below(4)] : after_accept[h.random.below(2)];
    h.queue_read(addr, h.cycle() - 1 + offset - 1);
  };

  uint32_t round = 3000;
  for (int run = 0; run < 3; run++) {
    for (int segment = 0; segment < 4; segment++) send_segment(h, noise, round, 30);
    send_rounds(h, noise, round, 20);
    h.run_until([&h] { return h.source.queued() < 8; }, 100000, "run sent");
    polling = false;
    h.run_until([&h] { return h.apb.idle() && h.sink.receiving(); }, 20000, "record half sent");
    h.note("reset with a record half sent, BACKLOG " + std::to_string(h.status.backlog()) + ", worst " +
           std::to_string(h.status.worst_backlog()) + " rounds and " + std::to_string(h.status.worst_latency()) +
           " cycles");
    h.reset(3);
    noise.new_patch();
    h.set_next_slot(h.cycle() + 2);
    polling = true;
  }

  for (int segment = 0; segment < 3; segment++) send_segment(h, noise, round, 30);
  h.run_until([&h] { return h.source.idle() && h.scoreboard.drained() && !h.sink.receiving(); }, 200000,
              "records out while reading");
  polling = false;
  h.on_cycle = nullptr;
  h.sink.set_hold(false);
  finish(h, 200000);

  static const char* names[3] = {"BACKLOG", "WORST_BACKLOG", "WORST_LATENCY"};
  for (int reg = 0; reg < 3; reg++) {
    h.note(std::string(names[reg]) + ": " + std::to_string(h.status.edge_reads(reg, 0)) + " reads " +
           std::to_string(STATUS_DELAY) + " cycles after a change, " + std::to_string(h.status.edge_reads(reg, 1)) +
           " reads one cycle earlier");
    if (h.status.edge_reads(reg, 0) == 0 || h.status.edge_reads(reg, 1) == 0)
      h.fail(std::string("no read of ") + names[reg] + " fell on both sides of a change");
  }
}

// A window whose last round is dropped inside a longer run of dropped rounds.
// TREADY is held while rounds come back to back until the pool is full, and
// a paced tail of rounds is then dropped as one run. The records are let out
// up to the first record of a window whose last round lies in the middle of
// the tail, and TREADY is held again, so that this record waits long enough
// to set WORST_LATENCY. The three status registers are read every 256 cycles
// and four cycles after that record. The test fails unless the expected worst
// latency comes from that record and the records show the last round of its
// window and both its neighbours dropped.
void worst_latency_drop_run_d5(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.check_syndrome = false;
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, 41);
  noise.set_rates(0.005, 0.005);
  noise.set_junk(true);
  const int filling = 140;
  const int tail = 30;
  const uint64_t second_hold = 8000;

  std::vector<cqm::Model::Window> windows;
  const auto formed = h.model.on_window;
  h.model.on_window = [&windows, formed](const cqm::Model::Window& window) {
    formed(window);
    windows.push_back(window);
  };

  std::set<uint32_t> holes;
  const auto forward = h.sink.on_record;
  h.sink.on_record = [&](const SinkRecord& record) {
    const uint8_t status = static_cast<uint8_t>((record.beats[0] & CQ_RECORD_STATUS_MASK) >> CQ_RECORD_STATUS_SHIFT);
    if (status & CQ_STATUS_HOLE) holes.insert(static_cast<uint32_t>(record.beats[0] & CQ_RECORD_ROUND_MASK));
    forward(record);
  };

  // Periodic reads, TREADY held once a given number of records is out, and
  // the reads that first see the record watched for
  const uint32_t status_registers[3] = {CQ_REG_BACKLOG, CQ_REG_WORST_BACKLOG, CQ_REG_WORST_LATENCY};
  uint64_t phase = 0;
  uint64_t hold_at = UINT64_MAX;
  uint64_t watched = UINT64_MAX;
  std::function<void()> on_watched;
  h.on_cycle = [&] {
    phase++;
    if (h.records_seen() >= hold_at) h.sink.set_hold(true);
    if (h.records_seen() > watched) {
      watched = UINT64_MAX;
      on_watched();
    }
    if (phase % 256 == 0 && h.apb.idle())
      for (uint32_t addr : status_registers) h.queue_read(addr);
  };

  uint32_t round = 500;
  send_segment(h, noise, round, 24);
  h.run_until([&h] { return h.source.idle() && h.scoreboard.drained() && !h.sink.receiving(); }, 40000,
              "records of the first rounds");

  // pool filled with the output held, then the tail dropped
  h.sink.set_hold(true);
  h.pacing.back_to_back = true;
  send_rounds(h, noise, round, filling);
  h.run_until([&h] { return h.source.idle(); }, 40000, "rounds filling the pool");
  h.pacing.back_to_back = false;
  h.set_next_slot(h.cycle());
  const uint32_t tail_first = round;
  send_rounds(h, noise, round, tail);
  h.run_until([&h] { return h.source.idle(); }, 40000, "tail of dropped rounds");

  // window whose last round is nearest the middle of the tail
  const uint32_t middle = tail_first + static_cast<uint32_t>(tail / 2);
  const cqm::Model::Window* chosen = nullptr;
  for (const cqm::Model::Window& window : windows) {
    if (window.closure || window.last_round < tail_first + 3 || window.last_round + 3 >= round) continue;
    if (!chosen || (window.last_round > middle ? window.last_round - middle : middle - window.last_round) <
                       (chosen->last_round > middle ? chosen->last_round - middle : middle - chosen->last_round))
      chosen = &window;
  }
  if (!chosen) h.fail("no window ends inside the tail of rounds " + std::to_string(tail_first) + " to " +
                      std::to_string(round - 1) + ", case not reached");
  const cqm::Model::Window target = *chosen;
  h.note("window of rounds " + std::to_string(target.first_round) + " to " + std::to_string(target.last_round) +
         ", last round inside the tail of rounds " + std::to_string(tail_first) + " to " + std::to_string(round - 1));

  // records out up to the first one of that window, then held again
  hold_at = target.first_index;
  h.sink.set_hold(false);
  h.run_until([&] { return h.records_seen() == target.first_index && !h.sink.receiving(); }, 100000,
              "records before the window");
  h.wait(second_hold);

  // the first record of the window, and the reads that first see it
  bool reached = false;
  uint64_t sent = 0;
  uint64_t expected = 0;
  uint32_t worst_round = 0;
  uint32_t worst_last = 0;
  std::shared_ptr<ApbTransfer> latency_read;
  on_watched = [&] {
    sent = h.cycle() - 1;
    expected = h.status.worst_latency();
    worst_round = h.status.worst_round();
    worst_last = h.status.worst_last_round();
    latency_read = h.queue_read(CQ_REG_WORST_LATENCY, sent + STATUS_DELAY - 1);
    h.queue_read(CQ_REG_WORST_BACKLOG);
    h.queue_read(CQ_REG_BACKLOG);
    reached = worst_round == target.first_round && worst_last == target.last_round;
  };
  watched = target.first_index;
  hold_at = UINT64_MAX;
  h.sink.set_hold(false);
  h.run_until([&] { return latency_read && latency_read->done; }, 100000, "read of WORST_LATENCY");
  h.on_cycle = nullptr;
  h.note("record of round " + std::to_string(target.first_round) + " sent in cycle " + std::to_string(sent) +
         ", worst latency " + std::to_string(expected) + " cycles from record " + std::to_string(worst_round) +
         " and last round " + std::to_string(worst_last) + ", WORST_LATENCY read " +
         std::to_string(latency_read->rdata) + " acting in cycle " + std::to_string(latency_read->cycle - 1));

  // a closing segment, so the rounds after the tail get their windows
  h.set_next_slot(h.cycle());
  send_segment(h, noise, round, 12);
  finish(h, 200000);
  h.model.on_window = formed;
  h.sink.on_record = forward;

  const uint32_t last = target.last_round;
  const bool inside = holes.count(last - 1) && holes.count(last) && holes.count(last + 1);
  h.note("records with HOLE " + std::to_string(holes.size()) + ", rounds " + std::to_string(last - 1) + " to " +
         std::to_string(last + 1) + (inside ? " all dropped" : " not all dropped"));
  if (!reached) h.fail("the worst latency was not set by the record of round " + std::to_string(target.first_round) +
                       ", case not reached");
  if (!inside) h.fail("round " + std::to_string(last) + " is not inside a run of dropped rounds, case not reached");
}

// -----------------------------------------------------------------------------
// Lopsided load
// -----------------------------------------------------------------------------
// Noise that only one graph detects, so the other decodes empty windows
void load_one_graph(Noise& noise, int graph, double rate) {
  noise.set_graph_rates(graph, rate, rate);
  noise.set_graph_rates(1 - graph, 0.0, 0.0);
}

const char* graph_name(int graph) { return graph == GRAPH_X ? "X" : "Z"; }

// TREADY low at random and in bursts of a few hundred cycles, with the
// largest backlog of rounds awaiting records and the decodes that loaded
// one graph only
class LopsidedMeter {
 public:
  LopsidedMeter(Harness& h, double burst_chance, int shortest, int longest)
      : h_(h), burst_chance_(burst_chance), shortest_(shortest), longest_(longest) {
    saved_decode_ = h.model.on_decode;
    h.model.on_decode = [this](const cqm::Model::Decode& decode) {
      saved_decode_(decode);
      const int defects = static_cast<int>(decode.defects.size());
      defects_[decode.graph] += defects;
      if (decode.geometry.top == cqm::TOP_OPEN_CARRY && !decode.result.carries.empty()) carrying_++;
      if (decode.graph == GRAPH_X) {
        x_defects_ = defects;
        return;
      }
      if ((x_defects_ == 0) != (defects == 0)) one_sided_++;
    };
    h.on_cycle = [this] { cycle(); };
  }

  ~LopsidedMeter() {
    h_.on_cycle = nullptr;
    h_.model.on_decode = saved_decode_;
  }

  LopsidedMeter(const LopsidedMeter&) = delete;
  LopsidedMeter& operator=(const LopsidedMeter&) = delete;

  // Bursts off, TREADY back to random
  void stop_bursts() {
    burst_chance_ = 0.0;
    hold_left_ = 0;
    h_.sink.set_hold(false);
  }

  size_t peak_backlog() const { return peak_backlog_; }
  int bursts() const { return bursts_; }
  uint64_t held_cycles() const { return held_cycles_; }
  uint64_t one_sided() const { return one_sided_; }
  uint64_t carrying() const { return carrying_; }
  uint64_t defects(int graph) const { return defects_[graph]; }

  std::string summary() const {
    return std::to_string(bursts_) + " TREADY bursts over " + std::to_string(held_cycles_) + " cycles, " +
           "peak backlog " + std::to_string(peak_backlog_) + " rounds, " + std::to_string(one_sided_) +
           " windows with defects on one graph only, defects X " + std::to_string(defects_[GRAPH_X]) + " Z " +
           std::to_string(defects_[GRAPH_Z]);
  }

 private:
  void cycle() {
    const size_t backlog = h_.model.outstanding();
    if (backlog > peak_backlog_) peak_backlog_ = backlog;
    if (hold_left_ > 0) {
      held_cycles_++;
      if (--hold_left_ == 0) h_.sink.set_hold(false);
    } else if (burst_chance_ > 0.0 && h_.random.chance(burst_chance_)) {
      hold_left_ = static_cast<uint64_t>(h_.random.range(shortest_, longest_));
      bursts_++;
      h_.sink.set_hold(true);
    }
  }

  Harness& h_;
  double burst_chance_;
  int shortest_;
  int longest_;
  std::function<void(const cqm::Model::Decode&)> saved_decode_;
  uint64_t hold_left_ = 0;
  uint64_t held_cycles_ = 0;
  int bursts_ = 0;
  size_t peak_backlog_ = 0;
  int x_defects_ = 0;
  uint64_t one_sided_ = 0;
  uint64_t carrying_ = 0;
  uint64_t defects_[2] = {0, 0};
};

// Records of both frame buffers and of the windows behind them are waiting
// once the backlog passes 4w rounds
void require_backlog(Harness& h, const LopsidedMeter& meter, int window) {
  if (meter.peak_backlog() <= static_cast<size_t>(4 * window))
    h.fail("backlog never passed " + std::to_string(4 * window) + " rounds, case not reached");
  if (meter.one_sided() == 0) h.fail("no window loaded one graph only, case not reached");
}

// Stretches of noise on one graph, the loaded graph swapped after each, with
// final readouts at random. Every other stretch starts with up to rushed
// rounds back to back, so the ring is loaded while both graphs decode.
void lopsided_stream(Harness& h, Noise& noise, uint32_t& round, int stretches, int shortest, int longest,
                     const std::vector<double>& rates, double final_chance, int rushed) {
  int graph = GRAPH_Z;
  for (int stretch = 0; stretch < stretches; stretch++) {
    const double rate = rates[h.random.below(static_cast<uint32_t>(rates.size()))];
    load_one_graph(noise, graph, rate);
    const int length = h.random.range(shortest, longest);
    const int burst = stretch % 2 ? h.random.range(0, rushed) : 0;
    h.note("rounds " + std::to_string(round) + " to " + std::to_string(round + length - 1) + " load graph " +
           graph_name(graph) + " at " + std::to_string(rate) + ", " + std::to_string(burst) + " back to back");
    for (int i = 0; i < length; i++) {
      h.pacing.back_to_back = i < burst;
      h.send_noisy(noise, round++, h.random.chance(final_chance));
    }
    h.run_until([&h] { return h.source.queued() < 4; }, 400000, "stretch sent");
    graph = 1 - graph;
  }
}

void lopsided_load_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.3);
  Noise noise(h.patch, 43);
  noise.set_junk(true);
  const int window = SUSTAIN_WINDOW_MIN[5];
  LopsidedMeter meter(h, 1.0 / 1500, 200, 1500);

  uint32_t round = 7000;
  lopsided_stream(h, noise, round, 10, 50, 90, {0.02, 0.03, 0.04}, 0.03, 12);
  send_segment(h, noise, round, 2 * window);
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  meter.stop_bursts();
  finish(h, 300000);

  h.note(meter.summary());
  require_backlog(h, meter, window);
  if (meter.defects(GRAPH_X) == 0 || meter.defects(GRAPH_Z) == 0) h.fail("one graph never loaded");
}

// Activations under lopsided load, the loaded graph swapped at each. The
// last round of every old epoch flips one plaquette of the loaded graph
// after four to six quiet rounds. Its bank gives that plaquette time class 0
// and its qubits spatial classes of 1 or more, so the defect reaches the
// open top first and the closure carries into the transition round, whose
// reference-valid mask drops some of the carries. Final readouts fall just
// before, on and just after activation rounds while TREADY bursts hold the
// records.
void lopsided_reconfig_d5(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.3);
  Noise noise(h.patch, 44);
  noise.set_junk(true);
  LopsidedMeter meter(h, 1.0 / 1200, 300, 2000);
  const std::vector<double> rates = {0.02, 0.03};
  const int distances[] = {3, 5, 3, 3, 5, 5, 3, 5, 3, 3, 5, 5, 3, 5};
  const int changes = static_cast<int>(sizeof distances / sizeof distances[0]);
  int distance = 5;
  int graph = GRAPH_X;
  int flip = -1;
  int flipped = 0;
  uint32_t round = 9000;

  load_one_graph(noise, graph, rates[0]);
  send_segment(h, noise, round, 24);
  for (int change = 0; change < changes; change++) {
    for (int i = 0; i < 12; i++) h.send_noisy(noise, round++, h.random.chance(0.05));
    wait_shadow_free(h, 300000);

    const int next_distance = distances[change];
    cqm::Bank bank = h.default_bank(next_distance, h.random.range(SUSTAIN_WINDOW_MIN[next_distance],
                                                                   h.patch.max_distance()));
    random_classes(h, bank);
    mask_activation(h, bank, distance);
    for (int g = 0; g < 2; g++) {
      for (int pos = 0; pos < h.patch.stab_max(); pos++)
        if (h.random.chance(0.15)) bank.valid_act[g][pos] = false;
    }

    // plaquette to flip at the end of the new epoch, on its loaded graph
    const int following = change + 1 < changes ? distances[change + 1] : next_distance;
    const int inner = following < next_distance ? following : next_distance;
    std::vector<int> interior;
    for (int pos = 0; pos < h.patch.stab_max(); pos++)
      if (h.patch.present(1 - graph, next_distance, pos) && h.patch.inside(1 - graph, pos, inner))
        interior.push_back(pos);
    const int next_flip = interior[h.random.below(static_cast<uint32_t>(interior.size()))];
    bank.time_class[1 - graph][next_flip] = 0;
    for (const Qubit& qubit : h.patch.qubits(1 - graph, next_distance, next_flip))
      bank.spatial_class[1 - graph][h.patch.fixed_index(qubit.row, qubit.col)] = 1 + h.random.below(3);

    const uint32_t switch_round = round + 5 + h.random.below(3);
    arm(h, bank, switch_round);

    // quiet rounds up to the switch
    const int placement = change % 3;
    load_one_graph(noise, graph, 0.0);
    while (round + 1 != switch_round) h.send_noisy(noise, round++, false);
    if (placement != 0 && flip >= 0) {
      noise.force_measurement_flips(graph, {flip});
      flipped++;
    }
    h.send_noisy(noise, round++, placement == 0);
    flip = next_flip;

    // new epoch on the other graph
    distance = next_distance;
    noise.set_distance(distance);
    h.cuts = default_cuts(h.patch, distance);
    h.check_syndrome = false;
    graph = 1 - graph;
    load_one_graph(noise, graph, rates[h.random.below(static_cast<uint32_t>(rates.size()))]);
    h.send_noisy(noise, round++, placement == 1);
    for (int i = 0; i < 3; i++) h.send_noisy(noise, round++, placement == 2 && i == 2);
    send_segment(h, noise, round, h.random.range(8, 20));
    h.check_syndrome = true;
    h.note("epoch " + std::to_string(change + 1) + " from round " + std::to_string(switch_round) + ", d = " +
           std::to_string(bank.distance) + ", w = " + std::to_string(bank.window) + ", graph " + graph_name(graph) +
           " loaded");
  }
  send_segment(h, noise, round, 20);
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  meter.stop_bursts();
  finish(h, 400000);

  h.note(meter.summary() + ", " + std::to_string(meter.carrying()) + " carrying epoch closures, " +
         std::to_string(h.scoreboard.status_seen(cqm::STATUS_TRANSITION)) + " transition rounds");
  if (h.model.epoch() != changes) h.fail("expected " + std::to_string(changes) + " activations, epoch " +
                                          std::to_string(h.model.epoch()));
  // A carry of the window before can land on the flipped plaquette and pair
  // with the flip, so only half the closures are required to carry
  if (2 * meter.carrying() < static_cast<uint64_t>(flipped))
    h.fail(std::to_string(flipped) + " old epochs ended on a flipped plaquette, but only " +
           std::to_string(meter.carrying()) + " closures carried, case not reached");
  require_backlog(h, meter, h.patch.max_distance());
}

// Lopsided bursts of rounds while TREADY is held for long stretches, so the
// pool overruns with one graph far behind the other. OVERRUN is cleared
// halfway and must be set again by the later drops.
void lopsided_holes_d5(Harness& h) {
  power_up(h);
  allow_drops(h);
  h.check_syndrome = false;
  h.sink.set_stall(0.4);
  Noise noise(h.patch, 45);
  noise.set_junk(true);
  LopsidedMeter meter(h, 1.0 / 800, 1500, 4000);
  uint32_t round = 300;
  int graph = GRAPH_X;
  uint64_t holes_before_clear = 0;

  for (int segment = 0; segment < 10; segment++) {
    load_one_graph(noise, graph, h.random.chance(0.5) ? 0.04 : 0.05);
    const int burst = h.random.range(20, 60);
    const int paced = h.random.range(10, 30);
    h.pacing.back_to_back = true;
    for (int i = 0; i < burst + paced; i++) {
      if (i == burst) h.pacing.back_to_back = false;
      h.send_noisy(noise, round++, h.random.chance(0.04) || i == burst + paced - 1);
    }
    h.run_until([&h] { return h.source.queued() < 8; }, 200000, "source below 8 packets");
    graph = 1 - graph;

    if (segment == 4) {
      h.run_until([&h] { return h.source.idle() && h.scoreboard.drained() && !h.sink.receiving(); }, 400000,
                  "backlog cleared halfway");
      holes_before_clear = h.scoreboard.holes();
      if (!(h.read(CQ_REG_ERR_STATUS) & CQ_ERR_OVERRUN)) h.fail("OVERRUN not set after the first drops");
      if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_OVERRUN)) h.fail("ERR_STATUS write met PSLVERR");
      h.wait(8);
      if (h.read(CQ_REG_ERR_STATUS) & CQ_ERR_OVERRUN) h.fail("OVERRUN still set after its clearing write");
      h.set_next_slot(h.cycle());
    }
  }
  h.run_until([&h] { return h.source.idle(); }, 200000, "source idle");
  meter.stop_bursts();
  finish(h, 400000);

  const uint32_t err_status = h.read(CQ_REG_ERR_STATUS);
  const uint32_t dropped = h.read(CQ_REG_CNT_DROPPED);
  const uint64_t holes = h.scoreboard.holes();
  h.note(meter.summary() + ", records with HOLE " + std::to_string(holes_before_clear) + " before the clear and " +
         std::to_string(holes) + " in all, with SPAN " + std::to_string(h.scoreboard.status_seen(cqm::STATUS_SPAN)) +
         ", CNT_DROPPED " + std::to_string(dropped));
  if (holes_before_clear == 0 || holes == holes_before_clear) h.fail("no drops on one side of the clear, case not reached");
  if (h.scoreboard.status_seen(cqm::STATUS_SPAN) == 0) h.fail("no record with SPAN, case not reached");
  if (!(err_status & CQ_ERR_OVERRUN)) h.fail("OVERRUN not set again by the later drops");
  if (dropped != holes) h.fail("CNT_DROPPED differs from the records with HOLE");
  if (meter.one_sided() == 0) h.fail("no window loaded one graph only, case not reached");
}

void lopsided_load_d17(Harness& h) {
  power_up(h);
  h.sink.set_stall(0.3);
  Noise noise(h.patch, 46);
  noise.set_junk(true);
  const int window = SUSTAIN_WINDOW_MIN[17];
  LopsidedMeter meter(h, 1.0 / 3000, 200, 1000);

  uint32_t round = 40;
  lopsided_stream(h, noise, round, 5, 50, 80, {0.004, 0.006}, 0.015, 0);
  send_segment(h, noise, round, 2 * window);
  h.run_until([&h] { return h.source.idle(); }, 200000, "source idle");
  meter.stop_bursts();
  finish(h, 400000);

  h.note(meter.summary());
  if (meter.one_sided() == 0) h.fail("no window loaded one graph only, case not reached");
}

// -----------------------------------------------------------------------------
// Window queue and ring
// -----------------------------------------------------------------------------
// Rounds awaiting records while the input is backed up. Below the event pool,
// so that no round is dropped, and well above the slices of three windows, so
// that the ring stays full.
constexpr size_t BACKED_UP_ROUNDS = 40;

void check_pool_room(Harness& h) {
  const uint32_t param = h.read(CQ_REG_PARAM);
  const uint32_t pool = (param & CQ_PARAM_POOL_DEPTH_MASK) >> CQ_PARAM_POOL_DEPTH_SHIFT;
  if (pool <= BACKED_UP_ROUNDS) h.fail("POOL_DEPTH " + std::to_string(pool) + " leaves no room for the backed-up input");
}

// Next round back to back as soon as the backlog is below BACKED_UP_ROUNDS
void send_backed_up(Harness& h, Noise& noise, uint32_t& round, bool final) {
  h.run_until([&h] { return h.source.idle() && h.model.outstanding() < BACKED_UP_ROUNDS; }, 200000,
              "backlog below " + std::to_string(BACKED_UP_ROUNDS) + " rounds");
  h.pacing.back_to_back = true;
  h.send_noisy(noise, round++, final);
}

// Backed-up rounds without a final readout up to the cycle given
void send_backed_up_until(Harness& h, Noise& noise, uint32_t& round, uint64_t until) {
  h.pacing.back_to_back = true;
  while (h.cycle() < until) {
    if (h.source.idle() && h.model.outstanding() < BACKED_UP_ROUNDS) h.send_noisy(noise, round++, false);
    h.step();
  }
}

// Windows in the order the model forms them, with the cycle of the
// acceptance that completed each and of its last record, which is as close
// as the ports come to the release of a window. A window counts as
// overtaken when the window two after it was complete before its last
// record was sent, because the rounds of all three were then waiting for
// the ring together. The spacing of a window is the time from the last
// record of the window before it to its own.
class WindowMeter {
 public:
  explicit WindowMeter(Harness& h) : h_(h) {
    saved_window_ = h.model.on_window;
    h.model.on_window = [this](const cqm::Model::Window& window) {
      saved_window_(window);
      windows_.push_back({window, h_.cycle()});
    };
    saved_record_ = h.sink.on_record;
    h.sink.on_record = [this](const SinkRecord& record) {
      saved_record_(record);
      record_sent(record.last_cycle);
    };
  }

  ~WindowMeter() {
    h_.model.on_window = saved_window_;
    h_.sink.on_record = saved_record_;
  }

  WindowMeter(const WindowMeter&) = delete;
  WindowMeter& operator=(const WindowMeter&) = delete;

  // Windows and records count from zero after a reset
  void restart() {
    windows_.clear();
    records_ = 0;
    closed_ = 0;
    last_close_ = 0;
  }

  // Some window is overtaken now
  bool overtaken_now() const { return windows_.size() >= closed_ + 3; }

  uint64_t windows() const { return windows_.size(); }
  uint64_t overtaken() const { return spacings_.size(); }
  uint64_t closure_waits() const { return closure_waits_; }

  // Spacings of overtaken windows in bins of bin cycles
  size_t spacing_bins(uint64_t bin) const {
    std::set<uint64_t> bins;
    for (uint64_t spacing : spacings_) bins.insert(spacing / bin);
    return bins.size();
  }

  std::string summary() const {
    uint64_t lowest = 0;
    uint64_t highest = 0;
    for (size_t i = 0; i < spacings_.size(); i++) {
      if (i == 0 || spacings_[i] < lowest) lowest = spacings_[i];
      if (i == 0 || spacings_[i] > highest) highest = spacings_[i];
    }
    return std::to_string(windows_.size()) + " windows, " + std::to_string(spacings_.size()) +
           " overtaken with spacings of " + std::to_string(lowest) + " to " + std::to_string(highest) +
           " cycles, " + std::to_string(closure_waits_) +
           " of them normal windows before a final-readout closure of 2w layers";
  }

 private:
  struct Formed {
    cqm::Model::Window window;
    uint64_t cycle = 0;
  };

  void record_sent(uint64_t cycle) {
    records_++;
    while (closed_ < windows_.size()) {
      const cqm::Model::Window& window = windows_[closed_].window;
      if (window.first_index + static_cast<uint64_t>(window.commit_layers) > records_) break;
      if (windows_.size() > closed_ + 2 && closed_ > 0) {
        spacings_.push_back(cycle - last_close_);
        const cqm::Model::Window& next = windows_[closed_ + 1].window;
        if (!window.closure && next.closure && next.layers == window.layers) closure_waits_++;
      }
      last_close_ = cycle;
      closed_++;
    }
  }

  Harness& h_;
  std::function<void(const cqm::Model::Window&)> saved_window_;
  std::function<void(const SinkRecord&)> saved_record_;
  std::deque<Formed> windows_;
  uint64_t records_ = 0;
  size_t closed_ = 0;
  uint64_t last_close_ = 0;
  std::vector<uint64_t> spacings_;
  uint64_t closure_waits_ = 0;
};

// Segments of 3w rounds at w = 5 from round 0, FINAL on the last, so a
// normal window of rounds 0 to 9 is followed by a final-readout closure of
// rounds 5 to 14, and the window after it needs 2w slices of its own. Z
// events are dense, so the rounds of the window after next wait for ring
// room while Z decodes the oldest window. More rounds follow the last
// readout.
void window_closure_ring_full_d5(Harness& h) {
  power_up(h);
  check_pool_room(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 47);
  noise.set_junk(true);
  noise.set_graph_rates(GRAPH_X, 0.004, 0.004);
  const int window = h.patch.max_distance();
  const int segments = 24;
  WindowMeter meter(h);

  uint32_t round = 0;
  for (int segment = 0; segment < segments; segment++) {
    const double dense = 0.03 + 0.01 * (segment % 4);
    noise.set_graph_rates(GRAPH_Z, dense, dense);
    for (int i = 0; i < 3 * window; i++) send_backed_up(h, noise, round, i == 3 * window - 1);
  }

  // on past the last readout
  noise.set_graph_rates(GRAPH_Z, 0.04, 0.04);
  for (int i = 0; i < 12 * window; i++) send_backed_up(h, noise, round, false);
  h.pacing.back_to_back = false;
  h.set_next_slot(h.cycle());
  send_segment(h, noise, round, 2 * window);
  finish(h, 300000);

  h.note(meter.summary());
  if (h.scoreboard.compared() != round)
    h.fail(std::to_string(h.scoreboard.compared()) + " records for " + std::to_string(round) + " rounds");
  if (h.scoreboard.status_seen(cqm::STATUS_FINAL) != static_cast<uint64_t>(segments + 1))
    h.fail(std::to_string(h.scoreboard.status_seen(cqm::STATUS_FINAL)) + " records with FINAL for " +
           std::to_string(segments + 1) + " final readouts");
  if (2 * meter.closure_waits() < static_cast<uint64_t>(segments))
    h.fail("only " + std::to_string(meter.closure_waits()) + " of " + std::to_string(segments) +
           " normal windows before a closure were overtaken, case not reached");
}

// Graph X sparse and graph Z dense, backed up so that X runs ahead. The Z
// load of each block of w rounds follows a level that ramps from 0 to 16
// and back, one step a block. The level gives the number of forced Z
// measurement flips and, at 0.3 % a step, the Z noise rate. The Z decode
// time, and with it the release of the oldest window, so moves from one
// window to the next against the stream of the newer windows on X.
void window_release_offset_d5(Harness& h) {
  power_up(h);
  check_pool_room(h);
  h.sink.set_stall(0.1);
  Noise noise(h.patch, 48);
  noise.set_junk(true);
  noise.set_graph_rates(GRAPH_X, 0.003, 0.003);
  const int window = h.patch.max_distance();
  const int level_most = 16;
  WindowMeter meter(h);

  std::vector<int> present;
  for (int pos = 0; pos < h.patch.stab_max(); pos++)
    if (h.patch.present(GRAPH_Z, window, pos)) present.push_back(pos);

  std::map<size_t, int> z_defects;
  const auto decoded = h.model.on_decode;
  h.model.on_decode = [&](const cqm::Model::Decode& decode) {
    decoded(decode);
    if (decode.graph == GRAPH_Z && !decode.geometry.closure) z_defects[decode.defects.size()]++;
  };

  uint32_t round = 20000;
  int block = 0;
  for (int segment = 0; segment < 8; segment++) {
    const int length = window * h.random.range(14, 22);
    for (int i = 0; i < length; i += window, block++) {
      const int phase = block % (2 * level_most);
      const int level = phase <= level_most ? phase : 2 * level_most - phase;
      noise.set_graph_rates(GRAPH_Z, 0.003 * level, 0.003 * level);

      // forced flips spread over the rounds of the block
      std::vector<std::vector<int>> flips(window);
      for (int flip = 0; flip < level; flip++)
        flips[h.random.below(window)].push_back(present[h.random.below(static_cast<uint32_t>(present.size()))]);

      for (int j = 0; j < window; j++) {
        noise.force_measurement_flips(GRAPH_Z, flips[j]);
        send_backed_up(h, noise, round, i + j == length - 1);
      }
    }
  }
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  finish(h, 300000);
  h.model.on_decode = decoded;

  const size_t fewest = z_defects.empty() ? 0 : z_defects.begin()->first;
  const size_t most = z_defects.empty() ? 0 : z_defects.rbegin()->first;
  h.note(meter.summary() + ", " + std::to_string(meter.spacing_bins(16)) + " bins of 16 cycles, Z defects of " +
         std::to_string(z_defects.size()) + " sizes from " + std::to_string(fewest) + " to " + std::to_string(most) +
         " in normal windows");
  if (2 * meter.overtaken() < meter.windows())
    h.fail("only " + std::to_string(meter.overtaken()) + " of " + std::to_string(meter.windows()) +
           " windows overtaken, case not reached");
  if (z_defects.size() < 30 || fewest > 4 || most < 40)
    h.fail("Z defect counts not spread from 4 or less to 40 or more over 30 sizes, case not reached");
  if (meter.spacing_bins(16) < 30) h.fail("spacings in fewer than 30 bins of 16 cycles, case not reached");
}

// Lopsided backed-up load, the loaded graph behind and swapped after every
// reset, with TREADY held from the start of the load in two of three runs so
// the record buffers fill and the leading graph waits for commit rounds. The
// reset cycle is swept in steps of 9 cycles over the first windows of the
// load, then in steps of 181 cycles. Each stream after a reset takes round
// numbers of its own, so a record from before the reset cannot pass for one
// of the new stream, and must be bit-exact and complete.
void window_reset_lead_two_d5(Harness& h) {
  power_up(h);
  check_pool_room(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 49);
  noise.set_junk(true);
  const int window = h.patch.max_distance();
  std::vector<uint64_t> offsets;
  for (int step = 0; step < 24; step++) offsets.push_back(40 + 9 * step);
  for (int step = 0; step < 16; step++) offsets.push_back(300 + 181 * step);
  const int resets = static_cast<int>(offsets.size());
  WindowMeter meter(h);

  uint32_t first = 1000000;
  const auto counted = h.sink.on_record;
  h.sink.on_record = [&](const SinkRecord& record) {
    const uint32_t number = static_cast<uint32_t>(record.beats[0]);
    if (number - first >= 0x80000000u)
      h.fail("record of round " + std::to_string(number) + " after the reset that began round " +
             std::to_string(first));
    counted(record);
  };

  int loaded = GRAPH_Z;
  int leading = 0;
  uint32_t round = first;
  for (int run = 0; run < resets; run++) {
    load_one_graph(noise, loaded, 0.03 + 0.01 * (run % 3));
    const uint64_t start = h.cycle();
    const uint64_t reset_cycle = start + offsets[run];
    const bool hold = run % 3 != 0;
    h.sink.set_hold(hold);
    send_backed_up_until(h, noise, round, reset_cycle);

    const bool ahead = meter.overtaken_now();
    leading += ahead ? 1 : 0;
    h.note("reset " + std::to_string(run) + " at cycle " + std::to_string(reset_cycle - start) + " of the load on " +
           graph_name(loaded) + (hold ? ", TREADY held" : "") + ", " + std::to_string(h.model.outstanding()) +
           " rounds awaiting records" + (ahead ? ", a window overtaken" : ""));
    h.assert_reset(1 + run % 3);
    while (h.in_reset()) h.step();
    h.sink.set_hold(false);
    meter.restart();
    noise.new_patch();
    const uint64_t compared = h.scoreboard.compared();

    // fresh stream, backed up under the same load
    first += 1000000;
    round = first;
    for (int i = 0; i < 6 * window; i++) send_backed_up(h, noise, round, i % (3 * window) == 3 * window - 1);
    h.drain(200000);
    read_status(h);
    if (h.scoreboard.compared() - compared != round - first)
      h.fail(std::to_string(h.scoreboard.compared() - compared) + " records for the " + std::to_string(round - first) +
             " rounds after reset " + std::to_string(run));
    loaded = 1 - loaded;
  }
  h.pacing.back_to_back = false;
  h.set_next_slot(h.cycle());
  send_segment(h, noise, round, 2 * window);
  finish(h, 200000);
  h.sink.on_record = counted;

  h.note(std::to_string(leading) + " of " + std::to_string(resets) + " resets with a window overtaken");
  if (2 * leading < resets) h.fail("fewer than half of the resets found a window overtaken, case not reached");
}

// Three epochs, d = 5, then 3 with a window of 3 or 4, then 5, with random
// weight classes, while graph X leads on sparse events and graph Z decodes
// dense ones. Right after each activation TREADY is held, and the bank of
// the epoch before is armed again while it still owes records, so the arm
// is rejected with BUSY.
void window_lead_two_epochs_d5(Harness& h) {
  power_up(h);
  check_pool_room(h);
  h.sink.set_stall(0.2);
  Noise noise(h.patch, 50);
  noise.set_junk(true);
  noise.set_graph_rates(GRAPH_X, 0.004, 0.004);
  noise.set_graph_rates(GRAPH_Z, 0.04, 0.04);
  WindowMeter meter(h);
  int distance = h.patch.max_distance();
  uint32_t round = 50000;

  auto backed_up_rounds = [&](int count, double final_chance) {
    for (int i = 0; i < count; i++) send_backed_up(h, noise, round, h.random.chance(final_chance));
  };

  backed_up_rounds(40, 0.03);
  const int distances[2] = {3, 5};
  const int windows[2] = {h.random.range(3, 4), 5};
  for (int change = 0; change < 2; change++) {
    wait_shadow_free(h, 200000);
    const int next_distance = distances[change];
    cqm::Bank bank = h.default_bank(next_distance, windows[change]);
    random_classes(h, bank);
    mask_activation(h, bank, distance);
    const uint32_t switch_round = round + 12;
    arm(h, bank, switch_round);
    const int old_bank = h.model.active_bank();

    while (round != switch_round) send_backed_up(h, noise, round, false);
    distance = next_distance;
    noise.set_distance(distance);
    h.cuts = default_cuts(h.patch, distance);
    h.check_syndrome = false;
    send_backed_up(h, noise, round, false);
    h.run_until([&h, change] { return h.model.epoch() == change + 1; }, 20000, "activation");

    // arm of the old bank while it owes records
    h.sink.set_hold(true);
    if (h.write(CQ_REG_ACT_ROUND, round + 40)) h.fail("ACT_ROUND write met PSLVERR");
    if (h.write(CQ_REG_CTRL, CQ_CTRL_ARM)) h.fail("CTRL.ARM write met PSLVERR");
    h.wait(VALIDATE_WAIT);
    const uint32_t status = h.read(CQ_REG_ARM_STATUS);
    const uint32_t old_lock = old_bank ? CQ_ARM_STATUS_BANK1_LOCKED : CQ_ARM_STATUS_BANK0_LOCKED;
    if (state_of(status) != CQ_ARM_IDLE || reason_of(status) != CQ_REJECT_BUSY || !(status & old_lock))
      h.fail("arm of the bank of epoch " + std::to_string(change) + " gave ARM_STATUS " + std::to_string(status) +
             ", expected IDLE, reason BUSY and the bank locked");
    if (!(h.read(CQ_REG_ERR_STATUS) & CQ_ERR_REJECT)) h.fail("REJECT not set after the BUSY arm");
    if (h.write(CQ_REG_ERR_STATUS, CQ_ERR_REJECT)) h.fail("ERR_STATUS write met PSLVERR");
    h.note("epoch " + std::to_string(change + 1) + " from round " + std::to_string(switch_round) + ", d = " +
           std::to_string(bank.distance) + ", w = " + std::to_string(bank.window) + ", arm of bank " +
           std::to_string(old_bank) + " rejected with BUSY, " + std::to_string(h.model.outstanding()) +
           " rounds awaiting records");
    h.sink.set_hold(false);

    backed_up_rounds(23, 0.0);
    send_backed_up(h, noise, round, true);
    h.check_syndrome = true;
    backed_up_rounds(60, 0.03);
  }
  h.run_until([&h] { return h.source.idle(); }, 100000, "source idle");
  h.pacing.back_to_back = false;
  h.set_next_slot(h.cycle());
  send_segment(h, noise, round, 2 * distance);
  finish(h, 300000);

  h.note(meter.summary());
  if (h.model.epoch() != 2) h.fail("expected 2 activations, epoch " + std::to_string(h.model.epoch()));
  if (meter.overtaken() == 0) h.fail("no window overtaken, case not reached");
}

// -----------------------------------------------------------------------------
// Random start state
// -----------------------------------------------------------------------------
constexpr uint64_t RANDOM_START_LIMIT = 600000;

// A stream from the first cycle after reset, one round per 96 cycles, with
// every record compared with the model and none dropped
void random_start_stream(Harness& h, uint64_t noise_seed) {
  h.pacing.jitter = 0;
  h.pacing.inside_gap = 0;
  Noise noise(h.patch, noise_seed);
  noise.set_rates(0.003, 0.003);
  noise.set_junk(true);

  h.reset(4);
  h.set_next_slot(h.cycle());
  const uint32_t first = 1 + h.random.below(100000);
  uint32_t round = first;
  for (int segment = 0; segment < 2; segment++) send_segment(h, noise, round, 40);
  finish(h, 200000);

  if (h.scoreboard.compared() != round - first)
    h.fail(std::to_string(h.scoreboard.compared()) + " records compared for " + std::to_string(round - first) +
           " rounds");
}

// Three power-ons, each from its own random register and RAM contents. The
// first runs on the seeds of the run, the other two on seeds drawn from the
// test seed and printed with them.
void random_start_d17(Harness& h) {
  h.note("power-on 0 on the seeds of the run");
  random_start_stream(h, 51);
  h.note("power-on 0: " + std::to_string(h.scoreboard.compared()) + " records bit-exact");

  for (int power_on = 1; power_on < 3; power_on++) {
    const uint32_t verilator_seed = 1 + h.random.below(1u << 30);
    const uint32_t ram_seed = h.random.below(1u << 30);
    const std::string text[4] = {"Vcq_top", "+verilator+rand+reset+2",
                                 "+verilator+seed+" + std::to_string(verilator_seed),
                                 "+cq_start_seed=" + std::to_string(ram_seed)};
    char* arguments[4];
    for (int i = 0; i < 4; i++) arguments[i] = const_cast<char*>(text[i].c_str());
    h.note("power-on " + std::to_string(power_on) + " with " + text[2] + " " + text[3]);

    Harness fresh(4, arguments, h.random.bits(), RANDOM_START_LIMIT);
    try {
      random_start_stream(fresh, 51 + power_on);
    } catch (const std::exception& error) {
      h.fail("power-on " + std::to_string(power_on) + ": " + error.what() + "\n" + fresh.register_snapshot());
    }
    h.note("power-on " + std::to_string(power_on) + ": " + std::to_string(fresh.scoreboard.compared()) +
           " records bit-exact");
  }
}

}  // namespace

const std::vector<TestCase>& test_list() {
  static const std::vector<TestCase> tests = {
      {"registers_d5",             5,  100, 100000,  registers_d5},
      {"noisy_d5",                 5,  101, 600000,  noisy_d5},
      {"noisy_d3",                 5,  102, 600000,  noisy_d3},
      {"boundary_d3",              5,  103, 500000,  boundary_d3},
      {"dead_stabilizer_d5",       5,  104, 500000,  dead_stabilizer_d5},
      {"missing_round_d5",         5,  105, 500000,  missing_round_d5},
      {"repeat_round_d5",          5,  106, 300000,  repeat_round_d5},
      {"corrupt_round_d5",         5,  107, 300000,  corrupt_round_d5},
      {"corrupt_round_pending_d5", 5,  108, 300000,  corrupt_round_pending_d5},
      {"malformed_d5",             5,  109, 300000,  malformed_d5},
      {"reconfig_distance_d5",     5,  110, 500000,  reconfig_distance_d5},
      {"backpressure_pool_d5",     5,  111, 800000,  backpressure_pool_d5},
      {"reconfig_random_d5",       5,  115, 900000,  reconfig_random_d5},
      {"reconfig_closure_carry_d5", 5, 131, 900000,  reconfig_closure_carry_d5},
      {"locked_bank_d5",           5,  112, 500000,  locked_bank_d5},
      {"reset_mid_traffic_d5",     5,  113, 400000,  reset_mid_traffic_d5},
      {"arm_race_d5",              5,  114, 600000,  arm_race_d5},
      {"noisy_d17",                17, 117, 300000,  noisy_d17},
      {"backlog_d17",              17, 118, 300000,  backlog_d17},
      {"activation_stalled_d5",    5,  119, 400000,  activation_stalled_d5},
      {"prep_mask_d5",             5,  120, 300000,  prep_mask_d5},
      {"burst_overrun_d5",         5,  121, 900000,  burst_overrun_d5},
      {"disarm_claim_d5",          5,  122, 300000,  disarm_claim_d5},
      {"desc_words_full_d3",       5,  133, 1500000, desc_words_full_d3},
      {"reconfig_distance_d17",    17, 123, 400000,  reconfig_distance_d17},
      {"reject_reasons_d5",        5,  124, 300000,  reject_reasons_d5},
      {"reject_sustain_d5",        5,  125, 400000,  reject_sustain_d5},
      {"reject_sustain_d17",       17, 138, 400000,  reject_sustain_d17},
      {"stall_smallest_window_d3", 5,  126, 1500000, stall_smallest_window_d3},
      {"arm_status_claim_d5",      5,  127, 300000,  arm_status_claim_d5},
      {"stall_smallest_window_d17", 17, 128, 3000000, stall_smallest_window_d17},
      {"start_after_reset_d17",    17, 129, 3000000, start_after_reset_d17},
      {"gate_d3",                  5,  130, 400000,  gate_d3},
      {"status_timing_d5",         5,  132, 900000,  status_timing_d5},
      {"random_start_d17",         17, 130, RANDOM_START_LIMIT, random_start_d17},
      {"reset_source_held_d5",     5,  133, 300000,  reset_source_held_d5},
      {"reset_apb_held_d5",        5,  134, 300000,  reset_apb_held_d5},
      {"reset_apb_cut_d5",         5,  137, 300000,  reset_apb_cut_d5},
      {"reset_record_held_d5",     5,  135, 300000,  reset_record_held_d5},
      {"worst_latency_drop_run_d5", 5, 136, 400000,  worst_latency_drop_run_d5},
      {"lopsided_load_d5",         5,  139, 800000,  lopsided_load_d5},
      {"lopsided_reconfig_d5",     5,  140, 1200000, lopsided_reconfig_d5},
      {"lopsided_holes_d5",        5,  141, 1200000, lopsided_holes_d5},
      {"lopsided_load_d17",        17, 142, 600000,  lopsided_load_d17},
      {"window_closure_ring_full_d5", 5, 143, 300000, window_closure_ring_full_d5},
      {"window_release_offset_d5", 5,  144, 600000,  window_release_offset_d5},
      {"window_reset_lead_two_d5", 5,  145, 800000,  window_reset_lead_two_d5},
      {"window_lead_two_epochs_d5", 5, 146, 300000,  window_lead_two_epochs_d5},
      {"sustain_classes_d5",       5,  147, 20000000, sustain_classes_d5},
  };
#ifdef TB_MEASURE
  static const std::vector<TestCase> with_measurements = [] {
    std::vector<TestCase> all = tests;
    all.insert(all.end(), measurement_list().begin(), measurement_list().end());
    return all;
  }();
  return with_measurements;
#else
  return tests;
#endif
}

}  // namespace tb
