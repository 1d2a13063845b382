#include "cpr_model.h"

#include <algorithm>

namespace mkb {

namespace {

constexpr int kHistory = 32;
constexpr int kCountLimit = 63;
constexpr int64_t kOne = 1 << 15;
constexpr int64_t kRingInnerBelow = 34340;
constexpr int64_t kRingOuterAbove = 98304;
constexpr int kWindowBefore = 6;
constexpr int kWindowAfter = 9;
constexpr int kSubBlock = 4;
constexpr int kQuarterTurn = 1 << 14;
constexpr int kBlock = 64;
constexpr int kRelativeSlots = 256;
constexpr int kRelativeFraction = 16;
constexpr uint64_t kRelativeFill = 19;
constexpr int kRelativeShift = 12;
constexpr int kRelativeFoldAge = 3;
constexpr int kPhaseMask = 0xfff;
constexpr int64_t kTurnHalf = 512;

// cycles from a switch to the next recompute, and from an update of the
// relative average to the beat that takes its phase
int switch_guard(int lanes) { return lanes <= 4 ? 53 : (lanes <= 16 ? 60 : 68); }
int relative_delay(int lanes) { return lanes <= 4 ? 89 : (lanes <= 16 ? 96 : 104); }

int64_t phase12(int64_t angle) { return ((angle + 8) >> 4) & kPhaseMask; }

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

// quarter turns k of c against a, c ~ a * j^k, from the signs of the
// diagonals of c * conj(a)
int fold_quadrant(Complex64 c, Complex64 a) {
  const int64_t re = c.re * a.re + c.im * a.im;
  const int64_t im = c.im * a.re - c.re * a.im;
  const bool plus = re + im < 0;
  const bool minus = re - im < 0;
  if (!plus) return minus ? 1 : 0;
  return minus ? 2 : 3;
}

// c * j^-k, exact for the relative measurement's range
Complex64 turn_back(Complex64 c, int k) {
  switch (k & 3) {
    case 1:
      return {c.im, -c.re};
    case 2:
      return {-c.re, -c.im};
    case 3:
      return {-c.im, c.re};
    default:
      return c;
  }
}

}  // namespace

CprModel::CprModel(int lanes) : lanes_(lanes), look_((kWindowBefore + lanes - 1) / lanes) { reset(); }

void CprModel::reset() {
  cycle_ = 0;
  applied_ = make_bank(kOne, kHistory, false);
  target_ = applied_;
  busy_ = false;
  ready_at_ = 0;
  guard_end_ = 0;
  block_ = 0;
  pending_ = false;
  relative_ = {};
  relative_history_.assign(kRelativeSlots, Relative{});

  beats_.clear();
  for (int i = 0; i < look_; ++i) {
    Beat idle = prepare(CprInput{});
    idle.before = applied_;
    idle.after = applied_;
    beats_.push_back(std::move(idle));
  }
  processed_ = static_cast<size_t>(look_);
  previous_valid_ = false;
  chain_ = {};
  turn_ = 0;
  psi_ = 0;
}

std::shared_ptr<const CprModel::Bank> CprModel::make_bank(uint32_t alpha, int window, bool joint) const {
  auto bank = std::make_shared<Bank>();
  bank->alpha = alpha;
  bank->window = window;
  bank->joint = joint;
  const int last = std::max(2 * lanes_, window + 1);
  bank->power.assign(static_cast<size_t>(last) + 1, kOne);
  bank->power[1] = alpha;
  for (int n = 2; n <= last; ++n) bank->power[n] = (bank->power[n - 1] * alpha + (1 << 14)) >> 15;
  return bank;
}

// recompute and switch of the input beat of this cycle; returns the switch lane or -1
int CprModel::step_switch(const CprInput& input, bool restart) {
  const uint32_t alpha = std::clamp<uint32_t>(input.alpha, 0x2000, kOne);
  const int window = std::clamp(input.window, 1, kHistory);
  const bool joint = input.joint;
  const uint64_t recompute = 2 * static_cast<uint64_t>(std::max(2 * lanes_, kHistory + 1)) - 1;

  // status_o.pending is registered, so it reads the state before this step
  pending_ = busy_ || !applied_->same(alpha, window, joint);

  const bool ready = busy_ && cycle_ >= ready_at_ && target_->same(alpha, window, joint);
  const int position = restart ? 0 : block_;
  int lane = -1;
  if (input.valid && ready) {
    if (input.framed) {
      for (int i = 0; i < lanes_ && lane < 0; ++i)
        if ((input.sf_start >> i) & 1) lane = i;
    } else if (position == 0) {
      lane = 0;
    }
  }
  if (input.valid) block_ = (position + 1) % std::max(1, kBlock / lanes_);

  if (lane >= 0) {
    applied_ = target_;
    busy_ = false;
    guard_end_ = cycle_ + 1 + static_cast<uint64_t>(switch_guard(lanes_));
  } else if (!busy_) {
    if (!applied_->same(alpha, window, joint) && cycle_ >= guard_end_) {
      busy_ = true;
      target_ = make_bank(alpha, window, joint);
      ready_at_ = cycle_ + recompute;
    }
  } else if (!target_->same(alpha, window, joint)) {
    if (cycle_ >= ready_at_ && applied_->same(alpha, window, joint)) {
      busy_ = false;
    } else {
      target_ = make_bank(alpha, window, joint);
      ready_at_ = cycle_ + recompute;
    }
  }
  return lane;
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
  Beat beat = prepare(input);
  beat.cycle = cycle_;
  beat.restart = input.valid && (input.restart || !previous_valid_);
  beat.before = applied_;
  beat.switch_lane = step_switch(input, beat.restart);
  beat.after = applied_;
  previous_valid_ = input.valid;
  ++cycle_;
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

bool CprModel::holds(Complex64 v, uint32_t floor) const {
  return (v.re == 0 && v.im == 0) || v.re * v.re + v.im * v.im < static_cast<int64_t>(floor) * (1 << 14);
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
  out.restart = in.valid && in.restart;
  out.tag = in.tag;
  out.quadrant = {in.quadrant[0] & 3, in.quadrant[1] & 3};
  for (int pol = 0; pol < 2; ++pol) {
    out.z[pol].assign(n, Complex64{});
    out.decision[pol].assign(n, 0);
    out.tentative[pol].assign(n, 0);
    out.phasor[pol].assign(n, Complex64{});
    out.estimate[pol].assign(n, Complex64{});
  }
  out.joint_estimate.assign(n, Complex64{});
  out.window_restart.assign(n, false);
  out.joint_lane.assign(n, false);

  // relative phase the beat took at the input
  const int delay = relative_delay(n);
  Relative taken;
  if (beat.cycle >= static_cast<uint64_t>(delay)) taken = relative_history_[(beat.cycle - delay) % kRelativeSlots];
  // the relative phase register holds 0 until the angle pipeline has filled
  // after a reset, which the parts take one cycle after the glue, and keeps
  // its value while the average is zero
  const Complex64 average{taken.average.re >> kRelativeShift, taken.average.im >> kRelativeShift};
  if (beat.cycle < kRelativeFill)
    psi_ = 0;
  else if (average.re != 0 || average.im != 0)
    psi_ = phase12(cordic_angle(average.re, average.im, 18, 16));
  const int64_t psi = psi_;
  const Complex64 e_hat4 = phasor((4 * psi) & kPhaseMask, 12);

  if (!in.valid) {
    relative_.restart = false;
    relative_history_[beat.cycle % kRelativeSlots] = relative_;
    return out;
  }

  // window restart and joint lanes
  for (int lane = 0; lane < n; ++lane) {
    out.window_restart[lane] = (lane == 0 && beat.restart) || lane == beat.switch_lane;
    out.joint_lane[lane] = beat.bank(lane).joint && in.joint_allowed;
  }

  // tentative pass, X on the joint sum in joint sub-blocks
  std::array<std::vector<Complex64>, 2> point;
  point[0].assign(n, Complex64{});
  point[1].assign(n, Complex64{});
  if (beat.restart) {
    for (Chain& chain : chain_) {
      chain.count = 0;
      chain.theta_last = 0;
      chain.unwrap_restart = true;
    }
    turn_ = 0;
  }
  const int turn_start = turn_;
  for (int s = 0; s < n / kSubBlock; ++s) {
    const bool joint = out.joint_lane[kSubBlock * s];
    std::array<Complex64, 2> sum = {window_sum(index, 0, s), window_sum(index, 1, s)};
    if (joint) {
      const Complex64 turned = multiply(sum[1], e_hat4);
      sum[0] = {sat(sum[0].re + rnd(turned.re, 10), 24), sat(sum[0].im + rnd(turned.im, 10), 24)};
    }
    std::array<int64_t, 2> phase{};
    for (int pol = 0; pol < 2; ++pol) {
      Chain& chain = chain_[pol];

      // an empty sum holds the angle of the sub-block before, with no step
      if (sum[pol].re != 0 || sum[pol].im != 0) {
        const int64_t angle = cordic_angle(sum[pol].re, sum[pol].im, 24, 16);
        const int64_t theta = ((angle + (1 << 15)) & 0xffff) >> 2;
        int step = 0;
        if (!chain.unwrap_restart) {
          const int64_t difference = theta - chain.theta_last;
          if (difference < -(kQuarterTurn / 2)) step = 1;
          if (difference > kQuarterTurn / 2) step = -1;
        }
        chain.count = (chain.count + step + 4) & 3;
        chain.theta_last = theta;
        chain.unwrap_restart = false;
      }
      const int64_t theta = chain.theta_last;
      phase[pol] = ((chain.count * kQuarterTurn + theta + 8) >> 4) & kPhaseMask;
    }
    // quarter turns of the relative phase from the own references, kept in joint mode
    if (!joint) turn_ = static_cast<int>(((phase[0] - phase[1] - psi + kTurnHalf) & kPhaseMask) >> 10);
    if (joint) phase[1] = (phase[0] - psi - (static_cast<int64_t>(turn_) << 10)) & kPhaseMask;
    for (int pol = 0; pol < 2; ++pol) {
      const Complex64 reference = phasor(phase[pol], 12);
      for (int lane = kSubBlock * s; lane < kSubBlock * (s + 1); ++lane) {
        const Complex64 y = round_each(multiply_conj(beat.r[pol][lane], reference), 10);
        out.tentative[pol][lane] = slice(y.re, y.im, in.qam16, &point[pol][lane]);
      }
    }
  }

  const int turn_joint = out.joint_lane[0] ? turn_start : turn_;
  const Complex64 e_hat = phasor((psi + (static_cast<int64_t>(turn_joint) << 10)) & kPhaseMask, 12);

  int levels = 0;
  while ((1 << levels) < n) ++levels;
  for (int pol = 0; pol < 2; ++pol) {
    Chain& chain = chain_[pol];
    const auto& r = beat.r[pol];

    // terms and scan inputs
    std::vector<Complex64> y(n);
    std::vector<char> flag(n, 0);
    bool any_restart = false;
    for (int lane = 0; lane < n; ++lane) {
      const Bank& bank = beat.bank(lane);
      const int window = bank.window;
      if (lane == 0 && beat.restart) chain.terms.clear();
      if (out.window_restart[lane])
        chain.since_restart = 0;
      else
        chain.since_restart = std::min(chain.since_restart + 1, kCountLimit);
      flag[lane] = out.window_restart[lane];
      any_restart = any_restart || out.window_restart[lane];

      const Complex64 term = round_each(multiply_conj(r[lane], point[pol][lane]), 6);
      Complex64 leaving;
      if (chain.since_restart >= window && static_cast<int>(chain.terms.size()) >= window)
        leaving = chain.terms[chain.terms.size() - window];
      y[lane] = {rnd(bank.power[1] * term.re - bank.power[window + 1] * leaving.re, 13),
                 rnd(bank.power[1] * term.im - bank.power[window + 1] * leaving.im, 13)};
      chain.terms.push_back(term);
      if (static_cast<int>(chain.terms.size()) > kHistory) chain.terms.pop_front();
    }
    const std::vector<char> segment = flag;

    // segmented Brent-Kung prefix, every level from the values of the level before
    auto level = [&](int s, bool up) {
      const int distance = 1 << s;
      const std::vector<Complex64> before = y;
      const std::vector<char> flag_before = flag;
      for (int lane = 0; lane < n; ++lane) {
        const int position = (lane + 1) % (2 * distance);
        if (up ? position != 0 : (position != distance || lane <= distance)) continue;
        const int left = lane - distance;
        if (!flag_before[lane]) {
          const int64_t power = beat.bank(lane).power[distance];
          y[lane] = {before[lane].re + rnd(power * before[left].re, 15),
                     before[lane].im + rnd(power * before[left].im, 15)};
        }
        flag[lane] = flag_before[left] || flag_before[lane];
      }
    };
    for (int s = 0; s < levels; ++s) level(s, true);
    for (int s = levels - 2; s >= 0; --s) level(s, false);

    // join with the carried state
    bool restart_seen = false;
    for (int lane = 0; lane < n; ++lane) {
      restart_seen = restart_seen || segment[lane];
      Complex64 v;
      if (!segment[lane] && lane > 0) v = y[lane - 1];
      if (!restart_seen) {
        const int64_t power = beat.bank(lane).power[lane];
        v.re += rnd(power * chain.carried.re, 15);
        v.im += rnd(power * chain.carried.im, 15);
      }
      out.estimate[pol][lane] = v;
    }
    const Bank& first = beat.bank(0);
    Complex64 next = y[n - 1];
    if (!any_restart) {
      next.re += rnd(first.power[n] * chain.scan_last_previous.re, 15);
      next.im += rnd(first.power[n] * chain.scan_last_previous.im, 15);
    }
    if (!any_restart && !chain.restart_previous) {
      next.re += rnd(first.power[2 * n] * chain.carried_previous.re, 15);
      next.im += rnd(first.power[2 * n] * chain.carried_previous.im, 15);
    }
    chain.carried_previous = chain.carried;
    chain.carried = next;
    chain.scan_last_previous = y[n - 1];
    chain.restart_previous = any_restart;
  }

  // joint sum, normalization and floor hold
  for (int lane = 0; lane < n; ++lane) {
    const Complex64 vx = out.estimate[0][lane];
    const Complex64 turned = multiply(out.estimate[1][lane], e_hat);
    out.joint_estimate[lane] = {vx.re + rnd(turned.re, 10), vx.im + rnd(turned.im, 10)};
  }
  for (int lane = 0; lane < n; ++lane) {
    const bool joint = out.joint_lane[lane];
    const bool first_held = lane == 0 && beat.restart;
    for (int pol = 0; pol < 2; ++pol) {
      Chain& chain = chain_[pol];
      Complex64 unit;
      if (pol == 1 && joint) {
        unit = round_each(multiply_conj(out.phasor[0][lane], e_hat), 10);
      } else {
        const Complex64 v = pol == 0 && joint ? out.joint_estimate[lane] : out.estimate[pol][lane];
        if (holds(v, in.magnitude_floor)) {
          unit = first_held ? Complex64{1024, 0} : chain.held;
          out.floor_hold = true;
        } else {
          unit = normalize(v);
        }
      }
      chain.held = unit;
      out.phasor[pol][lane] = unit;
      const Complex64 product = round_each(multiply_conj(beat.r[pol][lane], unit), 10);
      const Complex64 z{sat(product.re, 12), sat(product.im, 12)};
      out.z[pol][lane] = z;
      out.decision[pol][lane] = slice(z.re, z.im, in.qam16, nullptr);
    }
  }

  // relative phase average from lane 0, the measurement turned into the
  // quadrant of the average as it stood kRelativeFoldAge cycles before
  const Complex64 vx = out.estimate[0][0];
  const Complex64 vy = out.estimate[1][0];
  if (beat.restart) {
    relative_ = {};
  } else if (!holds(vx, in.magnitude_floor) && !holds(vy, in.magnitude_floor)) {
    const Complex64 c = round_each(multiply_conj(normalize(vx), normalize(vy)), 10);
    Complex64 reference;
    bool cleared = false;
    for (int age = 1; age <= kRelativeFoldAge; ++age) {
      if (beat.cycle < static_cast<uint64_t>(age)) break;
      const Relative& before = relative_history_[(beat.cycle - age) % kRelativeSlots];
      if (age < kRelativeFoldAge) cleared = cleared || before.restart;
      else reference = {before.average.re >> kRelativeShift, before.average.im >> kRelativeShift};
    }
    const int fold = cleared ? 0 : fold_quadrant(c, reference);
    const Complex64 turned = turn_back(c, fold);
    const int shift = static_cast<int>(in.relative_leak_shift & 15);
    Complex64& average = relative_.average;
    average.re = average.re - (average.re >> shift) + ((turned.re << kRelativeFraction) >> shift);
    average.im = average.im - (average.im >> shift) + ((turned.im << kRelativeFraction) >> shift);
  }
  relative_.restart = beat.restart;
  relative_history_[beat.cycle % kRelativeSlots] = relative_;
  return out;
}

}  // namespace mkb
