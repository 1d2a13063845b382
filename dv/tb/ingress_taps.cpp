#include <utility>

#include "ingress_watch.h"
#include "tap_bits.h"

namespace mkb {

namespace {

constexpr int kSampleBits = 10;

std::function<void(const IngressCycle&)>& listener() {
  static std::function<void(const IngressCycle&)> instance;
  return instance;
}

}  // namespace

void on_ingress(std::function<void(const IngressCycle&)> function) { listener() = std::move(function); }

}  // namespace mkb

extern "C" void mkb_ingress_tap(svBit in_reset, const svBitVecVal* out_meta, const svBitVecVal* out_sample, svBit los,
                                unsigned power_x, unsigned power_y) {
  namespace m = mkb;
  if (!m::listener()) return;
  m::IngressCycle cycle;
  cycle.reset = in_reset;
  const m::BeatMeta meta = m::tap_meta(out_meta);
  cycle.valid = meta.valid;
  cycle.tag = meta.tag;
  for (int pol = 0; pol < 2; ++pol)
    for (int s = 0; s < m::kSamples; ++s) {
      const int base = (pol * m::kSamples + s) * 2 * m::kSampleBits;
      cycle.re[pol][s] = static_cast<int>(m::tap_signed(out_sample, base + m::kSampleBits, m::kSampleBits));
      cycle.im[pol][s] = static_cast<int>(m::tap_signed(out_sample, base, m::kSampleBits));
    }
  cycle.los = los;
  cycle.power_x = power_x;
  cycle.power_y = power_y;
  m::listener()(cycle);
}
