#include "ingress_model.h"

#include <algorithm>
#include <limits>

#include "arith.h"

namespace mkb {

namespace {

constexpr int64_t kMaxDelay = 16;
constexpr int64_t kSixthOf16384 = 2731;
constexpr int64_t kOutputLow = -512;
constexpr int64_t kOutputHigh = 511;
constexpr int64_t kQMax = 32767;
constexpr int64_t kCReset = 0;
constexpr int64_t kGReset = int64_t{1} << 30;
constexpr int64_t kAReset = int64_t{1} << 27;
constexpr int64_t kCLow = -(int64_t{1} << 31);
constexpr int64_t kCHigh = (int64_t{1} << 31) - 1;
constexpr int64_t kGLow = 0;
constexpr int64_t kGHigh = (int64_t{1} << 32) - 1;
constexpr int64_t kALow = int64_t{1} << 17;
constexpr int64_t kAHigh = (int64_t{1} << 32) - 1;
constexpr int kCountMax = 15;

int64_t clamp(int64_t value, int64_t low, int64_t high) { return value < low ? low : (value > high ? high : value); }

}  // namespace

IngressModel::IngressModel(int lanes) : lanes_(lanes), samples_(2 * lanes), log_samples_(0) {
  while ((1 << log_samples_) < samples_) ++log_samples_;
  for (int pol = 0; pol < 2; ++pol) {
    idle_.re[pol].assign(samples_, 0);
    idle_.im[pol].assign(samples_, 0);
  }
  reset(IngressSettings{});
}

void IngressModel::reset(const IngressSettings& settings) {
  settings_q_ = settings;
  presented_.assign(kSettingClocks, settings);
  agc_updates_before_.fill(0);
  iq_updates_before_.fill(0);
  deskew_defined_ = true;
  cycle_ = 0;
  soft_reset();
}

void IngressModel::soft_reset() {
  flights_.clear();
  outputs_.clear();
  accepted_before_ = false;
  tag_ = 0;
  for (auto& rail : history_) rail.assign(kHistory, 0);
  restart_loops();
  status_ = IngressStatus{};
  restart_windows();
}

void IngressModel::restart_loops() {
  mean_.fill(0);
  c_acc_.fill(kCReset);
  g_acc_.fill(kGReset);
  a_acc_.fill(kAReset);
  agc_updates_ = 0;
  iq_updates_ = 0;
}

void IngressModel::restart_windows() {
  window_sum_ = 0;
  window_beats_ = 0;
  low_count_ = 0;
  good_count_ = 0;
  status_.los = true;
}

// one cycle of the window decision; a cycle without an accepted beat is a gap
void IngressModel::decide_los(const Flight* beat, const IngressSettings& settings) {
  if (!beat) {
    restart_windows();
    return;
  }
  const int64_t power = beat->power_x + beat->power_y;
  const int shift = settings.los_window_shift;
  if (window_beats_ + 1 < (int64_t{1} << shift)) {
    window_sum_ += power;
    ++window_beats_;
    return;
  }
  const bool low = window_sum_ + power < settings.los_threshold * (int64_t{1} << (shift + 1));
  window_sum_ = 0;
  window_beats_ = 0;
  if (low) {
    ++low_windows_;
    if (low_count_ + 1 >= settings.los_set_windows) status_.los = true;
    good_count_ = 0;
    low_count_ = std::min(low_count_ + 1, kCountMax);
  } else {
    ++good_windows_;
    if (good_count_ + 1 >= settings.los_clear_windows) status_.los = false;
    low_count_ = 0;
    good_count_ = std::min(good_count_ + 1, kCountMax);
  }
}

const IngressOutput& IngressModel::output() const {
  const auto found = outputs_.find(cycle_);
  return found == outputs_.end() ? idle_ : found->second;
}

std::vector<int64_t> IngressModel::deskew(int rail, const std::vector<int>& samples, bool restart,
                                          const IngressSettings& settings) {
  std::vector<int64_t> stream = restart ? std::vector<int64_t>(kHistory, 0) : history_[rail];
  stream.insert(stream.end(), samples.begin(), samples.end());
  history_[rail].assign(stream.end() - kHistory, stream.end());

  const int64_t delay = std::min<int64_t>(settings.int_delay[rail], kMaxDelay);
  const int64_t m = settings.frac[rail];
  const int64_t m6 = rnd(kSixthOf16384 * m, 5);
  std::vector<int64_t> y(samples_);
  for (int j = 0; j < samples_; ++j) {
    const int64_t at = kHistory + j - delay;
    const int64_t x0 = stream[at];
    const int64_t x1 = stream[at - 1];
    const int64_t x2 = stream[at - 2];
    const int64_t x3 = stream[at - 3];

    const int64_t v3 = -x0 + 3 * x1 - 3 * x2 + x3;
    const int64_t v2 = 3 * x0 - 6 * x1 + 3 * x2;
    const int64_t v1 = -2 * x0 - 3 * x1 + 6 * x2 - x3;

    const int64_t t3 = 16 * v3;
    const int64_t t2 = 16 * v2 + rnd(m * t3, 8);
    const int64_t t1 = 16 * v1 + rnd(m * t2, 8);
    y[j] = 16 * x1 + rnd(m6 * t1, 17);
  }
  return y;
}

void IngressModel::subtract_mean(Flight& beat) {
  for (int rail = 0; rail < 4; ++rail) {
    beat.d[rail].resize(samples_);
    const int64_t mean = rnd(mean_[rail], 16);
    for (int j = 0; j < samples_; ++j) beat.d[rail][j] = beat.y[rail][j] - mean;
  }
}

// c from the clock before, g and a from this one
void IngressModel::scale(Flight& beat, int64_t visible) {
  IngressOutput out;
  out.valid = true;
  out.restart = beat.restart;
  out.tag = beat.tag;
  for (int pol = 0; pol < 2; ++pol) {
    const int64_t c = c_seen_before_[pol] >> 16;
    const int64_t g = g_acc_[pol] >> 16;
    const int64_t a = a_acc_[pol] >> 17;
    const int64_t q = std::min(rnd(a * g, 14), kQMax);
    const auto& in_i = beat.d[2 * pol];
    const auto& in_q = beat.d[2 * pol + 1];
    out.re[pol].resize(samples_);
    out.im[pol].resize(samples_);
    int64_t csum = 0;
    int64_t bsum = 0;
    int64_t psum = 0;
    for (int j = 0; j < samples_; ++j) {
      const int64_t q_prime = in_q[j] - rnd(c * in_i[j], 14);
      const int64_t i_out = clamp(rnd(a * in_i[j], 14), kOutputLow, kOutputHigh);
      const int64_t q_out = clamp(rnd(q * q_prime, 14), kOutputLow, kOutputHigh);
      out.re[pol][j] = static_cast<int>(i_out);
      out.im[pol][j] = static_cast<int>(q_out);
      csum += i_out >= 0 ? q_out : -q_out;
      bsum += std::abs(i_out) - std::abs(q_out);
      psum += i_out * i_out + q_out * q_out;
    }
    beat.a[pol] = a;
    beat.csum[pol] = csum;
    beat.bsum[pol] = bsum;
    beat.psum[pol] = psum;
  }
  outputs_[visible] = std::move(out);
}

void IngressModel::update_mean(const Flight& beat, bool freeze, const IngressSettings& settings) {
  if (freeze || beat.weak) return;
  const int k = settings.dc_leak_shift;
  for (int rail = 0; rail < 4; ++rail) {
    int64_t sum = 0;
    for (int64_t y : beat.y[rail]) sum += y;
    const int64_t u = sum * (int64_t{1} << (16 - log_samples_));
    mean_[rail] = mean_[rail] - (mean_[rail] >> k) + (u >> k);
  }
}

int IngressModel::iq_acquire_shift(int updates) {
  if (updates >= kIqAcquireUpdates) return std::numeric_limits<int>::max();
  int shift = kIqAcquireShift;
  while (updates >= kIqFirstStage << (shift - kIqAcquireShift)) ++shift;
  return shift;
}

void IngressModel::update_loops(const Flight& beat, const IngressInput& input, const IngressSettings& settings,
                                int iq_shift_cap, bool agc_acquiring) {
  if (beat.weak) return;
  const int iq_shift = std::min(settings.iq_step_shift, iq_shift_cap);
  const int agc_shift =
      agc_acquiring ? std::min(settings.agc_step_shift, kAgcAcquireShift) : settings.agc_step_shift;
  const int64_t scale_up = int64_t{1} << (21 - log_samples_);
  for (int pol = 0; pol < 2; ++pol) {
    if (!input.iq_freeze) {
      const int s = iq_shift;
      c_acc_[pol] = clamp(c_acc_[pol] + ((beat.csum[pol] * scale_up) >> s), kCLow, kCHigh);
      g_acc_[pol] = clamp(g_acc_[pol] + ((beat.bsum[pol] * scale_up) >> s), kGLow, kGHigh);
    }
    if (!input.agc_freeze) {
      const int64_t target = settings.agc_target;
      const int64_t power = beat.psum[pol] >> log_samples_;
      const int64_t error = power > 2 * target ? -target : target - power;
      a_acc_[pol] = clamp(a_acc_[pol] + ((2 * beat.a[pol] * error) >> agc_shift), kALow, kAHigh);
    }
  }
  if (input.agc_freeze)
    agc_updates_ = 0;
  else if (agc_updates_ < kAgcAcquireUpdates)
    ++agc_updates_;
  if (input.iq_freeze)
    iq_updates_ = 0;
  else if (iq_updates_ < kIqAcquireUpdates)
    ++iq_updates_;
}

void IngressModel::clock(const IngressInput& input) {
  const int64_t now = cycle_;

  // reads of this clock
  const auto subtracted = flights_.find(now - kStageSubtract);
  if (subtracted != flights_.end()) subtract_mean(subtracted->second);
  const auto scaled = flights_.find(now - kStageScale);
  if (scaled != flights_.end()) scale(scaled->second, scaled->first + kLatency);
  const std::array<int64_t, 2> c_now = c_acc_;

  // loop settings presented kSettingClocks clocks ago, the AGC step cap from its update count two clocks ago
  // and the I/Q step cap from its count three clocks ago
  const IngressSettings loop_settings = presented_.front();
  const bool agc_acquiring = agc_updates_before_[0] < kAgcAcquireUpdates;
  const int iq_shift_cap = iq_acquire_shift(iq_updates_before_[0]);
  const int agc_updates_now = agc_updates_;
  const int iq_updates_now = iq_updates_;

  if (input.srst) {
    soft_reset();
  } else {
    // weak flag and powers
    const auto measured = flights_.find(now - stage_weak());
    if (measured != flights_.end()) {
      Flight& beat = measured->second;
      beat.weak = beat.power_x + beat.power_y < 2 * loop_settings.los_threshold;
      weak_beats_ += beat.weak;
      status_.power_x = beat.power_x;
      status_.power_y = beat.power_y;
    }

    // loss of signal
    const auto decided = flights_.find(now - stage_los());
    decide_los(decided == flights_.end() ? nullptr : &decided->second, loop_settings);

    // mean and loop updates
    const auto averaged = flights_.find(now - stage_dc_update());
    if (averaged != flights_.end()) update_mean(averaged->second, input.dc_freeze, loop_settings);
    const auto looped = flights_.find(now - stage_loop_update());
    if (looped != flights_.end()) {
      update_loops(looped->second, input, loop_settings, iq_shift_cap, agc_acquiring);
      flights_.erase(looped);
    }
    if (input.restart) restart_loops();

    // deskew settings that change under a beat in the deskew stages
    if (!settings_q_.same_deskew(input.settings)) {
      if (input.valid) deskew_defined_ = false;
      for (const auto& entry : flights_)
        if (entry.first >= now - kStageDeskewEnd) deskew_defined_ = false;
    }

    // acceptance; the deskew stages read the settings register from the next clock on
    if (input.valid) {
      Flight beat;
      beat.restart = !accepted_before_;
      beat.tag = tag_;
      for (int rail = 0; rail < 4; ++rail) beat.y[rail] = deskew(rail, input.rail[rail], beat.restart, input.settings);
      int64_t power_x = 0;
      int64_t power_y = 0;
      for (int j = 0; j < samples_; ++j) {
        power_x += input.rail[0][j] * input.rail[0][j] + input.rail[1][j] * input.rail[1][j];
        power_y += input.rail[2][j] * input.rail[2][j] + input.rail[3][j] * input.rail[3][j];
      }
      beat.power_x = power_x >> log_samples_;
      beat.power_y = power_y >> log_samples_;
      flights_[now] = std::move(beat);
      tag_ += static_cast<uint32_t>(lanes_);
      ++beats_;
    } else if (accepted_before_) {
      IngressOutput stop = idle_;
      stop.stop = true;
      outputs_[now + kLatency] = stop;
    }
    accepted_before_ = input.valid;
  }

  settings_q_ = input.settings;
  presented_.pop_front();
  presented_.push_back(input.settings);
  c_seen_before_ = c_now;
  agc_updates_before_ = {agc_updates_before_[1], agc_updates_now};
  iq_updates_before_ = {iq_updates_before_[1], iq_updates_before_[2], iq_updates_now};
  outputs_.erase(outputs_.begin(), outputs_.upper_bound(now));
  ++cycle_;
}

}  // namespace mkb
