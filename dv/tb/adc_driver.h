#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <utility>
#include <vector>

#include "../model/channel.h"
#include "../model/pll.h"
#include "dut.h"

namespace mkb {

using Window = std::pair<uint64_t, uint64_t>;  // cycles [from, to)

// presents one channel beat per clock while enabled. Gaps drop adc_valid_i but
// the ADC keeps sampling, and zero spans present all-zero samples.
class AdcDriver : public Agent {
 public:
  AdcDriver(Dut& dut, const ChannelConfig& config);

  Channel& channel() { return *channel_; }
  Transmitter& transmitter() { return *transmitter_; }
  Pll& pll() { return pll_; }

  void enable(bool on) { enabled_ = on; }
  void add_gap(uint64_t from, uint64_t to) { gaps_.emplace_back(from, to); }
  void add_zero_span(uint64_t from, uint64_t to) { zeros_.emplace_back(from, to); }

  // the next beat taken counts from tag 0 again (after either reset)
  void restart_tags() { beat_times_.clear(); }

  // transmitted-symbol time of the symbol with this tag, to within a few beats
  bool tx_time(uint64_t tag, double& symbol) const;

  uint64_t beats_presented() const { return presented_; }

  // every beat the DUT takes, in order
  using BeatListener = std::function<void(const AdcBeat&)>;
  void on_beat(BeatListener listener) { beat_listener_ = std::move(listener); }

  // tag the next accepted beat will get
  uint64_t next_tag() const { return beat_times_.size() * kLanes; }
  int32_t word() const { return pll_.word_in_force(); }

  // sample period in nominal sample periods from the next beat on, in place
  // of the PLL's; 0 returns the instants to the PLL
  void hold_period(double period) { held_period_ = period; }

  // while set, the source fills every beat in place of the channel, whose
  // time stands still, and the beat belongs to no transmitted symbol
  using BeatSource = std::function<void(AdcBeat&)>;
  void set_source(BeatSource source) { source_ = std::move(source); }

  void sample(uint64_t cycle) override;
  void drive(uint64_t cycle) override;

 private:
  static bool inside(const std::vector<Window>& windows, uint64_t cycle);

  Dut& dut_;
  std::unique_ptr<Transmitter> transmitter_;
  std::unique_ptr<Channel> channel_;
  Pll pll_;
  bool enabled_ = false;
  bool presenting_ = false;
  double presented_time_ = 0.0;
  std::vector<Window> gaps_;
  std::vector<Window> zeros_;
  std::vector<double> beat_times_;
  uint64_t presented_ = 0;
  double held_period_ = 0.0;
  BeatListener beat_listener_;
  BeatSource source_;
  AdcBeat presented_beat_;
};

}  // namespace mkb
