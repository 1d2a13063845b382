#include "cpr_model.h"

#include <algorithm>

namespace mkb {

namespace {

constexpr int kHistory = 32;
constexpr int kCountLimit = 63;
constexpr int64_t kOne = 1 << 15;
constexpr int64_t kRingInnerBelow = 34340;
constexpr int64_t kRingOuterAbove = 89950;
constexpr int kWindowBefore = 6;
constexpr int kWindowAfter = 9;
constexpr int kSubBlock = 4;
constexpr int kQuarterTurn = 1 << 14;

int64_t negate12(int64_t value) { return sat(-value, 12); }

Complex64 rotate(Complex64 r, int quadrant) {
  switch (quadrant & 3) {
    case 1:
      return {r.im, negate12(r.re)};
    case 2:
      return {negate12(r.re), negate12(r.im)};
    case 3:
      return {negate12(r.im), r.re};
    default:
      return r;
  }
}

Complex64 round_each(Complex64 v, int n) { return {rnd(v.re, n), rnd(v.im, n)}; }

}  // namespace

CprModel::CprModel(int lanes) : lanes_(lanes), look_((kWindowBefore + lanes - 1) / lanes) { reset(); }

void CprModel::reset() {
  beats_.clear();
  for (int i = 0; i < look_; ++i) beats_.push_back(prepare(CprInput{}));
  processed_ = static_cast<size_t>(look_);
  previous_valid_ = false;
  chain_ = {};
  table_loaded_ = false;
  load_table(kOne, kHistory);

  // a reset brings back the reset bank and restarts any recompute
  settled_cycles_ = 0;
}

void CprModel::load_table(uint32_t alpha, int window) {
  alpha_ = alpha;
  window_ = window;
  const int last = std::max(2 * lanes_, window + 1);
  power_.assign(static_cast<size_t>(last) + 1, kOne);
  power_[1] = alpha;
  for (int n = 2; n <= last; ++n) power_[n] = (power_[n - 1] * alpha + (1 << 14)) >> 15;
}

unsigned CprModel::slice(int64_t re, int64_t im, bool qam16, Complex64* point) {
  const unsigned neg_i = re < 0;
  const unsigned neg_q = im < 0;
  if (!qam16) {
    if (point) *point = {neg_i ? -181 : 181, neg_q ? -181 : 181};
    return neg_i | (neg_q << 2);
  }
  const unsigned outer_i = (re < 0 ? -re : re) >= 162;
  const unsigned outer_q = (im < 0 ? -im : im) >= 162;
  if (point) {
    const int64_t level_i = outer_i ? 243 : 81;
    const int64_t level_q = outer_q ? 243 : 81;
    *point = {neg_i ? -level_i : level_i, neg_q ? -level_q : level_q};
  }
  return neg_i | (outer_i << 1) | (neg_q << 2) | (outer_q << 3);
}

CprModel::Beat CprModel::prepare(const CprInput& input) {
  Beat beat;
  beat.input = input;
  for (int pol = 0; pol < 2; ++pol) {
    beat.r[pol].assign(lanes_, Complex64{});
    beat.fourth[pol].assign(lanes_, Complex64{});
    if (!input.valid) continue;
    for (int lane = 0; lane < lanes_; ++lane) {
      const Complex64 r = rotate(input.symbol[pol][lane], input.quadrant[pol]);
      beat.r[pol][lane] = r;
      const int64_t power = r.re * r.re + r.im * r.im;
      const bool ring = !input.qam16 || power < kRingInnerBelow || power > kRingOuterAbove;
      if (!ring) continue;
      const Complex64 q{sat(rnd(r.re * r.re - r.im * r.im, 8), 16), sat(rnd(2 * r.re * r.im, 8), 16)};
      beat.fourth[pol][lane] = {sat(rnd(q.re * q.re - q.im * q.im, 6), 20), sat(rnd(2 * q.re * q.im, 6), 20)};
    }
  }
  return beat;
}

std::vector<CprOutput> CprModel::push(const CprInput& input) {
  // alpha, L and joint as the table will hold them
  const uint32_t alpha = std::clamp<uint32_t>(input.alpha, 0x2000, 0x8000);
  const int window = std::clamp(input.window, 1, kHistory);
  if (alpha == settled_alpha_ && window == settled_window_ && input.joint == settled_joint_) {
    ++settled_cycles_;
  } else {
    settled_alpha_ = alpha;
    settled_window_ = window;
    settled_joint_ = input.joint;
    settled_cycles_ = 0;
  }

  Beat beat = prepare(input);
  beat.restart = input.valid && (input.restart || !previous_valid_);
  previous_valid_ = input.valid;
  beats_.push_back(std::move(beat));

  std::vector<CprOutput> outputs;
  while (beats_.size() - processed_ > static_cast<size_t>(look_)) {
    outputs.push_back(process(processed_));
    ++processed_;
    while (processed_ > static_cast<size_t>(look_)) {
      beats_.pop_front();
      --processed_;
    }
  }
  return outputs;
}

// S(s) over lanes 4s-6 .. 4s+9, leaving out symbols behind a restart beat
Complex64 CprModel::window_sum(size_t index, int pol, int sub_block) const {
  Complex64 sum;
  const int first = kSubBlock * sub_block - kWindowBefore;
  const int last = kSubBlock * sub_block + kWindowAfter;
  for (int lane = first; lane <= last; ++lane) {
    const int offset = lane >= 0 ? lane / lanes_ : -((-lane + lanes_ - 1) / lanes_);
    const auto other = static_cast<size_t>(static_cast<int64_t>(index) + offset);
    bool excluded = false;
    if (offset < 0) {
      for (size_t b = other + 1; b <= index; ++b) excluded = excluded || beats_[b].restart;
    } else if (offset > 0) {
      for (size_t b = index + 1; b <= other; ++b) excluded = excluded || beats_[b].restart;
    }
    if (excluded) continue;
    const Complex64& f = beats_[other].fourth[pol][lane - offset * lanes_];
    sum.re += f.re;
    sum.im += f.im;
  }
  return sum;
}

Complex64 CprModel::normalize(Complex64 v) const {
  const uint64_t magnitude = static_cast<uint64_t>(v.re < 0 ? -v.re : v.re) | static_cast<uint64_t>(v.im < 0 ? -v.im : v.im);
  int top = 0;
  for (int bit = 0; bit < 64; ++bit)
    if ((magnitude >> bit) & 1) top = bit;
  Complex64 n;
  if (top >= 14) {
    n = {v.re >> (top - 14), v.im >> (top - 14)};
  } else {
    n = {v.re * (int64_t{1} << (14 - top)), v.im * (int64_t{1} << (14 - top))};
  }
  const auto square = static_cast<uint64_t>(n.re * n.re + n.im * n.im);
  const Rsqrt root = rsqrt(square, 32);
  return {rnd(n.re * root.g, 20 - root.k), rnd(n.im * root.g, 20 - root.k)};
}

CprOutput CprModel::process(size_t index) {
  const Beat& beat = beats_[index];
  const CprInput& in = beat.input;
  const int n = lanes_;

  CprOutput out;
  out.valid = in.valid;
  out.tag = in.tag;
  out.quadrant = {in.quadrant[0] & 3, in.quadrant[1] & 3};
  for (int pol = 0; pol < 2; ++pol) {
    out.z[pol].assign(n, Complex64{});
    out.decision[pol].assign(n, 0);
    out.tentative[pol].assign(n, 0);
    out.phasor[pol].assign(n, Complex64{});
    out.estimate[pol].assign(n, Complex64{});
  }
  if (!in.valid) return out;

  // table in force
  if (!table_loaded_) {
    const bool reset_values = settled_alpha_ == kOne && settled_window_ == kHistory && !settled_joint_;
    const uint64_t settle = 4 * static_cast<uint64_t>(std::max(2 * n, kHistory + 1)) + 64;
    if (!reset_values && settled_cycles_ < settle && unsupported_.empty())
      unsupported_ = "alpha, L or joint written shortly before the first beat; the switch point is not modelled";
    load_table(settled_alpha_, settled_window_);
    table_loaded_ = true;
  } else if ((settled_alpha_ != alpha_ || settled_window_ != window_) && unsupported_.empty()) {
    unsupported_ = "alpha or L changed under traffic; table switches are not modelled";
  }
  if (settled_joint_ && in.joint_allowed && unsupported_.empty()) unsupported_ = "joint mode is not modelled";

  for (int pol = 0; pol < 2; ++pol) {
    Chain& chain = chain_[pol];
    const auto& r = beat.r[pol];

    // tentative pass
    std::vector<Complex64> point(n);
    if (beat.restart) chain.count = 0;
    for (int s = 0; s < n / kSubBlock; ++s) {
      const Complex64 sum = window_sum(index, pol, s);
      const int64_t angle = cordic_angle(sum.re, sum.im, 24, 16);
      const int64_t theta = ((angle + (1 << 15)) & 0xffff) >> 2;
      int step = 0;
      if (!(s == 0 && beat.restart)) {
        const int64_t difference = theta - chain.theta_last;
        if (difference < -(kQuarterTurn / 2)) step = 1;
        if (difference > kQuarterTurn / 2) step = -1;
      }
      chain.count = (chain.count + step + 4) & 3;
      chain.theta_last = theta;
      const int64_t phase = chain.count * kQuarterTurn + theta;
      const Complex64 reference = phasor(((phase + 8) >> 4) & 0xfff, 12);
      for (int lane = kSubBlock * s; lane < kSubBlock * (s + 1); ++lane) {
        const Complex64 y = round_each(multiply_conj(r[lane], reference), 10);
        out.tentative[pol][lane] = slice(y.re, y.im, in.qam16, &point[lane]);
      }
    }

    // terms and scan inputs
    std::vector<Complex64> x(n);
    std::vector<bool> segment(n, false);
    bool any_restart = false;
    for (int lane = 0; lane < n; ++lane) {
      const bool window_restart = lane == 0 && beat.restart;
      if (window_restart) {
        chain.since_restart = 0;
        chain.terms.clear();
      } else {
        chain.since_restart = std::min(chain.since_restart + 1, kCountLimit);
      }
      segment[lane] = window_restart;
      any_restart = any_restart || window_restart;

      const Complex64 term = round_each(multiply_conj(r[lane], point[lane]), 6);
      Complex64 leaving;
      if (chain.since_restart >= window_ && static_cast<int>(chain.terms.size()) >= window_)
        leaving = chain.terms[chain.terms.size() - window_];
      x[lane] = {rnd(power_[1] * term.re - power_[window_ + 1] * leaving.re, 13),
                 rnd(power_[1] * term.im - power_[window_ + 1] * leaving.im, 13)};
      chain.terms.push_back(term);
      if (static_cast<int>(chain.terms.size()) > kHistory) chain.terms.pop_front();
    }

    // segmented Brent-Kung prefix
    std::vector<Complex64> y = x;
    std::vector<bool> flag = segment;
    auto combine = [&](int lane, int distance, std::vector<Complex64>& ny, std::vector<bool>& nf) {
      const int left = lane - distance;
      if (!flag[lane]) {
        ny[lane] = {y[lane].re + rnd(power_[distance] * y[left].re, 15),
                    y[lane].im + rnd(power_[distance] * y[left].im, 15)};
      }
      nf[lane] = flag[left] || flag[lane];
    };
    int levels = 0;
    while ((1 << levels) < n) ++levels;
    for (int s = 0; s < levels; ++s) {
      auto ny = y;
      auto nf = flag;
      for (int lane = 0; lane < n; ++lane)
        if ((lane + 1) % (1 << (s + 1)) == 0) combine(lane, 1 << s, ny, nf);
      y = ny;
      flag = nf;
    }
    for (int s = levels - 2; s >= 0; --s) {
      auto ny = y;
      auto nf = flag;
      for (int lane = 0; lane < n; ++lane)
        if ((lane + 1) % (1 << (s + 1)) == (1 << s) && lane > (1 << s)) combine(lane, 1 << s, ny, nf);
      y = ny;
      flag = nf;
    }

    // join with the carried state
    bool restart_seen = false;
    for (int lane = 0; lane < n; ++lane) {
      restart_seen = restart_seen || segment[lane];
      Complex64 v;
      if (!segment[lane] && lane > 0) v = y[lane - 1];
      if (!restart_seen) {
        v.re += rnd(power_[lane] * chain.carried.re, 15);
        v.im += rnd(power_[lane] * chain.carried.im, 15);
      }
      out.estimate[pol][lane] = v;
    }
    Complex64 next = y[n - 1];
    if (!any_restart) {
      next.re += rnd(power_[n] * chain.scan_last_previous.re, 15);
      next.im += rnd(power_[n] * chain.scan_last_previous.im, 15);
    }
    if (!any_restart && !chain.restart_previous) {
      next.re += rnd(power_[2 * n] * chain.carried_previous.re, 15);
      next.im += rnd(power_[2 * n] * chain.carried_previous.im, 15);
    }
    chain.carried_previous = chain.carried;
    chain.carried = next;
    chain.scan_last_previous = y[n - 1];
    chain.restart_previous = any_restart;

    // normalization, floor hold and final decision
    for (int lane = 0; lane < n; ++lane) {
      const Complex64 v = out.estimate[pol][lane];
      const int64_t power = v.re * v.re + v.im * v.im;
      const bool hold = (v.re == 0 && v.im == 0) || power < static_cast<int64_t>(in.magnitude_floor) * (1 << 14);
      Complex64 unit;
      if (hold)
        unit = lane == 0 && beat.restart ? Complex64{1024, 0} : chain.held;
      else
        unit = normalize(v);
      chain.held = unit;
      out.phasor[pol][lane] = unit;
      const Complex64 product = round_each(multiply_conj(r[lane], unit), 10);
      const Complex64 z{sat(product.re, 12), sat(product.im, 12)};
      out.z[pol][lane] = z;
      out.decision[pol][lane] = slice(z.re, z.im, in.qam16, nullptr);
    }
  }
  return out;
}

}  // namespace mkb
