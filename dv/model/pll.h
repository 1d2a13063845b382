#pragma once

#include <cmath>
#include <cstdint>
#include <deque>

namespace mkb {

// sampling PLL. One word step changes the sample rate by 2^-32 of nominal, and
// the word sampled at a rising edge sets the rate of the beat sampled by the
// edge that comes eight clocks later. A lag of T clocks makes the rate follow
// that word as a first-order lag with a time constant of T clocks instead.
class Pll {
 public:
  static constexpr int kLatency = 8;
  static constexpr int kWordBits = 24;

  Pll() { reset(); }

  void reset() {
    words_.assign(kLatency, 0);
    rate_word_ = 0.0;
  }

  // time constant in clocks, 0 follows every word at once
  void set_lag(double clocks) { follow_ = clocks > 0.0 ? 1.0 - std::exp(-1.0 / clocks) : 1.0; }

  // word present on the port at this rising edge
  void sample(uint32_t port_value) {
    words_.push_back(sign_extend(port_value));
    words_.pop_front();
    rate_word_ += follow_ * (static_cast<double>(words_.front()) - rate_word_);
  }

  // word in force for the beat taken at the next rising edge
  int32_t word_in_force() const { return words_.front(); }

  // sample period of that beat, in nominal sample periods
  double sample_period() const { return 1.0 / (1.0 + rate_word_ * 0x1.0p-32); }

  static int32_t sign_extend(uint32_t value) {
    const uint32_t mask = (1u << kWordBits) - 1;
    const uint32_t sign = 1u << (kWordBits - 1);
    value &= mask;
    return static_cast<int32_t>(value ^ sign) - static_cast<int32_t>(sign);
  }

 private:
  std::deque<int32_t> words_;
  double follow_ = 1.0;
  double rate_word_ = 0.0;
};

}  // namespace mkb
