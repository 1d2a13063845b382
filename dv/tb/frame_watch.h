#pragma once

#include <array>
#include <cstdint>

namespace mkb {

// frame status as the frame tap last saw it
struct FrameWatch {
  bool swap_detected = false;
  std::array<int, 2> quadrant{};
  uint64_t swaps = 0;  // rising edges of swap_detected
};

const FrameWatch& frame_watch();

}  // namespace mkb
