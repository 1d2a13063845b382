#pragma once

#include <array>
#include <cstdint>
#include <deque>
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
  uint32_t sf_start = 0;
  bool framed = false;
  bool qam16 = false;
  bool joint_allowed = false;
  uint32_t alpha = 0x8000;
  int window = 32;
  bool joint = false;
  uint32_t magnitude_floor = 0;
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
};

// bit-exact model of the carrier recovery in per-polarization mode with the
// alpha, L and joint setting in force from the first beat after a reset.
class CprModel {
 public:
  explicit CprModel(int lanes);

  // clears every state, as rst_ni and srst_i do
  void reset();

  // one input cycle; returns the outputs that became complete
  std::vector<CprOutput> push(const CprInput& input);

  // set when the input used something the model does not cover
  const std::string& unsupported() const { return unsupported_; }

  static unsigned slice(int64_t re, int64_t im, bool qam16, Complex64* point);

 private:
  struct Beat {
    CprInput input;
    bool restart = false;
    std::array<std::vector<Complex64>, 2> r;       // after the quadrant rotation
    std::array<std::vector<Complex64>, 2> fourth;  // f of every lane
  };

  struct Chain {
    int64_t theta_last = 0;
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
  void load_table(uint32_t alpha, int window);
  Complex64 normalize(Complex64 v) const;

  int lanes_;
  int look_;
  std::deque<Beat> beats_;  // look_ processed beats, then pending ones
  size_t processed_ = 0;
  bool previous_valid_ = false;
  std::array<Chain, 2> chain_;

  // applied table
  bool table_loaded_ = false;
  uint32_t alpha_ = 0x8000;
  int window_ = 32;
  std::vector<int64_t> power_;  // A_0 .. A_max
  uint32_t settled_alpha_ = 0x8000;
  int settled_window_ = 32;
  bool settled_joint_ = false;
  uint64_t settled_cycles_ = 0;
  std::string unsupported_;
};

}  // namespace mkb
