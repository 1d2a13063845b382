#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "arith.h"

namespace mkb {

// LLRs of one beat, [pol][lane * 4 + bit]
using LlrBeat = std::array<std::vector<int>, 2>;

struct DemapSettings {
  bool qam16 = false;
  bool scale_override = false;
  std::array<uint32_t, 2> programmed_scale{};
  std::array<uint32_t, 2> monitor_scale{};
};

// max-log LLRs scaled by 1/sigma^2, bit exact
class DemapModel {
 public:
  static constexpr int kLatency = 4;
  static constexpr int kBits = 4;

  static int metric(int64_t component, int bit, bool qam16);
  static int llr(int64_t metric, uint32_t gain, unsigned decision_bit);

  // z and decisions per [pol][lane], decisions as Gray bit words
  static LlrBeat beat(const std::array<std::vector<Complex64>, 2>& z,
                      const std::array<std::vector<unsigned>, 2>& decision, const DemapSettings& settings);
};

}  // namespace mkb
