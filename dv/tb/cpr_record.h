#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "../model/arith.h"

namespace mkb {

// a valid carrier recovery output beat and the tap call that saw it
struct CprTapBeat {
  uint64_t call;
  std::array<std::vector<Complex64>, 2> z;
};

// the tap is called once per rising edge; recording keeps every valid output beat
uint64_t cpr_tap_calls();
void cpr_tap_record(bool on);
const std::vector<CprTapBeat>& cpr_tap_recorded();

}  // namespace mkb
