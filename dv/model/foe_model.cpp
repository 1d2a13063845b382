#include "foe_model.h"

namespace mkb {

namespace {

constexpr uint32_t kPhaseMask = (1u << FoeModel::kNcoBits) - 1;
constexpr int kCordicInBits = 28;
constexpr int kCordicAngleBits = 18;

int64_t clamp(int64_t value, int64_t low, int64_t high) { return value < low ? low : (value > high ? high : value); }

int64_t sign_extend(int64_t value, int width) {
  const int64_t sign = int64_t{1} << (width - 1);
  const int64_t mask = (int64_t{1} << width) - 1;
  return ((value & mask) ^ sign) - sign;
}

FoeOutput idle_output(int lanes) {
  FoeOutput out;
  for (auto& lanes_of_pol : out.symbol) lanes_of_pol.assign(lanes, Complex64{});
  return out;
}

}  // namespace

FoeModel::FoeModel(int lanes) : lanes_(lanes), pairs_(lanes > 4 ? lanes / 2 : lanes), log_lanes2_(0) {
  while ((1 << log_lanes2_) < 2 * pairs_) ++log_lanes2_;
  reset();
}

void FoeModel::reset() {
  settings_q_ = FoeSettings{};
  flight_.clear();
  pipe_.assign(kLatency - 1, idle_output(lanes_));
  soft_reset();
}

void FoeModel::soft_reset() {
  entry_ = FoeInput{};
  entry_average_restart_ = false;
  average_restart_waiting_ = false;
  for (auto& beat : flight_) beat.valid = false;
  for (auto& out : pipe_) out = idle_output(lanes_);
  estimate_due_.clear();
  previous_valid_ = false;
  average_re_ = average_im_ = 0;
  step_ = 0;
  phase_ = 0;
}

bool FoeModel::on_ring(const Complex64& symbol, const FoeSettings& settings) const {
  const int64_t power = (symbol.re * symbol.re + symbol.im * symbol.im) >> 4;
  return (power >= settings.ring_inner_low && power <= settings.ring_inner_high) ||
         (power >= settings.ring_outer_low && power <= settings.ring_outer_high);
}

// every symbol in QPSK, a symbol on a ring in 16-QAM
bool FoeModel::selected(const Complex64& symbol, bool qam16, const FoeSettings& settings) const {
  return !qam16 || on_ring(symbol, settings);
}

// (r(k) r*(k-1))^4 in three rounded steps
Complex64 FoeModel::fourth_power(const Complex64& now, const Complex64& before) const {
  const Complex64 d = multiply_conj(now, before);
  const int64_t x = clamp(rnd(d.re, 7), -2047, 2047);
  const int64_t y = clamp(rnd(d.im, 7), -2047, 2047);
  const int64_t u = rnd((x + y) * (x - y), 9);
  const int64_t v = rnd(x * y, 8);
  return {rnd((u + v) * (u - v), 10), rnd(u * v, 9)};
}

void FoeModel::sum_pairs(Flight& beat, const FoeSettings& settings) {
  beat.sum_re = beat.sum_im = 0;
  if (beat.valid) {
    for (int pol = 0; pol < 2; ++pol) {
      const auto& lanes = beat.symbol[pol];
      const int first_lane = pairs_ == lanes_ ? 0 : 1;
      for (int lane = first_lane; lane < first_lane + pairs_; ++lane) {
        const bool first = lane == 0;
        if (first && (beat.restart || !previous_valid_)) continue;
        const Complex64& before = first ? previous_symbol_[pol] : lanes[lane - 1];
        // each symbol is selected in its own beat's modulation
        const bool before_selected = first ? previous_selected_[pol] : selected(before, beat.qam16, settings);
        if (!before_selected || !selected(lanes[lane], beat.qam16, settings)) continue;
        const Complex64 term = fourth_power(lanes[lane], before);
        beat.sum_re += term.re;
        beat.sum_im += term.im;
        ++used_pairs_;
      }
      previous_symbol_[pol] = lanes[lanes_ - 1];
      previous_selected_[pol] = selected(lanes[lanes_ - 1], beat.qam16, settings);
    }
  }
  previous_valid_ = beat.valid;
}

void FoeModel::update_average(const Flight& beat, int shift) {
  if (!beat.valid) return;
  if (beat.restart || shift == 0) {
    average_re_ = beat.scaled_re;
    average_im_ = beat.scaled_im;
  } else {
    average_re_ += beat.scaled_re - rnd(average_re_, shift);
    average_im_ += beat.scaled_im - rnd(average_im_, shift);
  }

  const int64_t x = average_re_ >> 4;
  const int64_t y = average_im_ >> 4;
  if (x == 0 && y == 0) return;
  const int64_t angle = sign_extend(cordic_angle(x, y, kCordicInBits, kCordicAngleBits), kCordicAngleBits);
  estimate_due_[cycle_ + kCordicClocks] = angle;
  ++estimates_;
}

FoeOutput FoeModel::derotate(const FoeInput& beat) const {
  FoeOutput out = idle_output(lanes_);
  out.valid = beat.valid;
  out.restart = beat.restart;
  out.stop = beat.stop;
  out.tag = beat.tag;
  out.nco_phase = phase_;
  out.nco_step = step_;
  if (!beat.valid) return out;
  for (int lane = 0; lane < lanes_; ++lane) {
    const uint32_t phase = static_cast<uint32_t>(phase_ + lane * step_) & kPhaseMask;
    const Complex64 p = phasor(phase >> (kNcoBits - kPhasorBits), kPhasorBits);
    for (int pol = 0; pol < 2; ++pol) {
      const Complex64 turned = multiply_conj(beat.symbol[pol][lane], p);
      out.symbol[pol][lane] = {clamp((turned.re + 512) >> 10, -2048, 2047), clamp((turned.im + 512) >> 10, -2048, 2047)};
    }
  }
  return out;
}

void FoeModel::clock(const FoeInput& input) {
  const FoeSettings& settings = settings_q_;

  // entry clock of the registered beat
  pipe_.push_back(derotate(entry_));
  Flight entering;
  entering.entry = cycle_;
  entering.valid = entry_.valid;
  entering.restart = entry_.restart || entry_average_restart_;
  entering.qam16 = entry_.qam16;
  if (entry_.valid) entering.symbol = entry_.symbol;
  flight_.push_back(std::move(entering));
  const uint32_t next_phase =
      entry_.valid ? static_cast<uint32_t>(phase_ + lanes_ * step_) & kPhaseMask : phase_;

  // estimator stages, each reading the settings register in its own clock
  for (Flight& beat : flight_) {
    const int64_t age = cycle_ - beat.entry;
    if (age == stage_sum()) {
      sum_pairs(beat, settings);
    } else if (age == stage_round()) {
      beat.round_shift = settings.leak_shift;
    } else if (age == stage_shift()) {
      const int gain = 12 - log_lanes2_;
      const int64_t half = beat.round_shift > 0 ? int64_t{1} << (beat.round_shift - 1) : 0;
      beat.scaled_re = (beat.sum_re * (int64_t{1} << gain) + half) >> settings.leak_shift;
      beat.scaled_im = (beat.sum_im * (int64_t{1} << gain) + half) >> settings.leak_shift;
    } else if (age == stage_average()) {
      update_average(beat, settings.leak_shift);
    }
  }
  while (!flight_.empty() && cycle_ - flight_.front().entry >= stage_average()) flight_.pop_front();

  // step register
  int64_t next_step = step_;
  const auto due = estimate_due_.find(cycle_);
  if (input.srst)
    next_step = 0;
  else if (settings.step_override)
    next_step = sign_extend(settings.step_value, kNcoBits);
  else if (due != estimate_due_.end() && !input.freeze)
    next_step = due->second;
  if (due != estimate_due_.end()) estimate_due_.erase(due);

  phase_ = next_phase;
  step_ = next_step;
  pipe_.pop_front();

  // average restart, taken by the first valid beat from its clock on
  const bool restart_request = input.average_restart || average_restart_waiting_;
  entry_average_restart_ = input.valid && restart_request;
  average_restart_waiting_ = !input.valid && restart_request;
  entry_ = input;
  settings_q_ = input.settings;
  if (input.srst) soft_reset();
  ++cycle_;
}

}  // namespace mkb
