#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "arith.h"
#include "channel.h"
#include "foe_model.h"
#include "frame.h"
#include "transmitter.h"

using namespace mkb;

namespace {

constexpr double kStepOne = 1048576.0;
constexpr double kBand = 1e-3;
constexpr int kBudgetSymbols = 16384;
constexpr int kFilterSpan = 20;
constexpr std::array<double, 4> kOffsets = {0.0, 0.1, 0.124, -0.124};
constexpr std::array<uint64_t, 3> kSeeds = {1, 2, 3};

// Each run's deviation is the spread of a leaky average over 7.5 of its time
// constants, about 7.5 independent samples, so it scatters by 1/sqrt(2 · 7.5),
// 26 %, and the root mean square of twelve runs by 7.5 %. The reference
// figures carry the same scatter, so two figures of one deviation differ by
// 10.6 % rms, and 32 % is three times that.
constexpr double kDeviationTolerance = 0.32;
constexpr double kDeviationAllPairs = 1.5e-4;
constexpr double kDeviationHalfPairs = 2.1e-4;

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

struct Point {
  Modulation modulation;
  double snr_db;
  const char* name;
  int reference_median;  // earlier test-build measurement, every pair
  int reference_worst;
};

struct Run {
  int settling = 0;  // beats
  double deviation = 0.0;
  double budget_error = 0.0;  // at the end of the FOE budget, fraction of the symbol rate
  double outside = 0.0;       // share of the second half outside the band
};

// Symbols of the channel through a filter matched to the pulse shifted by the
// carrier offset, at the scale of the equalizer output (1.0 = 256). Like a
// converged equalizer, the filter follows a spectrum moved by up to 1/8 of the
// symbol rate, so an offset costs no signal and adds no interference.
class Receiver {
 public:
  Receiver(const ChannelConfig& config, Transmitter& transmitter) : channel_(config, transmitter) {
    for (int i = -2 * kFilterSpan; i <= 2 * kFilterSpan; ++i) {
      const double time = 0.5 * i;
      const double weight = 0.5 * root_raised_cosine(time, config.rolloff) / config.adc_gain;
      taps_.push_back(std::polar(weight, -2.0 * M_PI * config.freq_offset * time));
    }
    next_symbol_ = static_cast<int64_t>(std::ceil(config.start_symbol)) + kFilterSpan;
  }

  std::array<Complex64, kPols> next() {
    while (samples_.size() < static_cast<size_t>(centre() + 2 * kFilterSpan + 1)) {
      const AdcBeat beat = channel_.next_beat(1.0);
      if (samples_.empty()) first_half_ = std::lround(2.0 * beat.first_symbol);
      for (size_t m = 0; m < beat.rail[0].size(); ++m)
        samples_.push_back({cplx(beat.rail[rail_xi][m], beat.rail[rail_xq][m]),
                            cplx(beat.rail[rail_yi][m], beat.rail[rail_yq][m])});
    }
    std::array<Complex64, kPols> out{};
    for (int pol = 0; pol < kPols; ++pol) {
      cplx sum = 0.0;
      const int64_t first = centre() - 2 * kFilterSpan;
      for (size_t i = 0; i < taps_.size(); ++i) sum += taps_[i] * samples_[static_cast<size_t>(first) + i][pol];
      out[pol] = {std::clamp<int64_t>(std::lround(256.0 * sum.real()), -2047, 2047),
                  std::clamp<int64_t>(std::lround(256.0 * sum.imag()), -2047, 2047)};
    }
    ++next_symbol_;

    // keep the samples the next symbol still reaches
    while (centre() > 2 * kFilterSpan) {
      samples_.pop_front();
      ++first_half_;
    }
    return out;
  }

 private:
  // position of the next symbol's instant among the kept samples
  int64_t centre() const { return samples_.empty() ? 2 * kFilterSpan : 2 * next_symbol_ - first_half_; }

  Channel channel_;
  std::vector<cplx> taps_;
  std::deque<std::array<cplx, kPols>> samples_;
  int64_t first_half_ = 0;  // time of the first kept sample in half symbols
  int64_t next_symbol_ = 0;
};

Run run_offset(int lanes, const Point& point, double offset, uint64_t seed) {
  ChannelConfig config;
  config.modulation = point.modulation;
  config.seed = seed;
  config.lanes = lanes;
  config.snr_db = point.snr_db;
  config.freq_offset = offset;
  Transmitter transmitter(config.modulation, config.seed);
  Receiver receiver(config, transmitter);

  FoeModel model(lanes);
  FoeInput input;
  input.settings.leak_shift = 14 - log2_of(lanes);
  input.settings.ring_inner_low = 0;
  input.settings.ring_inner_high = 2145;
  input.settings.ring_outer_low = 5615;
  input.settings.ring_outer_high = 65535;
  input.qam16 = point.modulation == Modulation::qam16;
  for (auto& pol : input.symbol) pol.assign(lanes, Complex64{});

  // settings in place before the first beat
  for (int clock = 0; clock < 4; ++clock) model.clock(input);

  // One time constant ahead of the FOE state runs with the step frozen, as
  // acquisition holds it. The symbols are conjugated, which leaves an average
  // at the opposite offset, so a missed restart on entry to FOE would show as
  // slow settling.
  const int early_beats = 1 << input.settings.leak_shift;
  input.freeze = true;
  for (int beat = 0; beat < early_beats; ++beat) {
    input.valid = true;
    input.restart = beat == 0;
    input.tag = static_cast<uint32_t>(beat * lanes);
    for (int lane = 0; lane < lanes; ++lane) {
      const auto symbol = receiver.next();
      for (int pol = 0; pol < kPols; ++pol) input.symbol[pol][lane] = {symbol[pol].re, -symbol[pol].im};
    }
    model.clock(input);
  }

  // FOE entry, then about 15 time constants, step of each clock from the first beat's on
  const int beats = 15 << input.settings.leak_shift;
  std::vector<int64_t> step(beats + 1);
  step[0] = model.step();
  input.freeze = false;
  input.restart = false;
  for (int beat = 0; beat < beats; ++beat) {
    input.valid = true;
    input.average_restart = beat == 0;
    input.tag = static_cast<uint32_t>((early_beats + beat) * lanes);
    for (int lane = 0; lane < lanes; ++lane) {
      const auto symbol = receiver.next();
      for (int pol = 0; pol < kPols; ++pol) input.symbol[pol][lane] = symbol[pol];
    }
    model.clock(input);
    step[beat + 1] = model.step();
  }

  Run run;
  const double target = offset * kStepOne;
  for (int clock = beats; clock >= 0; --clock)
    if (std::fabs(static_cast<double>(step[clock]) - target) > kBand * kStepOne) {
      run.settling = clock + 1;
      break;
    }
  const int budget = kBudgetSymbols / lanes;
  run.budget_error = std::fabs(static_cast<double>(step[budget]) - target) / kStepOne;

  double sum = 0.0;
  double square = 0.0;
  int outside = 0;
  const int half = beats / 2;
  for (int clock = half; clock <= beats; ++clock) {
    const double value = static_cast<double>(step[clock]) / kStepOne;
    sum += value;
    square += value * value;
    outside += std::fabs(value - offset) > kBand;
  }
  const double count = beats - half + 1;
  run.outside = outside / count;
  run.deviation = std::sqrt(std::max(0.0, square / count - (sum / count) * (sum / count)));
  return run;
}

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  (ok ? passed : failed)++;
}

void measure(int lanes, const Point& point) {
  std::vector<int> settling;
  double square = 0.0;
  double worst_deviation = 0.0;
  int late = 0;
  double worst_budget_error = 0.0;
  for (double offset : kOffsets)
    for (uint64_t seed : kSeeds) {
      const Run run = run_offset(lanes, point, offset, seed);
      std::printf("  %d lanes %s offset %+.3f seed %llu: settling %d beats, deviation %.3e, error %.2e at the budget's "
                  "end, %.4f of the second half outside the band\n",
                  lanes, point.name, offset, static_cast<unsigned long long>(seed), run.settling, run.deviation,
                  run.budget_error, run.outside);
      settling.push_back(run.settling);
      square += run.deviation * run.deviation;
      worst_deviation = std::max(worst_deviation, run.deviation);
      late += run.budget_error > kBand;
      worst_budget_error = std::max(worst_budget_error, run.budget_error);
    }
  std::sort(settling.begin(), settling.end());
  const int runs = static_cast<int>(settling.size());
  const double median = 0.5 * (settling[(runs - 1) / 2] + settling[runs / 2]);
  const int worst = settling.back();
  const double deviation = std::sqrt(square / runs);
  const int budget = kBudgetSymbols / lanes;

  char text[256];
  char name[96];
  std::snprintf(text, sizeof text, "%d runs, median %.1f, worst %d beats (%d symbols) against the FOE budget of %d beats",
                runs, median, worst, worst * lanes, budget);
  std::snprintf(name, sizeof name, "foe settling %s at %d lanes", point.name, lanes);
  report(name, worst <= budget, text);
  std::printf("  %d of %d runs outside the band at the budget's end, worst error there %.2e of the symbol rate\n", late,
              runs, worst_budget_error);

  const double expected = lanes > 4 ? kDeviationHalfPairs : kDeviationAllPairs;
  std::snprintf(text, sizeof text, "rms %.3e (worst run %.3e) against %.2e within %.0f %%", deviation, worst_deviation,
                expected, 100.0 * kDeviationTolerance);
  std::snprintf(name, sizeof name, "foe deviation %s at %d lanes", point.name, lanes);
  report(name, std::fabs(deviation - expected) <= kDeviationTolerance * expected, text);

  if (lanes != 4) return;

  // The test build still pairs every lane, so its settling must match the
  // earlier row as a second sample of one distribution. The earlier
  // median lies within the 3rd to 10th of twelve sorted runs with 96 %
  // probability (binomial, p = 1/2). Its worst run is below the five slowest
  // of these twelve with probability C(12,5) / C(24,5) = 1.9 %.
  const bool median_inside = point.reference_median >= settling[2] && point.reference_median <= settling[9];
  std::snprintf(text, sizeof text, "reference median %d within runs 3 to 10 (%d to %d) of %d", point.reference_median,
                settling[2], settling[9], runs);
  std::snprintf(name, sizeof name, "foe reference median %s", point.name);
  report(name, runs == 12 && median_inside, text);
  std::snprintf(text, sizeof text, "reference worst %d against the fifth slowest run %d", point.reference_worst,
                settling[runs - 5]);
  std::snprintf(name, sizeof name, "foe reference worst %s", point.name);
  report(name, runs == 12 && point.reference_worst >= settling[runs - 5], text);
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<int> builds;
  for (int i = 1; i < argc; ++i) builds.push_back(std::atoi(argv[i]));
  if (builds.empty()) builds = {4, 16, 64};
  const std::array<Point, 2> points = {{{Modulation::qam16, 20.0, "16-QAM at 20 dB", 438, 1894},
                                        {Modulation::qpsk, 12.0, "QPSK at 12 dB", 253, 685}}};
  for (int lanes : builds) {
    if (lanes != 4 && lanes != 16 && lanes != 64) {
      std::printf("FAIL build of %d lanes: not a build\n", lanes);
      return 1;
    }
    for (const Point& point : points) measure(lanes, point);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
