#pragma once

#include <cstdint>
#include <functional>

#include "adc_driver.h"
#include "axi_sink.h"

namespace mkb {

// hard-decision check of the LLR signs against the transmitted payload. The
// superframe is found from the tag of its start and the time at which the ADC
// took that beat, so only the payload bits need to match. A superframe packed
// in another modulation than the one it was sent in has no bits to compare.
class Scoreboard {
 public:
  explicit Scoreboard(AdcDriver& adc) : adc_(adc) {}

  void add(const OutputBeat& beat);

  // errors of every payload symbol, by transmitted symbol number
  using SymbolListener = std::function<void(int64_t symbol, int errors)>;
  void on_symbol(SymbolListener listener) { symbol_listener_ = std::move(listener); }

  // errors of one polarization of every payload symbol
  using PolarizationListener = std::function<void(int64_t symbol, int pol, int errors)>;
  void on_polarization_symbol(PolarizationListener listener) { polarization_listener_ = std::move(listener); }

  // counts start again, for a phase of the test after an event
  void restart_counts() {
    bits_ = 0;
    errors_ = 0;
  }

  uint64_t bits() const { return bits_; }
  uint64_t bit_errors() const { return errors_; }
  double ber() const { return bits_ ? static_cast<double>(errors_) / static_cast<double>(bits_) : 0.0; }
  uint64_t zero_llrs() const { return zero_llrs_; }
  uint64_t foreign_beats() const { return foreign_; }
  uint64_t skipped_beats() const { return skipped_; }
  int64_t first_superframe() const { return first_superframe_; }
  int64_t last_superframe() const { return last_superframe_; }

 private:
  AdcDriver& adc_;
  SymbolListener symbol_listener_;
  PolarizationListener polarization_listener_;

  uint64_t bits_ = 0;
  uint64_t errors_ = 0;
  uint64_t zero_llrs_ = 0;
  uint64_t skipped_ = 0;
  uint64_t foreign_ = 0;
  int64_t first_superframe_ = -1;
  int64_t last_superframe_ = -1;
  int64_t cached_frame_tag_ = -1;
  int64_t cached_superframe_ = -1;
};

}  // namespace mkb
