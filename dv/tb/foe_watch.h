#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "../model/arith.h"

namespace mkb {

// a valid beat at either side of the frequency-offset unit
struct FoeBeat {
  uint32_t tag = 0;
  uint32_t nco_phase = 0;  // 2^-20 turn, output side only
  int64_t nco_step = 0;
  std::array<std::vector<Complex64>, 2> symbol;
};

// every valid input beat (the equalizer output) and every valid output beat
void on_foe_beats(std::function<void(const FoeBeat&)> input, std::function<void(const FoeBeat&)> output);

}  // namespace mkb
