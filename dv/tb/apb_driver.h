#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <utility>

#include "dut.h"

namespace mkb {

struct ApbTransfer {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;

  bool done = false;
  bool timed_out = false;
  uint32_t read_data = 0;
  bool error = false;
  uint64_t setup_cycle = 0;  // edge that took the setup phase
  uint64_t end_cycle = 0;    // edge that completed the access

  // a register word after this write, with its byte strobes
  uint32_t merged(uint32_t old) const {
    uint32_t bytes = 0;
    for (int b = 0; b < 4; ++b)
      if ((strobe >> b) & 1) bytes |= 0xffu << (8 * b);
    return (old & ~bytes) | (data & bytes);
  }
};

// APB4 requester: a setup phase, then an access phase held until pready
class ApbDriver : public Agent {
 public:
  static constexpr int kWaitLimit = 32;

  explicit ApbDriver(Dut& dut) : dut_(dut) { dut_.attach(this); }

  std::shared_ptr<ApbTransfer> read(uint32_t address);
  std::shared_ptr<ApbTransfer> write(uint32_t address, uint32_t data, uint8_t strobe = 0xf);

  bool idle() const { return queue_.empty() && phase_ == Phase::idle; }

  // called for every completed transfer, before the edge that completes it
  void on_complete(std::function<void(const ApbTransfer&)> listener) { listener_ = std::move(listener); }

  void sample(uint64_t cycle) override;
  void drive(uint64_t cycle) override;

 private:
  enum class Phase { idle, setup, access };

  Dut& dut_;
  std::deque<std::shared_ptr<ApbTransfer>> queue_;
  std::shared_ptr<ApbTransfer> current_;
  Phase phase_ = Phase::idle;
  int waited_ = 0;
  std::function<void(const ApbTransfer&)> listener_;
};

}  // namespace mkb
