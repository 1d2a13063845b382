#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "arith.h"

namespace mkb {

// metadata fields the back half reads or replaces
struct BeatMeta {
  bool valid = false;
  bool restart = false;
  bool stop = false;
  uint32_t tag = 0;
  std::array<int, 2> quadrant{};
  bool qam16 = false;  // the modulation the beat is sliced in
  bool framed = false;
  bool lock_lost = false;
  int sf_pos = 0;
  uint64_t sf_start = 0;
  uint64_t preamble = 0;
  uint64_t pilot = 0;
};

// one beat of symbols and decisions, [pol][lane]; decisions are decision_t
// words (bit 0 i_neg, 1 i_outer, 2 q_neg, 3 q_outer)
struct SymbolBeat {
  BeatMeta meta;
  std::array<std::vector<Complex64>, 2> z;
  std::array<std::vector<unsigned>, 2> decision;
};

// quadrant index of a decision or a point from its sign bits
inline int quadrant_index(bool i_neg, bool q_neg) {
  static constexpr int kIndex[2][2] = {{0, 3}, {1, 2}};
  return kIndex[i_neg][q_neg];
}

inline int decision_quadrant(unsigned decision) { return quadrant_index(decision & 1, (decision >> 2) & 1); }

}  // namespace mkb
