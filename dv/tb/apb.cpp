// =============================================================================
// apb.cpp  APB4 master
// =============================================================================

#include "apb.h"

namespace tb {

std::shared_ptr<ApbTransfer> ApbMaster::push(const ApbTransfer& transfer) {
  auto entry = std::make_shared<ApbTransfer>(transfer);
  queue_.push_back(entry);
  return entry;
}

// Address and data toggle freely outside a transfer so that the slave is
// seen to ignore them without psel.
ApbPins ApbMaster::drive(uint64_t cycle, Random& random) {
  ApbPins pins;
  if (phase_ == Phase::IDLE && !queue_.empty() && cycle >= queue_.front()->not_before) {
    phase_ = Phase::SETUP;
  }

  if (phase_ == Phase::IDLE) {
    pins.pwrite = random.below(2);
    pins.paddr = random.below(4096);
    pins.pwdata = static_cast<uint32_t>(random.bits());
    pins.pstrb = random.below(16);
    pins.pprot = random.below(8);
    return pins;
  }

  const ApbTransfer& transfer = *queue_.front();
  pins.psel = 1;
  pins.penable = phase_ == Phase::ACCESS ? 1 : 0;
  pins.pwrite = transfer.write ? 1 : 0;
  pins.paddr = static_cast<uint16_t>(transfer.addr & 0xFFF);
  pins.pwdata = transfer.write ? transfer.wdata : static_cast<uint32_t>(random.bits());
  pins.pstrb = transfer.write ? transfer.strb : 0;
  pins.pprot = static_cast<uint8_t>(random.below(8));
  return pins;
}

void ApbMaster::sample(uint64_t cycle, uint8_t pready, uint32_t prdata, uint8_t pslverr) {
  if (phase_ == Phase::SETUP) {
    phase_ = Phase::ACCESS;
    return;
  }
  if (phase_ != Phase::ACCESS) return;

  if (!pready) return;

  auto transfer = queue_.front();
  queue_.pop_front();
  phase_ = Phase::IDLE;
  transfer->done = true;
  transfer->cycle = cycle;
  transfer->pslverr = pslverr != 0;
  transfer->rdata = transfer->write ? 0 : prdata;
  if (on_complete) on_complete(*transfer);
}

}  // namespace tb
