#include "ted_model.h"

#include <algorithm>

namespace mkb {

namespace {

int64_t clamp(int64_t value, int64_t low, int64_t high) { return value < low ? low : (value > high ? high : value); }

bool fits(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  return value >= -high - 1 && value <= high;
}

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

}  // namespace

TedModel::TedModel(int lanes) : lanes_(lanes), samples_(2 * lanes), log_samples_(0) {
  while ((1 << log_samples_) < samples_) ++log_samples_;
  reset();
}

void TedModel::reset() {
  cycle_ = 0;
  soft_reset();
}

void TedModel::soft_reset() {
  for (auto& pol : last_re_) pol.fill(0);
  for (auto& pol : last_im_) pol.fill(0);
  flights_.clear();
  actions_.clear();
  clear_loop();
}

void TedModel::clear_loop() {
  integrator_ = 0;
  word_ = 0;
  filtered_error_ = 0;
  filtered_contrast_ = 0;
  slip_ = 0;
  passed_ = 0;
  sign_known_ = false;
  hang_count_ = 0;
  pulse_beats_ = 0;
  pulse_down_ = false;
  hold_ = false;
  locked_ = false;
  fresh_ = true;
  window_open_ = false;
  opening_window_ = false;
  window_beats_ = 0;
  window_start_ = 0;
}

// Gardner error and eye contrast of one beat, over both polarizations
void TedModel::detect(const TedInput& input, Flight& beat) {
  beat.restart = input.restart;
  for (int pol = 0; pol < 2; ++pol) {
    std::vector<int64_t> re(samples_ + 2);
    std::vector<int64_t> im(samples_ + 2);
    if (!input.restart) {
      re[0] = last_re_[pol][0];
      re[1] = last_re_[pol][1];
      im[0] = last_im_[pol][0];
      im[1] = last_im_[pol][1];
    }
    for (int s = 0; s < samples_; ++s) {
      re[s + 2] = input.re[pol][s];
      im[s + 2] = input.im[pol][s];
    }

    // sample k of the beat is at k + 2
    for (int j = 0; j < lanes_; ++j) {
      const int strobe = 2 * j + 2;
      beat.error += re[strobe - 1] * (re[strobe] - re[strobe - 2]) + im[strobe - 1] * (im[strobe] - im[strobe - 2]);
      beat.contrast += (re[strobe] + re[strobe + 1]) * (re[strobe] - re[strobe + 1]) +
                       (im[strobe] + im[strobe + 1]) * (im[strobe] - im[strobe + 1]);
    }

    last_re_[pol] = {input.re[pol][samples_ - 2], input.re[pol][samples_ - 1]};
    last_im_[pol] = {input.im[pol][samples_ - 2], input.im[pol][samples_ - 1]};
  }
  if (!fits(beat.error, 22 + log_samples_) || !fits(beat.contrast, 23 + log_samples_)) overflowed_ = true;
}

// integrator and filters of one beat at its update edge
void TedModel::update(Flight& beat) {
  const int f = 11 - log_samples_;
  const int64_t integrator_before = beat.restart ? 0 : integrator_;
  const int64_t error_before = beat.restart ? 0 : filtered_error_;
  const int64_t contrast_before = beat.restart ? 0 : filtered_contrast_;
  const int step = beat.restart ? 0 : slip_;

  integrator_ = clamp(integrator_before + beat.inc + step * TedAcquisition::kSlipStep, -(int64_t{1} << 31),
                      (int64_t{1} << 31) - 1);
  filtered_error_ = error_before - (error_before >> f) + (beat.error >> log_samples_);
  filtered_contrast_ = contrast_before - (contrast_before >> f) + (beat.contrast >> log_samples_);
  if (!fits(filtered_error_, kFilterBits) || !fits(filtered_contrast_, kFilterBits)) overflowed_ = true;
  slip_steps_ += step != 0;
  slip_ = 0;
  beat.error_before = error_before;
}

int64_t TedModel::contrast_floor(const TedSettings& settings) const {
  return -((settings.lock_error_limit << (11 - log_samples_)) >> 2);
}

// |F| < -C with C at or below the contrast floor
bool TedModel::near_edge(const TedSettings& settings) const {
  return filtered_contrast_ <= contrast_floor(settings) && filtered_contrast_ + filtered_error_ < 0 &&
         filtered_contrast_ - filtered_error_ < 0;
}

// error and contrast limits on the filters as they stand in the clock after
// the update, which are cleared when the update did not happen
void TedModel::check(Flight& beat, const TedSettings& settings, bool held) const {
  const int64_t limit = settings.lock_error_limit << (11 - log_samples_);
  beat.out_of_limits = held || magnitude(filtered_error_) >= limit || filtered_contrast_ <= contrast_floor(settings);
  beat.integrator = integrator_;
}

// Windows are counted two clocks after the update and only while enable_i
// is high there, so the beats that passed the update stage in the last two
// clocks with enable_i low count in the window opened by the enable.
TedModel::LockAction TedModel::close_window(const Flight& beat, const TedSettings& settings) {
  if (beat.restart || fresh_ || !window_open_) {
    opening_window_ = beat.restart || fresh_;
    if (opening_window_) window_start_ = 0;
    window_beats_ = 0;
    window_open_ = true;
    fresh_ = false;
  }
  ++window_beats_;
  const int64_t window = std::max<int64_t>(settings.lock_window, 1);
  const bool out =
      beat.out_of_limits || magnitude(beat.integrator - window_start_) >= (settings.lock_drift_limit << 12);

  LockAction action = beat.restart ? LockAction::kClear : LockAction::kNone;
  if (out || window_beats_ >= window) {
    window_open_ = false;
    window_start_ = beat.integrator;
    if (out) {
      action = LockAction::kClear;
      ++windows_failed_;
    } else if (opening_window_) {
      action = LockAction::kClear;
    } else {
      action = LockAction::kSet;
      ++windows_set_;
    }
  }
  return action;
}

// The slip step is judged in the clock after the beat's update, on F and C
// as they stand then, so in a gapless stream it reaches the second beat after
// the one that set it. It waits for the next update, across a gap as well.
int TedModel::slip_of(const Flight& beat, bool pulse_start) const {
  if (beat.restart || !acquiring() || !sign_known_ || hold_ || pulse_start || filtered_contrast_ >= 0) return 0;
  if (beat.error_before >= 0 && filtered_error_ < 0) return 1;
  if (beat.error_before < 0 && filtered_error_ >= 0) return -1;
  return 0;
}

void TedModel::clock(const TedInput& input) {
  const int64_t now = cycle_;
  ++cycle_;
  if (input.srst) {
    soft_reset();
    return;
  }

  // lock window
  const auto counted = flights_.find(now - stage_window());
  if (counted != flights_.end()) {
    if (input.enable) {
      const LockAction action = close_window(counted->second, input.settings);
      if (action != LockAction::kNone) actions_[now + stage_lock() - stage_window()] = action;
    }
    flights_.erase(counted);
  }

  // word, slip step, hang-up state and limits from the integrator and
  // filters of the clock
  const auto worded = flights_.find(now - stage_word());
  int slip = 0;
  if (worded != flights_.end()) {
    const Flight& beat = worded->second;
    const bool hang_beat = acquiring() && !hold_ && near_edge(input.settings);
    const bool pulse_start = !beat.restart && hang_beat && hang_count_ == TedAcquisition::kHangBeats - 1;
    const bool released = pulse_beats_ == 0 && filtered_contrast_ > 0;
    const bool held = !beat.restart && (pulse_start || (hold_ && !released));
    int64_t pulse = 0;
    if (!beat.restart && pulse_beats_ != 0)
      pulse = pulse_down_ ? -(int64_t{1} << TedAcquisition::kPulseShift) : int64_t{1} << TedAcquisition::kPulseShift;

    if (input.enable)
      word_ = clamp(beat.prop + (integrator_ >> 8) + pulse, -(int64_t{1} << (kWordBits - 1)),
                    (int64_t{1} << (kWordBits - 1)) - 1);
    slip = slip_of(beat, pulse_start);
    check(worded->second, input.settings, held);

    hold_ = held;
    hang_count_ = (beat.restart || !hang_beat || pulse_start) ? 0 : hang_count_ + 1;
    if (beat.restart) {
      pulse_beats_ = 0;
    } else if (pulse_start) {
      pulse_beats_ = int64_t{1} << (TedAcquisition::kPulseSpan - log_samples_);
      pulse_down_ = filtered_error_ < 0;
      if (input.enable) ++pulses_;
    } else if (pulse_beats_ != 0) {
      --pulse_beats_;
    }
    sign_known_ = true;
  }

  // integrator and filters
  const auto updated = flights_.find(now - stage_update());
  if (updated != flights_.end() && input.enable) update(updated->second);
  if (slip != 0) slip_ = slip;

  // loop filter gains, with the lock flag and count of this clock
  const auto filtered = flights_.find(now - stage_filter());
  if (filtered != flights_.end()) {
    Flight& beat = filtered->second;
    const bool wide = beat.restart ? !locked_ : acquiring();
    const int prop_shift = 8 + (wide ? TedAcquisition::kPropBoost : 0);
    const int inc_shift = 16 + (wide ? TedAcquisition::kIncBoost : 0);
    beat.prop = (beat.error * (int64_t{1} << prop_shift)) >> input.settings.kp_shift;
    beat.inc = (beat.error * (int64_t{1} << inc_shift)) >> input.settings.ki_shift;
    if (input.enable) {
      acquiring_beats_ += wide;
      passed_ = beat.restart ? 1 : std::min(passed_ + 1, TedAcquisition::kBeats);
    }
  }

  // lock stage
  const auto acted = actions_.find(now);
  if (acted != actions_.end()) {
    if (input.enable) locked_ = acted->second == LockAction::kSet;
    actions_.erase(acted);
  }

  if (!input.enable) {
    clear_loop();
    actions_.clear();
  }

  if (input.valid) {
    Flight beat;
    detect(input, beat);
    flights_[now] = beat;
    ++beats_;
  }
}

}  // namespace mkb
