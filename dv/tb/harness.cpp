// =============================================================================
// harness.cpp  Cycle driver of cq_top with model and checks
// =============================================================================

#include "harness.h"

#include <cstdio>
#include <sstream>

#include "Vcq_top.h"
#include "cq_regs.h"
#include "verilated.h"

namespace tb {

Harness::Harness(int argc, char** argv, uint64_t seed, uint64_t cycle_limit)
    : patch(TB_MAX_DISTANCE),
      model(TB_MAX_DISTANCE),
      judge(patch),
      scoreboard(model, patch, judge),
      random(seed ^ 0x5eed0fc0ffeeULL),
      context_(new VerilatedContext),
      cycle_limit_(cycle_limit) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vcq_top(context_.get(), "top"));

  cuts = default_cuts(patch, patch.max_distance());

  // every input stall is reported, so BACKPRESSURE is predictable
  model.track_backpressure(true);

  // cancellation check on every decode the model makes
  model.on_decode = [this](const cqm::Model::Decode& decode) {
    cqm::check_cancellation(decode.bank, decode.graph, decode.geometry, decode.defects, decode.result);
    decodes_checked_++;
    decodes_.push_back(decode);
    if (decodes_.size() > 6) decodes_.pop_front();
  };

  // windows as formed on acceptance, for the commit latency
  model.on_window = [this](const cqm::Model::Window& window) { status.window(window); };

  source.on_first_beat = [this](const Packet& packet) { first_beats_.push_back(packet); };
  source.on_last_beat = [this](const Packet& packet) { last_beats_.push_back(packet); };
  apb.on_complete = [this](ApbTransfer& transfer) { transfers_.push_back(transfer); };
  sink.on_record = [this](const SinkRecord& record) { records_.push_back(record); };
  sink.on_error = [this](const std::string& error) { errors_.push_back(error); };

  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Harness::~Harness() { top_->final(); }

bool Harness::irq() const { return top_->irq != 0; }

void Harness::fail(const std::string& message) {
  throw TestFailure("cycle " + std::to_string(cycle_) + ": " + message);
}

// Verilator matches the prefix without its leading plus
std::string Harness::plusarg(const std::string& prefix) const {
  const std::string bare = !prefix.empty() && prefix[0] == '+' ? prefix.substr(1) : prefix;
  const std::string match = context_->commandArgsPlusMatch(bare.c_str());
  return match.size() > bare.size() ? match.substr(bare.size() + 1) : "";
}

void Harness::note(const std::string& message) {
  std::printf("  [%llu] %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
}

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
void Harness::assert_reset(int cycles) {
  reset_remaining_ = cycles;
  reset_started_ = false;
}

void Harness::reset(int cycles) {
  assert_reset(cycles);
  while (in_reset()) step();
}

// s_axis_tready, m_axis_tvalid and pready are gated with rst_n, so they are
// low in every cycle with rst_n low, the first included, and in every cycle
// that follows a clock edge with rst_n low. irq leaves a flop and is low in
// every cycle that follows such an edge.
void Harness::check_reset_levels(bool resetting) {
  std::string wrong;
  if (resetting || after_reset_edge_) {
    if (top_->s_axis_tready) wrong += " s_axis_tready";
    if (top_->m_axis_tvalid) wrong += " m_axis_tvalid";
    if (top_->pready) wrong += " pready";
  }
  if (after_reset_edge_ && top_->irq) wrong += " irq";
  if (!wrong.empty()) fail(std::string(after_reset_edge_ ? "high after a reset edge:" : "high in reset:") + wrong);
}

void Harness::step() {
  if (cycle_ >= cycle_limit_) {
    fail("watchdog: test still running after " + std::to_string(cycle_limit_) + " cycles, " +
         scoreboard.pending_summary() + ", source queue " + std::to_string(source.queued()));
  }

  const bool resetting = in_reset();
  if (resetting && !reset_started_) {
    reset_started_ = true;
    scoreboard.compare_available();
    if (scoreboard.waiting() != 0)
      fail("records sent before reset could not be checked: " + scoreboard.pending_summary());
    source.flush();
    sink.flush();
    scoreboard.reset();
    judge.clear();

    // A transfer that acted but did not complete before reset waits out the
    // reset and acts again in the first cycle after it
    apb_expected_.clear();
  }

  // inputs of this cycle
  const SourcePins source_pins = source.drive(cycle_, resetting);
  const ApbPins apb_pins = apb.drive(cycle_, random);
  const uint8_t ready = sink.drive(random, resetting);

  top_->rst_n = resetting ? 0 : 1;
  top_->s_axis_tvalid = source_pins.valid;
  top_->s_axis_tdata = source_pins.valid ? source_pins.data : random.bits();
  top_->s_axis_tlast = source_pins.valid ? source_pins.last : random.below(2);
  top_->s_axis_tuser = source_pins.valid ? source_pins.user : (random.bits() & 0x3FFFFFFFFULL);
  top_->m_axis_tready = ready;
  top_->psel = apb_pins.psel;
  top_->penable = apb_pins.penable;
  top_->pwrite = apb_pins.pwrite;
  top_->paddr = apb_pins.paddr;
  top_->pwdata = apb_pins.pwdata;
  top_->pstrb = apb_pins.pstrb;
  top_->pprot = apb_pins.pprot;

  top_->clk = 0;
  top_->eval();
  context_->timeInc(5);

  if (on_levels && !diagnosing_) {
    PortLevels levels;
    levels.cycle = cycle_;
    levels.reset = resetting;
    levels.in_valid = source_pins.valid;
    levels.in_ready = top_->s_axis_tready;
    levels.out_valid = top_->m_axis_tvalid;
    levels.out_ready = ready;
    levels.apb_access = apb_pins.psel && apb_pins.penable;
    levels.pready = top_->pready;
    on_levels(levels);
  }

  // handshakes, sampled before the edge; after a failure only the register
  // reads of the report go on
  if (diagnosing_) {
    source.sample(cycle_, source_pins.valid && top_->s_axis_tready);
    apb.sample(cycle_, top_->pready, top_->prdata, top_->pslverr);
    clear_events();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(5);
    cycle_++;
    return;
  }

  check_reset_levels(resetting);
  if (!resetting && cycle_ > last_reset_cycle_) {
    const int irq_expected = model.irq_expected(cycle_);
    if (irq_expected >= 0 && top_->irq != irq_expected)
      fail("irq " + std::to_string(top_->irq) + ", expected " + std::to_string(irq_expected));
  }
  // Every transfer takes one wait state: pready is high exactly in the cycle
  // after its first access cycle outside reset
  if (cycle_ > 0 && !after_reset_edge_ && !resetting) {
    if (top_->pready && !apb_acting_) fail("pready high without a wait state");
    if (!top_->pready && apb_acting_) fail("pready low in the second access cycle");
  }
  apb_acting_ = apb.in_access() && !top_->pready && !resetting;
  input_stall_ = !resetting && source_pins.valid && !top_->s_axis_tready;
  source.sample(cycle_, source_pins.valid && top_->s_axis_tready);
  apb.sample(cycle_, top_->pready, top_->prdata, top_->pslverr);
  sink.sample(cycle_, top_->m_axis_tvalid, top_->m_axis_tdata, top_->m_axis_tlast);
  // A record cut off by reset is dropped by the sink
  if (resetting) sink.flush();
  if (!errors_.empty()) fail(errors_.front());
  dispatch();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(5);
  if (context_->gotError() || context_->gotFinish()) fail("simulation error or $finish from the RTL (see log above)");

  after_reset_edge_ = resetting;
  if (resetting) {
    reset_remaining_--;
    if (reset_remaining_ == 0) {
      last_reset_cycle_ = cycle_;
      model.reset(cycle_ + 1);
      status.reset();
    }
  }
  cycle_++;
  if (on_cycle) on_cycle();
}

// Model calls of one cycle go in the order first beat, last beat, APB, input
// stall, retirement, so that a register access sees the packets of its cycle
// but not a retirement of that cycle.
void Harness::dispatch() {
  status.trace = trace;
  try {
    for (const Packet& packet : first_beats_) {
      model.packet_start(packet.first_cycle, packet.round, packet.final);
      if (on_packet_start) on_packet_start(packet);
    }

    for (const Packet& packet : last_beats_) {
      const cqm::Outcome outcome = model.packet(packet.first_cycle, packet.last_cycle,
                                                static_cast<int>(packet.beats.size()), packet.round, packet.final,
                                                packet.beats);
      if (outcome == cqm::Outcome::ACCEPTED || outcome == cqm::Outcome::ACCEPTED_GAP)
        status.accepted(packet.last_cycle, packet.round);
      packets_sent_++;
      if (trace) {
        std::printf("packet round %u%s, %zu beats, cycles %llu to %llu, outcome %d\n", packet.round,
                    packet.final ? " final" : "", packet.beats.size(),
                    static_cast<unsigned long long>(packet.first_cycle),
                    static_cast<unsigned long long>(packet.last_cycle), static_cast<int>(outcome));
      }
    }

    // The model takes a transfer in the cycle it acts, and its answer is
    // checked when the transfer completes
    for (const ApbTransfer& transfer : transfers_) {
      if (apb_expected_.empty()) fail("APB transfer completed without acting");
      const ApbExpected entry = apb_expected_.front();
      const cqm::ApbResult& expected = entry.result;
      apb_expected_.pop_front();
      apb_queued_.pop_front();
      char text[400];
      if (transfer.pslverr != expected.pslverr) {
        std::snprintf(text, sizeof text, "APB %s 0x%03x: pslverr %d, expected %d", transfer.write ? "write" : "read",
                      transfer.addr, transfer.pslverr, expected.pslverr);
        fail(text);
      }
      apb_transfers_++;
      if (trace) {
        std::printf("apb %s 0x%03x data 0x%08x strobe %x pslverr %d, cycle %llu\n", transfer.write ? "write" : "read",
                    transfer.addr, transfer.write ? transfer.wdata : transfer.rdata, transfer.strb, transfer.pslverr,
                    static_cast<unsigned long long>(transfer.cycle));
      }
      if (entry.status.name && !transfer.pslverr && transfer.rdata != entry.status.value) {
        std::snprintf(text, sizeof text, "%s read acting in cycle %llu: expected %u, observed %u (expected: %s)",
                      entry.status.name, static_cast<unsigned long long>(entry.acting_cycle), entry.status.value,
                      transfer.rdata, entry.status.basis.c_str());
        fail(text);
      }
      if (!transfer.write && ((expected.data_checkable && expected.mask) || entry.status.name)) apb_reads_checked_++;
      if (!transfer.write && expected.data_checkable && ((transfer.rdata ^ expected.rdata) & expected.mask)) {
        std::snprintf(text, sizeof text, "APB read 0x%03x: data 0x%08x, expected 0x%08x under mask 0x%08x",
                      transfer.addr, transfer.rdata, expected.rdata, expected.mask);
        fail(text);
      }
    }

    if (apb_acting_) {
      const ApbTransfer& acting = *apb_queued_.front();
      ApbExpected entry;
      entry.result = model.apb(cycle_, acting.write, acting.addr, acting.wdata, acting.strb);
      entry.acting_cycle = cycle_;

      // the status registers are compared exactly, in place of the model's
      // masked value near a transfer
      if (!acting.write && !entry.result.pslverr) {
        entry.status = status.expect(acting.addr, cycle_);
        status.note_read(acting.addr, cycle_);
        if (entry.status.name) {
          entry.result.data_checkable = false;
          entry.result.mask = 0;
        }
      }
      apb_expected_.push_back(entry);
    }

    if (input_stall_) model.input_stall(cycle_);

    for (const SinkRecord& record : records_) {
      records_seen_++;
      model.record_retired(record.last_cycle);
      const std::string unplaced = status.record_sent(record.last_cycle);
      if (!unplaced.empty()) fail(unplaced);
      scoreboard.dut_record(record);
    }
    scoreboard.compare_available();
  } catch (const TestFailure& failure) {
    clear_events();
    throw TestFailure(decode_context(failure.what()));
  } catch (const std::exception& error) {
    clear_events();
    fail(std::string("model: ") + error.what());
  }

  clear_events();
}

void Harness::clear_events() {
  first_beats_.clear();
  last_beats_.clear();
  transfers_.clear();
  records_.clear();
  errors_.clear();
}

// Model decodes of the windows around a record mismatch
std::string Harness::decode_context(const std::string& failure) const {
  if (failure.find("record mismatch") == std::string::npos) return failure;
  std::ostringstream text;
  text << failure << "  recent model decodes:\n";
  for (const cqm::Model::Decode& decode : decodes_) {
    const cqm::Geometry& geometry = decode.geometry;
    text << "    decode " << decode.index << " graph " << (decode.graph ? "Z" : "X") << " first round "
         << decode.first_round << " d " << geometry.distance << " layers " << geometry.layers << " commit "
         << geometry.commit_layers << " top " << geometry.top << (geometry.closure ? " closure" : "") << " steps "
         << decode.result.steps << "\n      defects";
    for (const cqm::Vertex& vertex : decode.defects) text << " (" << vertex.layer << "," << vertex.row << "," << vertex.k << ")";
    text << "\n      toggles";
    for (const cqm::Toggle& toggle : decode.result.toggles)
      text << " (" << toggle.layer << "," << toggle.row << "," << toggle.col << ")";
    text << "\n      carries";
    for (int pos : decode.result.carries) text << " " << pos;
    text << "\n";
  }
  return text.str();
}

void Harness::wait(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Harness::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      fail("hang: " + what + " not reached within " + std::to_string(limit) + " cycles, " +
           scoreboard.pending_summary());
    }
    step();
  }
}

// Status registers read after a failure, outside the model's view
std::string Harness::register_snapshot() {
  if (diagnosing_ || in_reset() || !apb.idle()) return "";
  cycle_limit_ += 200;
  diagnosing_ = true;
  static const struct {
    const char* name;
    uint32_t addr;
  } registers[] = {{"CNT_ACCEPTED", CQ_REG_CNT_ACCEPTED}, {"CNT_RECORDS", CQ_REG_CNT_RECORDS},
                   {"CNT_DROPPED", CQ_REG_CNT_DROPPED},   {"BACKLOG", CQ_REG_BACKLOG},
                   {"ERR_STATUS", CQ_REG_ERR_STATUS},     {"ARM_STATUS", CQ_REG_ARM_STATUS},
                   {"EPOCH", CQ_REG_EPOCH}};
  std::string text = "DUT registers:";
  try {
    for (const auto& entry : registers) {
      auto transfer = queue_read(entry.addr);
      for (int i = 0; i < 10 && !transfer->done; i++) step();
      char value[48];
      std::snprintf(value, sizeof value, " %s 0x%x", entry.name, transfer->rdata);
      text += value;
    }
  } catch (const std::exception&) {
  }
  diagnosing_ = false;
  apb_queued_.clear();
  apb_expected_.clear();
  text += ", sink " + std::string(sink.receiving() ? "inside a record" : "between records") +
          ", m_axis_tvalid " + std::to_string(top_->m_axis_tvalid) + ", s_axis_tready " +
          std::to_string(top_->s_axis_tready);
  return text;
}

void Harness::drain(uint64_t limit) {
  run_until([this] { return source.idle() && apb.idle() && scoreboard.drained() && !sink.receiving(); }, limit,
            "all records out");
  if (model.undeclared() != 0) fail("model still has " + std::to_string(model.undeclared()) + " undeclared rounds");
  if (scoreboard.mismatches() != 0)
    fail(std::to_string(scoreboard.mismatches()) + " records differ from the model, first:\n" +
         scoreboard.first_mismatch());
}

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------
std::shared_ptr<ApbTransfer> Harness::queue_read(uint32_t addr, uint64_t not_before) {
  ApbTransfer transfer;
  transfer.write = false;
  transfer.addr = addr;
  transfer.not_before = not_before;
  apb_queued_.push_back(apb.push(transfer));
  return apb_queued_.back();
}

std::shared_ptr<ApbTransfer> Harness::queue_write(uint32_t addr, uint32_t data, uint8_t strb, uint64_t not_before) {
  ApbTransfer transfer;
  transfer.write = true;
  transfer.addr = addr;
  transfer.wdata = data;
  transfer.strb = strb;
  transfer.not_before = not_before;
  apb_queued_.push_back(apb.push(transfer));
  return apb_queued_.back();
}

void Harness::wait_transfer(const std::shared_ptr<ApbTransfer>& transfer) {
  run_until([&transfer] { return transfer->done; }, 2000, "APB transfer to complete");
}

uint32_t Harness::read(uint32_t addr) {
  auto transfer = queue_read(addr);
  wait_transfer(transfer);
  return transfer->rdata;
}

bool Harness::write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto transfer = queue_write(addr, data, strb);
  wait_transfer(transfer);
  return transfer->pslverr;
}

int Harness::write_bank(const cqm::Bank& bank) {
  const uint32_t qubits = static_cast<uint32_t>(patch.qubit_max());
  const uint32_t stabs = static_cast<uint32_t>(patch.stab_max());
  std::vector<std::shared_ptr<ApbTransfer>> transfers;

  const uint32_t geometry = ((static_cast<uint32_t>(bank.distance) << CQ_GEOMETRY_DISTANCE_SHIFT) &
                             CQ_GEOMETRY_DISTANCE_MASK) |
                            ((static_cast<uint32_t>(bank.window) << CQ_GEOMETRY_WINDOW_SHIFT) & CQ_GEOMETRY_WINDOW_MASK);
  transfers.push_back(queue_write(CQ_SHADOW_BASE + CQ_BANK_GEOMETRY, geometry));

  // 2-bit class arrays
  auto classes = [&](uint32_t field, const uint8_t* values, uint32_t entries) {
    for (uint32_t word = 0; word < cq_class_words(entries); word++) {
      uint32_t data = 0;
      for (uint32_t e = word * CQ_CLASS_PER_WORD; e < entries && e < (word + 1) * CQ_CLASS_PER_WORD; e++)
        data |= (values[e] & 3u) << cq_class_shift(e);
      transfers.push_back(queue_write(cq_class_addr(CQ_SHADOW_BASE, field, word * CQ_CLASS_PER_WORD), data));
    }
  };

  // 1-bit flag arrays
  auto flags = [&](uint32_t field, const bool* values, uint32_t entries) {
    for (uint32_t word = 0; word < cq_flag_words(entries); word++) {
      uint32_t data = 0;
      for (uint32_t e = word * CQ_FLAG_PER_WORD; e < entries && e < (word + 1) * CQ_FLAG_PER_WORD; e++)
        data |= (values[e] ? 1u : 0u) << cq_flag_shift(e);
      transfers.push_back(queue_write(cq_flag_addr(CQ_SHADOW_BASE, field, word * CQ_FLAG_PER_WORD), data));
    }
  };

  classes(CQ_BANK_SPATIAL_X, bank.spatial_class[0], qubits);
  classes(CQ_BANK_SPATIAL_Z, bank.spatial_class[1], qubits);
  classes(CQ_BANK_TIME_X, bank.time_class[0], stabs);
  classes(CQ_BANK_TIME_Z, bank.time_class[1], stabs);
  flags(CQ_BANK_DEAD_STAB_X, bank.dead_stab[0], stabs);
  flags(CQ_BANK_DEAD_STAB_Z, bank.dead_stab[1], stabs);
  flags(CQ_BANK_DEAD_QUBIT, bank.dead_qubit, qubits);
  flags(CQ_BANK_CUT_X, bank.cut[0], qubits);
  flags(CQ_BANK_CUT_Z, bank.cut[1], qubits);
  flags(CQ_BANK_VALID_ACT_X, bank.valid_act[0], stabs);
  flags(CQ_BANK_VALID_ACT_Z, bank.valid_act[1], stabs);
  flags(CQ_BANK_VALID_PREP_X, bank.valid_prep[0], stabs);
  flags(CQ_BANK_VALID_PREP_Z, bank.valid_prep[1], stabs);

  int errors = 0;
  for (auto& transfer : transfers) {
    wait_transfer(transfer);
    errors += transfer->pslverr ? 1 : 0;
  }
  return errors;
}

uint32_t Harness::arm_state() {
  return (read(CQ_REG_ARM_STATUS) & CQ_ARM_STATUS_STATE_MASK) >> CQ_ARM_STATUS_STATE_SHIFT;
}

void Harness::wait_arm_state(uint32_t state, uint64_t limit) {
  const uint64_t start = cycle_;
  while (arm_state() != state) {
    if (cycle_ - start > limit) fail("arm state " + std::to_string(state) + " not reached");
  }
}

cqm::Bank Harness::default_bank(int distance, int window) const {
  cqm::Bank bank;
  bank.max_distance = patch.max_distance();
  bank.distance = distance;
  bank.window = window;
  for (int graph = 0; graph < 2; graph++) {
    for (int pos = 0; pos < patch.stab_max(); pos++) {
      const bool present = patch.present(graph, distance, pos);
      bank.valid_act[graph][pos] = present;
      bank.valid_prep[graph][pos] = present;
    }
  }
  for (int i = 0; i < distance; i++) {
    bank.cut[0][patch.fixed_index(0, i)] = true;
    bank.cut[1][patch.fixed_index(i, 0)] = true;
  }
  return bank;
}

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------
Packet Harness::make_packet(uint32_t round, const std::vector<uint64_t>& beats, bool final) {
  Packet packet;
  packet.round = round;
  packet.final = final;
  packet.beats = beats;
  packet.gaps.assign(beats.size(), 0);
  packet.erasure_free = random.chance(0.5);
  if (pacing.back_to_back) return packet;

  if (next_slot_ < cycle_) next_slot_ = cycle_;
  packet.not_before = next_slot_ + (pacing.jitter > 0 ? random.below(static_cast<uint32_t>(pacing.jitter) + 1) : 0);
  next_slot_ += static_cast<uint64_t>(pacing.period);
  for (size_t beat = 1; beat < beats.size(); beat++) {
    if (pacing.inside_gap > 0 && random.chance(pacing.inside_chance))
      packet.gaps[beat] = random.range(1, pacing.inside_gap);
  }
  return packet;
}

void Harness::send(Packet packet) { source.push(packet); }

void Harness::send_noisy(Noise& noise, uint32_t round, bool final) {
  NoisyRound noisy = noise.next(final);
  if (final) judge.expect_final(round, noisy.truth, cuts, check_syndrome);
  send(make_packet(round, noisy.beats, final));
}

}  // namespace tb
