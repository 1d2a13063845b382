#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "frame.h"
#include "rng.h"
#include "transmitter.h"

namespace mkb {

enum Rail { rail_xi, rail_xq, rail_yi, rail_yq, kRails };

enum class Rotation { identity, swap, random, fixed };

struct Slip {
  int64_t symbol;     // transmitted symbol from which the jump applies
  int quarter_turns;  // +1 or -1
  int pol = -1;       // transmitted polarization, -1 for both
};

// phase of one transmitted polarization moving linearly by angle over length
// symbols from symbol on, and staying there
struct PhaseRamp {
  int pol;
  int64_t symbol;
  int64_t length;
  double angle;  // rad
};

// Jones matrix [[cos t, -e^-jp sin t], [e^jp sin t, cos t]] in force from a
// transmitted symbol on
struct PolarizationJump {
  double symbol;
  double angle;  // t, rad
  double phase;  // p, rad
};

struct SnrStep {
  double symbol;
  double snr_db;
};

// transmitted-symbol times [from, to)
struct SymbolSpan {
  double from;
  double to;
};

// a transmitted polarization sent as zero over transmitted-symbol times
// [from, to), as with its modulator switched off
struct PolarizationOff {
  int pol;
  double from;
  double to;
};

// unit-energy root-raised-cosine pulse, t in symbol periods
double root_raised_cosine(double t, double beta);

struct ChannelConfig {
  Modulation modulation = Modulation::qam16;
  uint64_t seed = 1;
  int lanes = 4;

  // transmitter
  double rolloff = 0.15;
  int pulse_span = 16;        // root-raised-cosine half length in symbols
  double tx_clock_ppm = 0.0;  // transmitter symbol rate above nominal
  double start_symbol = 1000.0;
  bool raised_cosine = false;  // Nyquist pulse at the symbol instants instead of the root

  // optical channel and front end
  double snr_db = 200.0;           // symbol SNR Es/N0
  double phase_noise_var = 0.0;    // Wiener increment variance per symbol, rad^2
  double freq_offset = 0.0;        // carrier offset as a fraction of the symbol rate
  double initial_phase = 0.0;
  Rotation rotation = Rotation::identity;
  double rotation_angle = 0.0;  // Rotation::fixed, as PolarizationJump
  double rotation_phase = 0.0;
  double pdl_db = 0.0;          // loss of the second transmitted polarization
  double dgd = 0.0;             // delay of transmitted Y against X ahead of the rotation, symbols
  double received_pdl_db = 0.0;  // loss of received Y after the rotation
  bool second_rotation = false;  // a further random rotation after that loss
  int middle_run_limit = 0;      // longest run of 16-QAM middle-ring payload symbols, 0 for none
  std::vector<Slip> slips;
  std::vector<PhaseRamp> ramps;
  std::vector<PolarizationJump> jumps;
  std::vector<SnrStep> snr_steps;
  std::vector<SymbolSpan> zero_spans;       // all-zero ADC codes
  std::vector<SymbolSpan> false_preambles;  // preambles sent with random signs
  std::vector<PolarizationOff> polarization_off;
  std::array<double, kRails> skew{};  // rail delay in samples, integer and fraction
  double y_phase = 0.0;  // phase of Y against X after the rotation, rad
  std::array<double, kPols> iq_gain{1.0, 1.0};
  std::array<double, kPols> iq_phase{};  // rad
  std::array<double, kRails> dc{};       // in units of the unit-power signal

  // ADC
  double adc_gain = 40.0;  // codes for an amplitude of 1.0
};

struct AdcBeat {
  std::array<std::vector<int8_t>, kRails> rail;
  double first_symbol;  // transmitted-symbol time of sample 0
};

// continuous-time channel sampled at the PLL's instants. The ADC runs on every
// clock whether or not the beat is presented, so a gap loses its samples.
class Channel {
 public:
  Channel(const ChannelConfig& config, Transmitter& transmitter);

  // samples of one beat, with the sample period in nominal sample periods
  AdcBeat next_beat(double sample_period, bool zero = false);

  const ChannelConfig& config() const { return config_; }

  // Jones matrix in force before any jump, received polarization first
  const std::array<std::array<cplx, kPols>, kPols>& jones() const { return jones_; }

  // transmitted-symbol time of the next sample
  double symbol_time() const { return time_ / tx_period_; }

  // changes from a later symbol on; earlier symbols may already be impaired
  void add_slip(const Slip& slip) { config_.slips.push_back(slip); }
  void add_ramp(const PhaseRamp& ramp) { config_.ramps.push_back(ramp); }
  void add_jump(const PolarizationJump& jump);
  void add_snr_step(const SnrStep& step) { config_.snr_steps.push_back(step); }
  void add_zero_span(const SymbolSpan& span) { config_.zero_spans.push_back(span); }
  void add_false_preambles(const SymbolSpan& span) { config_.false_preambles.push_back(span); }
  void add_polarization_off(const PolarizationOff& span) { config_.polarization_off.push_back(span); }
  void end_polarization_off(int pol, double symbol) {
    for (PolarizationOff& span : config_.polarization_off)
      if (span.pol == pol && span.to > symbol) span.to = std::max(span.from, symbol);
  }
  // codes per unit amplitude from the next sample on
  void set_adc_gain(double gain) { config_.adc_gain = gain; }
  // noise alone from the next sample on, with a mean |n|^2 of power ADC
  // codes^2 per complex sample ahead of the I/Q imbalance
  void set_noise_only(double power);
  void restore_signal() { noise_only_ = false; }
  bool noise_only() const { return noise_only_; }
  uint64_t saturated() const { return saturated_; }
  uint64_t samples() const { return samples_; }
  double time() const { return time_; }

  // carrier phase of every transmitted symbol as it is drawn, slips included
  using PhaseListener = std::function<void(int64_t symbol, double phase)>;
  void on_phase(PhaseListener listener) { phase_listener_ = std::move(listener); }

 private:
  cplx field(int pol, double t);
  cplx transmitted(int pol, double u);
  double noise_sigma_at(double symbol) const;
  double pdl_loss() const;
  bool zero_at(double symbol) const;
  const std::array<cplx, kPols>& impaired_symbol(int64_t n);
  double pulse(double u) const;
  int8_t quantize(double value);

  ChannelConfig config_;
  Transmitter& transmitter_;
  Rng noise_rng_;
  Rng phase_rng_;
  double noise_sigma_;
  bool noise_only_ = false;
  double noise_only_sigma_ = 0.0;
  double tx_period_;
  double time_;  // nominal symbol periods
  using Jones = std::array<std::array<cplx, kPols>, kPols>;
  Jones jones_;
  std::vector<Jones> jump_jones_;

  // pulse table
  int table_resolution_ = 512;
  std::vector<double> table_;

  // impaired transmitted symbols, oldest first
  std::deque<std::array<cplx, kPols>> symbols_;
  int64_t first_symbol_ = 0;
  double phase_ = 0.0;
  int64_t next_phase_symbol_ = 0;

  uint64_t saturated_ = 0;
  uint64_t samples_ = 0;
  PhaseListener phase_listener_;
};

}  // namespace mkb
