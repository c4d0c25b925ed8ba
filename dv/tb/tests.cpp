// =============================================================================
// tests.cpp  Top-level tests of cq_top
// =============================================================================

#include "tests.h"

#include <cstdio>
#include <map>
#include <string>

#include "cq_regs.h"
#include "harness.h"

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
                                CQ_REG_WORST_BACKLOG, CQ_REG_EPOCH,        CQ_REG_ARM_STATUS};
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

// Distance 3 with window 3, then window 1 from an activation in mid-patch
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
  arm(h, h.default_bank(3, 1), round);
  for (int segment = 0; segment < 15; segment++) send_segment(h, noise, round, h.random.range(15, 40));
  finish(h, 400000);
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
  arm(h, h.default_bank(5, 3), round + 8);
  send_rounds(h, noise, round, 7);
  h.send(noisy_packet(h, noise, round ^ (1u << 20), false));
  round++;
  send_segment(h, noise, round, 25);

  wait_shadow_free(h, 60000);
  send_rounds(h, noise, round, 2);
  arm(h, h.default_bank(5, 2), round + 12);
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
  cqm::Bank small = h.default_bank(3, 2);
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
  cqm::Bank large = h.default_bank(5, 4);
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
    cqm::Bank bank = h.default_bank(next_distance, h.random.range(1, h.patch.max_distance()));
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

// Writes to a locked bank fail; the old bank is rewritten in the first
// transfer after its last record leaves, with TREADY low
void locked_bank_d5(Harness& h) {
  power_up(h);
  Noise noise(h.patch, 22);
  noise.set_rates(0.01, 0.01);
  uint32_t round = 200;

  send_rounds(h, noise, round, 10);
  const uint32_t switch_round = round + 14;
  arm(h, h.default_bank(5, 3), switch_round);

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

  // The write must complete exactly offset cycles after the first beat
  auto check_timing = [&](const Packet& packet, const std::shared_ptr<ApbTransfer>& transfer, int offset) {
    h.run_until([&] { return transfer->done && first_cycles.count(packet.round); }, 5000, "named round and write");
    if (first_cycles[packet.round] != packet.not_before)
      h.fail("named round started in cycle " + std::to_string(first_cycles[packet.round]) + ", planned " +
             std::to_string(packet.not_before));
    if (transfer->cycle != packet.not_before + static_cast<uint64_t>(offset))
      h.fail("control write completed in cycle " + std::to_string(transfer->cycle) + ", planned " +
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
// Reset with an APB read and a first beat in the first cycle after it
void reset_into_traffic(Harness& h, Noise& noise, uint32_t first_round, int cycles) {
  const uint64_t first_after = h.cycle() + static_cast<uint64_t>(cycles);
  h.assert_reset(cycles);
  h.step();
  noise.new_patch();
  h.set_next_slot(first_after);
  auto transfer = h.queue_read(CQ_REG_ID, first_after - 1);
  Packet packet = noisy_packet(h, noise, first_round, false);
  packet.not_before = first_after;
  packet.gaps.assign(packet.beats.size(), 0);
  h.send(packet);
  h.set_next_slot(first_after + 96);

  bool first_beat_seen = false;
  h.on_packet_start = [&h, &first_beat_seen, first_after](const Packet& sent) {
    if (sent.first_cycle != first_after) h.fail("first beat after reset taken in cycle " + std::to_string(sent.first_cycle));
    first_beat_seen = true;
  };
  h.wait_transfer(transfer);
  h.run_until([&first_beat_seen] { return first_beat_seen; }, 1000, "first beat after reset");
  h.on_packet_start = nullptr;
  if (transfer->cycle != first_after)
    h.fail("APB read after reset completed in cycle " + std::to_string(transfer->cycle) + ", wanted " +
           std::to_string(first_after));
  if (transfer->rdata != CQ_ID_VALUE) h.fail("ID read in the first cycle after reset returned " + std::to_string(transfer->rdata));
}

void reset_mid_traffic_d5(Harness& h) {
  h.set_strict_reset_levels(true);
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
      {"locked_bank_d5",           5,  112, 500000,  locked_bank_d5},
      {"reset_mid_traffic_d5",     5,  113, 400000,  reset_mid_traffic_d5},
      {"arm_race_d5",              5,  114, 600000,  arm_race_d5},
      {"noisy_d17",                17, 117, 300000,  noisy_d17},
      {"backlog_d17",              17, 118, 300000,  backlog_d17},
  };
  return tests;
}

}  // namespace tb
