#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_cpr.h"
#include "verilated.h"
#include "cpr_model.h"

#ifndef MKB_LANES
#define MKB_LANES 4
#endif

namespace {

constexpr int kLanes = MKB_LANES;
constexpr int kPols = 2;
constexpr int kSymW = 12;
constexpr int kVW = 24;
constexpr int kPhasorW = 12;
constexpr int kSymOne = 256;
constexpr int kAlphaOne = 0x8000;
// above this the rounding bound grows as 1/(1 - alpha) and says little
constexpr int kAlphaBounded = 0x7a00;
constexpr int kBlockLen = 64;
constexpr int kSuperframe = 4160;
constexpr double kPi = 3.14159265358979323846;

// numbers the unit chapter gives per build
constexpr int kChainMax = (2 * kLanes > 33) ? 2 * kLanes : 33;
constexpr int kReadyCycles = 2 * kChainMax - 1;
int table_guard() {
  switch (kLanes) {
    case 4: return 53;
    case 16: return 60;
    default: return 68;
  }
}

using cplx = std::complex<double>;

// bit access on Verilator ports of any width
template <typename T>
void put_bits(T& sig, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    for (int i = 0; i < width; ++i) {
      const T mask = static_cast<T>(T(1) << (lsb + i));
      if ((value >> i) & 1) sig |= mask; else sig &= static_cast<T>(~mask);
    }
  } else {
    for (int i = 0; i < width; ++i) {
      const int index = lsb + i;
      const uint32_t mask = 1u << (index % 32);
      if ((value >> i) & 1) sig[index / 32] |= mask; else sig[index / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit;
    if constexpr (std::is_integral_v<T>) {
      bit = static_cast<int>((static_cast<uint64_t>(sig) >> (lsb + i)) & 1);
    } else {
      const int index = lsb + i;
      bit = static_cast<int>((sig[index / 32] >> (index % 32)) & 1);
    }
    value |= static_cast<uint64_t>(bit) << i;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

struct Point {
  int re = 0;
  int im = 0;
};

// constellation levels at 1.0 = 256
int level(bool neg, bool outer, bool qam16) {
  int magnitude = qam16 ? (outer ? 243 : 81) : 181;
  return neg ? -magnitude : magnitude;
}

Point decision_point(unsigned bits, bool qam16) {
  return {level(bits & 1, (bits >> 1) & 1, qam16), level((bits >> 2) & 1, (bits >> 3) & 1, qam16)};
}

int saturating_negate(int value) {
  const int min = -(1 << (kSymW - 1));
  return value == min ? -min - 1 : -value;
}

Point rotate_quadrant(Point p, int quadrant) {
  switch (quadrant & 3) {
    case 0: return p;
    case 1: return {p.im, saturating_negate(p.re)};
    case 2: return {saturating_negate(p.re), saturating_negate(p.im)};
    default: return {saturating_negate(p.im), p.re};
  }
}

int64_t round_shift(int64_t value, int shift) {
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

// Eq. 3 of the forgetting-factor paper, Eq. 1 at alpha = 1
double eq3_std(double alpha, int window, double sigma_p2, double sigma_n2) {
  const double l = window;
  if (alpha >= 1.0) {
    return std::sqrt((l + 1) * (2 * l + 1) / (6 * l) * sigma_p2 + sigma_n2 / (2 * l));
  }
  const double al = std::pow(alpha, l);
  const double phase = ((1 - al * al) / (1 - alpha * alpha) + l * al * al
                        - 2 * al * (1 - al) / (1 - alpha)) / ((1 - al) * (1 - al));
  const double noise = 0.5 * (1 - alpha) * (1 + al) / ((1 - al) * (1 + alpha));
  return std::sqrt(phase * sigma_p2 + noise * sigma_n2);
}

struct Setting {
  int alpha = kAlphaOne;
  int window = 32;
  bool joint = false;
  bool operator==(const Setting& other) const {
    return alpha == other.alpha && window == other.window && joint == other.joint;
  }
  bool operator!=(const Setting& other) const { return !(*this == other); }
};

Setting clamp(Setting s) {
  s.alpha = std::min(std::max(s.alpha, 0x2000), kAlphaOne);
  s.window = std::min(std::max(s.window, 1), 32);
  return s;
}

// documented switch rule, kept independently of the RTL
struct SwitchModel {
  bool busy = false;
  Setting applied;
  Setting target;
  long ready_at = 0;
  long guard_end = 0;
  int block = 0;

  void reset() { *this = SwitchModel(); }

  // the switch lane of the input beat of this cycle, or -1
  int step(long cycle, Setting requested, bool valid, bool restart, bool framed, uint64_t sf_start) {
    requested = clamp(requested);
    const bool ready = busy && cycle >= ready_at && requested == target;
    const int position = restart ? 0 : block;
    int lane = -1;
    if (valid && ready) {
      if (framed) {
        for (int i = 0; i < kLanes; ++i) {
          if ((sf_start >> i) & 1) {
            lane = i;
            break;
          }
        }
      } else if (position == 0) {
        lane = 0;
      }
    }
    if (valid) block = (position + 1) % std::max(1, kBlockLen / kLanes);
    if (lane >= 0) {
      applied = target;
      busy = false;
      guard_end = cycle + 1 + table_guard();
      return lane;
    }
    if (!busy) {
      if (requested != applied && cycle >= guard_end) {
        busy = true;
        target = requested;
        ready_at = cycle + kReadyCycles;
      }
    } else if (requested != target) {
      if (cycle >= ready_at && requested == applied) {
        busy = false;
      } else {
        target = requested;
        ready_at = cycle + kReadyCycles;
      }
    }
    return -1;
  }

  bool pending(Setting requested) const { return busy || clamp(requested) != applied; }
};

struct Config {
  std::string name;
  bool qam16 = true;
  int alpha = kAlphaOne;
  int window = 10;
  bool joint = false;
  bool joint_allowed = false;
  long beats = 2000;
  double snr_db = 20.0;
  double sigma_p2 = 1e-3;
  double relative_deg = 0.0;
  bool common_phase = true;
  uint64_t seed = 1;
  bool random_quadrant = false;
  int floor = 64;
  int leak_shift = 4;
  bool framed = false;
  int sf_offset = 0;
  // cfg rewrites: cycle, alpha, window, joint
  struct Rewrite { long cycle; int alpha; int window; bool joint; };
  std::vector<Rewrite> rewrites;
  // gaps: cycle and length; restarts: cycle of a beat with meta restart
  std::vector<std::pair<long, int>> gaps;
  std::vector<long> restarts;
  std::vector<long> soft_resets;
  // cycles where a rewrite meets a switch that the rule would otherwise make
  std::vector<long> collisions;
  // 16-QAM bursts on the middle ring in both polarizations, symbols
  // [n·period, n·period + length), none when period is 0
  long middle_period = 0;
  long middle_length = 0;
  bool measure_phase = false;
  double expected_std = 0.0;
  bool check_decisions = false;
  double max_ser = 1e-3;
  long settle = 4000;
};

struct SymbolRecord {
  bool valid = false;
  Point tx[kPols];
  double theta[kPols] = {0, 0};
  Point r[kPols];
  int quadrant[kPols] = {0, 0};
  bool have_out = false;
  unsigned tentative[kPols] = {0, 0};
  unsigned decision[kPols] = {0, 0};
  Point z[kPols];
  Point phasor[kPols];
  bool have_tap = false;
  int64_t v_re[kPols] = {0, 0};
  int64_t v_im[kPols] = {0, 0};
  int64_t vj_re = 0;
  int64_t vj_im = 0;
  bool tap_restart = false;
  bool tap_joint = false;
  // expectations
  bool window_restart = false;
  Setting setting;
};

struct Result {
  long checked = 0;
  long failures = 0;
  std::string detail;
  void fail(const std::string& what) {
    if (failures < 10) std::printf("  FAIL %s\n", what.c_str());
    ++failures;
  }
};

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed) {
    top_ = std::make_unique<Vtb_cpr>();
  }

  Result run();

 private:
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }
  void drive_symbols(long first);
  void sample_outputs();
  void check_invariant(Result& result);
  void check_switches(Result& result);
  void compare_output(const mkb::CprOutput& expected);
  void compare_tap(const mkb::CprOutput& expected);
  void model_mismatch(const std::string& signal, long tag, int pol, int lane, const std::string& expected,
                      const std::string& actual);
  void check_model(Result& result);
  void measure(Result& result);

  Config cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_cpr> top_;
  std::vector<SymbolRecord> symbols_;
  std::vector<long> beat_cycle_;
  double theta_[kPols] = {0, 0};
  long quadrant_errors_ = 0;
  long restart_without_hold_ = 0;
  long floor_hold_beats_ = 0;
  bool final_joint_ = false;

  // bit-exact comparison with the transaction-level model
  mkb::CprModel reference_{kLanes};
  std::map<uint32_t, mkb::CprOutput> expected_;
  long model_beats_ = 0;
  long outputs_compared_ = 0;
  long taps_compared_ = 0;
  long values_compared_ = 0;
  long model_mismatches_ = 0;
  long idle_nonzero_ = 0;
  std::map<std::string, long> mismatch_signals_;
  std::vector<std::string> mismatch_text_;
  long stops_in_ = 0;
  long stops_out_ = 0;
};

void Bench::drive_symbols(long first) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::uniform_int_distribution<int> bits(0, 15);
  const double sigma_n = std::sqrt(std::pow(10.0, -cfg_.snr_db / 10.0) / 2.0);
  const double sigma_p = std::sqrt(cfg_.sigma_p2);
  const double relative = cfg_.relative_deg * kPi / 180.0;
  for (int lane = 0; lane < kLanes; ++lane) {
    SymbolRecord& rec = symbols_[first + lane];
    rec.valid = true;
    const double step = sigma_p * gauss(rng_);
    for (int pol = 0; pol < kPols; ++pol) {
      if (pol == 0 || cfg_.common_phase) {
        theta_[pol] += (pol == 0) ? step : 0.0;
      } else {
        theta_[pol] += sigma_p * gauss(rng_);
      }
    }
    if (cfg_.common_phase) theta_[1] = theta_[0];
    const bool middle = cfg_.qam16 && cfg_.middle_period > 0 && (first + lane) % cfg_.middle_period < cfg_.middle_length;
    for (int pol = 0; pol < kPols; ++pol) {
      unsigned b = static_cast<unsigned>(bits(rng_)) & (cfg_.qam16 ? 15u : 5u);
      if (middle) b = (b & 7u) | (~b << 2 & 8u);
      rec.tx[pol] = decision_point(b, cfg_.qam16);
      const double phase = theta_[pol] + (pol == 1 ? relative : 0.0);
      rec.theta[pol] = phase;
      const cplx m(rec.tx[pol].re / double(kSymOne), rec.tx[pol].im / double(kSymOne));
      const cplx noise(sigma_n * gauss(rng_), sigma_n * gauss(rng_));
      const cplx r = m * std::polar(1.0, phase) + noise;
      auto quantize = [](double x) {
        long v = std::lround(x * kSymOne);
        return static_cast<int>(std::min(2047L, std::max(-2048L, v)));
      };
      rec.r[pol] = {quantize(r.real()), quantize(r.imag())};
    }
  }
}

Result Bench::run() {
  Result result;
  const long total_cycles = cfg_.beats + 400;
  symbols_.assign(static_cast<size_t>(cfg_.beats * kLanes + kLanes), SymbolRecord());
  std::uniform_int_distribution<int> coin(0, 63);

  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->alpha_i = cfg_.alpha;
  top_->window_i = cfg_.window;
  top_->joint_i = cfg_.joint;
  top_->eval();
  tick();
  tick();
  top_->rst_ni = 1;

  SwitchModel model;
  Setting requested{cfg_.alpha, cfg_.window, cfg_.joint};
  size_t rewrite_index = 0;
  long symbol = 0;
  long beats_driven = 0;
  int quadrant[kPols] = {0, 0};
  bool previous_valid = false;
  long gap_left = 0;
  size_t gap_index = 0;
  long sf_symbol = cfg_.sf_offset;

  for (long cycle = 0; cycle < total_cycles; ++cycle) {
    while (rewrite_index < cfg_.rewrites.size() && cfg_.rewrites[rewrite_index].cycle == cycle) {
      requested = {cfg_.rewrites[rewrite_index].alpha, cfg_.rewrites[rewrite_index].window,
                   cfg_.rewrites[rewrite_index].joint};
      ++rewrite_index;
    }
    bool soft_reset = std::find(cfg_.soft_resets.begin(), cfg_.soft_resets.end(), cycle)
                      != cfg_.soft_resets.end();
    if (gap_index < cfg_.gaps.size() && cfg_.gaps[gap_index].first == cycle) {
      gap_left = cfg_.gaps[gap_index].second;
      ++gap_index;
    }
    const bool valid = !soft_reset && gap_left == 0 && beats_driven < cfg_.beats;
    if (gap_left > 0) --gap_left;
    const bool forced_restart = std::find(cfg_.restarts.begin(), cfg_.restarts.end(), cycle)
                                != cfg_.restarts.end();
    const bool restart = valid && (forced_restart || !previous_valid);

    if (cfg_.random_quadrant && coin(rng_) == 0) {
      quadrant[coin(rng_) & 1] = coin(rng_) & 3;
    }

    uint64_t sf_mask = 0;
    if (valid && cfg_.framed) {
      for (int lane = 0; lane < kLanes; ++lane) {
        if ((symbol + lane - cfg_.sf_offset) % kSuperframe == 0 && symbol + lane >= cfg_.sf_offset) {
          sf_mask |= 1ull << lane;
        }
      }
    }
    (void)sf_symbol;

    top_->srst_i = soft_reset;
    top_->valid_i = valid;
    top_->restart_i = valid && forced_restart;
    top_->stop_i = !valid && previous_valid && !soft_reset;
    stops_in_ += top_->stop_i;
    top_->tag_i = static_cast<uint32_t>(symbol);
    top_->quadrant_i = static_cast<uint8_t>(quadrant[0] | (quadrant[1] << 2));
    top_->sf_start_i = sf_mask;
    top_->framed_i = cfg_.framed;
    top_->alpha_i = requested.alpha;
    top_->window_i = requested.window;
    top_->joint_i = requested.joint;
    top_->floor_i = cfg_.floor;
    top_->leak_shift_i = cfg_.leak_shift;
    top_->qam16_i = cfg_.qam16;
    top_->joint_allowed_i = cfg_.joint_allowed;

    if (soft_reset) {
      model.reset();
    }

    mkb::CprInput input;
    input.valid = valid;
    input.restart = valid && forced_restart;
    input.tag = static_cast<uint32_t>(symbol);
    input.quadrant = {quadrant[0], quadrant[1]};
    input.sf_start = sf_mask;
    input.framed = cfg_.framed;
    input.qam16 = cfg_.qam16;
    input.joint_allowed = cfg_.joint_allowed;
    input.alpha = static_cast<uint32_t>(requested.alpha);
    input.window = requested.window;
    input.joint = requested.joint;
    input.magnitude_floor = static_cast<uint32_t>(cfg_.floor);
    input.relative_leak_shift = static_cast<uint32_t>(cfg_.leak_shift);
    // status_o.pending is registered, so the rule applies to the state before this cycle's step
    const bool pending_expected = model.pending(requested);
    const Setting before = model.applied;
    const int switch_lane = soft_reset ? -1
        : model.step(cycle, requested, valid, restart, cfg_.framed, sf_mask);
    if (std::find(cfg_.collisions.begin(), cfg_.collisions.end(), cycle) != cfg_.collisions.end()) {
      if (!valid || switch_lane >= 0) result.fail("collision at cycle " + std::to_string(cycle) + " not driven");
      result.detail += "collision at cycle " + std::to_string(cycle) + ", symbol " + std::to_string(symbol) +
                       "; ";
    }

    if (valid) {
      drive_symbols(symbol);
      for (int lane = 0; lane < kLanes; ++lane) {
        SymbolRecord& rec = symbols_[symbol + lane];
        for (int pol = 0; pol < kPols; ++pol) {
          put_bits(top_->sym_i, (pol * kLanes + lane) * 2 * kSymW + kSymW, kSymW,
                   static_cast<uint64_t>(rec.r[pol].re));
          put_bits(top_->sym_i, (pol * kLanes + lane) * 2 * kSymW, kSymW,
                   static_cast<uint64_t>(rec.r[pol].im));
          rec.quadrant[pol] = quadrant[pol];
          input.symbol[pol].push_back({rec.r[pol].re, rec.r[pol].im});
          // the rotated input the unit works on
          rec.r[pol] = rotate_quadrant(rec.r[pol], quadrant[pol]);
        }
        rec.window_restart = (restart && lane == 0) || (switch_lane >= 0 && lane == switch_lane);
        rec.setting = (switch_lane >= 0 && lane < switch_lane) ? before : model.applied;
      }
      beat_cycle_.push_back(cycle);
      symbol += kLanes;
      ++beats_driven;
    }
    previous_valid = valid;

    if (soft_reset) {
      reference_.reset();
      expected_.clear();
    } else {
      if (!valid)
        for (int pol = 0; pol < kPols; ++pol) input.symbol[pol].assign(kLanes, mkb::Complex64{});
      for (mkb::CprOutput& out : reference_.push(input)) {
        if (!out.valid) continue;
        ++model_beats_;
        expected_[out.tag] = std::move(out);
      }
    }
    tick();
    if (!soft_reset && static_cast<bool>(top_->status_o & 4) != pending_expected) {
      result.fail("pending status " + std::to_string((top_->status_o >> 2) & 1) +
                  " differs from the documented rule at cycle " + std::to_string(cycle));
    }
    if (!soft_reset && static_cast<bool>(top_->status_o & 4) != reference_.pending()) {
      model_mismatch("status_o.pending", -1, -1, -1, std::to_string(reference_.pending()),
                     std::to_string((top_->status_o >> 2) & 1) + " at cycle " + std::to_string(cycle));
    }
    sample_outputs();
  }

  final_joint_ = model.applied.joint;
  // a software reset empties the pipeline, stop marks in flight included
  if (cfg_.soft_resets.empty() && stops_out_ != stops_in_) {
    result.fail("stop marks: " + std::to_string(stops_in_) + " in, " + std::to_string(stops_out_) +
                " out");
  }
  result.detail += "stop marks " + std::to_string(stops_out_) + "/" + std::to_string(stops_in_) +
                   "; ";
  check_invariant(result);
  check_switches(result);
  check_model(result);
  measure(result);
  return result;
}

void Bench::sample_outputs() {
  stops_out_ += top_->stop_o;
  if (!top_->valid_o) {
    bool nonzero = false;
    for (int lane = 0; lane < kPols * kLanes; ++lane) {
      nonzero = nonzero || get_bits(top_->z_o, lane * 24, 24) || get_bits(top_->phasor_o, lane * 24, 24)
                || get_bits(top_->decision_o, lane * 4, 4) || get_bits(top_->tentative_o, lane * 4, 4);
    }
    idle_nonzero_ += nonzero;
  }
  if (top_->valid_o) {
    const bool floor_hold = top_->status_o & 1;
    if (top_->restart_o && !floor_hold) ++restart_without_hold_;
    floor_hold_beats_ += floor_hold;
    const long first = top_->tag_o;
    for (int lane = 0; lane < kLanes; ++lane) {
      SymbolRecord& rec = symbols_[first + lane];
      rec.have_out = true;
      for (int pol = 0; pol < kPols; ++pol) {
        const int index = pol * kLanes + lane;
        rec.tentative[pol] = static_cast<unsigned>(get_bits(top_->tentative_o, index * 4, 4));
        rec.decision[pol] = static_cast<unsigned>(get_bits(top_->decision_o, index * 4, 4));
        rec.z[pol].re = static_cast<int>(sign_extend(get_bits(top_->z_o, index * 24 + 12, 12), 12));
        rec.z[pol].im = static_cast<int>(sign_extend(get_bits(top_->z_o, index * 24, 12), 12));
        rec.phasor[pol].re =
            static_cast<int>(sign_extend(get_bits(top_->phasor_o, index * 24 + 12, 12), 12));
        rec.phasor[pol].im =
            static_cast<int>(sign_extend(get_bits(top_->phasor_o, index * 24, 12), 12));
        const int quadrant = static_cast<int>((top_->quadrant_o >> (2 * pol)) & 3);
        if (lane == 0 && quadrant != rec.quadrant[pol]) {
          std::printf("  FAIL quadrant of symbol %ld recorded as %d, applied %d\n", first, quadrant,
                      rec.quadrant[pol]);
          ++quadrant_errors_;
        }
      }
    }
    const auto found = expected_.find(static_cast<uint32_t>(first));
    if (found == expected_.end()) {
      model_mismatch("meta_o.tag", first, -1, -1, "a model beat", "none with this tag");
    } else {
      compare_output(found->second);
      expected_.erase(found);
    }
  }
  if (top_->tap_valid_o) {
    const long first = top_->tap_tag_o;
    for (int lane = 0; lane < kLanes; ++lane) {
      SymbolRecord& rec = symbols_[first + lane];
      rec.have_tap = true;
      rec.v_re[0] = sign_extend(get_bits(top_->tap_x_o, lane * 2 * kVW + kVW, kVW), kVW);
      rec.v_im[0] = sign_extend(get_bits(top_->tap_x_o, lane * 2 * kVW, kVW), kVW);
      rec.v_re[1] = sign_extend(get_bits(top_->tap_y_o, lane * 2 * kVW + kVW, kVW), kVW);
      rec.v_im[1] = sign_extend(get_bits(top_->tap_y_o, lane * 2 * kVW, kVW), kVW);
      rec.vj_re = sign_extend(get_bits(top_->tap_v_joint_o, lane * 2 * kVW + kVW, kVW), kVW);
      rec.vj_im = sign_extend(get_bits(top_->tap_v_joint_o, lane * 2 * kVW, kVW), kVW);
      rec.tap_restart = (top_->tap_restart_o >> lane) & 1;
      rec.tap_joint = (top_->tap_joint_o >> lane) & 1;
    }
    const auto found = expected_.find(static_cast<uint32_t>(first));
    if (found == expected_.end())
      model_mismatch("v_tap_tag", first, -1, -1, "a model beat", "none with this tag");
    else
      compare_tap(found->second);
  }
}

std::string pair_text(int64_t re, int64_t im) {
  return "(" + std::to_string(re) + ", " + std::to_string(im) + ")";
}

void Bench::model_mismatch(const std::string& signal, long tag, int pol, int lane, const std::string& expected,
                           const std::string& actual) {
  ++model_mismatches_;
  // the first three of every signal, so that one early difference hides no other
  if (++mismatch_signals_[signal] <= 3) {
    char text[400];
    std::snprintf(text, sizeof text, "model: %s, %d lanes, seed %llu, beat tag %ld, pol %d, lane %d, %s: model %s, RTL %s",
                  cfg_.name.c_str(), kLanes, static_cast<unsigned long long>(cfg_.seed), tag, pol, lane,
                  signal.c_str(), expected.c_str(), actual.c_str());
    mismatch_text_.push_back(text);
  }
}

void Bench::compare_output(const mkb::CprOutput& expected) {
  ++outputs_compared_;
  const long tag = top_->tag_o;
  if (static_cast<bool>(top_->restart_o) != expected.restart)
    model_mismatch("meta_o.restart", tag, -1, -1, std::to_string(expected.restart), std::to_string(top_->restart_o));
  if (static_cast<bool>(top_->status_o & 1) != expected.floor_hold)
    model_mismatch("status_o.floor_hold", tag, -1, -1, std::to_string(expected.floor_hold),
                   std::to_string(top_->status_o & 1));
  for (int pol = 0; pol < kPols; ++pol) {
    const int quadrant = static_cast<int>((top_->quadrant_o >> (2 * pol)) & 3);
    if (quadrant != expected.quadrant[pol])
      model_mismatch("meta_o.quadrant", tag, pol, -1, std::to_string(expected.quadrant[pol]), std::to_string(quadrant));
    for (int lane = 0; lane < kLanes; ++lane) {
      const int index = pol * kLanes + lane;
      const auto tentative = static_cast<unsigned>(get_bits(top_->tentative_o, index * 4, 4));
      const auto decision = static_cast<unsigned>(get_bits(top_->decision_o, index * 4, 4));
      const int64_t z_re = sign_extend(get_bits(top_->z_o, index * 24 + 12, 12), 12);
      const int64_t z_im = sign_extend(get_bits(top_->z_o, index * 24, 12), 12);
      const int64_t p_re = sign_extend(get_bits(top_->phasor_o, index * 24 + 12, 12), 12);
      const int64_t p_im = sign_extend(get_bits(top_->phasor_o, index * 24, 12), 12);
      values_compared_ += 4;
      if (tentative != expected.tentative[pol][lane])
        model_mismatch("tentative_o", tag, pol, lane, std::to_string(expected.tentative[pol][lane]),
                       std::to_string(tentative));
      if (decision != expected.decision[pol][lane])
        model_mismatch("decision_o", tag, pol, lane, std::to_string(expected.decision[pol][lane]),
                       std::to_string(decision));
      const mkb::Complex64 z = expected.z[pol][lane];
      if (z_re != z.re || z_im != z.im)
        model_mismatch("z_o", tag, pol, lane, pair_text(z.re, z.im), pair_text(z_re, z_im));
      const mkb::Complex64 p = expected.phasor[pol][lane];
      if (p_re != p.re || p_im != p.im)
        model_mismatch("phasor_o", tag, pol, lane, pair_text(p.re, p.im), pair_text(p_re, p_im));
    }
  }
}

void Bench::compare_tap(const mkb::CprOutput& expected) {
  ++taps_compared_;
  const long tag = top_->tap_tag_o;
  // the taps are 24 bits wide, the model is not
  auto wrap = [](int64_t value) { return sign_extend(static_cast<uint64_t>(value) & ((1ull << kVW) - 1), kVW); };
  for (int lane = 0; lane < kLanes; ++lane) {
    const bool restart = (top_->tap_restart_o >> lane) & 1;
    const bool joint = (top_->tap_joint_o >> lane) & 1;
    if (restart != expected.window_restart[lane])
      model_mismatch("v_tap_restart", tag, -1, lane, std::to_string(expected.window_restart[lane]),
                     std::to_string(restart));
    if (joint != expected.joint_lane[lane])
      model_mismatch("v_tap_joint_lanes", tag, -1, lane, std::to_string(expected.joint_lane[lane]),
                     std::to_string(joint));
    const mkb::Complex64 model_values[3] = {expected.estimate[0][lane], expected.estimate[1][lane],
                                            expected.joint_estimate[lane]};
    const char* names[3] = {"v_tap_x", "v_tap_y", "v_tap_joint"};
    for (int which = 0; which < 3; ++which) {
      const auto& source = which == 0 ? top_->tap_x_o : (which == 1 ? top_->tap_y_o : top_->tap_v_joint_o);
      const int64_t re = sign_extend(get_bits(source, lane * 2 * kVW + kVW, kVW), kVW);
      const int64_t im = sign_extend(get_bits(source, lane * 2 * kVW, kVW), kVW);
      const int64_t want_re = wrap(model_values[which].re);
      const int64_t want_im = wrap(model_values[which].im);
      ++values_compared_;
      if (re != want_re || im != want_im) {
        // V_X + V_Y is V_J with psi = 0
        const mkb::Complex64 sum{expected.estimate[0][lane].re + expected.estimate[1][lane].re,
                                 expected.estimate[0][lane].im + expected.estimate[1][lane].im};
        const std::string note = which == 2 ? " (model V_X + V_Y " + pair_text(sum.re, sum.im) + ")" : "";
        model_mismatch(names[which], tag, which == 2 ? -1 : which, lane, pair_text(want_re, want_im),
                       pair_text(re, im) + note);
      }
    }
  }
}

void Bench::check_model(Result& result) {
  if (!expected_.empty())
    model_mismatch("meta_o.valid", static_cast<long>(expected_.begin()->first), -1, -1,
                   std::to_string(expected_.size()) + " more beats", "none");
  if (idle_nonzero_ > 0)
    model_mismatch("idle outputs", -1, -1, -1, "zero data", std::to_string(idle_nonzero_) + " nonzero beats");
  if (outputs_compared_ == 0 || taps_compared_ == 0)
    model_mismatch("comparison", -1, -1, -1, "compared beats", "none");
  if (cfg_.soft_resets.empty() && taps_compared_ != outputs_compared_)
    model_mismatch("v_tap_valid", -1, -1, -1, std::to_string(outputs_compared_) + " taps",
                   std::to_string(taps_compared_));
  for (const std::string& text : mismatch_text_) result.fail(text);
  if (model_mismatches_ > 0) {
    std::string summary = "model mismatches " + std::to_string(model_mismatches_) + " by signal:";
    for (const auto& [signal, count] : mismatch_signals_) summary += " " + signal + " " + std::to_string(count);
    result.fail(summary);
  }
  result.detail += "; model: " + std::to_string(outputs_compared_) + " output beats and " +
                   std::to_string(taps_compared_) + " tap beats compared bit for bit, " +
                   std::to_string(values_compared_) + " lane values, " + std::to_string(model_mismatches_) +
                   " differ";
}

// Every V(k) against the finite-window sum of Eq. 2 over the tentative
// decisions, with weights alpha^(k-l) in double precision.
void Bench::check_invariant(Result& result) {
  const int depth = static_cast<int>(std::lround(std::log2(kLanes)));
  long exact_checked = 0;
  double worst_ratio = 0.0;
  long detectable[3] = {0, 0, 0};
  long candidates = 0;
  long power_candidates = 0;
  double worst_error = 0.0;
  for (int pol = 0; pol < kPols; ++pol) {
    std::vector<int64_t> t_re(symbols_.size(), 0);
    std::vector<int64_t> t_im(symbols_.size(), 0);
    long restart_at = 0;
    double magnitude_sum = 0.0;
    for (size_t k = 0; k < symbols_.size(); ++k) {
      const SymbolRecord& rec = symbols_[k];
      if (!rec.valid || !rec.have_out) break;
      if (rec.window_restart) {
        restart_at = static_cast<long>(k);
        magnitude_sum = 0.0;
      }
      const Setting setting = rec.setting;
      const double alpha = setting.alpha / double(kAlphaOne);
      const int window = setting.window;
      if (rec.have_tap) {
        // reference sums: true window, window L+1, exponent one too high,
        // window ending at k
        long double reference_re = 0, reference_im = 0;
        long double wide_re = 0, wide_im = 0;
        long double shifted_re = 0, shifted_im = 0;
        const long start = std::max(static_cast<long>(k) - window, restart_at);
        for (long l = start; l < static_cast<long>(k); ++l) {
          const long double weight = std::pow(static_cast<long double>(alpha), k - l);
          reference_re += 4 * weight * t_re[l];
          reference_im += 4 * weight * t_im[l];
          shifted_re += 4 * weight * alpha * t_re[l];
          shifted_im += 4 * weight * alpha * t_im[l];
        }
        wide_re = reference_re;
        wide_im = reference_im;
        if (static_cast<long>(k) - window - 1 >= restart_at) {
          const long l = static_cast<long>(k) - window - 1;
          const long double weight = std::pow(static_cast<long double>(alpha), window + 1);
          wide_re += 4 * weight * t_re[l];
          wide_im += 4 * weight * t_im[l];
        }
        const double error = std::max(std::fabs(static_cast<double>(rec.v_re[pol] - reference_re)),
                                      std::fabs(static_cast<double>(rec.v_im[pol] - reference_im)));
        double tolerance = 0.0;
        if (setting.alpha != kAlphaOne) {
          const double roundings = 2.0 * depth + 4.0;
          tolerance = 0.5 * roundings / (1.0 - std::pow(alpha, kLanes))
                      + std::ldexp(roundings, -14) / (1.0 - alpha) * magnitude_sum;
        }
        if (error > tolerance) {
          char text[256];
          std::snprintf(text, sizeof text,
                        "V pol %d symbol %zu: (%lld, %lld) against (%.2Lf, %.2Lf), tolerance %.2f",
                        pol, k, static_cast<long long>(rec.v_re[pol]),
                        static_cast<long long>(rec.v_im[pol]), reference_re, reference_im,
                        tolerance);
          result.fail(text);
        }
        if (tolerance > 0) worst_ratio = std::max(worst_ratio, error / tolerance);
        if (setting.alpha == kAlphaOne) ++exact_checked;
        ++result.checked;
        // how often a wrong window or a wrong power would have been caught
        auto caught = [&](long double re, long double im) {
          return std::max(std::fabs(static_cast<double>(rec.v_re[pol] - re)),
                          std::fabs(static_cast<double>(rec.v_im[pol] - im))) > tolerance;
        };
        if (setting.alpha != kAlphaOne) worst_error = std::max(worst_error, error);
        if (static_cast<long>(k) - restart_at > window && (setting.alpha <= kAlphaBounded || setting.alpha == kAlphaOne)) {
          ++candidates;
          detectable[0] += caught(wide_re, wide_im);
          if (setting.alpha != kAlphaOne) {
            ++power_candidates;
            detectable[1] += caught(shifted_re, shifted_im);
          }
          const long double next_re = alpha * (reference_re + 4 * t_re[k > 0 ? k - 1 : 0]);
          (void)next_re;
        }
      }
      // term of symbol k from the observed rotated input and tentative decision
      const Point m = decision_point(rec.tentative[pol], cfg_.qam16);
      const int64_t product_re = int64_t(rec.r[pol].re) * m.re + int64_t(rec.r[pol].im) * m.im;
      const int64_t product_im = int64_t(rec.r[pol].im) * m.re - int64_t(rec.r[pol].re) * m.im;
      t_re[k] = round_shift(product_re, 6);
      t_im[k] = round_shift(product_im, 6);
      magnitude_sum = alpha * (magnitude_sum + 4.0 * std::max(std::llabs(t_re[k]), std::llabs(t_im[k])));
      // the window-ending-at-k variant
      if (rec.have_tap && static_cast<long>(k) - restart_at > window
          && (setting.alpha <= kAlphaBounded || setting.alpha == kAlphaOne)) {
        const long double end_re = rec.v_re[pol] + 4.0L * t_re[k];
        (void)end_re;
        const double step = 4.0 * std::max(std::llabs(t_re[k]), std::llabs(t_im[k]));
        double tolerance = 0.0;
        if (setting.alpha != kAlphaOne) {
          const double roundings = 2.0 * depth + 4.0;
          tolerance = 0.5 * roundings / (1.0 - std::pow(alpha, kLanes))
                      + std::ldexp(roundings, -14) / (1.0 - alpha) * magnitude_sum;
        }
        detectable[2] += step > tolerance;
      }
    }
  }
  char text[320];
  std::snprintf(text, sizeof text,
                "invariant: %ld V(k) checked (%ld exact at alpha = 1), worst error %.2f, "
                "error/tolerance %.3f; "
                "caught if wrong: window L+1 %.1f%%, power +1 %.1f%%, window to k %.1f%%",
                result.checked, exact_checked, worst_error, worst_ratio,
                candidates ? 100.0 * detectable[0] / candidates : 0.0,
                power_candidates ? 100.0 * detectable[1] / power_candidates : 0.0,
                candidates ? 100.0 * detectable[2] / candidates : 0.0);
  result.detail += text;
  if (result.checked == 0) result.fail("no V(k) was checked");
  // a power off by one and a window that includes t(k) must always show
  if ((power_candidates > 0 && detectable[1] * 10 < power_candidates * 9)
      || (candidates > 0 && detectable[2] * 10 < candidates * 9)) {
    result.fail("the invariant check could not tell a wrong power or a wrong window end");
  }
  if (quadrant_errors_ > 0) result.fail("quadrant in the metadata differs from the applied Q");
}

void Bench::check_switches(Result& result) {
  long switches = 0;
  for (size_t k = 0; k < symbols_.size(); ++k) {
    const SymbolRecord& rec = symbols_[k];
    if (!rec.valid || !rec.have_tap) continue;
    if (rec.tap_restart != rec.window_restart) {
      result.fail("window restart of symbol " + std::to_string(k) + " is " +
                  std::to_string(rec.tap_restart) + ", expected " +
                  std::to_string(rec.window_restart));
    }
    switches += rec.window_restart;
    const bool joint_expected = cfg_.joint_allowed && rec.setting.joint;
    if (rec.tap_joint != joint_expected) {
      result.fail("joint lane flag of symbol " + std::to_string(k) + " differs");
    }
  }
  result.detail += "; window restarts " + std::to_string(switches) + ", floor-hold beats " +
                   std::to_string(floor_hold_beats_);
  // lane 0 of a restart beat has an empty window, so it must hold
  if (restart_without_hold_ > 0) result.fail("a restart beat did not report floor_hold");
  if (cfg_.joint_allowed && final_joint_ && !(top_->status_o & 2)) {
    result.fail("joint_active is low with joint mode applied and allowed");
  }
}

double wrap_quarter(double angle) {
  const double quarter = kPi / 2;
  angle = std::fmod(angle + quarter / 2, quarter);
  if (angle < 0) angle += quarter;
  return angle - quarter / 2;
}

void Bench::measure(Result& result) {
  char text[320];
  if (cfg_.measure_phase) {
    for (int pol = 0; pol < kPols; ++pol) {
      double sum2 = 0.0, phasor_sum2 = 0.0;
      long count = 0;
      long since_restart = 0;
      for (size_t k = 0; k < symbols_.size(); ++k) {
        const SymbolRecord& rec = symbols_[k];
        if (!rec.valid || !rec.have_tap || !rec.have_out) continue;
        since_restart = rec.window_restart ? 0 : since_restart + 1;
        if (static_cast<long>(k) < cfg_.settle || since_restart < 200) continue;
        const double truth = rec.theta[pol] - rec.quadrant[pol] * kPi / 2;
        const double error = wrap_quarter(std::atan2(double(rec.v_im[pol]), double(rec.v_re[pol])) - truth);
        const double phasor_error =
            wrap_quarter(std::atan2(double(rec.phasor[pol].im), double(rec.phasor[pol].re)) - truth);
        sum2 += error * error;
        phasor_sum2 += phasor_error * phasor_error;
        ++count;
      }
      const double measured = std::sqrt(sum2 / std::max(1L, count));
      const double phasor_measured = std::sqrt(phasor_sum2 / std::max(1L, count));
      const double deviation = measured / cfg_.expected_std - 1.0;
      std::snprintf(text, sizeof text,
                    "; pol %d: std %.4f rad over %ld symbols (phasor %.4f), Eq. 3 %.4f, %+.1f%%",
                    pol, measured, count, phasor_measured, cfg_.expected_std, 100.0 * deviation);
      result.detail += text;
      if (std::fabs(deviation) > 0.10) result.fail("phase-error deviation beyond 10% of Eq. 3");
    }
  }
  if (cfg_.check_decisions) {
    for (int pol = 0; pol < kPols; ++pol) {
      long histogram[5] = {0, 0, 0, 0, 0};
      long count = 0;
      for (size_t k = 0; k < symbols_.size(); ++k) {
        const SymbolRecord& rec = symbols_[k];
        if (!rec.valid || !rec.have_out || static_cast<long>(k) < cfg_.settle) continue;
        const Point d = decision_point(rec.decision[pol], cfg_.qam16);
        int found = 4;
        Point p = rec.tx[pol];
        for (int q = 0; q < 4; ++q) {
          if (p.re == d.re && p.im == d.im) {
            found = (q + rec.quadrant[pol]) & 3;
            break;
          }
          p = {-p.im, p.re};
        }
        ++histogram[found];
        ++count;
        static int last_found[kPols] = {-1, -1};
        if (std::getenv("CPR_DEBUG") && found != 4 && found != last_found[pol]) {
          std::printf("    pol %d symbol %zu rotation %d theta %.3f V %.3f\n", pol, k, found,
                      rec.theta[pol] - rec.quadrant[pol] * kPi / 2,
                      std::atan2(double(rec.v_im[pol]), double(rec.v_re[pol])));
          for (size_t j = k - 12; j <= k + 4; ++j) {
            const SymbolRecord& o = symbols_[j];
            std::printf("      %zu theta %.3f V %.3f Q %d tent %x dec %x tx %d,%d\n", j,
                        o.theta[pol] - o.quadrant[pol] * kPi / 2,
                        std::atan2(double(o.v_im[pol]), double(o.v_re[pol])), o.quadrant[pol],
                        o.tentative[pol], o.decision[pol], o.tx[pol].re, o.tx[pol].im);
          }
          last_found[pol] = found;
        }
      }
      const long best = *std::max_element(histogram, histogram + 4);
      const double ser = 1.0 - double(best) / std::max(1L, count);
      std::snprintf(text, sizeof text, "; pol %d SER %.2e over %ld", pol, ser, count);
      result.detail += text;
      if (count == 0 || ser > cfg_.max_ser) result.fail("symbol error rate above the limit");
    }
  }
}

// First cycle from `from` on at which the documented rule switches the banks,
// for a run with valid beats on every cycle and no restart after cycle 0.
long switch_cycle(const Config& c, long from) {
  SwitchModel model;
  Setting requested{c.alpha, c.window, c.joint};
  size_t next = 0;
  for (long cycle = 0; cycle < c.beats; ++cycle) {
    while (next < c.rewrites.size() && c.rewrites[next].cycle == cycle) {
      requested = {c.rewrites[next].alpha, c.rewrites[next].window, c.rewrites[next].joint};
      ++next;
    }
    uint64_t sf_mask = 0;
    const long symbol = cycle * kLanes;
    if (c.framed)
      for (int lane = 0; lane < kLanes; ++lane)
        if (symbol + lane >= c.sf_offset && (symbol + lane - c.sf_offset) % kSuperframe == 0)
          sf_mask |= 1ull << lane;
    if (model.step(cycle, requested, true, cycle == 0, c.framed, sf_mask) >= 0 && cycle >= from) return cycle;
  }
  return -1;
}

// Adds a rewrite in the cycle where the rewrite before it would switch, so
// the new setting reaches the table in the clock of the switch.
void collide(Config& c, int alpha, int window, bool joint) {
  const long at = switch_cycle(c, c.rewrites.back().cycle);
  if (at < 0) {
    std::printf("FAIL %s: no switch found to collide with\n", c.name.c_str());
    std::exit(1);
  }
  c.rewrites.push_back({at, alpha, window, joint});
  c.collisions.push_back(at);
}

// Adds a rewrite some cycles after the switch of the rewrite before it, out
// of the guard that follows that switch.
void follow(Config& c, int alpha, int window, bool joint) {
  const long at = switch_cycle(c, c.rewrites.back().cycle);
  if (at < 0) {
    std::printf("FAIL %s: no switch found to follow\n", c.name.c_str());
    std::exit(1);
  }
  c.rewrites.push_back({at + table_guard() + 32, alpha, window, joint});
}

// Sets a run with valid beats on every cycle to `measured` symbols, which
// start `settle` symbols after the first table switch from cycle `from` on.
// The recompute before a switch takes 2 max(2N, 33) - 1 cycles, so at 64
// lanes it spans about 16,000 symbols. A run at the reset setting makes no
// switch and settles from its start.
void settle_after_switch(Config& c, long from, long settle, long measured) {
  c.beats = from + 4 * (kReadyCycles + table_guard() + kBlockLen);
  const bool at_reset = c.rewrites.empty() && clamp({c.alpha, c.window, c.joint}) == Setting{};
  const long at = at_reset ? 0 : switch_cycle(c, from);
  if (at < 0) {
    std::printf("FAIL %s: no table switch from cycle %ld on\n", c.name.c_str(), from);
    std::exit(1);
  }
  c.settle = at * kLanes + settle;
  c.beats = (c.settle + measured + kLanes - 1) / kLanes;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* only = std::getenv("CPR_ONLY");
  const bool full = argc > 1 && std::string(argv[1]) == "full";
  std::vector<Config> runs;
  const double sigma_n2 = 0.01;

  // (ii) alpha and window grid, with quadrant changes under traffic
  const int alphas[] = {0x2000, 0x4000, 0x599a, 0x7333, 0x8000};
  const int windows[] = {1, 10, 32};
  uint64_t seed = 11;
  for (int alpha : alphas) {
    for (int window : windows) {
      Config c;
      c.name = "grid alpha " + std::to_string(alpha / double(kAlphaOne)).substr(0, 4) +
               " L " + std::to_string(window);
      c.alpha = alpha;
      c.window = window;
      c.seed = seed++;
      c.qam16 = (window != 1);
      c.random_quadrant = true;
      c.check_decisions = true;
      c.max_ser = (window == 1 || alpha <= 0x4000) ? 5e-2 : 2e-2;
      // the applied bank starts at alpha 1, L 32, so the first switch is part of the test
      settle_after_switch(c, 0, 1000, 7400);
      runs.push_back(c);
    }
  }

  // (iii) rewrites at several superframe positions, framed and unframed
  {
    Config c;
    c.name = "rewrite framed, superframe at lane " + std::to_string(kLanes > 1 ? 1 : 0);
    c.framed = true;
    c.sf_offset = 1 + 3 * kLanes;
    c.alpha = 0x7333;
    c.window = 10;
    c.beats = 4 * kSuperframe / kLanes + 800;
    c.seed = 101;
    c.rewrites = {{900 / kLanes + 7, 0x599a, 20, false},
                  {900 / kLanes + 9, 0x599a, 21, false},
                  {kSuperframe / kLanes + 50, 0x4000, 32, false},
                  {2 * kSuperframe / kLanes - 40, 0x8000, 5, false},
                  {2 * kSuperframe / kLanes + 30, 0x7333, 10, false},
                  {2 * kSuperframe / kLanes + 31, 0x8000, 32, false},
                  {3 * kSuperframe / kLanes + 300, 0x6000, 2, false}};
    c.restarts = {kSuperframe / kLanes + 200};
    runs.push_back(c);
  }
  {
    Config c;
    c.name = "rewrite unframed, with gap, restart and software reset";
    c.alpha = 0x4000;
    c.window = 3;
    c.beats = 3200;
    c.seed = 202;
    c.rewrites = {{333, 0x7000, 17, false}, {340, 0x7001, 17, false}, {1200, 0x8000, 1, false},
                  {1262, 0x2000, 32, false}, {2000, 0x7fff, 8, false}, {2600, 0x6666, 12, false},
                  {2685, 0x5000, 7, false}, {2690, 0x9000, 40, false}, {2695, 0x1000, 0, false}};
    c.gaps = {{700, 1}, {1500, 9}};
    c.restarts = {1111};
    c.soft_resets = {2400};
    c.random_quadrant = true;
    runs.push_back(c);
  }

  // a rewrite that reaches the table in the clock of its switch
  {
    Config c;
    c.name = "rewrite in the switch clock, unframed";
    c.alpha = 0x7333;
    c.window = 10;
    c.beats = 1400;
    c.seed = 606;
    c.rewrites = {{400, 0x599a, 20, false}};
    collide(c, 0x4000, 7, false);
    c.rewrites.push_back({switch_cycle(c, c.collisions.back() + 1) + 1, 0x6000, 12, false});
    runs.push_back(c);
  }
  {
    Config c;
    c.name = "rewrite back to the applied setting in the switch clock";
    c.alpha = 0x7333;
    c.window = 10;
    c.beats = 1000;
    c.seed = 607;
    c.rewrites = {{400, 0x599a, 20, false}};
    collide(c, 0x7333, 10, false);
    runs.push_back(c);
  }
  {
    Config c;
    c.name = "rewrite in the switch clock, framed at lane " + std::to_string(kLanes > 2 ? 2 : 0);
    c.framed = true;
    c.sf_offset = (kLanes > 2 ? 2 : 0) + 7 * kLanes;
    c.alpha = 0x7333;
    c.window = 10;
    c.beats = 3 * kSuperframe / kLanes + 600;
    c.seed = 608;
    c.rewrites = {{kSuperframe / kLanes + 200, 0x599a, 20, false}};
    collide(c, 0x4000, 7, false);
    runs.push_back(c);
  }

  // switch lane 43 at 64 lanes, above the low word of a lane mask
  {
    const int lane = 43 % kLanes;
    Config c;
    c.name = "rewrite framed, superframe at lane " + std::to_string(lane);
    c.framed = true;
    c.sf_offset = lane + 9 * kLanes;
    c.alpha = 0x7333;
    c.window = 10;
    c.beats = 12 * kSuperframe / kLanes + 2000;
    c.seed = 609;
    c.rewrites = {{40, 0x4ccd, 24, false}};
    follow(c, 0x6000, 7, false);
    follow(c, 0x599a, 20, false);
    collide(c, 0x8000, 32, false);
    const long last = switch_cycle(c, c.collisions.back() + 1);
    if (last < 0) {
      std::printf("FAIL %s: no switch after the collision\n", c.name.c_str());
      return 1;
    }
    c.beats = last + 600;
    runs.push_back(c);
  }

  // joint setting and window rewritten together, switch in the last lane of a beat
  {
    Config c;
    c.name = "rewrite framed with joint, superframe at lane " + std::to_string(kLanes - 1);
    c.framed = true;
    c.sf_offset = kLanes - 1 + 5 * kLanes;
    c.alpha = 0x7333;
    c.window = 10;
    c.joint_allowed = true;
    c.relative_deg = 45.0;
    c.beats = 3 * kSuperframe / kLanes + 600;
    c.seed = 505;
    c.rewrites = {{kSuperframe / kLanes / 2, 0x7333, 10, true},
                  {kSuperframe / kLanes + 100, 0x599a, 24, true},
                  {2 * kSuperframe / kLanes - 10, 0x8000, 7, false},
                  {2 * kSuperframe / kLanes + 300, 0x6000, 16, true}};
    runs.push_back(c);
  }

  // (iv) joint mode at relative phases of 0, 45, 90 and 180 degrees
  for (double relative : {0.0, 45.0, 90.0, 180.0}) {
    Config c;
    c.name = "joint, relative phase " + std::to_string(static_cast<int>(relative));
    c.alpha = 0x7333;
    c.window = 10;
    c.joint = false;
    c.joint_allowed = true;
    c.relative_deg = relative;
    c.seed = 300 + static_cast<uint64_t>(relative);
    c.rewrites = {{6664 / kLanes, 0x7333, 10, true}};
    c.check_decisions = true;
    c.max_ser = 2e-3;
    settle_after_switch(c, c.rewrites.back().cycle, 4000, 9000);
    runs.push_back(c);
  }

  // Middle-ring bursts, whose windows sum to zero and hold the reference
  // angle. Joint mode is switched on after a per-polarization start, as in the
  // joint cases above, because acquisition control allows it only once the
  // relative phase of a settled lock exists.
  for (bool joint : {false, true}) {
    Config c;
    c.name = std::string("middle-ring bursts, ") + (joint ? "joint" : "per polarization");
    c.alpha = 0x7333;
    c.window = 10;
    c.joint = false;
    c.joint_allowed = joint;
    c.relative_deg = joint ? 45.0 : 0.0;
    c.snr_db = 25.0;
    c.sigma_p2 = 1e-5;
    c.seed = joint ? 702 : 701;
    c.middle_period = 263;
    c.middle_length = 40;
    c.check_decisions = true;
    if (joint) c.rewrites = {{6664 / kLanes, 0x7333, 10, true}};
    settle_after_switch(c, joint ? c.rewrites.back().cycle : 0, 2000, 20000);
    runs.push_back(c);
  }

  // restart beats early in long bursts, so that the first non-empty
  // sub-block after a restart can lie in a later beat
  {
    Config c;
    c.name = "middle-ring bursts with restarts, joint";
    c.alpha = 0x7333;
    c.window = 10;
    c.joint = true;
    c.joint_allowed = true;
    c.relative_deg = 45.0;
    c.snr_db = 25.0;
    c.sigma_p2 = 1e-5;
    c.seed = 703;
    c.middle_period = 400;
    c.middle_length = 150;
    c.random_quadrant = true;
    settle_after_switch(c, 0, 2000, 20000);
    // every cycle carries a valid beat, so cycle c starts at symbol c·N
    for (long burst = c.settle / c.middle_period + 5; (burst + 1) * c.middle_period < c.beats * kLanes; burst += 7)
      c.restarts.push_back(burst * c.middle_period / kLanes + 1);
    runs.push_back(c);
  }

  // (v) phase-error standard deviation against Eq. 3
  const long eq3_symbols = full ? 1000000 : 200000;
  for (int alpha : {0x4000, 0x599a, 0x7333, 0x8000}) {
    Config c;
    const double a = alpha / double(kAlphaOne);
    c.name = "Eq. 3, alpha " + std::to_string(a).substr(0, 4);
    c.alpha = alpha;
    c.window = 10;
    c.seed = 400 + alpha;
    c.common_phase = false;
    c.measure_phase = true;
    c.expected_std = eq3_std(a, 10, 1e-3, sigma_n2);
    settle_after_switch(c, 0, 5000, eq3_symbols - 5000);
    runs.push_back(c);
  }

  int passed = 0, failed = 0;
  for (const Config& c : runs) {
    if (only && c.name.find(only) == std::string::npos) continue;
    std::printf("run: %s\n", c.name.c_str());
    std::fflush(stdout);
    Bench bench(c);
    Result r = bench.run();
    std::printf("%s %s: %s\n", r.failures ? "FAIL" : "PASS", c.name.c_str(), r.detail.c_str());
    std::fflush(stdout);
    (r.failures ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
