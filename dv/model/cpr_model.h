#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "arith.h"

namespace mkb {

// one input cycle of the carrier recovery
struct CprInput {
  bool valid = false;
  bool restart = false;
  uint32_t tag = 0;
  std::array<int, 2> quadrant{};
  std::array<std::vector<Complex64>, 2> symbol;  // 12-bit, 1.0 = 256
  uint64_t sf_start = 0;
  bool framed = false;
  bool qam16 = false;
  bool joint_allowed = false;
  uint32_t alpha = 0x8000;
  int window = 32;
  bool joint = false;
  uint32_t magnitude_floor = 0;
  uint32_t relative_leak_shift = 0;
};

// one output beat; decisions are Gray bit words, b0 in bit 0
struct CprOutput {
  bool valid = false;
  uint32_t tag = 0;
  std::array<int, 2> quadrant{};
  std::array<std::vector<Complex64>, 2> z;
  std::array<std::vector<unsigned>, 2> decision;
  std::array<std::vector<unsigned>, 2> tentative;
  std::array<std::vector<Complex64>, 2> phasor;
  std::array<std::vector<Complex64>, 2> estimate;  // V(k) before normalization
  std::vector<Complex64> joint_estimate;            // V_J(k), formed in every mode
  std::vector<bool> window_restart;
  std::vector<bool> joint_lane;
  bool restart = false;  // meta restart as it came in
  bool floor_hold = false;
};

// bit-exact model of the carrier recovery, joint mode and table switches
// included. push() takes one input cycle, reset() stands for rst_ni or srst_i.
class CprModel {
 public:
  explicit CprModel(int lanes);

  // clears every state, as rst_ni and srst_i do
  void reset();

  // one input cycle; returns the outputs that became complete
  std::vector<CprOutput> push(const CprInput& input);

  // set when the input used something the model does not cover
  const std::string& unsupported() const { return unsupported_; }

  // status_o.pending after the clock edge of the last push
  bool pending() const { return pending_; }

  static unsigned slice(int64_t re, int64_t im, bool qam16, Complex64* point);

 private:
  struct Bank {
    uint32_t alpha = 0x8000;
    int window = 32;
    bool joint = false;
    std::vector<int64_t> power;  // A_0 .. A_max
    bool same(uint32_t a, int w, bool j) const { return a == alpha && w == window && j == joint; }
  };

  struct Beat {
    CprInput input;
    uint64_t cycle = 0;
    bool restart = false;
    int switch_lane = -1;
    std::shared_ptr<const Bank> before;  // lanes below the switch lane
    std::shared_ptr<const Bank> after;
    const Bank& bank(int lane) const { return switch_lane >= 0 && lane < switch_lane ? *before : *after; }
    std::array<std::vector<Complex64>, 2> r;       // after the quadrant rotation
    std::array<std::vector<Complex64>, 2> fourth;  // f of every lane
  };

  struct Chain {
    int64_t theta_last = 0;
    bool unwrap_restart = true;  // no non-empty sub-block since the last restart beat
    int count = 0;
    std::deque<Complex64> terms;  // newest last, up to 32
    int since_restart = 0;
    Complex64 carried;           // V_b
    Complex64 carried_previous;  // V_(b-1)
    Complex64 scan_last_previous;
    bool restart_previous = true;
    Complex64 held{1024, 0};
  };

  Beat prepare(const CprInput& input);
  CprOutput process(size_t index);
  Complex64 window_sum(size_t index, int pol, int sub_block) const;
  std::shared_ptr<const Bank> make_bank(uint32_t alpha, int window, bool joint) const;
  int step_switch(const CprInput& input, bool restart);
  bool holds(Complex64 v, uint32_t floor) const;
  Complex64 normalize(Complex64 v) const;

  int lanes_;
  int look_;
  std::deque<Beat> beats_;  // look_ processed beats, then pending ones
  size_t processed_ = 0;
  bool previous_valid_ = false;
  std::array<Chain, 2> chain_;
  int turn_ = 0;  // quarter turns of the relative phase for joint sub-blocks
  int64_t psi_ = 0;  // relative phase register as the last processed beat took it

  // applied bank and recompute
  uint64_t cycle_ = 0;
  std::shared_ptr<const Bank> applied_;
  std::shared_ptr<const Bank> target_;
  bool busy_ = false;
  uint64_t ready_at_ = 0;
  uint64_t guard_end_ = 0;
  int block_ = 0;
  bool pending_ = false;

  // relative phase average, and its value after every input cycle
  struct Relative {
    Complex64 average;
    bool restart = false;  // set by a restart beat in its own cycle
  };
  Relative relative_;
  std::vector<Relative> relative_history_;
  std::string unsupported_;
};

}  // namespace mkb
