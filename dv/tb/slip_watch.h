#pragma once

#include <cstdint>
#include <functional>

namespace mkb {

// A change of the slip unit's quadrant Q as the slip tap saw it: a slip the
// pilots confirmed (slip_event), or a preamble result that moved Q after an
// earlier preamble of the same frame lock had set it. The unit counts only
// the first kind.
struct SlipEvent {
  uint32_t tag = 0;  // output beat that carried the change
  int sf_pos = 0;    // superframe position of that beat's lane 0
  int lane = 0;      // superframe start lane, for a preamble result
  int pol = 0;
  int turns = 0;  // quarter turns this source added to Q
  bool preamble = false;
};

using SlipListener = std::function<void(const SlipEvent&)>;

// a listener stays until it is removed by the id it was added under
int add_slip_listener(SlipListener listener);
void remove_slip_listener(int id);

}  // namespace mkb
