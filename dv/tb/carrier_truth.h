#pragma once

#include <cmath>
#include <cstdint>
#include <deque>

#include "../model/frame.h"
#include "adc_driver.h"
#include "cpr_vtap.h"

namespace mkb {

// Ties the carrier recovery's beats to the channel's carrier phase. A tag is
// tied to a transmitted symbol at each superframe start the frame unit marks
// at the carrier recovery's input, and the NCO phase of the beat is taken out
// of the channel phase. One instance at a time, because it holds the channel's
// phase listener and the carrier recovery entry listener.
class CarrierTruth {
 public:
  struct Beat {
    CprEntry entry;
    bool anchored;
    int64_t offset;  // transmitted symbol minus tag
  };

  explicit CarrierTruth(AdcDriver& adc) : adc_(adc) {
    adc_.channel().on_phase([this](int64_t symbol, double phase) {
      if (phases_.empty()) first_ = symbol;
      phases_.push_back(phase);
      if (phases_.size() > kHistory) {
        phases_.pop_front();
        ++first_;
      }
    });
    on_cpr_entry([this](const CprEntry& entry) { enter(entry); });
  }

  ~CarrierTruth() {
    adc_.channel().on_phase(nullptr);
    on_cpr_entry(nullptr);
  }

  CarrierTruth(const CarrierTruth&) = delete;
  CarrierTruth& operator=(const CarrierTruth&) = delete;

  bool anchored() const { return anchored_; }
  uint64_t reanchors() const { return reanchors_; }

  // the entry of this tag, dropping the older ones; false if there is none
  bool take(uint32_t tag, Beat& beat) {
    while (!beats_.empty() && beats_.front().entry.tag != tag) beats_.pop_front();
    if (beats_.empty()) return false;
    beat = beats_.front();
    beats_.pop_front();
    return true;
  }

  // transmitted symbol of a lane and its carrier phase less the NCO phase;
  // false if the symbol is outside the kept phase history
  bool phase(const Beat& beat, int lane, int64_t& symbol, double& truth) const {
    symbol = static_cast<int64_t>(beat.entry.tag) + lane + beat.offset;
    if (symbol < first_ || symbol >= first_ + static_cast<int64_t>(phases_.size())) return false;
    const uint32_t nco = (beat.entry.nco_phase + static_cast<uint32_t>(lane * beat.entry.nco_step)) & 0xfffff;
    truth = phases_[static_cast<size_t>(symbol - first_)] + offset_phase(symbol) - 2.0 * M_PI * nco / kNcoTurn;
    return true;
  }

 private:
  static constexpr size_t kHistory = 1 << 16;
  static constexpr double kNcoTurn = 1 << 20;

  // The channel's phase listener leaves out the carrier offset, which the
  // channel applies at its own time base, so it is added here at the symbol
  // instant. It is exactly 0 without an offset.
  double offset_phase(int64_t symbol) const {
    const ChannelConfig& config = adc_.channel().config();
    if (config.freq_offset == 0.0) return 0.0;
    const double turns = config.freq_offset * static_cast<double>(symbol) / (1.0 + config.tx_clock_ppm * 1e-6);
    return 2.0 * M_PI * (turns - std::floor(turns));
  }

  static int lowest_lane(uint64_t mask) {
    for (int lane = 0; lane < 64; ++lane)
      if ((mask >> lane) & 1) return lane;
    return -1;
  }

  void enter(const CprEntry& entry) {
    if (entry.framed && entry.sf_start != 0) {
      const uint32_t start_tag = entry.tag + static_cast<uint32_t>(lowest_lane(entry.sf_start));
      double time = 0.0;
      if (adc_.tx_time(start_tag, time)) {
        const int64_t offset = std::llround(time / kSuperframe) * kSuperframe - static_cast<int64_t>(start_tag);
        if (anchored_ && offset != offset_) ++reanchors_;
        offset_ = offset;
        anchored_ = true;
      }
    }
    beats_.push_back({entry, anchored_, offset_});
  }

  AdcDriver& adc_;
  std::deque<double> phases_;
  int64_t first_ = 0;
  std::deque<Beat> beats_;
  bool anchored_ = false;
  int64_t offset_ = 0;
  uint64_t reanchors_ = 0;
};

}  // namespace mkb
