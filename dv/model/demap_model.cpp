#include "demap_model.h"

#include <algorithm>

namespace mkb {

namespace {

constexpr int64_t kThreshold = 162;
constexpr int64_t kQpskLevel = 181;
constexpr int64_t kInnerLevel = 81;
constexpr int kLimit = 31;

}  // namespace

int DemapModel::metric(int64_t component, int bit, bool qam16) {
  if (!qam16) return static_cast<int>(component);
  if (bit % 2 == 1) return static_cast<int>(kThreshold - (component < 0 ? -component : component));
  if (component > kThreshold) return static_cast<int>(2 * component - kThreshold);
  if (component < -kThreshold) return static_cast<int>(2 * component + kThreshold);
  return static_cast<int>(component);
}

int DemapModel::llr(int64_t metric, uint32_t gain, unsigned decision_bit) {
  const int64_t product = metric * static_cast<int64_t>(gain);
  const int64_t rounded = (product + (1 << 13) - (product < 0 ? 1 : 0)) >> 14;
  const auto limited = static_cast<int>(std::clamp<int64_t>(rounded, -kLimit, kLimit));
  if (limited != 0) return limited;
  return decision_bit ? -1 : 1;
}

LlrBeat DemapModel::beat(const std::array<std::vector<Complex64>, 2>& z,
                         const std::array<std::vector<unsigned>, 2>& decision, const DemapSettings& settings) {
  LlrBeat out;
  const int64_t level = settings.qam16 ? kInnerLevel : kQpskLevel;
  for (int pol = 0; pol < 2; ++pol) {
    const uint32_t scale = settings.scale_override ? settings.programmed_scale[pol] : settings.monitor_scale[pol];
    const auto gain = static_cast<uint32_t>((static_cast<int64_t>(scale & 0xffff) * level) >> 8);
    const size_t lanes = z[pol].size();
    out[pol].assign(lanes * kBits, 0);
    for (size_t lane = 0; lane < lanes; ++lane) {
      for (int bit = 0; bit < kBits; ++bit) {
        if (!settings.qam16 && bit >= 2) continue;

        // QPSK b1 comes from the imaginary part and its decision from q_neg
        const bool imaginary = settings.qam16 ? bit >= 2 : bit == 1;
        const int64_t component = imaginary ? z[pol][lane].im : z[pol][lane].re;
        const int decision_index = settings.qam16 ? bit : 2 * bit;
        const unsigned decided = (decision[pol][lane] >> decision_index) & 1;
        out[pol][lane * kBits + bit] = llr(metric(component, bit, settings.qam16), gain, decided);
      }
    }
  }
  return out;
}

}  // namespace mkb
