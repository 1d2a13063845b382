#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "../model/arith.h"
#include "../model/cpr_model.h"

namespace mkb {

// a valid beat at the carrier recovery's input
struct CprEntry {
  uint32_t tag = 0;
  uint32_t nco_phase = 0;  // 2^-20 turn
  int32_t nco_step = 0;
  bool framed = false;
  uint64_t sf_start = 0;
};

// V(k) of a valid beat at the normalization input, 4 units per term LSB
struct VTap {
  uint32_t tag = 0;
  uint64_t restart = 0;
  uint64_t joint_lanes = 0;
  std::array<std::vector<Complex64>, 2> v;
  std::vector<Complex64> joint;
};

void on_cpr_entry(std::function<void(const CprEntry&)> listener);
void on_vtap(std::function<void(const VTap&)> listener);

// every valid beat at the carrier recovery's input, symbols before the quadrant rotation
void on_cpr_input(std::function<void(const CprInput&)> listener);

// every cycle at the carrier recovery's input, with its reset (rst_ni or srst_i)
void on_cpr_cycle(std::function<void(bool, const CprInput&)> listener);

}  // namespace mkb
