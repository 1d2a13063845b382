#include "check.h"
#include "monitor_watch.h"
#include "tap_bits.h"

namespace mkb {

namespace {

std::function<void(bool, const BeatMeta&, bool)>& cycle_listener() {
  static std::function<void(bool, const BeatMeta&, bool)> listener;
  return listener;
}

}  // namespace

void on_monitor_cycle(std::function<void(bool, const BeatMeta&, bool)> listener) {
  cycle_listener() = std::move(listener);
}

}  // namespace mkb

extern "C" void mkb_monitor_tap(svBit in_reset, unsigned meta_bits, const svBitVecVal* in_meta, svBit update) {
  using namespace mkb;
  if (!cycle_listener()) return;
  if (static_cast<int>(meta_bits) != kMetaBits) {
    checks().fail(0, "monitor tap", format("meta_t has %u bits, the tap decodes %d", meta_bits, kMetaBits));
    return;
  }
  cycle_listener()(in_reset, tap_meta(in_meta), update);
}
