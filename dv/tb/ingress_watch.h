#pragma once

#include <array>
#include <cstdint>
#include <functional>

#include "apb_driver.h"
#include "dut.h"

namespace mkb {

// ingress output and status in one cycle, [pol][sample]
struct IngressCycle {
  bool reset = false;
  bool valid = false;
  uint32_t tag = 0;
  std::array<std::array<int, kSamples>, 2> re{};
  std::array<std::array<int, kSamples>, 2> im{};
  bool los = true;
  uint32_t power_x = 0;
  uint32_t power_y = 0;
};

// called at every clock edge with the values of the cycle it ends; nullptr
// detaches
void on_ingress(std::function<void(const IngressCycle&)> listener);

// every completed APB transfer, for the settings of the ingress comparison
void ingress_register_access(const ApbTransfer& transfer);

}  // namespace mkb
