#include "check.h"
#include "monitor_watch.h"
#include "tap_bits.h"

namespace mkb {

namespace {

std::function<void(bool, const SymbolBeat&, bool)>& cycle_listener() {
  static std::function<void(bool, const SymbolBeat&, bool)> listener;
  return listener;
}

}  // namespace

void on_monitor_cycle(std::function<void(bool, const SymbolBeat&, bool)> listener) {
  cycle_listener() = std::move(listener);
}

}  // namespace mkb

extern "C" void mkb_monitor_tap(svBit in_reset, unsigned meta_bits, const svBitVecVal* in_meta,
                                const svBitVecVal* in_z, const svBitVecVal* in_decision, svBit update) {
  using namespace mkb;
  if (!cycle_listener()) return;
  if (static_cast<int>(meta_bits) != kMetaBits) {
    checks().fail(0, "monitor tap", format("meta_t has %u bits, the tap decodes %d", meta_bits, kMetaBits));
    return;
  }
  cycle_listener()(in_reset, tap_beat(in_meta, in_z, in_decision), update);
}
