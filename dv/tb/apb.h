// =============================================================================
// apb.h  APB4 master
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "noise.h"

namespace tb {

struct ApbTransfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  uint64_t not_before = 0;     // earliest setup cycle
  bool done = false;
  bool pslverr = false;
  uint32_t rdata = 0;
  uint64_t cycle = 0;          // cycle in which the transfer completed
};

struct ApbPins {
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

class ApbMaster {
 public:
  std::function<void(ApbTransfer&)> on_complete;

  std::shared_ptr<ApbTransfer> push(const ApbTransfer& transfer);
  bool idle() const { return queue_.empty(); }
  bool in_access() const { return phase_ == Phase::ACCESS; }

  ApbPins drive(uint64_t cycle, Random& random);
  void sample(uint64_t cycle, uint8_t pready, uint32_t prdata, uint8_t pslverr);

 private:
  enum class Phase { IDLE, SETUP, ACCESS };
  std::deque<std::shared_ptr<ApbTransfer>> queue_;
  Phase phase_ = Phase::IDLE;
};

}  // namespace tb
