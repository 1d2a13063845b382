#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "back_beat.h"

namespace mkb {

struct SlipInput {
  SymbolBeat beat;
  bool quadrant_valid = false;
  std::array<int, 2> quadrant{};
  bool enable = true;
};

struct SlipStatus {
  std::array<bool, 2> slip_event{};
  std::array<bool, 2> pilot_seen{};
  int pilot_count = 0;
  std::array<int, 2> pilot_bit_errors{};
};

struct SlipOutput {
  SymbolBeat beat;
  SlipStatus status;
  std::array<int, 2> quadrant{};        // quadrant_o in this clock
  std::array<int, 2> pilot_quadrant{};  // Q after the beat's pilots, before its preamble result
};

// cycle-accurate model of the slip unit
class SlipModel {
 public:
  static constexpr int kLatency = 3;

  explicit SlipModel(int lanes);

  void reset();
  SlipOutput step(const SlipInput& input);

  // j^-t on a 12-bit symbol and on a decision word
  static Complex64 turn(Complex64 z, int t);
  static unsigned turn_decision(unsigned decision, int t);

 private:
  SlipOutput process(const SlipInput& input);

  int lanes_;
  std::array<std::array<int, 128>, 2> pilot_reference_{};
  std::array<int, 2> q_{};
  std::array<int, 2> pending_{};
  std::deque<SlipOutput> pipe_;
  std::deque<std::array<int, 2>> quadrant_pipe_;
};

}  // namespace mkb
