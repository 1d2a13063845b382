#pragma once

#include <array>
#include <cstdint>

namespace mkb {

// frame status as the frame tap last saw it
struct FrameWatch {
  bool swap_detected = false;
  std::array<int, 2> quadrant{};
  uint64_t swaps = 0;  // rising edges of swap_detected
  // tags of the last valid beats at the equalizer output and the unit output
  uint32_t eq_tag = 0;
  uint32_t out_tag = 0;
};

const FrameWatch& frame_watch();

}  // namespace mkb
