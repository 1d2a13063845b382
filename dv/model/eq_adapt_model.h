#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "arith.h"
#include "eq_params.h"

namespace mkb::eq {

// Reference model of the equalizer adaptation, written from its chapter of
// the specification. It is clocked once per cycle with the inputs of that
// cycle and tells what the outputs must be in each cycle.

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

using Bank = std::array<std::array<Cplx, kNtaps>, 4>;

struct InBeat {
  bool valid = false;
  bool restart = false;
  uint32_t tag = 0;
  Cplx sample[kPols][kSamples];
};

struct OutBeat {
  bool valid = false;
  bool restart = false;
  bool qam16 = false;
  uint32_t tag = 0;
  // bank_swap_i of the same clock
  bool bank_swap = false;
  Cplx sym[kPols][kLanes];
};

// carrier recovery output: z, decision bits, phasor and the beat's fields
struct CprBeat {
  bool valid = false;
  bool restart = false;
  bool qam16 = false;
  uint32_t tag = 0;
  Cplx z[kPols][kLanes];
  int decision[kPols][kLanes] = {};
  Cplx phasor[kPols][kLanes];
  int quadrant[kPols] = {};
  uint32_t nco_phase = 0;
  uint32_t nco_step = 0;
};

// decision_t bits: q_outer, q_neg, i_outer, i_neg from bit 3 down
constexpr int kDecisionINeg = 1;
constexpr int kDecisionIOuter = 2;
constexpr int kDecisionQNeg = 4;
constexpr int kDecisionQOuter = 8;

// phasor table of the Shared arithmetic chapter
inline Cplx table_phasor(uint32_t phase, int phase_w) {
  const double angle = 2.0 * 3.14159265358979323846 * phase / static_cast<double>(1u << phase_w);
  Cplx p;
  p.re = std::lround(1024.0 * std::cos(angle));
  p.im = std::lround(1024.0 * std::sin(angle));
  return p;
}

struct Controls {
  int mode = kModeCma;
  int64_t cma_radius = 256;
  int64_t inner = 51;
  int64_t middle = 256;
  int64_t outer = 461;
  int64_t mu = 0;
  int64_t mu_dd = 0;
  int leak_shift = 0;
  bool freeze = false;
  bool reseed = false;
  bool shift_seed = false;
  int seed_orientation = 0;
  bool seed_estimate = false;
  bool seed_restart = false;
  bool swap_rows = false;
  bool bypass = false;
  bool singular_enable = false;
  int64_t singular_threshold = 0;
};

inline int64_t sat(int64_t value, int width) {
  const int64_t max = (int64_t{1} << (width - 1)) - 1;
  const int64_t min = -(int64_t{1} << (width - 1));
  return value > max ? max : (value < min ? min : value);
}

inline int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

class EqAdaptModel {
 public:
  static constexpr int kTapW = 32;
  static constexpr int kTapFrac = 22;
  static constexpr int64_t kTapOne = int64_t{256} << kTapFrac;
  // clocks from a stream's port to the merge, and from the merge on
  static constexpr int kTakeEq = 6;
  static constexpr int kTakeCpr = 8;
  static constexpr int kUpdateWrite = 8 + kLogGradLanes;
  static constexpr int kPowerDelay = 5 + kLog4GradLanes;
  static constexpr int kLoadDelay = 2;
  // clocks from a rewrite to the first swap at the equalizer output that can
  // carry its bank: the load, one clock to the swap, the equalizer's latency
  static constexpr int kEqLatency = 9;
  static constexpr int kSettleClocks = kLoadDelay + kEqLatency;
  static constexpr int kPrimeBeats = (kNtaps - 1 - kCentreOffset + kSamples - 1) / kSamples;
  static constexpr int kGuardLatency = 9 + log2_exact(2 * kNtaps - 1);
  static constexpr int kGuardNormW = 7;
  // offset estimate for the shifted seed
  static constexpr int kSeedLanes = 4;
  static constexpr int kSeedSumW = 36;
  static constexpr int kSeedCordicW = 16;
  static constexpr int kSeedAngleW = 14;
  static constexpr int kSeedPhaseW = 12;
  static constexpr int kSeedTake = 7;
  static constexpr int kSeedDelay = 21;
  // fourth-moment sums of the seed orientations' first rows
  static constexpr int kSeedRows = 3;
  static constexpr int kPowerShift = 8;
  static constexpr int kFourthSumW = 40;
  static constexpr int kPowerSumW = 32;
  static constexpr int kFourthNormW = 16;
  static constexpr int kPowerNormW = 12;
  static constexpr int kSquareNormW = 16;
  static constexpr int kFourthLanes = kLanes > 16 ? 16 : kSeedLanes;
  static constexpr int kFourthTake = 5 + log2_exact(2 * kFourthLanes);

  EqAdaptModel() { reset(); }

  // outputs expected in the current cycle
  bool load() const { return load_now_; }
  bool singular() const { return singular_now_; }
  int64_t guard_evaluations() const { return guard_evaluations_; }
  int64_t guard_findings() const { return guard_findings_; }
  const Bank& coef() const { return coef_now_; }
  int64_t power() const { return power_now_; }
  int64_t cycle_count() const { return cycle_; }
  int64_t blocks_done() const { return blocks_; }
  int64_t dd_blocks_done() const { return dd_blocks_; }
  int64_t writes_done() const { return writes_; }
  int64_t shifted_seeds() const { return shifted_seeds_; }
  // blocks dropped after a rewrite whose freeze bit was clear, and guard
  // events withheld for a seed that follows
  int64_t dropped_blocks() const { return dropped_blocks_; }
  int64_t withheld_events() const { return withheld_events_; }
  // a guard re-seed was written at the end of the last clock
  bool guard_reseed_written() const { return reseed_events_.count(cycle_ + 1) != 0; }
  int64_t seed_halvings() const { return seed_halvings_; }
  Cplx seed_sum() const { return seed_sum_; }
  const std::array<int64_t, kSeedRows>& fourth_sums() const { return fourth_sums_; }
  int best_orientation() const { return best_; }
  int64_t fourth_halvings() const { return fourth_halvings_; }
  // orientation of every shifted seed written, in order
  const std::vector<int>& seed_orientations() const { return seed_orientations_; }

  // orientation the given turn of the acquisition register makes of another
  static int turned(int from, int steps) { return (from + steps) % kSeedRows; }

  // advance over the clock edge that ends the current cycle
  void clock(const InBeat& in, const OutBeat& out, const CprBeat& cpr, const Controls& ctl,
             bool srst) {
    store_input(in);
    merge();
    queue_beats(out, cpr, ctl);
    write_taps(ctl);
    guard_evaluate(ctl);
    estimate_offset(in, ctl);
    estimate_orientation(in, ctl);
    if (srst) soft_reset();
    ++cycle_;
    publish();
  }

 private:
  struct StoredBeat {
    uint32_t run_start = 0;
    Cplx sample[kPols][kSamples];
  };

  // a beat of either stream with its errors, on its way to the merge
  struct Pending {
    int64_t take = 0;
    bool from_cpr = false;
    bool valid = false;
    bool restart = false;
    bool first = false;
    bool last = false;
    uint32_t tag = 0;
    Cplx error[kGradLanes][kPols];
    int64_t mu = 0;
    int leak_shift = 0;
    bool freeze = false;
    bool dropped = false;
  };

  struct Update {
    Bank gradient;
    int64_t mu = 0;
    int leak_shift = 0;
    bool freeze = false;
    bool dropped = false;
  };

  static Bank spike_taps() {
    Bank bank{};
    bank[0][kCentreTap].re = kTapOne;
    bank[3][kCentreTap].re = kTapOne;
    return bank;
  }

  // half-band seed: 181 at the centre tap, round(362 / (pi d)) at odd
  // distances d with the sign alternating, zero at even distances; the
  // turned seeds start from each of these over sqrt(2), rounded to nearest
  static Bank lowpass_taps(bool half = false) {
    Bank bank{};
    for (int tap = 0; tap < kNtaps; ++tap) {
      const int distance = std::abs(tap - kCentreTap);
      int64_t value = 0;
      if (distance == 0) {
        value = 181;
      } else if (distance % 2 == 1) {
        value = std::lround(362.0 / (M_PI * distance));
        if (distance % 4 == 3) value = -value;
      }
      if (half) value = std::lround(static_cast<double>(value) / std::sqrt(2.0));
      bank[0][tap].re = value * (int64_t{1} << kTapFrac);
      bank[3][tap].re = value * (int64_t{1} << kTapFrac);
    }
    return bank;
  }

  // half-band seed turned by exp(j theta (n - centre)), theta the angle of the
  // lag-one sum, each coefficient rounded from the phasor table entry
  static Bank shifted_taps(const Cplx& sum, bool half = false) {
    Bank bank = lowpass_taps(half);
    if (sum.re == 0 && sum.im == 0) return bank;
    int64_t magnitude = (sum.re < 0 ? -sum.re - 1 : sum.re) | (sum.im < 0 ? -sum.im - 1 : sum.im);
    int length = 0;
    while ((magnitude >> length) != 0) ++length;
    const int shift = length > kSeedCordicW - 1 ? length - (kSeedCordicW - 1) : 0;
    const int64_t angle =
        mkb::cordic_angle(floor_shift(sum.re, shift), floor_shift(sum.im, shift), kSeedCordicW, kSeedAngleW);
    const int drop = kSeedAngleW - kSeedPhaseW;
    for (int distance = 1; distance <= kCentreTap; ++distance) {
      const int64_t seed = floor_shift(lowpass_taps(half)[0][kCentreTap + distance].re, kTapFrac);
      const int64_t phase = ((angle * distance + (int64_t{1} << (drop - 1))) >> drop) & ((1 << kSeedPhaseW) - 1);
      const mkb::Complex64 p = mkb::phasor(phase, kSeedPhaseW);
      const int64_t re = floor_shift(seed * p.re + 512, 10);
      const int64_t im = floor_shift(seed * p.im + 512, 10);
      const int64_t im_below = floor_shift(-seed * p.im + 512, 10);
      for (int filter : {0, 3}) {
        bank[filter][kCentreTap + distance] = Cplx{re * (int64_t{1} << kTapFrac), im * (int64_t{1} << kTapFrac)};
        bank[filter][kCentreTap - distance] = Cplx{re * (int64_t{1} << kTapFrac), im_below * (int64_t{1} << kTapFrac)};
      }
    }
    return bank;
  }

  // Seed of an orientation (acquisition chapter): the diagonal seed, or both
  // rows from the turned taps h, by a real rotation (xy = -h, yx = h) or a
  // complex one (xy = yx = -j h).
  static Bank oriented_taps(const Cplx& sum, int orientation) {
    if (orientation != kSeedReal && orientation != kSeedComplex) return shifted_taps(sum);
    const Bank turned = shifted_taps(sum, true);
    Bank bank{};
    for (int tap = 0; tap < kNtaps; ++tap) {
      const Cplx h = turned[0][tap];
      const Cplx cross = orientation == kSeedReal ? Cplx{-h.re, -h.im} : Cplx{h.im, -h.re};
      bank[0][tap] = h;
      bank[1][tap] = cross;
      bank[2][tap] = orientation == kSeedReal ? h : cross;
      bank[3][tap] = h;
    }
    return bank;
  }

  static Bank round_bank(const Bank& taps) {
    Bank bank{};
    for (int filter = 0; filter < 4; ++filter) {
      for (int tap = 0; tap < kNtaps; ++tap) {
        bank[filter][tap].re = round_tap(taps[filter][tap].re);
        bank[filter][tap].im = round_tap(taps[filter][tap].im);
      }
    }
    return bank;
  }

  static int64_t round_tap(int64_t tap) {
    const int64_t value = floor_shift(tap + (int64_t{1} << (kTapFrac - 1)), kTapFrac);
    return value > 511 ? 511 : value;
  }

  void reset() {
    clear_seed();
    taps_ = spike_taps();
    coef_now_ = round_bank(taps_);
    load_now_ = false;
    singular_now_ = false;
    power_now_ = 0;
    clear_pipeline();
  }

  void clear_pipeline() {
    open_ = false;
    block_gradient_ = Bank{};
    block_power_ = 0;
    updates_.clear();
    loads_.clear();
    powers_.clear();
    guard_results_.clear();
    reseed_events_.clear();
    guard_pending_ = false;
    rewrite_now_ = rewrite_prev_ = false;
    settling_q_ = settling_now_ = false;
    settle_count_ = 0;
    reseed_q_ = swap_q_ = bypass_q_ = false;
    reseed_prev_q_ = swap_prev_q_ = bypass_prev_q_ = false;
    shift_q_ = shift_prev_q_ = false;
    orientation_q_ = kSeedDiagonal;
    eq_position_ = cpr_position_ = 0;
    eq_queue_.clear();
    cpr_queue_.clear();
    select_dd_q_ = select_dd_prev_q_ = false;
    prime_left_ = 0;
  }

  void clear_seed() {
    seed_sum_ = Cplx{};
    seed_terms_.clear();
    seed_sums_.clear();
    seed_ready_ = 0;
    seed_source_ = Cplx{};
    fourth_sums_ = {};
    power_sums_ = {};
    fourth_terms_.clear();
    fourth_held_ = {};
    power_held_ = {};
    fourth_shift_ = power_shift_ = 0;
    fourth_norm_ = {};
    power_norm_ = {};
    fourth_wait_ = {};
    square_norm_ = {};
    cross_ = {};
    real_below_diagonal_ = complex_below_diagonal_ = complex_below_real_ = false;
    best_ = kSeedDiagonal;
  }

  // |u|^4 and |u|^2 of the first rows x, x - y and x - jy over the last
  // lanes, each |u|^2 taken in the scale of |x - y|^2 and shifted down
  static std::array<int64_t, kSeedRows> fourth_terms(const InBeat& in, std::array<int64_t, kSeedRows>& levels) {
    std::array<int64_t, kSeedRows> sum{};
    levels = {};
    for (int s = kSamples - 2 * kFourthLanes; s < kSamples; ++s) {
      const Cplx& x = in.sample[0][s];
      const Cplx& y = in.sample[1][s];
      const int64_t power[kSeedRows] = {
          x.re * x.re + x.im * x.im,
          (x.re - y.re) * (x.re - y.re) + (x.im - y.im) * (x.im - y.im),
          (x.re + y.im) * (x.re + y.im) + (x.im - y.re) * (x.im - y.re)};
      for (int row = 0; row < kSeedRows; ++row) {
        const int64_t level = row == kSeedDiagonal ? power[row] >> (kPowerShift - 1) : power[row] >> kPowerShift;
        sum[row] += level * level;
        levels[row] += level;
      }
    }
    return sum;
  }

  // shift that leaves the largest of the ORed values in width bits
  static int norm_shift(int64_t ored, int width) {
    int length = 0;
    while (length < 63 && (ored >> length) != 0) ++length;
    return length > width ? length - width : 0;
  }

  // Sums of the orientations, halved together once one reaches a quarter of
  // its range, compared by F / P^2: one clock each for the common shifts, the
  // normalized sums, the squared powers, the cross products, the compare and
  // the choice.
  void estimate_orientation(const InBeat& in, const Controls& ctl) {
    if (complex_below_diagonal_ && complex_below_real_) {
      best_ = kSeedComplex;
    } else {
      best_ = real_below_diagonal_ ? kSeedReal : kSeedDiagonal;
    }
    real_below_diagonal_ = cross_[kSeedReal][kSeedDiagonal] < cross_[kSeedDiagonal][kSeedReal];
    complex_below_diagonal_ = cross_[kSeedComplex][kSeedDiagonal] < cross_[kSeedDiagonal][kSeedComplex];
    complex_below_real_ = cross_[kSeedComplex][kSeedReal] < cross_[kSeedReal][kSeedComplex];
    for (int a = 0; a < kSeedRows; ++a)
      for (int b = 0; b < kSeedRows; ++b) cross_[a][b] = fourth_wait_[a] * square_norm_[b];
    for (int row = 0; row < kSeedRows; ++row) {
      fourth_wait_[row] = fourth_norm_[row];
      square_norm_[row] = (power_norm_[row] * power_norm_[row]) >> (2 * kPowerNormW - kSquareNormW);
    }
    for (int row = 0; row < kSeedRows; ++row) {
      fourth_norm_[row] = (fourth_held_[row] >> fourth_shift_) & ((int64_t{1} << kFourthNormW) - 1);
      power_norm_[row] = (power_held_[row] >> power_shift_) & ((int64_t{1} << kPowerNormW) - 1);
    }
    int64_t fourth_ored = 0, power_ored = 0;
    for (int row = 0; row < kSeedRows; ++row) {
      fourth_ored |= fourth_sums_[row];
      power_ored |= power_sums_[row];
    }
    fourth_held_ = fourth_sums_;
    power_held_ = power_sums_;
    fourth_shift_ = norm_shift(fourth_ored, kFourthNormW);
    power_shift_ = norm_shift(power_ored, kPowerNormW);

    if (!fourth_terms_.empty() && fourth_terms_.front().due == cycle_) {
      const FourthTerm term = fourth_terms_.front();
      fourth_terms_.pop_front();
      const int64_t top = int64_t{1} << (kFourthSumW - 2);
      const int64_t power_top = int64_t{1} << (kPowerSumW - 2);
      bool halve = false;
      for (int64_t sum : fourth_sums_) halve = halve || sum >= top;
      for (int64_t sum : power_sums_) halve = halve || sum >= power_top;
      for (int row = 0; row < kSeedRows; ++row) {
        int64_t kept = fourth_sums_[row];
        int64_t power_kept = power_sums_[row];
        if (term.restart) {
          kept = power_kept = 0;
        } else if (halve) {
          kept >>= 1;
          power_kept >>= 1;
        }
        if (term.take) {
          fourth_sums_[row] = kept + term.sum[row];
          power_sums_[row] = power_kept + term.power[row];
        } else if (term.restart) {
          fourth_sums_[row] = power_sums_[row] = 0;
        }
      }
      if (term.take && halve && !term.restart) ++fourth_halvings_;
    }

    FourthTerm term;
    term.due = cycle_ + kFourthTake;
    term.take = in.valid && ctl.seed_estimate;
    term.restart = ctl.seed_restart;
    if (term.take) term.sum = fourth_terms(in, term.power);
    if (term.take || term.restart) fourth_terms_.push_back(term);
  }

  // Lag-one sum over the last four lanes, both polarizations. A beat joins
  // the sum kSeedTake clocks after its port, and the seed register follows
  // the sum by kSeedDelay clocks.
  void estimate_offset(const InBeat& in, const Controls& ctl) {
    seed_sums_.push_back(seed_sum_);
    if (static_cast<int>(seed_sums_.size()) > kSeedDelay) seed_sums_.pop_front();
    if (seed_ready_ == kSeedDelay - 1) {
      seed_source_ = seed_sums_.size() == static_cast<size_t>(kSeedDelay) ? seed_sums_.front() : Cplx{};
    } else {
      ++seed_ready_;
    }

    if (!seed_terms_.empty() && seed_terms_.front().due == cycle_) {
      const SeedTerm term = seed_terms_.front();
      seed_terms_.pop_front();
      if (term.take) {
        const int64_t top = int64_t{1} << (kSeedSumW - 2);
        const bool halve = seed_sum_.re >= top || seed_sum_.re < -top || seed_sum_.im >= top || seed_sum_.im < -top;
        Cplx kept = seed_sum_;
        if (term.restart) {
          kept = Cplx{};
        } else if (halve) {
          kept = Cplx{floor_shift(kept.re, 1), floor_shift(kept.im, 1)};
          ++seed_halvings_;
        }
        seed_sum_ = Cplx{kept.re + term.sum.re, kept.im + term.sum.im};
      } else if (term.restart) {
        seed_sum_ = Cplx{};
      }
    }

    SeedTerm term;
    term.due = cycle_ + kSeedTake;
    term.take = in.valid && ctl.seed_estimate;
    term.restart = ctl.seed_restart;
    if (term.take) {
      for (int pol = 0; pol < kPols; ++pol) {
        for (int s = kSamples - 2 * kSeedLanes + 1; s < kSamples; ++s) {
          const Cplx& a = in.sample[pol][s];
          const Cplx& b = in.sample[pol][s - 1];
          term.sum.re += a.re * b.re + a.im * b.im;
          term.sum.im += a.im * b.re - a.re * b.im;
        }
      }
    }
    if (term.take || term.restart) seed_terms_.push_back(term);
  }

  void soft_reset() {
    clear_seed();
    taps_ = spike_taps();
    coef_next_override_ = true;
    clear_pipeline();
  }

  void store_input(const InBeat& in) {
    if (!in.valid) return;
    if (in.restart) run_start_ = in.tag;
    StoredBeat& beat = inputs_[in.tag];
    beat.run_start = run_start_;
    for (int pol = 0; pol < kPols; ++pol)
      for (int s = 0; s < kSamples; ++s) beat.sample[pol][s] = in.sample[pol][s];
    // keep the map short
    while (!inputs_.empty() && in.tag - inputs_.begin()->first > 256u * kLanes) {
      inputs_.erase(inputs_.begin());
    }
  }

  // sample i of polarization pol as the filter saw it for a beat of run_start
  Cplx sample_at(int pol, int64_t index, uint32_t run_start) const {
    if (index < 2 * static_cast<int64_t>(run_start)) return Cplx{};
    const uint32_t tag = static_cast<uint32_t>((index / kSamples) * kLanes);
    auto found = inputs_.find(tag);
    if (found == inputs_.end()) {
      missing_input_ = true;
      return Cplx{};
    }
    return found->second.sample[pol][index % kSamples];
  }

  Cplx error_of(const Cplx& y, const Controls& ctl, bool qam16) const {
    const int64_t modulus = floor_shift(y.re * y.re + y.im * y.im, 8);
    int64_t radius = ctl.cma_radius;
    if (ctl.mode == kModeRde && qam16) {
      const int64_t t1 = floor_shift(ctl.inner + ctl.middle, 1);
      const int64_t t2 = floor_shift(ctl.middle + ctl.outer, 1);
      radius = modulus < t1 ? ctl.inner : (modulus < t2 ? ctl.middle : ctl.outer);
    }
    const int64_t deviation = modulus - radius;
    Cplx error;
    error.re = sat(floor_shift(y.re * deviation, 6), 16);
    error.im = sat(floor_shift(y.im * deviation, 6), 16);
    return error;
  }

  Cplx dd_error_of(const CprBeat& cpr, int pol, int lane) const {
    const int bits = cpr.decision[pol][lane];
    auto level = [&](bool negative, bool outer) -> int64_t {
      const int64_t magnitude = cpr.qam16 ? (outer ? 243 : 81) : 181;
      return negative ? -magnitude : magnitude;
    };
    const Cplx point{level(bits & kDecisionINeg, bits & kDecisionIOuter),
                     level(bits & kDecisionQNeg, bits & kDecisionQOuter)};
    const Cplx diff{cpr.z[pol][lane].re - point.re, cpr.z[pol][lane].im - point.im};
    const Cplx& v = cpr.phasor[pol][lane];
    Cplx back{floor_shift(diff.re * v.re - diff.im * v.im + 128, 8),
              floor_shift(diff.re * v.im + diff.im * v.re + 128, 8)};
    Cplx turned = back;
    switch (cpr.quadrant[pol]) {
      case 1: turned = Cplx{-back.im, back.re}; break;
      case 2: turned = Cplx{-back.re, -back.im}; break;
      case 3: turned = Cplx{back.im, -back.re}; break;
      default: break;
    }
    const uint32_t phase = (cpr.nco_phase + static_cast<uint32_t>(lane) * cpr.nco_step) & 0xFFFFFu;
    const Cplx p = table_phasor(phase >> 10, 10);
    Cplx error;
    error.re = sat(floor_shift(turned.re * p.re - turned.im * p.im, 10), 16);
    error.im = sat(floor_shift(turned.re * p.im + turned.im * p.re, 10), 16);
    return error;
  }

  // one stream's beat at its port: block position, gradient-lane errors and
  // the settings of this clock
  template <typename ErrorOf>
  Pending pending(int64_t take, bool valid, bool restart, uint32_t tag, int& position_q, const Controls& ctl,
                  ErrorOf error_of_lane) const {
    Pending beat;
    beat.take = take;
    if (valid) {
      const int position = restart ? 0 : position_q;
      position_q = (position + 1) % kBlockBeats;
      beat.valid = true;
      beat.restart = restart;
      beat.first = position == 0;
      beat.last = position == kBlockBeats - 1;
      beat.tag = tag;
      for (int index = 0; index < kGradLanes; ++index)
        for (int pol = 0; pol < kPols; ++pol) beat.error[index][pol] = error_of_lane(pol, kGradFirstLane + index);
    }
    beat.mu = ctl.mu;
    beat.leak_shift = ctl.leak_shift;
    beat.freeze = ctl.freeze;
    beat.dropped = settling_now_;
    return beat;
  }

  // positions and errors at each stream's port
  void queue_beats(const OutBeat& out, const CprBeat& cpr, const Controls& ctl) {
    settling_now_ = settling_q_ && !(out.bank_swap && settle_count_ == 0);
    eq_queue_.push_back(pending(cycle_ + kTakeEq, out.valid, out.restart, out.tag, eq_position_, ctl,
                                [&](int pol, int lane) { return error_of(out.sym[pol][lane], ctl, out.qam16); }));

    Pending dd = pending(cycle_ + kTakeCpr, cpr.valid, cpr.restart, cpr.tag, cpr_position_, ctl,
                         [&](int pol, int lane) { return dd_error_of(cpr, pol, lane); });
    dd.from_cpr = true;
    dd.mu = ctl.mu_dd;
    cpr_queue_.push_back(dd);

    select_dd_prev_q_ = select_dd_q_;
    select_dd_q_ = ctl.mode == kModeDd;
  }

  // the stream chosen in this clock enters the gradient
  void merge() {
    Pending eq, dd;
    if (!eq_queue_.empty() && eq_queue_.front().take == cycle_) {
      eq = eq_queue_.front();
      eq_queue_.pop_front();
    }
    if (!cpr_queue_.empty() && cpr_queue_.front().take == cycle_) {
      dd = cpr_queue_.front();
      cpr_queue_.pop_front();
    }
    Pending taken = select_dd_q_ ? dd : eq;
    if (select_dd_q_ != select_dd_prev_q_) {
      prime_left_ = kPrimeBeats - 1;
      taken.valid = false;
    } else if (prime_left_ > 0) {
      --prime_left_;
      taken.valid = false;
    }
    take(taken);
  }

  void take(const Pending& beat) {
    if (!beat.valid) {
      open_ = false;
      return;
    }
    if (beat.first) {
      block_gradient_ = Bank{};
      block_power_ = 0;
    }
    const bool counted = beat.first || open_;

    auto found = inputs_.find(beat.tag);
    const uint32_t run_start = found == inputs_.end() ? beat.tag : found->second.run_start;
    if (found == inputs_.end()) missing_input_ = true;

    for (int lane_index = 0; lane_index < kGradLanes; ++lane_index) {
      const int lane = kGradFirstLane + lane_index;
      const int64_t symbol = static_cast<int64_t>(beat.tag) + lane;
      for (int pol = 0; pol < kPols; ++pol) {
        const int64_t short_re = floor_shift(beat.error[lane_index][pol].re, 4);
        const int64_t short_im = floor_shift(beat.error[lane_index][pol].im, 4);
        block_power_ += short_re * short_re + short_im * short_im;
      }
      for (int a = 0; a < kPols; ++a) {
        const Cplx& e = beat.error[lane_index][a];
        for (int b = 0; b < kPols; ++b) {
          for (int tap = 0; tap < kNtaps; ++tap) {
            const Cplx x = sample_at(b, 2 * symbol + kCentreOffset - tap, run_start);
            Cplx& g = block_gradient_[kPols * a + b][tap];
            g.re += e.re * x.re + e.im * x.im;
            g.im += e.im * x.re - e.re * x.im;
          }
        }
      }
    }

    open_ = counted && !beat.last;
    if (beat.last && counted) {
      Update update;
      update.gradient = block_gradient_;
      update.mu = beat.mu;
      update.leak_shift = beat.leak_shift;
      update.freeze = beat.freeze;
      update.dropped = beat.dropped;
      updates_[cycle_ + kUpdateWrite] = update;
      const int64_t mean = block_power_ / (2 * kGradPerBlock);
      powers_[cycle_ + kPowerDelay] = mean > 65535 ? 65535 : mean;
      ++blocks_;
      if (beat.from_cpr) ++dd_blocks_;
    }
  }

  void apply_update(const Update& update) {
    for (int filter = 0; filter < 4; ++filter) {
      for (int tap = 0; tap < kNtaps; ++tap) {
        const int64_t grads[2] = {update.gradient[filter][tap].re, update.gradient[filter][tap].im};
        int64_t* accs[2] = {&taps_[filter][tap].re, &taps_[filter][tap].im};
        for (int part = 0; part < 2; ++part) {
          const int64_t step = sat(floor_shift(update.mu * grads[part], 8), kTapW);
          const int64_t leak = update.leak_shift ? floor_shift(*accs[part], update.leak_shift) : 0;
          *accs[part] = sat(*accs[part] - step - leak, kTapW);
        }
      }
    }
  }

  void write_taps(const Controls& ctl) {
    const bool bypass_rise = bypass_q_ && !bypass_prev_q_;
    const bool reseed_rise = reseed_q_ && !reseed_prev_q_;
    const bool swap_rise = swap_q_ && !swap_prev_q_;
    const bool shift_rise = shift_q_ && !shift_prev_q_;
    // a seed command that rises in the next clock, or a seed written now,
    // withholds the event of a guard re-seed written in the clock before
    const bool seed_next = (ctl.reseed && !reseed_q_) || (ctl.shift_seed && !shift_q_);
    if (seed_next || bypass_rise || reseed_rise || shift_rise) withheld_events_ += reseed_events_.erase(cycle_ + 1);
    auto due = updates_.find(cycle_);
    auto finding = guard_results_.find(cycle_);
    const bool request = guard_pending_ || (finding != guard_results_.end() && finding->second);
    if (finding != guard_results_.end()) guard_results_.erase(finding);
    bool written = false;
    bool rewrite = false;
    bool guard_written = false;
    if (bypass_q_) {
      if (bypass_rise || reseed_rise || shift_rise) {
        taps_ = spike_taps();
        written = rewrite = true;
      }
    } else if (reseed_rise) {
      taps_ = lowpass_taps();
      written = rewrite = true;
    } else if (shift_rise) {
      const int orientation = turned(best_, orientation_q_);
      taps_ = oriented_taps(seed_source_, orientation);
      written = rewrite = true;
      ++shifted_seeds_;
      seed_orientations_.push_back(orientation);
    } else if (swap_rise) {
      const Bank old = taps_;
      taps_[0] = old[2];
      taps_[2] = old[0];
      taps_[1] = old[3];
      taps_[3] = old[1];
      written = rewrite = true;
    } else if (due != updates_.end() && !due->second.freeze && due->second.dropped) {
      ++dropped_blocks_;
    } else if (due != updates_.end() && !due->second.freeze) {
      if (request) {
        reseed_from_x_row();
        guard_written = rewrite = true;
      } else {
        apply_update(due->second);
      }
      written = true;
    }
    guard_pending_ = request && !rewrite && !bypass_q_;
    rewrite_prev_ = rewrite_now_;
    rewrite_now_ = rewrite;
    if (rewrite) guard_results_.clear();
    if (due != updates_.end()) updates_.erase(due);
    settle(rewrite);
    if (written) {
      loads_[cycle_ + kLoadDelay] = round_bank(taps_);
      ++writes_;
    }
    if (guard_written) reseed_events_[cycle_ + kLoadDelay] = true;
    reseed_prev_q_ = reseed_q_;
    shift_prev_q_ = shift_q_;
    shift_q_ = ctl.shift_seed;
    orientation_q_ = ctl.seed_orientation;
    swap_prev_q_ = swap_q_;
    bypass_prev_q_ = bypass_q_;
    reseed_q_ = ctl.reseed;
    swap_q_ = ctl.swap_rows;
    bypass_q_ = ctl.bypass;
  }

  // A rewrite drops every block in flight, and the unit settles until a swap
  // at the equalizer output can carry the rewritten bank.
  void settle(bool rewrite) {
    if (!rewrite) {
      settling_q_ = settling_now_;
      if (settle_count_ > 0) --settle_count_;
      return;
    }
    for (auto& beat : eq_queue_) beat.dropped = true;
    for (auto& beat : cpr_queue_) beat.dropped = true;
    for (auto& entry : updates_) entry.second.dropped = true;
    settling_q_ = true;
    settle_count_ = kSettleClocks;
  }

  // Y row from the X row: h_yx[n] = -conj(h_xy[N-1-n]), h_yy[n] = conj(h_xx[N-1-n]),
  // negating by the complement -A - 1
  void reseed_from_x_row() {
    for (int tap = 0; tap < kNtaps; ++tap) {
      const Cplx& xx = taps_[0][kNtaps - 1 - tap];
      const Cplx& xy = taps_[1][kNtaps - 1 - tap];
      taps_[2][tap] = Cplx{-xy.re - 1, xy.im};
      taps_[3][tap] = Cplx{xx.re, -xx.im - 1};
    }
  }

  // a loaded bank is judged singular when the normalized DC determinant is small
  static bool judge_singular(const Bank& coef, int64_t threshold) {
    int64_t dc[4][2] = {};
    for (int filter = 0; filter < 4; ++filter) {
      for (int tap = 0; tap < kNtaps; ++tap) {
        dc[filter][0] += coef[filter][tap].re;
        dc[filter][1] += coef[filter][tap].im;
      }
    }
    int64_t ored = 0;
    for (auto& filter : dc)
      for (int64_t value : filter) ored |= value < 0 ? -value - 1 : value;
    int length = 0;
    while ((ored >> length) != 0) ++length;
    const int shift = length > kGuardNormW - 1 ? length - (kGuardNormW - 1) : 0;
    int64_t n[4][2];
    for (int filter = 0; filter < 4; ++filter)
      for (int part = 0; part < 2; ++part) n[filter][part] = floor_shift(dc[filter][part], shift);
    const int64_t det_re = (n[0][0] * n[3][0] - n[0][1] * n[3][1]) - (n[1][0] * n[2][0] - n[1][1] * n[2][1]);
    const int64_t det_im = (n[0][0] * n[3][1] + n[0][1] * n[3][0]) - (n[1][0] * n[2][1] + n[1][1] * n[2][0]);
    const int64_t energy_x = n[0][0] * n[0][0] + n[0][1] * n[0][1] + n[1][0] * n[1][0] + n[1][1] * n[1][1];
    const int64_t energy_y = n[2][0] * n[2][0] + n[2][1] * n[2][1] + n[3][0] * n[3][0] + n[3][1] * n[3][1];
    const int64_t limit = (threshold * energy_x * energy_y) >> 16;
    return det_re * det_re + det_im * det_im < limit;
  }

  // The bank loaded in this cycle is judged unless a rewrite of the
  // accumulators in this or the previous cycle made it stale.
  void guard_evaluate(const Controls& ctl) {
    if (!load_now_ || !ctl.singular_enable || rewrite_now_ || rewrite_prev_) return;
    const bool singular = judge_singular(coef_now_, ctl.singular_threshold);
    guard_results_[cycle_ + kGuardLatency] = singular;
    ++guard_evaluations_;
    guard_findings_ += singular;
  }

  void publish() {
    load_now_ = false;
    singular_now_ = false;
    auto event = reseed_events_.find(cycle_);
    if (event != reseed_events_.end()) {
      singular_now_ = true;
      reseed_events_.erase(event);
    }
    if (coef_next_override_) {
      coef_now_ = round_bank(spike_taps());
      power_now_ = 0;
      coef_next_override_ = false;
    }
    auto load = loads_.find(cycle_);
    if (load != loads_.end()) {
      coef_now_ = load->second;
      load_now_ = true;
      loads_.erase(load);
    }
    auto power = powers_.find(cycle_);
    if (power != powers_.end()) {
      power_now_ = power->second;
      powers_.erase(power);
    }
  }

 public:
  mutable bool missing_input_ = false;

 private:
  int64_t cycle_ = 0;
  int64_t blocks_ = 0;
  int64_t dd_blocks_ = 0;
  int64_t writes_ = 0;
  int64_t dropped_blocks_ = 0;
  int64_t withheld_events_ = 0;
  Bank taps_{};
  Bank coef_now_{};
  bool load_now_ = false;
  bool singular_now_ = false;
  int64_t power_now_ = 0;
  int64_t guard_evaluations_ = 0;
  int64_t guard_findings_ = 0;
  std::map<int64_t, bool> guard_results_;
  std::map<int64_t, bool> reseed_events_;
  bool guard_pending_ = false;
  bool rewrite_now_ = false;
  bool rewrite_prev_ = false;
  bool settling_q_ = false;
  bool settling_now_ = false;
  int settle_count_ = 0;
  bool coef_next_override_ = false;

  std::map<uint32_t, StoredBeat> inputs_;
  uint32_t run_start_ = 0;
  int eq_position_ = 0;
  int cpr_position_ = 0;
  std::deque<Pending> eq_queue_;
  std::deque<Pending> cpr_queue_;
  bool select_dd_q_ = false;
  bool select_dd_prev_q_ = false;
  int prime_left_ = 0;
  bool open_ = false;
  Bank block_gradient_{};
  int64_t block_power_ = 0;
  std::map<int64_t, Update> updates_;
  std::map<int64_t, Bank> loads_;
  std::map<int64_t, int64_t> powers_;
  bool reseed_q_ = false, swap_q_ = false, bypass_q_ = false;
  bool reseed_prev_q_ = false, swap_prev_q_ = false, bypass_prev_q_ = false;
  bool shift_q_ = false, shift_prev_q_ = false;

  struct SeedTerm {
    int64_t due = 0;
    bool take = false;
    bool restart = false;
    Cplx sum;
  };
  std::deque<SeedTerm> seed_terms_;
  std::deque<Cplx> seed_sums_;
  Cplx seed_sum_;
  int seed_ready_ = 0;
  Cplx seed_source_{};
  int orientation_q_ = 0;
  int64_t shifted_seeds_ = 0;
  int64_t seed_halvings_ = 0;
  struct FourthTerm {
    int64_t due = 0;
    bool take = false;
    bool restart = false;
    std::array<int64_t, kSeedRows> sum{};
    std::array<int64_t, kSeedRows> power{};
  };
  std::deque<FourthTerm> fourth_terms_;
  std::array<int64_t, kSeedRows> fourth_sums_{};
  std::array<int64_t, kSeedRows> power_sums_{};
  std::array<int64_t, kSeedRows> fourth_held_{};
  std::array<int64_t, kSeedRows> power_held_{};
  int fourth_shift_ = 0;
  int power_shift_ = 0;
  std::array<int64_t, kSeedRows> fourth_norm_{};
  std::array<int64_t, kSeedRows> power_norm_{};
  std::array<int64_t, kSeedRows> fourth_wait_{};
  std::array<int64_t, kSeedRows> square_norm_{};
  std::array<std::array<int64_t, kSeedRows>, kSeedRows> cross_{};
  bool real_below_diagonal_ = false;
  bool complex_below_diagonal_ = false;
  bool complex_below_real_ = false;
  int best_ = kSeedDiagonal;
  std::vector<int> seed_orientations_;
  int64_t fourth_halvings_ = 0;
};

}  // namespace mkb::eq
