#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "arith.h"

namespace mkb {

// foe_cfg_t as presented at the unit
struct FoeSettings {
  int leak_shift = 0;
  int64_t ring_inner_low = 0;
  int64_t ring_inner_high = 0;
  int64_t ring_outer_low = 0;
  int64_t ring_outer_high = 0;
  bool step_override = false;
  int64_t step_value = 0;  // signed, 2^-20 turn per symbol
};

// one clock at the unit's inputs
struct FoeInput {
  bool valid = false;
  bool restart = false;
  bool stop = false;
  uint32_t tag = 0;
  bool qam16 = false;  // the beat's modulation
  std::array<std::vector<Complex64>, 2> symbol;  // 12-bit, 1.0 = 256
  FoeSettings settings;
  bool freeze = false;
  bool average_restart = false;
  bool srst = false;
};

// one clock at the unit's outputs
struct FoeOutput {
  bool valid = false;
  bool restart = false;
  bool stop = false;
  uint32_t tag = 0;
  uint32_t nco_phase = 0;
  int64_t nco_step = 0;
  std::array<std::vector<Complex64>, 2> symbol;
};

// bit- and cycle-exact model of the frequency-offset unit
class FoeModel {
 public:
  static constexpr int kLatency = 7;
  static constexpr int kNcoBits = 20;
  static constexpr int kPhasorBits = 10;

  explicit FoeModel(int lanes);

  // rst_ni: every register, the settings register included
  void reset();

  // values in the current clock
  const FoeOutput& output() const { return pipe_.front(); }
  int64_t step() const { return step_; }

  // inputs presented in the current clock, then the edge that ends it
  void clock(const FoeInput& input);

  uint64_t estimates() const { return estimates_; }
  uint64_t used_pairs() const { return used_pairs_; }

 private:
  // a beat from its entry clock until its average update
  struct Flight {
    int64_t entry = 0;
    bool valid = false;
    bool restart = false;  // meta restart or an average restart
    bool qam16 = false;
    std::array<std::vector<Complex64>, 2> symbol;
    int64_t sum_re = 0;
    int64_t sum_im = 0;
    int64_t round_shift = 0;
    int64_t scaled_re = 0;
    int64_t scaled_im = 0;
  };

  int64_t stage_sum() const { return 2; }
  int64_t stage_round() const { return 8 + log_lanes2_; }
  int64_t stage_shift() const { return 9 + log_lanes2_; }
  int64_t stage_average() const { return 10 + log_lanes2_; }
  static constexpr int64_t kCordicClocks = 20;

  bool on_ring(const Complex64& symbol, const FoeSettings& settings) const;
  bool selected(const Complex64& symbol, bool qam16, const FoeSettings& settings) const;
  Complex64 fourth_power(const Complex64& now, const Complex64& before) const;
  void sum_pairs(Flight& beat, const FoeSettings& settings);
  void update_average(const Flight& beat, int shift);
  FoeOutput derotate(const FoeInput& beat) const;
  void soft_reset();

  int lanes_;
  int pairs_;        // per polarization and beat, chained over lanes 0 to LANES/2 in the wider builds
  int log_lanes2_;   // K, log2 of the pairs taken from a beat
  int64_t cycle_ = 0;

  FoeSettings settings_q_;
  FoeInput entry_;
  bool entry_average_restart_ = false;

  // average restart requested and not yet taken by a valid beat
  bool average_restart_waiting_ = false;
  std::deque<Flight> flight_;
  std::deque<FoeOutput> pipe_;
  std::map<int64_t, int64_t> estimate_due_;

  // last symbol of the beat before, per polarization, for the lane-0 pair
  bool previous_valid_ = false;
  std::array<Complex64, 2> previous_symbol_{};
  std::array<bool, 2> previous_selected_{};

  int64_t average_re_ = 0;
  int64_t average_im_ = 0;
  int64_t step_ = 0;
  uint32_t phase_ = 0;

  uint64_t estimates_ = 0;
  uint64_t used_pairs_ = 0;
};

}  // namespace mkb
