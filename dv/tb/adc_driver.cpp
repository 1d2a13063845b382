#include "adc_driver.h"

#include "ports.h"

namespace mkb {

AdcDriver::AdcDriver(Dut& dut, const ChannelConfig& config)
    : dut_(dut),
      transmitter_(std::make_unique<Transmitter>(config.modulation, config.seed, config.middle_run_limit)),
      channel_(std::make_unique<Channel>(config, *transmitter_)) {
  dut_.attach(this);
}

bool AdcDriver::inside(const std::vector<Window>& windows, uint64_t cycle) {
  for (const auto& window : windows)
    if (cycle >= window.first && cycle < window.second) return true;
  return false;
}

bool AdcDriver::tx_time(uint64_t tag, double& symbol) const {
  const uint64_t beat = tag / kLanes;
  if (beat >= beat_times_.size()) return false;
  symbol = beat_times_[beat] + static_cast<double>(tag % kLanes);
  return true;
}

void AdcDriver::sample(uint64_t) {
  auto& top = dut_.top();
  pll_.sample(top.pll_freq_word_o);
  if (presenting_ && top.rst_ni) {
    beat_times_.push_back(presented_time_);
    ++presented_;
    if (beat_listener_) beat_listener_(presented_beat_);
  }
}

void AdcDriver::drive(uint64_t cycle) {
  auto& top = dut_.top();
  const uint64_t edge = cycle + 1;
  presenting_ = enabled_ && !inside(gaps_, edge);

  if (!enabled_) {
    top.adc_valid_i = 0;
    return;
  }

  // the ADC runs through gaps, only the beat is withheld
  AdcBeat beat;
  if (source_) {
    beat.first_symbol = -1e9;
    for (auto& rail : beat.rail) rail.assign(kSamples, 0);
    source_(beat);
  } else {
    beat = channel_->next_beat(held_period_ > 0.0 ? held_period_ : pll_.sample_period(), inside(zeros_, edge));
  }
  presented_time_ = beat.first_symbol;
  if (beat_listener_) presented_beat_ = beat;
  top.adc_valid_i = presenting_;
  for (int i = 0; i < kSamples; ++i) {
    set_field(top.adc_xi_i, 8 * i, 8, static_cast<uint8_t>(beat.rail[rail_xi][i]));
    set_field(top.adc_xq_i, 8 * i, 8, static_cast<uint8_t>(beat.rail[rail_xq][i]));
    set_field(top.adc_yi_i, 8 * i, 8, static_cast<uint8_t>(beat.rail[rail_yi][i]));
    set_field(top.adc_yq_i, 8 * i, 8, static_cast<uint8_t>(beat.rail[rail_yq][i]));
  }
}

}  // namespace mkb
