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
#include "cpr_model.h"
#include "demap_model.h"
#include "foe_model.h"
#include "frame.h"
#include "frame_model.h"
#include "gearbox_model.h"
#include "ingress_model.h"
#include "slip_model.h"
#include "pll.h"
#include "ted_model.h"
#include "rng.h"
#include "transmitter.h"

using namespace mkb;

namespace {

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  (ok ? passed : failed)++;
}

// the CORDIC within the four-part error bound of the arithmetic chapter, for
// inputs of at least a quarter of full scale
void cordic_accuracy() {
  constexpr int kAngleBits = 16;
  const double lsb = 2.0 * M_PI / 65536.0;
  const double bound = kAngleBits / 32.0 + std::atan(std::ldexp(1.0, 1 - kAngleBits)) / lsb + 0.5 +
                       kAngleBits * std::sqrt(2.0) / (4.0 * std::ldexp(1.0, 22)) / lsb;
  Rng rng(3);
  double worst = 0.0;
  for (int i = 0; i < 200000; ++i) {
    const double radius = rng.uniform(1 << 22, (1 << 23) - 1);
    const double angle = rng.uniform(-M_PI, M_PI);
    const auto x = static_cast<int64_t>(std::lround(radius * std::cos(angle)));
    const auto y = static_cast<int64_t>(std::lround(radius * std::sin(angle)));
    const double exact = std::atan2(static_cast<double>(y), static_cast<double>(x)) / (2 * M_PI) * 65536.0;
    double error = static_cast<double>(cordic_angle(x, y, 24, 16)) - exact;
    error -= 65536.0 * std::round(error / 65536.0);
    worst = std::max(worst, std::fabs(error));
  }
  char text[64];
  std::snprintf(text, sizeof text, "worst %.3f LSB, bound %.3f", worst, bound);
  report("cordic 24/16 against atan2", worst <= bound, text);
}

void rsqrt_accuracy() {
  Rng rng(4);
  double worst = 0.0;
  for (int i = 0; i < 200000; ++i) {
    const uint64_t x = (1ULL << 28) + rng.below((1ULL << 31) - (1ULL << 28) + 1);
    const Rsqrt root = rsqrt(x, 32);
    const double value = static_cast<double>(root.g) * std::ldexp(1.0, root.k - 16 - 14);
    worst = std::max(worst, std::fabs(value * std::sqrt(static_cast<double>(x)) - 1.0));
  }
  char text[64];
  std::snprintf(text, sizeof text, "worst relative error %.2e", worst);
  report("rsqrt 32", worst < std::ldexp(1.0, -11), text);
}

struct Run {
  double alpha;
  int window;
  bool qam16;
  int beats;
  double gap_chance;
};

std::complex<double> point(unsigned word, bool qam16) {
  Complex64 value;
  const int64_t re = (word & 1) ? -1 : 1;
  const int64_t im = (word & 4) ? -1 : 1;
  if (!qam16) return {181.0 * re, 181.0 * im};
  value = {re * ((word & 2) ? 243 : 81), im * ((word & 8) ? 243 : 81)};
  return {static_cast<double>(value.re), static_cast<double>(value.im)};
}

// every V(k) against the window sum of Eq. 2 over the decisions the model made
void window_sums(const Run& run, int lanes) {
  CprModel model(lanes);
  Rng rng(static_cast<uint64_t>(run.window * 131 + lanes));
  const auto alpha = static_cast<uint32_t>(std::lround(run.alpha * 32768.0));

  // reference history per polarization: terms and the window restart
  std::vector<std::complex<double>> terms[2];
  size_t window_start[2] = {0, 0};
  double worst = 0.0;
  uint64_t exact_misses = 0;
  uint64_t checked = 0;
  double phase = 0.3;
  uint32_t tag = 0;

  // idle cycles first so that the table settles before traffic
  std::vector<CprInput> inputs(1024);
  for (auto& idle : inputs) {
    idle.alpha = alpha;
    idle.window = run.window;
  }
  for (int b = 0; b < run.beats; ++b) {
    CprInput in;
    in.valid = !(b > 200 && rng.chance(run.gap_chance));
    in.tag = tag;
    in.qam16 = run.qam16;
    in.alpha = alpha;
    in.window = run.window;
    for (int pol = 0; pol < 2; ++pol) {
      in.symbol[pol].resize(lanes);
      for (int lane = 0; lane < lanes; ++lane) {
        phase += 0.02 * rng.normal();
        const std::complex<double> value =
            point(static_cast<unsigned>(rng.below(16)), run.qam16) * std::polar(1.0, phase) +
            std::complex<double>(8 * rng.normal(), 8 * rng.normal());
        in.symbol[pol][lane] = {sat(std::lround(value.real()), 12), sat(std::lround(value.imag()), 12)};
      }
    }
    if (in.valid) tag += lanes;
    inputs.push_back(in);
  }

  bool previous_valid = false;
  size_t next_input = 0;
  for (size_t cycle = 0; cycle < inputs.size() + 8; ++cycle) {
    CprInput in = cycle < inputs.size() ? inputs[cycle] : CprInput{};
    if (cycle >= inputs.size()) {
      in.alpha = alpha;
      in.window = run.window;
    }
    for (const CprOutput& out : model.push(in)) {
      if (next_input >= inputs.size()) break;
      const CprInput& source = inputs[next_input++];
      if (!out.valid) {
        previous_valid = false;
        continue;
      }
      const bool restart = !previous_valid;
      previous_valid = true;
      for (int pol = 0; pol < 2; ++pol) {
        if (restart) window_start[pol] = terms[pol].size();
        for (int lane = 0; lane < lanes; ++lane) {
          // expected V(k) from the terms before k inside the window
          const size_t k = terms[pol].size();
          const size_t low = std::max(window_start[pol], k >= static_cast<size_t>(run.window) ? k - run.window : 0);
          std::complex<double> expected = 0.0;
          for (size_t l = low; l < k; ++l) expected += 4.0 * std::pow(run.alpha, static_cast<double>(k - l)) * terms[pol][l];
          const Complex64 got = out.estimate[pol][lane];
          const std::complex<double> value(static_cast<double>(got.re), static_cast<double>(got.im));
          if (run.alpha == 1.0) {
            if (value != expected) ++exact_misses;
          } else {
            worst = std::max(worst, std::abs(value - expected));
          }
          ++checked;

          // the term of this symbol, from the model's tentative decision
          const Complex64 r = source.symbol[pol][lane];
          const std::complex<double> m = point(out.tentative[pol][lane], run.qam16);
          const std::complex<double> product = std::complex<double>(static_cast<double>(r.re), static_cast<double>(r.im)) * std::conj(m);
          terms[pol].push_back({static_cast<double>(rnd(std::llround(product.real()), 6)),
                                static_cast<double>(rnd(std::llround(product.imag()), 6))});
        }
      }
    }
  }

  char text[160];
  if (run.alpha == 1.0) {
    std::snprintf(text, sizeof text, "%llu of %llu V(k) differ from 4·sum t(l)", static_cast<unsigned long long>(exact_misses),
                  static_cast<unsigned long long>(checked));
    report("V(k) exact at alpha 1, L " + std::to_string(run.window) + ", " + std::to_string(lanes) + " lanes",
           exact_misses == 0 && checked > 0 && model.unsupported().empty(), text);
  } else {
    // rounding residues: a few LSB per product in the scan and the join
    const double limit = 8.0 * (run.window + lanes);
    std::snprintf(text, sizeof text, "worst |V - 4·sum alpha^(k-l) t(l)| %.1f over %llu V(k), limit %.0f", worst,
                  static_cast<unsigned long long>(checked), limit);
    report("V(k) at alpha " + std::to_string(run.alpha).substr(0, 4) + ", L " + std::to_string(run.window) + ", " +
               std::to_string(lanes) + " lanes",
           worst <= limit && checked > 0 && model.unsupported().empty(), text);
  }
}

// root-raised-cosine matched filter at the known symbol instants. The SNR
// of its output against the transmitted symbols must be the configured one,
// which checks the pulse energy, the noise scale, the sample instants and the
// sign of the PLL word.
void channel_snr(const char* name, double ppm, int32_t word, double offset, Rotation rotation) {
  constexpr int kLanesHere = 4;
  constexpr int kBeats = 6000;
  ChannelConfig config;
  config.modulation = Modulation::qam16;
  config.seed = 9;
  config.lanes = kLanesHere;
  config.snr_db = 20.0;
  config.tx_clock_ppm = ppm;
  config.freq_offset = offset;
  config.rotation = rotation;
  config.start_symbol = 300.0;
  Transmitter transmitter(config.modulation, config.seed);
  Channel channel(config, transmitter);
  Pll pll;
  for (int i = 0; i < Pll::kLatency; ++i) pll.sample(static_cast<uint32_t>(word) & 0xffffff);

  std::vector<double> time;
  std::vector<std::complex<double>> x;
  std::vector<std::complex<double>> y;
  double first_beat = 0.0;
  double drift = 0.0;
  for (int b = 0; b < kBeats; ++b) {
    const AdcBeat beat = channel.next_beat(pll.sample_period());
    if (b == 0) first_beat = beat.first_symbol;
    drift = beat.first_symbol - first_beat - static_cast<double>(b) * kLanesHere;
    for (int m = 0; m < 2 * kLanesHere; ++m) {
      time.push_back(beat.first_symbol + m * 0.5 * pll.sample_period() * (1.0 + ppm * 1e-6));
      x.push_back({beat.rail[rail_xi][m] / config.adc_gain, beat.rail[rail_xq][m] / config.adc_gain});
      y.push_back({beat.rail[rail_yi][m] / config.adc_gain, beat.rail[rail_yq][m] / config.adc_gain});
    }
  }

  // filter, then undo the carrier and the Jones matrix by least squares
  // over the known symbols
  const double beta = config.rolloff;
  auto pulse = [&](double t) {
    if (std::fabs(t) < 1e-9) return 1.0 - beta + 4.0 * beta / M_PI;
    if (std::fabs(std::fabs(t) - 1.0 / (4.0 * beta)) < 1e-9)
      return beta / std::sqrt(2.0) *
             ((1 + 2 / M_PI) * std::sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * beta)));
    return (std::sin(M_PI * t * (1 - beta)) + 4 * beta * t * std::cos(M_PI * t * (1 + beta))) /
           (M_PI * t * (1 - 16 * beta * beta * t * t));
  };
  const auto first = static_cast<int64_t>(time.front()) + 40;
  const auto last = static_cast<int64_t>(time.back()) - 40;
  std::complex<double> gram[2][2] = {};
  std::complex<double> cross[2][2] = {};
  std::vector<std::array<std::complex<double>, 2>> filtered;
  std::vector<std::array<std::complex<double>, 2>> sent;
  size_t start = 0;
  for (int64_t k = first; k < last; ++k) {
    while (time[start] < k - 20) ++start;
    std::complex<double> out[2] = {};
    for (size_t m = start; m < time.size() && time[m] < k + 20; ++m) {
      const double weight = 0.5 * pulse(time[m] - static_cast<double>(k));
      out[0] += weight * x[m];
      out[1] += weight * y[m];
    }
    const double carrier = -2.0 * M_PI * offset * static_cast<double>(k) / (1.0 + ppm * 1e-6);
    out[0] *= std::polar(1.0, carrier);
    out[1] *= std::polar(1.0, carrier);
    const auto symbol = transmitter.symbol(k);
    filtered.push_back({out[0], out[1]});
    sent.push_back({symbol[0], symbol[1]});
    for (int a = 0; a < 2; ++a)
      for (int c = 0; c < 2; ++c) {
        gram[a][c] += std::conj(out[a]) * out[c];
        cross[a][c] += std::conj(out[a]) * symbol[c];
      }
  }
  const std::complex<double> det = gram[0][0] * gram[1][1] - gram[0][1] * gram[1][0];
  const std::complex<double> inverse[2][2] = {{gram[1][1] / det, -gram[0][1] / det}, {-gram[1][0] / det, gram[0][0] / det}};
  std::complex<double> solve[2][2] = {};
  for (int a = 0; a < 2; ++a)
    for (int c = 0; c < 2; ++c)
      for (int e = 0; e < 2; ++e) solve[a][c] += inverse[a][e] * cross[e][c];
  double signal = 0.0;
  double error = 0.0;
  for (size_t i = 0; i < filtered.size(); ++i)
    for (int c = 0; c < 2; ++c) {
      const std::complex<double> estimate = filtered[i][0] * solve[0][c] + filtered[i][1] * solve[1][c];
      signal += std::norm(sent[i][c]);
      error += std::norm(estimate - sent[i][c]);
    }
  const double snr_db = 10.0 * std::log10(signal / error);
  // the pilots and preamble sit on the 16-QAM corners, 0.16 dB above the mean
  const double expected = config.snr_db + 10.0 * std::log10((kPayload + (kSuperframe - kPayload) * 1.8) / kSuperframe);
  const bool tracked = std::fabs(ppm * 1e-6 * 4294967296.0 - word) < 1.0;
  char text[160];
  std::snprintf(text, sizeof text,
                "matched-filter SNR %.2f dB for %.2f dB, %llu of %llu samples saturated, drift %.2e symbols", snr_db,
                expected, static_cast<unsigned long long>(channel.saturated()),
                static_cast<unsigned long long>(channel.samples()), drift);
  report(std::string("channel ") + name,
         std::fabs(snr_db - expected) < 0.1 && channel.saturated() == 0 && (!tracked || std::fabs(drift) < 1e-3), text);
}

// Every LLR nonzero, its sign that of the slicer's decision, and its value
// within the truncation of the gain plus 1.5 steps of 4·a·G·S/2^24 until it
// saturates.
void demap_llrs() {
  Rng rng(12);
  uint64_t wrong_sign = 0;
  uint64_t off = 0;
  uint64_t count = 0;
  for (bool qam16 : {false, true}) {
    const double level = qam16 ? 81.0 : 181.0;
    for (int i = 0; i < 20000; ++i) {
      DemapSettings settings;
      settings.qam16 = qam16;
      settings.scale_override = rng.bit();
      settings.programmed_scale = {static_cast<uint32_t>(rng.below(65536)), static_cast<uint32_t>(rng.below(65536))};
      settings.monitor_scale = {static_cast<uint32_t>(rng.below(65536)), static_cast<uint32_t>(rng.below(65536))};
      std::array<std::vector<Complex64>, 2> z;
      std::array<std::vector<unsigned>, 2> decision;
      for (int pol = 0; pol < 2; ++pol) {
        const Complex64 value{rng.range(-2048, 2047), rng.range(-2048, 2047)};
        z[pol].assign(1, value);
        decision[pol].assign(1, CprModel::slice(value.re, value.im, qam16, nullptr));
      }
      const LlrBeat llrs = DemapModel::beat(z, decision, settings);
      for (int pol = 0; pol < 2; ++pol) {
        const double scale = settings.scale_override ? settings.programmed_scale[pol] : settings.monitor_scale[pol];
        for (int bit = 0; bit < (qam16 ? 4 : 2); ++bit) {
          const int value = llrs[pol][bit];
          const int64_t component = (qam16 ? bit >= 2 : bit == 1) ? z[pol][0].im : z[pol][0].re;
          const unsigned decided = (decision[pol][0] >> (qam16 ? bit : 2 * bit)) & 1;
          ++count;
          if (value == 0 || (value < 0) != (decided == 1)) ++wrong_sign;
          const double ideal = 4.0 * level * DemapModel::metric(component, bit, qam16) * scale / std::ldexp(1.0, 24);
          const double gain_error = std::fabs(DemapModel::metric(component, bit, qam16)) / 16384.0 + 0.5;
          if (std::fabs(ideal) < 30.0 && std::fabs(value - ideal) > gain_error + 1.0) ++off;
        }
      }
    }
  }
  char text[128];
  std::snprintf(text, sizeof text, "%llu LLRs, %llu with a wrong sign or zero, %llu away from the max-log value",
                static_cast<unsigned long long>(count), static_cast<unsigned long long>(wrong_sign),
                static_cast<unsigned long long>(off));
  report("demapper LLRs", wrong_sign == 0 && off == 0, text);
}


// decision word of a quadrant index, inner points
unsigned decision_of(int quadrant) {
  static constexpr unsigned kWord[4] = {0x0, 0x1, 0x5, 0x4};
  return kWord[quadrant & 3];
}

// superframes of random payload decisions with the preambles and pilots
// turned by j^k per polarization, as they leave the carrier recovery with Q 0
struct FrameStream {
  int lanes;
  int64_t start;  // tag of the first superframe start
  std::array<int, 2> turn;
  bool swapped = false;
  bool known = true;
  Rng rng{11};
  std::array<std::array<int, kPreamble>, 2> preamble{};
  std::array<std::array<int, kPilots>, 2> pilot{};

  FrameStream(int lanes_in, int64_t start_in, std::array<int, 2> turn_in) : lanes(lanes_in), start(start_in), turn(turn_in) {
    for (int pol = 0; pol < 2; ++pol) {
      const auto known = known_symbols(pol);
      for (int n = 0; n < kPreamble; ++n) preamble[pol][n] = quadrant_index(known.preamble[n][0], known.preamble[n][1]);
      for (int j = 0; j < kPilots; ++j) pilot[pol][j] = quadrant_index(known.pilot[j][0], known.pilot[j][1]);
    }
  }

  SymbolBeat beat(uint32_t tag) {
    SymbolBeat out;
    out.meta.valid = true;
    out.meta.tag = tag;
    for (int pol = 0; pol < 2; ++pol) {
      const int source = swapped ? 1 - pol : pol;
      out.z[pol].assign(lanes, Complex64{});
      out.decision[pol].assign(lanes, 0);
      for (int lane = 0; lane < lanes; ++lane) {
        const int64_t symbol = static_cast<int64_t>(tag) + lane - start;
        const int position = static_cast<int>(((symbol % kSuperframe) + kSuperframe) % kSuperframe);
        int quadrant = static_cast<int>(rng.below(4));
        if (known && symbol >= 0 && position < kPreamble) quadrant = preamble[source][position];
        if (known && symbol >= 0 && kind_at(position) == SymbolKind::pilot) quadrant = pilot[source][(position - kPreamble) / kPilotPeriod];
        out.decision[pol][lane] = decision_of(quadrant + turn[pol]);
      }
    }
    return out;
  }
};

void frame_lock(int lanes, int start_lane, std::array<int, 2> turn) {
  const uint32_t first_tag = 1000 * lanes;
  const int64_t start = first_tag + 37 * lanes + start_lane;
  FrameStream stream(lanes, start, turn);
  FrameModel model(lanes);
  constexpr int kCprLead = 9;  // beats the carrier recovery input runs ahead
  const int beats = 4 * kSuperframe / lanes + 200;
  int boundaries = 0;
  int wrong = 0;
  int64_t lock_tag = -1;
  int cpr_marks = 0;
  int cpr_wrong = 0;
  std::array<int, 2> quadrant{-1, -1};
  for (int b = 0; b < beats; ++b) {
    FrameInput input;
    const uint32_t tag = first_tag + b * lanes;
    input.beat = stream.beat(tag);
    input.search = true;
    input.cpr_in_valid = true;
    input.cpr_in_tag = tag + kCprLead * lanes;
    const FrameOutput out = model.step(input);
    const BeatMeta& meta = out.beat.meta;
    if (out.cpr_sf_start) {
      ++cpr_marks;
      const int lane = __builtin_ctzll(out.cpr_sf_start);
      if ((static_cast<int64_t>(input.cpr_in_tag) + lane - start) % kSuperframe != 0) ++cpr_wrong;
    }
    if (!meta.valid) continue;
    if (out.quadrant_valid) quadrant = out.quadrant;
    if (out.status.sf_boundary) {
      ++boundaries;
      if (lock_tag < 0) lock_tag = meta.tag + __builtin_ctzll(meta.sf_start);
      if (__builtin_popcountll(meta.sf_start) != 1 || (meta.tag + __builtin_ctzll(meta.sf_start) - start) % kSuperframe != 0) ++wrong;
    }
    if (meta.framed)
      for (int lane = 0; lane < lanes; ++lane) {
        const int position = static_cast<int>((meta.tag + lane - start) % kSuperframe);
        const bool pilot = kind_at(position) == SymbolKind::pilot;
        if (((meta.pilot >> lane) & 1) != pilot || ((meta.preamble >> lane) & 1) != (position < kPreamble)) ++wrong;
      }
  }
  // the lock comes with the second preamble, and the carrier recovery input is
  // marked from the superframe after it
  const bool ok = lock_tag == start + kSuperframe && boundaries >= 3 && wrong == 0 && quadrant == turn && cpr_wrong == 0 &&
                  cpr_marks >= boundaries - 1;
  char text[200];
  std::snprintf(text, sizeof text, "lanes %d lane %d turn %d/%d: lock at %+lld, %d starts, %d wrong marks, Q %d/%d, %d cpr marks (%d wrong)",
                lanes, start_lane, turn[0], turn[1], static_cast<long long>(lock_tag - start), boundaries, wrong,
                quadrant[0], quadrant[1], cpr_marks, cpr_wrong);
  report("frame lock", ok, text);
}

void frame_swap_and_noise() {
  constexpr int lanes = 4;
  for (int variant = 0; variant < 2; ++variant) {
    FrameStream stream(lanes, 4000 + 2, {0, 0});
    stream.swapped = variant == 0;
    stream.known = variant == 0;
    FrameModel model(lanes);
    bool swap = false;
    bool locked = false;
    for (int b = 0; b < 3 * kSuperframe / lanes; ++b) {
      FrameInput input;
      input.beat = stream.beat(4000 + b * lanes);
      input.search = true;
      const FrameOutput out = model.step(input);
      swap |= out.status.swap_detected;
      locked |= out.status.locked;
    }
    if (variant == 0)
      report("frame swap", swap && !locked, swap ? "swap detected, no lock" : "no swap detected");
    else
      report("frame payload only", !swap && !locked, locked ? "locked on random data" : "no lock on random data");
  }
}

// a beat of the frame unit's output with pilot marks for one polarization pair
SymbolBeat pilot_beat(int lanes, int position, const std::array<int, 2>& error, const std::array<std::array<int, kPilots>, 2>& ref) {
  SymbolBeat beat;
  beat.meta.valid = true;
  beat.meta.framed = true;
  beat.meta.sf_pos = position;
  for (int pol = 0; pol < 2; ++pol) {
    beat.z[pol].assign(lanes, Complex64{100, 50});
    beat.decision[pol].assign(lanes, 0);
    for (int lane = 0; lane < lanes; ++lane) {
      const int x = (position + lane) % kSuperframe;
      if (kind_at(x) != SymbolKind::pilot) continue;
      beat.meta.pilot |= uint64_t{1} << lane;
      beat.decision[pol][lane] = decision_of(ref[pol][(x - kPreamble) / kPilotPeriod] + error[pol]);
    }
  }
  return beat;
}

void slip_confirm() {
  constexpr int lanes = 4;
  std::array<std::array<int, kPilots>, 2> ref{};
  for (int pol = 0; pol < 2; ++pol) {
    const auto known = known_symbols(pol);
    for (int j = 0; j < kPilots; ++j) ref[pol][j] = quadrant_index(known.pilot[j][0], known.pilot[j][1]);
  }
  SlipModel model(lanes);
  int events = 0;
  int event_pilot = -1;
  int errors_before = 0;
  std::array<int, 2> q{};
  for (int b = 0; b < 2 * kSuperframe / lanes; ++b) {
    const int position = (b * lanes) % kSuperframe;
    // X turns by j from pilot 10 on, Y stays
    const int pilot = position >= kPreamble ? (position - kPreamble) / kPilotPeriod : -1;
    const std::array<int, 2> error = {b * lanes >= kPreamble + 10 * kPilotPeriod ? 1 : 0, 0};
    SlipInput input;
    input.beat = pilot_beat(lanes, position, error, ref);
    const SlipOutput out = model.step(input);
    if (out.status.slip_event[0] || out.status.slip_event[1]) {
      ++events;
      event_pilot = pilot;
    }
    if (out.beat.meta.valid && out.status.pilot_seen[0]) errors_before += out.status.pilot_bit_errors[0];
    q = out.quadrant;
  }
  // model output lags three beats, so the event shows with pilot 11's beat
  const bool ok = events == 1 && q[0] == 1 && q[1] == 0 && errors_before == 1;
  char text[160];
  std::snprintf(text, sizeof text, "%d slip events (at pilot ~%d), Q %d/%d, %d pilot bit errors", events, event_pilot, q[0], q[1],
                errors_before);
  report("slip confirmed at the second pilot", ok, text);
}

void slip_turns() {
  Rng rng(21);
  int wrong = 0;
  for (int i = 0; i < 100000; ++i) {
    const bool qam16 = rng.bit();
    Complex64 z{rng.range(-2047, 2047), rng.range(-2047, 2047)};
    if (z.re == 0 || z.im == 0) continue;
    const int t = static_cast<int>(rng.below(4));
    const Complex64 turned = SlipModel::turn(z, t);
    std::complex<double> exact(static_cast<double>(z.re), static_cast<double>(z.im));
    for (int k = 0; k < t; ++k) exact *= std::complex<double>(0, -1);
    if (turned.re != std::lround(exact.real()) || turned.im != std::lround(exact.imag())) ++wrong;
    const unsigned decision = CprModel::slice(z.re, z.im, qam16, nullptr);
    if (SlipModel::turn_decision(decision, t) != CprModel::slice(turned.re, turned.im, qam16, nullptr)) ++wrong;
  }
  const Complex64 edge = SlipModel::turn({-2048, 5}, 2);
  if (edge.re != 2047 || edge.im != -5) ++wrong;
  report("slip turns against j^-t and a new slice", wrong == 0, std::to_string(wrong) + " wrong");
}


// framed beats from superframe position 0 at lane 0; LLR value 1 + 4·pol + bit
// marks each LLR's place in its symbol
GearboxInput gearbox_beat(int lanes, int64_t symbol, bool qam16) {
  GearboxInput input;
  input.meta.qam16 = qam16;
  input.locked = true;
  input.meta.valid = true;
  input.meta.framed = true;
  input.meta.tag = static_cast<uint32_t>(symbol);
  input.meta.sf_pos = static_cast<int>(symbol % kSuperframe);
  for (int lane = 0; lane < lanes; ++lane) {
    const int x = input.meta.sf_pos + lane;
    if (x == 0) input.meta.sf_start |= uint64_t{1} << lane;
    if (x < kPreamble) input.meta.preamble |= uint64_t{1} << lane;
    else if (x % kPilotPeriod == 0) input.meta.pilot |= uint64_t{1} << lane;
  }
  for (int pol = 0; pol < 2; ++pol)
    for (int i = 0; i < 4 * lanes; ++i) input.llr[pol].push_back(1 + 4 * pol + i % 4);
  return input;
}

void gearbox_rate(int lanes, bool qam16) {
  GearboxModel model(lanes);
  const int frames = 3;
  const int inputs = frames * kSuperframe / lanes + 40;
  int pushes = 0, lasts = 0, wrong = 0, stream_beats = 0;
  int in_frame = 0;
  int64_t expected_symbol = -1;
  std::vector<int> per_frame;
  for (int b = 0; b < inputs; ++b) {
    GearboxInput input = gearbox_beat(lanes, static_cast<int64_t>(b) * lanes, qam16);
    if (b >= frames * kSuperframe / lanes) input.meta = BeatMeta{};
    bool tvalid = false;
    StreamBeat presented;
    const GearboxOutput out = model.step(input, true, &tvalid, &presented);
    stream_beats += tvalid;
    if (!out.push) continue;
    ++pushes;
    ++in_frame;
    if (out.beat.abort) ++wrong;
    // LLRs in symbol order, beat tags rising over payload positions
    for (int unit = 0; unit < 2 * lanes; ++unit) {
      for (int k = 0; k < 4; ++k) {
        const int value = out.beat.llr[4 * unit + k];
        const int want = qam16 ? 1 + 4 * (unit % 2) + k : 1 + 4 * (k / 2) + k % 2;
        if (value != want) ++wrong;
      }
    }
    if (expected_symbol >= 0 && out.beat.tag <= expected_symbol) ++wrong;
    if (payload_index(static_cast<int>(out.beat.tag % kSuperframe)) < 0) ++wrong;
    expected_symbol = out.beat.tag;
    if (out.beat.last) {
      ++lasts;
      per_frame.push_back(in_frame);
      in_frame = 0;
    }
  }
  const int beats = (qam16 ? 2 * kPayload : kPayload) / (2 * lanes);
  bool counts = lasts == frames;
  for (int count : per_frame) counts = counts && count == beats;
  char text[160];
  std::snprintf(text, sizeof text, "lanes %d %s: %d beats, %d tlast, %d per superframe expected, %d wrong, %d presented",
                lanes, qam16 ? "16-QAM" : "QPSK", pushes, lasts, beats, wrong, stream_beats);
  report("gearbox beats per superframe", counts && wrong == 0 && stream_beats == pushes, text);
}

// Mid-run changes against the same channel without them, sample by sample at
// the nominal rate. Nothing may change before an event reaches the pulse
// span, a one-polarization slip turns that polarization alone, an SNR step
// scales the noise, and a zero span gives zero codes.
void channel_events() {
  constexpr int kLanesHere = 4;
  constexpr int kBeats = 3000;
  constexpr double kEvent = 6000.0;
  ChannelConfig base;
  base.modulation = Modulation::qpsk;
  base.seed = 5;
  base.lanes = kLanesHere;
  base.start_symbol = 100.0;

  const auto samples = [&](const ChannelConfig& config) {
    Transmitter transmitter(config.modulation, config.seed);
    Channel channel(config, transmitter);
    std::vector<std::pair<double, std::array<int, kRails>>> out;
    for (int b = 0; b < kBeats; ++b) {
      const AdcBeat beat = channel.next_beat(1.0);
      for (int m = 0; m < 2 * kLanesHere; ++m)
        out.push_back({beat.first_symbol + 0.5 * m, {beat.rail[0][m], beat.rail[1][m], beat.rail[2][m], beat.rail[3][m]}});
    }
    return out;
  };
  const double guard = base.pulse_span + 1.0;

  // slip of a quarter turn on X: (i, q) becomes (-q, i)
  ChannelConfig slipped = base;
  slipped.slips.push_back({static_cast<int64_t>(kEvent), 1, 0});
  const auto clean = samples(base);
  const auto turned = samples(slipped);
  int early = 0;
  int wrong = 0;
  for (size_t i = 0; i < clean.size(); ++i) {
    const auto& a = clean[i].second;
    const auto& b = turned[i].second;
    if (clean[i].first < kEvent - guard && a != b) ++early;
    if (clean[i].first > kEvent + guard &&
        (std::abs(b[0] + a[1]) > 1 || std::abs(b[1] - a[0]) > 1 || b[2] != a[2] || b[3] != a[3]))
      ++wrong;
  }
  report("channel slip on X", early == 0 && wrong == 0,
         std::to_string(early) + " samples changed early, " + std::to_string(wrong) + " wrong after it");

  // SNR step from 20 to 10 dB: the noise rms grows by sqrt(10)
  ChannelConfig noisy = base;
  noisy.snr_db = 20.0;
  ChannelConfig stepped = noisy;
  stepped.snr_steps.push_back({kEvent, 10.0});
  const auto before = samples(noisy);
  const auto after = samples(stepped);
  double noise_before = 0.0;
  double noise_after = 0.0;
  int count_after = 0;
  early = 0;
  for (size_t i = 0; i < clean.size(); ++i) {
    if (before[i].first < kEvent && before[i].second != after[i].second) ++early;
    if (before[i].first < kEvent + 1.0) continue;
    for (int r = 0; r < kRails; ++r) {
      noise_before += std::pow(before[i].second[r] - clean[i].second[r], 2);
      noise_after += std::pow(after[i].second[r] - clean[i].second[r], 2);
    }
    ++count_after;
  }
  const double ratio = std::sqrt(noise_after / noise_before);
  char text[160];
  std::snprintf(text, sizeof text, "%d samples changed early, noise rms ratio %.3f over %d samples", early, ratio,
                count_after);
  report("channel SNR step", early == 0 && std::fabs(ratio - std::sqrt(10.0)) < 0.1, text);

  // zero span of 200 symbols
  ChannelConfig zeroed = base;
  zeroed.zero_spans.push_back({kEvent, kEvent + 200.0});
  const auto gapped = samples(zeroed);
  int nonzero_inside = 0;
  int changed_outside = 0;
  for (size_t i = 0; i < clean.size(); ++i) {
    const bool inside = gapped[i].first >= kEvent && gapped[i].first < kEvent + 200.0;
    if (inside && gapped[i].second != std::array<int, kRails>{}) ++nonzero_inside;
    if (!inside && gapped[i].second != clean[i].second) ++changed_outside;
  }
  report("channel zero span", nonzero_inside == 0 && changed_outside == 0,
         std::to_string(nonzero_inside) + " nonzero samples inside, " + std::to_string(changed_outside) + " changed outside");

  // a jump to a swap exchanges the polarizations after it
  ChannelConfig jumped = base;
  jumped.jumps.push_back({kEvent, M_PI / 2.0, 0.0});
  const auto swapped = samples(jumped);
  early = 0;
  wrong = 0;
  for (size_t i = 0; i < clean.size(); ++i) {
    const auto& a = clean[i].second;
    const auto& b = swapped[i].second;
    if (clean[i].first < kEvent - guard && a != b) ++early;
    if (clean[i].first > kEvent + guard &&
        (std::abs(b[0] + a[2]) > 1 || std::abs(b[1] + a[3]) > 1 || std::abs(b[2] - a[0]) > 1 || std::abs(b[3] - a[1]) > 1))
      ++wrong;
  }
  report("channel polarization jump", early == 0 && wrong == 0,
         std::to_string(early) + " samples changed early, " + std::to_string(wrong) + " wrong after it");
}

// a stall longer than the buffer in mid-superframe ends it with one closing
// beat, and the next superframe goes out whole
void gearbox_overflow() {
  constexpr int lanes = 4;
  GearboxModel model(lanes);
  int closes = 0, lasts = 0, overflows = 0, after = 0;
  const int inputs = 3 * kSuperframe / lanes + 40;
  for (int b = 0; b < inputs; ++b) {
    const GearboxInput input = gearbox_beat(lanes, static_cast<int64_t>(b) * lanes, true);
    const bool tready = b < 300 || b > 700;
    bool tvalid = false;
    StreamBeat presented;
    const GearboxOutput out = model.step(input, tready, &tvalid, &presented);
    overflows += out.status.overflow_event;
    if (out.push && out.beat.close) ++closes;
    if (out.push && out.beat.last && !out.beat.abort) ++lasts;
    if (out.push && !out.beat.close && out.beat.tag >= kSuperframe && out.beat.tag < 3 * kSuperframe) ++after;
  }
  const bool ok = closes == 1 && lasts == 2 && overflows > 0 && after == 2 * 992;
  char text[160];
  std::snprintf(text, sizeof text, "%d closing beats, %d whole superframes, %d dropped beats, %d beats after", closes, lasts,
                overflows, after);
  report("gearbox overflow", ok, text);
}

}  // namespace

// noiseless QPSK with a constant carrier offset: the step settles at f·2^20
// within the settling band of the frequency-offset chapter, 1e-3 of the
// symbol rate
void foe_offset(int lanes, double offset) {
  int log_lanes = 0;
  while ((1 << log_lanes) < lanes) ++log_lanes;
  FoeModel model(lanes);
  Rng rng(5);
  FoeInput input;
  input.settings.leak_shift = 14 - log_lanes;
  const int beats = 3000;
  int64_t symbol = 0;
  for (int beat = 0; beat < beats; ++beat) {
    input.valid = true;
    input.restart = beat == 0;
    input.tag = static_cast<uint32_t>(beat * lanes);
    for (auto& pol : input.symbol) pol.assign(lanes, Complex64{});
    for (int lane = 0; lane < lanes; ++lane, ++symbol) {
      const std::complex<double> point(rng.bit() ? 181.0 : -181.0, rng.bit() ? 181.0 : -181.0);
      const auto r = point * std::polar(1.0, 2.0 * M_PI * offset * static_cast<double>(symbol));
      for (auto& pol : input.symbol) pol[lane] = {std::lround(r.real()), std::lround(r.imag())};
    }
    model.clock(input);
  }
  const double expected = offset * 1048576.0;
  const double error = std::fabs(static_cast<double>(model.step()) - expected);
  char text[128];
  std::snprintf(text, sizeof text, "step %lld for %.1f after %d estimates", static_cast<long long>(model.step()),
                expected, static_cast<int>(model.estimates()));
  char name[64];
  std::snprintf(name, sizeof name, "foe offset %g at %d lanes", offset, lanes);
  report(name, error <= 1e-3 * 1048576.0 && model.estimates() > 0, text);
}

// An average restart turns the first valid beat from its clock on into a
// restart beat for the estimator alone. Noiseless QPSK changes its offset
// from -0.05 to 0.05 across a gap of three invalid beats. A request in the
// gap's first clock or with the first beat after it must give the steps of a
// restart mark on that beat, while the output keeps the marks as presented,
// and a run without either must differ from them.
void foe_average_restart(int lanes) {
  constexpr int kSwitch = 400;
  constexpr int kGap = 3;
  constexpr int kClocks = 1200;
  enum Start { mark, request_in_gap, request_on_beat, none };
  int log_lanes = 0;
  while ((1 << log_lanes) < lanes) ++log_lanes;

  auto run = [&](Start start, std::vector<int64_t>& steps, int& output_marks) {
    FoeModel model(lanes);
    Rng rng(6);
    FoeInput input;
    input.settings.leak_shift = 14 - log_lanes;
    for (auto& pol : input.symbol) pol.assign(lanes, Complex64{});
    steps.clear();
    output_marks = 0;
    int64_t symbol = 0;
    for (int clock = 0; clock < kClocks; ++clock) {
      const bool gap = clock >= kSwitch && clock < kSwitch + kGap;
      const double offset = clock < kSwitch ? -0.05 : 0.05;
      input.valid = !gap;
      input.restart = clock == 0 || (start == mark && clock == kSwitch + kGap);
      input.average_restart =
          (start == request_in_gap && clock == kSwitch) || (start == request_on_beat && clock == kSwitch + kGap);
      input.tag = static_cast<uint32_t>(clock * lanes);
      for (int lane = 0; lane < lanes && !gap; ++lane, ++symbol) {
        const std::complex<double> point(rng.bit() ? 181.0 : -181.0, rng.bit() ? 181.0 : -181.0);
        const auto r = point * std::polar(1.0, 2.0 * M_PI * offset * static_cast<double>(symbol));
        for (auto& pol : input.symbol) pol[lane] = {std::lround(r.real()), std::lround(r.imag())};
      }
      output_marks += model.output().valid && model.output().restart;
      model.clock(input);
      steps.push_back(model.step());
    }
  };

  std::vector<int64_t> marked, in_gap, on_beat, plain;
  int marked_marks = 0;
  int in_gap_marks = 0;
  int on_beat_marks = 0;
  int plain_marks = 0;
  run(mark, marked, marked_marks);
  run(request_in_gap, in_gap, in_gap_marks);
  run(request_on_beat, on_beat, on_beat_marks);
  run(none, plain, plain_marks);
  const bool ok = in_gap == marked && on_beat == marked && plain != marked && marked_marks == 2 && in_gap_marks == 1 &&
                  on_beat_marks == 1 && plain_marks == 1;
  char text[160];
  std::snprintf(text, sizeof text,
                "final step %lld with the request, %lld with the mark, %lld without, %d/%d/%d/%d marks out",
                static_cast<long long>(in_gap.back()), static_cast<long long>(marked.back()),
                static_cast<long long>(plain.back()), marked_marks, in_gap_marks, on_beat_marks, plain_marks);
  char name[64];
  std::snprintf(name, sizeof name, "foe average restart at %d lanes", lanes);
  report(name, ok, text);
}

// The timing loop model closed through the PLL model and the ingress delay,
// on noiseless QPSK with a raised-cosine pulse of roll-off 0.5 at the reset
// settings of each build. The run starts 0.3 symbol off the centres with a
// clock offset, and the offset counts as pulled in, as the pull-in test of
// the timing error detector chapter has it, when locked holds from three
// quarters of the run to its end. The strobes must then sit within 0.05
// symbol of the centres and the mean word within 2 ppm of the offset, which
// also checks the sign of the detector and of the word. A run that starts on
// the eye edge must also take a hang-up pulse.
double raised_cosine(double t) {
  constexpr double kRollOff = 0.5;
  if (std::fabs(t) < 1e-9) return 1.0;
  const double edge = 2.0 * kRollOff * t;
  const double sinc = std::sin(M_PI * t) / (M_PI * t);
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) return sinc * M_PI / 4.0;
  return sinc * std::cos(M_PI * kRollOff * t) / (1.0 - edge * edge);
}

void ted_pull_in(int lanes, double ppm, double start) {
  constexpr int kIngressClocks = 14;
  constexpr int kEnableBeat = 200;
  constexpr int kSpan = 8;
  constexpr double kScale = 128.0;
  const int samples = 2 * lanes;
  const int beats = lanes == 64 ? 4000 : 8000;

  TedSettings settings;
  settings.kp_shift = lanes == 4 ? 4 : (lanes == 16 ? 7 : 11);
  settings.ki_shift = lanes == 4 ? 13 : (lanes == 16 ? 15 : 19);
  settings.lock_error_limit = 2048;
  settings.lock_drift_limit = lanes == 4 ? 16384 : (lanes == 16 ? 8192 : 2048);
  settings.lock_window = lanes == 4 ? 1024 : (lanes == 16 ? 512 : 256);

  TedModel model(lanes);
  Pll pll;
  Rng rng(static_cast<uint64_t>(97 + lanes) + (ppm < 0 ? 1 : 0));
  std::array<std::vector<std::complex<double>>, 2> symbols;
  std::deque<TedInput> ingress(kIngressClocks);
  const double offset = ppm * 1e-6;
  double time = start;
  bool lock_held = true;
  int first_lock = -1;
  double word_sum = 0.0;
  double strobe_sum = 0.0;
  int tail = 0;

  for (int beat = 0; beat < beats; ++beat) {
    // ADC beat at the rate of the word in force
    TedInput input;
    input.valid = true;
    input.restart = beat == 0;
    const double step = 0.5 * (1.0 + offset) * pll.sample_period();
    double strobe = 0.0;
    for (int pol = 0; pol < 2; ++pol) {
      input.re[pol].resize(samples);
      input.im[pol].resize(samples);
    }
    for (int s = 0; s < samples; ++s) {
      const double at = time + step * s;
      const int64_t centre = std::llround(at);
      if (s == 0) strobe = at - static_cast<double>(centre);
      for (int pol = 0; pol < 2; ++pol) {
        while (static_cast<int64_t>(symbols[pol].size()) <= centre + kSpan)
          symbols[pol].emplace_back(rng.bit() ? 1.0 : -1.0, rng.bit() ? 1.0 : -1.0);
        std::complex<double> value;
        for (int64_t m = std::max<int64_t>(0, centre - kSpan); m <= centre + kSpan; ++m)
          value += symbols[pol][m] * raised_cosine(at - static_cast<double>(m));
        input.re[pol][s] = static_cast<int>(std::clamp<long>(std::lround(kScale * value.real()), -512, 511));
        input.im[pol][s] = static_cast<int>(std::clamp<long>(std::lround(kScale * value.imag()), -512, 511));
      }
    }
    time += step * samples;

    // through the ingress delay to the model, whose word the PLL takes
    ingress.push_back(input);
    TedInput seen = ingress.front();
    ingress.pop_front();
    seen.enable = beat >= kEnableBeat;
    seen.settings = settings;
    model.clock(seen);
    const TedOutput out = model.output();
    pll.sample(static_cast<uint32_t>(out.freq_word));

    if (out.locked && first_lock < 0) first_lock = beat;
    if (beat >= beats * 3 / 4) {
      lock_held = lock_held && out.locked;
      word_sum += static_cast<double>(out.freq_word);
      strobe_sum += std::fabs(strobe);
      ++tail;
    }
  }
  const double word = word_sum / tail;
  const double expected = offset * 4294967296.0;
  const double strobe = strobe_sum / tail;
  const bool on_edge = std::fabs(start - 0.5) < 0.01;
  const bool ok = lock_held && strobe < 0.05 && std::fabs(word - expected) < 2e-6 * 4294967296.0 &&
                  (!on_edge || model.pulses() > 0);
  char text[240];
  std::snprintf(text, sizeof text,
                "first lock at beat %d, held %d, mean word %.0f for %.0f, mean strobe offset %.4f symbol, %llu slip "
                "steps, %llu hang-up pulses",
                first_lock, lock_held, word, expected, strobe, static_cast<unsigned long long>(model.slip_steps()),
                static_cast<unsigned long long>(model.pulses()));
  char name[80];
  std::snprintf(name, sizeof name, "ted pull-in %+g ppm at %d lanes from %.2f symbol", ppm, lanes, start);
  report(name, ok, text);
}

// Ingress with its loops frozen at their reset values (c = 0, g = 1, a = 1)
// and the DC mean held at 0, so every output sample is the deskewed input in
// ADC LSB. A frac of 0 must give x[j - D - 1] exactly. Otherwise the Farrow
// roundings and m6 stay within 2/16 LSB of the cubic Lagrange value and the
// output rounding adds 1/2 LSB. The input powers are checked per beat, and
// the loss-of-signal windows have their own rule checker in test-top-los.
void ingress_passthrough(int lanes, bool fractional) {
  const int samples = 2 * lanes;
  int log_samples = 0;
  while ((1 << log_samples) < samples) ++log_samples;
  IngressModel model(lanes);
  Rng rng(static_cast<uint64_t>(11 + lanes));
  IngressInput input;
  for (int rail = 0; rail < 4; ++rail) {
    input.settings.int_delay[rail] = static_cast<int>(rng.range(0, 20));
    input.settings.frac[rail] = fractional ? static_cast<int>(rng.range(1, 255)) : 0;
  }
  input.settings.dc_leak_shift = 6;
  input.settings.iq_step_shift = 4;
  input.settings.agc_step_shift = 6;
  input.settings.agc_target = 32768;
  input.dc_freeze = input.iq_freeze = input.agc_freeze = true;
  model.reset(input.settings);

  const double tolerance = fractional ? 0.5 + 2.0 / 16.0 : 0.0;
  std::array<std::vector<int>, 4> stream;
  std::vector<IngressOutput> expected_beat;
  std::vector<IngressStatus> expected_status;
  std::vector<int64_t> due_beat;
  std::vector<int64_t> due_status;
  int compared = 0;
  int wrong = 0;
  double worst = 0.0;
  bool before = false;
  uint32_t tag = 0;
  const int cycles = 600;
  for (int cycle = 0; cycle < cycles + 40; ++cycle) {
    // output and status of this clock
    const IngressOutput& out = model.output();
    for (size_t i = 0; i < due_beat.size(); ++i) {
      if (due_beat[i] != cycle) continue;
      const IngressOutput& want = expected_beat[i];
      bool same = out.valid == want.valid && out.restart == want.restart && out.stop == want.stop &&
                  (!want.valid || out.tag == want.tag);
      for (int pol = 0; pol < 2 && want.valid; ++pol)
        for (int j = 0; j < samples; ++j) {
          const double error_re = std::fabs(out.re[pol][j] - want.re[pol][j] / 1024.0);
          const double error_im = std::fabs(out.im[pol][j] - want.im[pol][j] / 1024.0);
          worst = std::max(worst, std::max(error_re, error_im));
          same = same && error_re <= tolerance && error_im <= tolerance;
        }
      ++compared;
      wrong += !same;
    }
    for (size_t i = 0; i < due_status.size(); ++i)
      if (due_status[i] == cycle) {
        const IngressStatus& got = model.status();
        const IngressStatus& want = expected_status[i];
        wrong += got.power_x != want.power_x || got.power_y != want.power_y;
      }

    // gaps of 1 and 5 clocks, each followed by a restart
    const bool valid = cycle < cycles && !(cycle >= 200 && cycle < 201) && !(cycle >= 400 && cycle < 405);
    input.valid = valid;
    for (int rail = 0; rail < 4; ++rail) {
      input.rail[rail].resize(samples);
      for (auto& sample : input.rail[rail]) sample = static_cast<int>(rng.range(-128, 127));
    }
    if (valid) {
      IngressOutput want;
      want.valid = true;
      want.restart = !before;
      want.tag = tag;
      int64_t power[2] = {0, 0};
      for (int rail = 0; rail < 4; ++rail) {
        if (want.restart) stream[rail].clear();
        stream[rail].insert(stream[rail].end(), input.rail[rail].begin(), input.rail[rail].end());
        const double mu = input.settings.frac[rail] / 256.0;
        const double delay = 1.0 + mu;
        std::array<double, 4> taps{};
        for (int k = 0; k < 4; ++k) {
          taps[k] = 1.0;
          for (int m = 0; m < 4; ++m)
            if (m != k) taps[k] *= (delay - m) / (k - m);
        }
        auto& part = rail % 2 == 0 ? want.re[rail / 2] : want.im[rail / 2];
        part.resize(samples);
        const int64_t end = static_cast<int64_t>(stream[rail].size());
        for (int j = 0; j < samples; ++j) {
          double value = 0.0;
          for (int k = 0; k < 4; ++k) {
            const int64_t at = end - samples + j - std::min(input.settings.int_delay[rail], 16) - k;
            value += taps[k] * (at >= 0 ? stream[rail][at] : 0);
          }
          // kept in 1/1024 LSB to carry the fraction
          part[j] = static_cast<int>(std::lround(value * 1024.0));
          power[rail / 2] += static_cast<int64_t>(input.rail[rail][j]) * input.rail[rail][j];
        }
      }
      expected_beat.push_back(want);
      due_beat.push_back(cycle + IngressModel::kLatency);
      IngressStatus status;
      status.power_x = power[0] >> log_samples;
      status.power_y = power[1] >> log_samples;
      expected_status.push_back(status);
      due_status.push_back(cycle + 4 + log_samples);
      tag += static_cast<uint32_t>(lanes);
    } else if (before) {
      IngressOutput stop;
      stop.stop = true;
      expected_beat.push_back(stop);
      due_beat.push_back(cycle + IngressModel::kLatency);
    }
    before = valid;
    model.clock(input);
  }
  char text[160];
  std::snprintf(text, sizeof text, "%d beats and stop marks compared, %d wrong, worst %.3f LSB against %.3f", compared,
                wrong, worst, tolerance);
  char name[64];
  std::snprintf(name, sizeof name, "ingress deskew%s at %d lanes", fractional ? " with a fraction" : "", lanes);
  report(name, wrong == 0 && compared > 500, text);
}

int main() {
  demap_llrs();
  for (int lanes : {4, 16, 64})
    for (int lane : {0, 1, lanes - 1}) frame_lock(lanes, lane, {lane & 3, (lane + 2) & 3});
  frame_swap_and_noise();
  slip_confirm();
  for (int lanes : {4, 16, 64})
    for (bool qam16 : {false, true}) gearbox_rate(lanes, qam16);
  gearbox_overflow();
  slip_turns();
  channel_snr("plain", 0.0, 0, 0.0, Rotation::identity);
  channel_snr("rotated, 100 ppm tracked by the PLL word", 100.0, static_cast<int32_t>(std::lround(100e-6 * 4294967296.0)), 0.0,
              Rotation::random);
  channel_snr("with carrier offset", 0.0, 0, 0.01, Rotation::swap);
  channel_events();
  cordic_accuracy();
  rsqrt_accuracy();
  for (int lanes : {4, 16, 64})
    for (double offset : {0.01, 0.1, -0.124}) foe_offset(lanes, offset);
  for (int lanes : {4, 16, 64}) foe_average_restart(lanes);
  for (int lanes : {4, 16}) {
    window_sums({1.0, 10, true, 3000, 0.01}, lanes);
    window_sums({1.0, 32, false, 3000, 0.01}, lanes);
    window_sums({1.0, 1, true, 1000, 0.02}, lanes);
    window_sums({0.7, 10, true, 3000, 0.01}, lanes);
    window_sums({0.25, 5, false, 2000, 0.01}, lanes);
  }
  for (int lanes : {4, 16, 64})
    for (bool fractional : {false, true}) ingress_passthrough(lanes, fractional);
  for (int lanes : {4, 16, 64})
    for (double ppm : {50.0, -50.0}) ted_pull_in(lanes, ppm, 0.3);
  for (int lanes : {4, 16, 64}) ted_pull_in(lanes, 0.0, 0.5);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
