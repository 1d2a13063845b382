#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <vector>

#include "check.h"
#include "cpr_record.h"
#include "cpr_vtap.h"
#include "monitor_watch.h"
#include "../../sw/mkb_regs.h"
#include "regmap.h"
#include "tests.h"

namespace mkb {

namespace {

constexpr int kWindowLog2 = 15;
constexpr int kWindowBeats = (1 << kWindowLog2) / kLanes;
constexpr int kLag = 257;
constexpr int kMeasuredWindows = 2;
constexpr uint64_t kLockCycles = (1u << 17) / kLanes;
constexpr uint64_t kSettleCycles = 512;
// reset, register writes and settle time ahead of the first ADC beat
constexpr uint64_t kStartCycles = kSettleCycles + 256;
constexpr uint64_t kPollCycles = 256;
constexpr double kSigmaPLsb = 1.0 / (1 << 24);
constexpr double kSigmaNLsb = 1.0 / (1 << 16);
constexpr double kOffsetLsb = 1.0 / (1 << 20);
constexpr double kDeviations = 4.0;
// monitor chapter, Sequence and timing: the largest delay from the last beat
// of a window to its update
constexpr uint64_t kResultDelay = 460 + 128 / kLanes;

struct MonitorCase {
  Modulation modulation;
  double snr_db;
  double phase_var;
  double offset;  // cycles per symbol
};

const char* name_of(Modulation modulation) { return modulation == Modulation::qam16 ? "16-QAM" : "QPSK"; }

// Eq. 3 of the forgetting-factor paper with sigma_p^2 = 1, Eq. 1 at alpha = 1
double eq3(double alpha, int length, double ratio) {
  const double L = length;
  if (alpha >= 1.0) return (L + 1) * (2 * L + 1) / (6 * L) + ratio / (2 * L);
  const double a_l = std::pow(alpha, L);
  const double walk = ((1 - a_l * a_l) / (1 - alpha * alpha) + L * a_l * a_l - 2 * a_l * (1 - a_l) / (1 - alpha)) /
                      ((1 - a_l) * (1 - a_l));
  const double noise = 0.5 * (1 - alpha) * (1 + a_l) / ((1 - a_l) * (1 + alpha));
  return walk + noise * ratio;
}

// golden-section search over 0.25 .. 1, end points included
double best_alpha(int length, double ratio) {
  const double golden = (std::sqrt(5.0) - 1.0) / 2.0;
  double low = 0.25;
  double high = 1.0;
  for (int i = 0; i < 60; ++i) {
    const double left = high - golden * (high - low);
    const double right = low + golden * (high - low);
    if (eq3(left, length, ratio) <= eq3(right, length, ratio))
      high = right;
    else
      low = left;
  }
  double best = 0.5 * (low + high);
  if (eq3(1.0, length, ratio) <= eq3(best, length, ratio)) best = 1.0;
  if (eq3(0.25, length, ratio) < eq3(best, length, ratio)) best = 0.25;
  return best;
}

// the serial unit's quotient, floor(a 2^bits / b) after the common shift
uint64_t divide(uint64_t a, uint64_t b, int bits) {
  while (b >= (uint64_t{1} << 31)) {
    a >>= 1;
    b >>= 1;
  }
  if (b == 0 || a >= b) return (uint64_t{1} << bits) - 1;
  return (a << bits) / b;
}

uint64_t square_root(uint64_t value) {
  uint64_t root = 0;
  for (uint64_t bit = uint64_t{1} << 31; bit; bit >>= 1)
    if ((root | bit) * (root | bit) <= value) root |= bit;
  return root;
}

int64_t floor_divide(int64_t value, int64_t divisor) {
  const int64_t quotient = value / divisor;
  return (value % divisor != 0 && (value < 0) != (divisor < 0)) ? quotient - 1 : quotient;
}

// Codes of one polarization that the monitor chapter defines exactly (Sums,
// Results and the radial sample of Phase statistics), from the symbols and
// decisions at the monitor input. A wrong sample lane changes the radial sums
// and so nearly always sigma_n, which the statistical checks cannot resolve.
class ExactSums {
 public:
  struct Codes {
    uint32_t noise_var = 0;
    uint32_t evm = 0;
    uint32_t snr = 0;
    uint32_t llr_scale = 0;
    uint32_t sigma_n = 0;
  };

  explicit ExactSums(bool qam16) : qam16_(qam16) {}

  void clear() { *this = ExactSums(qam16_); }

  void add(const Complex64& z, unsigned decision, bool sample) {
    constexpr int64_t kClamp = 24576;
    const int outer = qam16_ ? ((decision >> 1) & 1) + ((decision >> 3) & 1) : 0;
    const int64_t point_re = level(decision & 1, (decision >> 1) & 1);
    const int64_t point_im = level((decision >> 2) & 1, (decision >> 3) & 1);
    const int64_t power = qam16_ ? kQam16Power[outer] : 65522;
    const int64_t error_re = z.re - point_re;
    const int64_t error_im = z.im - point_im;
    error_ += static_cast<uint64_t>(error_re * error_re + error_im * error_im);
    point_ += static_cast<uint64_t>(power);
    if (!sample) return;

    const int64_t gain = qam16_ ? kQam16Gain[outer] : 8192;
    const int64_t radial = std::clamp(floor_divide(z.re * point_re + z.im * point_im - power, 64), -kClamp, kClamp);
    const int64_t scaled = std::clamp(floor_divide(radial * gain, 8192), -kClamp, kClamp);
    radial_sum_ += scaled;
    radial_squares_ += static_cast<uint64_t>(scaled * scaled);
    ++count_;
  }

  Codes codes() const {
    Codes codes;
    const uint64_t variance = divide(error_, point_, 32);
    codes.noise_var = static_cast<uint32_t>(std::min<uint64_t>(variance >> 16, 0xffff));
    codes.evm = static_cast<uint32_t>(std::min<uint64_t>(square_root(variance), 0xffff));
    codes.snr = static_cast<uint32_t>(divide(point_, error_ << 8, 16));
    codes.llr_scale = codes.snr == 0 ? 1 : codes.snr;
    if (count_ == 0) return codes;

    const int64_t magnitude = static_cast<int64_t>(4 * static_cast<uint64_t>(std::abs(radial_sum_)) / count_);
    const int64_t mean = radial_sum_ < 0 ? -magnitude : magnitude;
    const int64_t mean_square =
        static_cast<int64_t>(std::min<uint64_t>(16 * radial_squares_ / count_, (uint64_t{1} << 32) - 1));
    const int64_t variance_a = std::max<int64_t>(mean_square - mean * mean, 0);
    codes.sigma_n = static_cast<uint32_t>(std::min<int64_t>(variance_a >> 7, 0xffff));
    return codes;
  }

 private:
  static constexpr int64_t kQam16Power[3] = {13122, 65610, 118098};
  static constexpr int64_t kQam16Gain[3] = {18318, 8192, 6106};

  int64_t level(bool negative, bool outer) const {
    const int64_t magnitude = qam16_ ? (outer ? 243 : 81) : 181;
    return negative ? -magnitude : magnitude;
  }

  bool qam16_;
  uint64_t error_ = 0;
  uint64_t point_ = 0;
  int64_t radial_sum_ = 0;
  uint64_t radial_squares_ = 0;
  uint64_t count_ = 0;
};

// ratio cell of floor(256 r) as the monitor chapter defines it
void cell_edges(uint64_t ratio256, double& low, double& high) {
  int leading = 0;
  for (int bit = 0; bit < 32; ++bit)
    if ((ratio256 >> bit) & 1) leading = bit;
  if (leading < 6) {
    low = 0.0;
    high = 0.3125;
  } else if (leading > 21) {
    low = std::ldexp(1.75, 13);
    high = 1e12;
  } else {
    const int quarter = static_cast<int>((ratio256 >> (leading - 2)) & 3);
    low = std::ldexp(1.0 + quarter / 4.0, leading - 8);
    high = std::ldexp(1.0 + (quarter + 1) / 4.0, leading - 8);
  }
}

// phase variance that the additive noise gives one decided symbol, first order
double noise_phase(Modulation modulation, double sigma_n2) {
  return modulation == Modulation::qam16 ? sigma_n2 * 17.0 / 18.0 : sigma_n2 / 2.0;
}

// standard deviations of one window's estimates, from the chapter's expressions
double sigma_p_deviation(Modulation modulation, double sigma_p2, double sigma_n2) {
  const double white = 2.0 * noise_phase(modulation, sigma_n2);
  double lag_sum = std::pow(kLag * sigma_p2 + white, 2);
  for (int m = 1; m * kLanes < kLag; ++m) lag_sum += 2.0 * std::pow(sigma_p2 * (kLag - m * kLanes), 2);
  const double lag_one = std::pow(sigma_p2 + white, 2);
  return std::sqrt(2.0 / kWindowBeats * (lag_sum + lag_one)) / (kLag - 1);
}

double drift_deviation(Modulation modulation, double sigma_p2, double sigma_n2) {
  const double white = 2.0 * noise_phase(modulation, sigma_n2);
  double lag_sum = kLag * sigma_p2 + white;
  for (int m = 1; m * kLanes < kLag; ++m) lag_sum += 2.0 * sigma_p2 * (kLag - m * kLanes);
  return std::sqrt((lag_sum + sigma_p2 + white) / kWindowBeats) / (kLag - 1);
}

ChannelConfig monitor_channel(const MonitorCase& test, uint64_t seed) {
  Rng rng(seed * 0x9e3779b97f4a7c15ULL + 11);
  ChannelConfig channel;
  channel.modulation = test.modulation;
  channel.seed = seed;
  channel.lanes = kLanes;
  channel.snr_db = test.snr_db;
  channel.phase_noise_var = test.phase_var;
  channel.freq_offset = test.offset;
  channel.initial_phase = rng.uniform(-M_PI, M_PI);
  channel.start_symbol = rng.uniform(500.0, 4000.0);
  return channel;
}

// Additive noise at the carrier recovery input over exactly the symbols of
// each published monitor window. The windows are followed at the monitor's
// input by the rules of the monitor chapter (Window, Sequence and timing), and
// the sample lane of every beat is tied by its tag to the same beat at the
// carrier recovery input, and from there to its transmitted symbol at the
// superframe starts the frame unit marks. The signal part is c·s·exp(j·theta),
// with theta the channel's carrier phase less the NCO phase and c one complex
// gain per polarization and window, fitted by least squares over the window's
// samples, so neither the equalizer's gain nor a constant phase counts as
// noise. Each input polarization is fitted to the transmitted polarization it
// follows.
//
// The reference is twice the variance of the radial part of that noise, taken
// against the point the symbol decides to once the true carrier and the gain
// are removed, and scaled by P̄/2^16 as the monitor's result is. The monitor
// sees only the radial part, and decision errors shorten it (monitor chapter,
// Accuracy), so the tangential part and the error against the sent point are
// reported beside it.
class WindowMeter {
 public:
  struct Window {
    uint64_t close = 0;   // monitor input cycle of the last beat
    uint64_t update = 0;  // cycle of the update pulse that published it
    int samples = 0;
    int unmatched = 0;  // samples without a carrier recovery input or a transmitted symbol
    int lane_one = 0;   // beats whose sample lane is lane 1
    double reference[kPols] = {};
    double sent[kPols] = {};        // radial part against the sent point
    double tangential[kPols] = {};  // twice the tangential part
    double variance[kPols] = {};    // both parts
    double gain[kPols] = {};        // |c|^2
    int errors[kPols] = {};         // decided points other than the sent one
    ExactSums::Codes codes[kPols];  // expected from the monitor input
  };

  WindowMeter(AdcDriver& adc, Modulation modulation)
      : adc_(adc),
        qam16_(modulation == Modulation::qam16),
        mean_power_(qam16_ ? 65610.0 : 65522.0),
        sums_{ExactSums(qam16_), ExactSums(qam16_)} {
    adc_.channel().on_phase([this](int64_t symbol, double phase) {
      if (phases_.empty()) first_ = symbol;
      phases_.push_back(phase);
      if (phases_.size() > kHistory) {
        phases_.pop_front();
        ++first_;
      }
    });
    on_cpr_entry([this](const CprEntry& entry) {
      entries_.push_back(entry);
      match();
    });
    on_cpr_input([this](const CprInput& input) {
      inputs_.push_back(input);
      match();
    });
    on_monitor_cycle([this](bool reset, const SymbolBeat& beat, bool update) { step(reset, beat, update); });
  }

  ~WindowMeter() {
    adc_.channel().on_phase(nullptr);
    on_cpr_entry(nullptr);
    on_cpr_input(nullptr);
    on_monitor_cycle(nullptr);
  }

  const std::vector<Window>& published() const { return published_; }
  uint64_t unexplained_updates() const { return unexplained_; }

 private:
  static constexpr size_t kHistory = 1 << 16;
  static constexpr size_t kRecords = 1 << 14;
  static constexpr double kSymbolOne = 256.0;
  static constexpr double kNcoTurn = 1 << 20;
  static constexpr int kSampleLanes = 2;

  // lanes 0 and 1 of a beat at the carrier recovery input
  struct Record {
    uint32_t tag = 0;
    bool known[kSampleLanes] = {};
    cplx received[kPols][kSampleLanes];
    cplx sent[kPols][kSampleLanes];
    cplx carrier[kSampleLanes];
  };

  struct Sample {
    cplx received[kPols];
    cplx sent[kPols];
    cplx carrier;
  };

  void match() {
    while (!entries_.empty() && !inputs_.empty()) {
      if (entries_.front().tag < inputs_.front().tag) {
        entries_.pop_front();
      } else if (inputs_.front().tag < entries_.front().tag) {
        inputs_.pop_front();
      } else {
        enter(entries_.front(), inputs_.front());
        entries_.pop_front();
        inputs_.pop_front();
      }
    }
  }

  void enter(const CprEntry& beat, const CprInput& input) {
    if (beat.framed && beat.sf_start != 0) {
      int lane = 0;
      while (((beat.sf_start >> lane) & 1) == 0) ++lane;
      double time = 0.0;
      if (adc_.tx_time(beat.tag + lane, time)) {
        offset_ = std::llround(time / kSuperframe) * kSuperframe - static_cast<int64_t>(beat.tag + lane);
        anchored_ = true;
      }
    }
    Record record;
    record.tag = beat.tag;
    for (int lane = 0; lane < kSampleLanes && anchored_; ++lane) {
      const int64_t symbol = static_cast<int64_t>(beat.tag) + lane + offset_;
      if (symbol < first_ || symbol >= first_ + static_cast<int64_t>(phases_.size())) continue;
      const uint32_t nco = (beat.nco_phase + static_cast<uint32_t>(lane * beat.nco_step)) & 0xfffff;
      record.carrier[lane] =
          std::polar(1.0, phases_[static_cast<size_t>(symbol - first_)] - 2.0 * M_PI * nco / kNcoTurn);
      const auto sent = adc_.transmitter().symbol(symbol);
      for (int pol = 0; pol < kPols; ++pol) {
        const Complex64& value = input.symbol[pol][lane];
        record.received[pol][lane] = cplx(value.re / kSymbolOne, value.im / kSymbolOne);
        record.sent[pol][lane] = sent[pol];
      }
      record.known[lane] = true;
    }
    records_.push_back(record);
    if (records_.size() > kRecords) records_.pop_front();
  }

  // monitor chapter, Window: a restart beat or the first valid beat after a
  // reset or a closed window opens a window, which closes with its
  // 2^K / LANES-th valid beat, and a window is measured only when the one
  // before it has been published
  void step(bool reset, const SymbolBeat& beat, bool update) {
    const BeatMeta& meta = beat.meta;
    ++cycle_;
    if (reset) {
      open_ = false;
      pending_.clear();
      return;
    }
    if (update) {
      if (pending_.empty()) {
        ++unexplained_;
      } else {
        pending_.front().update = cycle_;
        published_.push_back(pending_.front());
        pending_.pop_front();
      }
    }
    if (!meta.valid) return;
    if (meta.restart || !open_) {
      open_ = true;
      window_ = Window();
      samples_.clear();
      for (ExactSums& sums : sums_) sums.clear();
    }
    take(meta);
    add(beat);
    if (window_.samples < kWindowBeats) return;
    open_ = false;
    window_.close = cycle_;
    if (!pending_.empty()) return;
    for (int pol = 0; pol < kPols; ++pol) window_.codes[pol] = sums_[pol].codes();
    measure();
    pending_.push_back(window_);
  }

  void take(const BeatMeta& meta) {
    ++window_.samples;
    const int lane = ((meta.pilot | meta.preamble) & 1) ? 1 : 0;
    window_.lane_one += lane;
    while (!records_.empty() && records_.front().tag < meta.tag) records_.pop_front();
    if (records_.empty() || records_.front().tag != meta.tag || !records_.front().known[lane]) {
      ++window_.unmatched;
      return;
    }
    const Record& record = records_.front();
    Sample sample;
    for (int pol = 0; pol < kPols; ++pol) {
      sample.received[pol] = record.received[pol][lane];
      sample.sent[pol] = record.sent[pol][lane];
    }
    sample.carrier = record.carrier[lane];
    samples_.push_back(sample);
  }

  // every lane enters E and P, and the sample lane the radial sums
  void add(const SymbolBeat& beat) {
    const int sample_lane = ((beat.meta.pilot | beat.meta.preamble) & 1) ? 1 : 0;
    for (int pol = 0; pol < kPols; ++pol)
      for (int lane = 0; lane < kLanes; ++lane)
        sums_[pol].add(beat.z[pol][lane], beat.decision[pol][lane], lane == sample_lane);
  }

  // nearest constellation level of one component, unit mean power
  double level(double value) const {
    if (!qam16_) return value < 0.0 ? -M_SQRT1_2 : M_SQRT1_2;
    const double scaled = value * std::sqrt(10.0);
    const double decided = scaled < -2.0 ? -3.0 : scaled < 0.0 ? -1.0 : scaled < 2.0 ? 1.0 : 3.0;
    return decided / std::sqrt(10.0);
  }

  void measure() {
    const double count = static_cast<double>(samples_.size());
    if (samples_.empty()) return;
    for (int pol = 0; pol < kPols; ++pol) {
      // the transmitted polarization with the larger fitted signal
      int source = 0;
      double best = -1.0;
      cplx gain;
      for (int candidate = 0; candidate < kPols; ++candidate) {
        cplx cross = 0.0;
        double power = 0.0;
        for (const Sample& sample : samples_) {
          const cplx signal = sample.sent[candidate] * sample.carrier;
          cross += sample.received[pol] * std::conj(signal);
          power += std::norm(signal);
        }
        if (std::norm(cross) / power > best) {
          best = std::norm(cross) / power;
          source = candidate;
          gain = cross / power;
        }
      }

      double decided_sum = 0.0;
      double decided_squares = 0.0;
      double sent_sum = 0.0;
      double sent_squares = 0.0;
      double tangential = 0.0;
      double squares = 0.0;
      for (const Sample& sample : samples_) {
        const cplx signal = gain * sample.sent[source] * sample.carrier;
        const cplx noise = sample.received[pol] - signal;
        const cplx turned = noise * std::conj(signal) / std::abs(signal);
        sent_sum += turned.real();
        sent_squares += turned.real() * turned.real();
        tangential += turned.imag() * turned.imag();
        squares += std::norm(noise);

        const cplx unit = sample.received[pol] / (gain * sample.carrier);
        const cplx decided(level(unit.real()), level(unit.imag()));
        const double radial = std::abs(gain) * ((unit - decided) * std::conj(decided)).real() / std::abs(decided);
        decided_sum += radial;
        decided_squares += radial * radial;
        window_.errors[pol] += std::abs(decided - sample.sent[source]) > 1e-9;
      }
      const double scale = 2.0 * mean_power_ / 65536.0;
      window_.reference[pol] = scale * (decided_squares / count - std::pow(decided_sum / count, 2));
      window_.sent[pol] = scale * (sent_squares / count - std::pow(sent_sum / count, 2));
      window_.tangential[pol] = 2.0 * tangential / count;
      window_.variance[pol] = squares / count;
      window_.gain[pol] = std::norm(gain);
    }
    samples_.clear();
  }

  AdcDriver& adc_;
  const bool qam16_;
  const double mean_power_;
  std::deque<double> phases_;
  int64_t first_ = 0;
  std::deque<CprEntry> entries_;
  std::deque<CprInput> inputs_;
  std::deque<Record> records_;
  bool anchored_ = false;
  int64_t offset_ = 0;
  uint64_t cycle_ = 0;
  bool open_ = false;
  Window window_;
  std::vector<Sample> samples_;
  ExactSums sums_[kPols];
  std::deque<Window> pending_;
  std::vector<Window> published_;
  uint64_t unexplained_ = 0;
};

// +ingress_loop= replaces the INGRESS_LOOP setting for a diagnostic run
uint32_t ingress_loop(const RunOptions& options) {
  constexpr const char* kName = "+ingress_loop=";
  for (int i = 1; i < options.argc; ++i)
    if (std::strncmp(options.argv[i], kName, std::strlen(kName)) == 0)
      return static_cast<uint32_t>(std::strtoul(options.argv[i] + std::strlen(kName), nullptr, 0));
  return 0;
}

uint32_t read_word(Bench& bench, uint32_t address) {
  const auto read = bench.apb.read(address);
  if (!bench.complete(read) || read->error) {
    checks().fail(bench.dut.cycle(), "apb", format("read of 0x%03x failed", address));
    return 0;
  }
  return read->read_data;
}

bool await_update(Bench& bench, uint64_t budget) {
  const uint64_t end = bench.dut.cycle() + budget;
  while (bench.running() && bench.dut.cycle() < end) {
    if (read_word(bench, MKB_STATUS) & MKB_ST_MONITOR_UPDATE) {
      bench.complete(bench.apb.write(MKB_STATUS, MKB_ST_MONITOR_UPDATE));
      return true;
    }
    bench.run(kPollCycles);
  }
  checks().fail(bench.dut.cycle(), "monitor", "no monitor update in time");
  return false;
}

struct WindowResult {
  double sigma_p[kPols];
  double sigma_n[kPols];
  uint32_t sigma_p_code[kPols];
  uint32_t sigma_n_code[kPols];
  ExactSums::Codes codes[kPols];
  int length[kPols];
  double alpha[kPols];
  double offset;
};

WindowResult read_results(Bench& bench) {
  WindowResult result{};
  const uint32_t sigma_p = read_word(bench, MKB_MON_SIGMA_P);
  const uint32_t sigma_n = read_word(bench, MKB_MON_SIGMA_N);
  const uint32_t length = read_word(bench, MKB_MON_IMPLIED_L);
  const uint32_t alpha = read_word(bench, MKB_MON_IMPLIED_ALPHA);
  const uint32_t offset = read_word(bench, MKB_MON_OFFSET);
  const uint32_t noise_var = read_word(bench, MKB_MON_NOISE_VAR);
  const uint32_t phase_var = read_word(bench, MKB_MON_PHASE_VAR);
  const uint32_t evm = read_word(bench, MKB_MON_EVM);
  const uint32_t snr = read_word(bench, MKB_MON_SNR);
  const uint32_t llr_scale = read_word(bench, MKB_MON_LLR_SCALE);
  result.codes[0] = {MKB_MON_LOW(noise_var), MKB_MON_LOW(evm), MKB_MON_LOW(snr), MKB_MON_LOW(llr_scale),
                     MKB_MON_LOW(sigma_n)};
  result.codes[1] = {MKB_MON_HIGH(noise_var), MKB_MON_HIGH(evm), MKB_MON_HIGH(snr), MKB_MON_HIGH(llr_scale),
                     MKB_MON_HIGH(sigma_n)};
  result.sigma_p_code[0] = MKB_MON_LOW(sigma_p);
  result.sigma_p_code[1] = MKB_MON_HIGH(sigma_p);
  result.sigma_n_code[0] = MKB_MON_LOW(sigma_n);
  result.sigma_n_code[1] = MKB_MON_HIGH(sigma_n);
  result.length[0] = static_cast<int>(MKB_MON_L_X(length));
  result.length[1] = static_cast<int>(MKB_MON_L_Y(length));
  result.alpha[0] = MKB_MON_LOW(alpha) / 32768.0;
  result.alpha[1] = MKB_MON_HIGH(alpha) / 32768.0;
  for (int pol = 0; pol < kPols; ++pol) {
    result.sigma_p[pol] = result.sigma_p_code[pol] * kSigmaPLsb;
    result.sigma_n[pol] = result.sigma_n_code[pol] * kSigmaNLsb;
  }
  result.offset = static_cast<int32_t>(offset) * kOffsetLsb;
  checks().info(format("window: sigma_p^2 %.3g/%.3g sigma_n^2 %.4g/%.4g L %d/%d alpha %.4f/%.4f offset %.3g, "
                       "error power %.4g/%.4g, phase variance %.3g/%.3g",
                       result.sigma_p[0], result.sigma_p[1], result.sigma_n[0], result.sigma_n[1], result.length[0],
                       result.length[1], result.alpha[0], result.alpha[1], result.offset,
                       MKB_MON_LOW(noise_var) * kSigmaNLsb, MKB_MON_HIGH(noise_var) * kSigmaNLsb,
                       std::ldexp(MKB_MON_LOW(phase_var), -20), std::ldexp(MKB_MON_HIGH(phase_var), -20)));
  return result;
}

// implied L and alpha against the closed forms at the reported ratio, within one table step
void check_implied(Bench& bench, const WindowResult& result, int pol, int length) {
  const uint64_t ratio256 = divide(result.sigma_n_code[pol], uint64_t{result.sigma_p_code[pol]} << 16, 32);
  const double ratio = ratio256 / 256.0;
  const int closed = std::clamp(static_cast<int>(std::ceil(0.25 * std::sqrt(1.0 + 24.0 * ratio) - 0.75)), 1, 32);
  if (std::abs(result.length[pol] - closed) > 1)
    checks().fail(bench.dut.cycle(), "monitor",
                  format("pol %d implied L %d against %d at ratio %.2f", pol, result.length[pol], closed, ratio));
  double low = 0.0;
  double high = 0.0;
  cell_edges(ratio256, low, high);
  const double alpha_low = best_alpha(length, low) - 1.0 / 256;
  const double alpha_high = best_alpha(length, high) + 1.0 / 256;
  if (result.alpha[pol] < alpha_low || result.alpha[pol] > alpha_high)
    checks().fail(bench.dut.cycle(), "monitor",
                  format("pol %d implied alpha %.4f outside %.4f .. %.4f at ratio %.2f, L %d", pol, result.alpha[pol],
                         alpha_low, alpha_high, ratio, length));
}

bool within(Bench& bench, const char* what, double estimate, double expected, double tolerance) {
  checks().info(format("%s %.4g against %.4g, tolerance %.3g", what, estimate, expected, tolerance));
  if (std::abs(estimate - expected) <= tolerance) return true;
  checks().fail(bench.dut.cycle(), "monitor",
                format("%s %.4g against %.4g +- %.3g", what, estimate, expected, tolerance));
  return false;
}

// Locks on the channel with the frequency-offset unit held at a zero step, so
// the phase at the carrier recovery input is the channel's own, and averages
// the estimates of the windows after the first complete one. Both
// polarizations see the same laser, so only the windows count as independent.
void run_case(const RunOptions& options, const MonitorCase& test, bool check_estimates, bool check_offset) {
  constexpr int kCprLength = 10;
  const ChannelConfig channel = monitor_channel(test, options.seed);
  const uint64_t budget = kLockCycles + (kMeasuredWindows + 3) * kWindowBeats + 4096;
  Bench bench(options, channel, budget + kSettleCycles);
  WindowMeter meter(bench.adc, test.modulation);
  checks().info(format("%s at %.1f dB, sigma_p^2 %.1e, offset %.1e", name_of(test.modulation), test.snr_db,
                       test.phase_var, test.offset));

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  program_modulation(bench, test.modulation);
  if (const uint32_t loop = ingress_loop(options)) bench.apb.write(MKB_INGRESS_LOOP, loop);
  bench.apb.write(MKB_FOE_STEP, MKB_FOE_STEP_OVERRIDE);
  if (!bench.complete(bench.apb.write(MKB_MONITOR_WINDOW, kWindowLog2))) return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);

  const uint64_t lock_end = bench.dut.cycle() + kLockCycles;
  while (MKB_STATE_ACQ(read_word(bench, MKB_STATE)) != MKB_ACQ_LOCKED) {
    if (!bench.running()) return;
    if (bench.dut.cycle() >= lock_end) {
      checks().fail(bench.dut.cycle(), "monitor", "no lock within 2^17 symbols");
      return;
    }
    bench.run(kPollCycles);
  }
  checks().info(format("locked after %llu cycles", static_cast<unsigned long long>(bench.dut.cycle())));

  // Results come up to kResultDelay cycles after the last beat of their
  // window, so the first update after the lock can still be the window before
  // it and the second the window open at lock, which may hold acquisition.
  // Both are dropped.
  bench.complete(bench.apb.write(MKB_STATUS, MKB_ST_MONITOR_UPDATE));
  for (int dropped = 0; dropped < 2; ++dropped)
    if (!await_update(bench, 2 * kWindowBeats + 2048)) return;

  // every poll that sees an update must find exactly one more published window
  std::vector<WindowResult> results;
  std::vector<WindowMeter::Window> measured;
  size_t seen = meter.published().size();
  for (int window = 0; window < kMeasuredWindows; ++window) {
    if (!await_update(bench, kWindowBeats + 2048)) return;
    results.push_back(read_results(bench));
    if (meter.published().size() != seen + 1 || meter.unexplained_updates() > 0) {
      checks().fail(bench.dut.cycle(), "monitor",
                    format("%zu windows published at the monitor input since the last read, %llu updates without "
                           "a measured window",
                           meter.published().size() - seen,
                           static_cast<unsigned long long>(meter.unexplained_updates())));
      return;
    }
    seen = meter.published().size();
    measured.push_back(meter.published().back());
  }

  // additive noise of the channel and of the 8-bit ADC, referred to one symbol
  const double sigma_n2 = std::pow(10.0, -test.snr_db / 10.0) + 1.0 / (12.0 * channel.adc_gain * channel.adc_gain);
  checks().info(format("channel and ADC noise %.4g", sigma_n2));

  for (const WindowMeter::Window& window : measured) {
    const uint64_t delay = window.update - window.close;
    checks().info(format("window published %llu cycles after its last beat, %d beats, %d with lane 1 sampled, "
                         "%d unmatched; at the carrier recovery input radial noise %.4g/%.4g against the decided "
                         "point (%d/%d decision errors), %.4g/%.4g against the sent point, tangential %.4g/%.4g, "
                         "both parts %.4g/%.4g, signal power %.4f/%.4f",
                         static_cast<unsigned long long>(delay), window.samples, window.lane_one, window.unmatched,
                         window.reference[0], window.reference[1], window.errors[0], window.errors[1],
                         window.sent[0], window.sent[1], window.tangential[0], window.tangential[1],
                         window.variance[0], window.variance[1], window.gain[0], window.gain[1]));
    if (delay > kResultDelay)
      checks().fail(bench.dut.cycle(), "monitor",
                    format("results published %llu cycles after the last beat of their window, limit %llu",
                           static_cast<unsigned long long>(delay), static_cast<unsigned long long>(kResultDelay)));
  }

  // codes defined exactly by the chapter, against the symbols, decisions and
  // sample lanes of each window at the monitor input
  int compared = 0;
  int differ = 0;
  for (size_t window = 0; window < measured.size(); ++window)
    for (int pol = 0; pol < kPols; ++pol) {
      const ExactSums::Codes& got = results[window].codes[pol];
      const ExactSums::Codes& expected = measured[window].codes[pol];
      const struct {
        const char* name;
        uint32_t got;
        uint32_t expected;
      } fields[] = {{"noise_var", got.noise_var, expected.noise_var},
                    {"evm", got.evm, expected.evm},
                    {"snr", got.snr, expected.snr},
                    {"llr_scale", got.llr_scale, expected.llr_scale},
                    {"sigma_n", got.sigma_n, expected.sigma_n}};
      for (const auto& field : fields) {
        ++compared;
        if (field.got == field.expected) continue;
        ++differ;
        checks().fail(bench.dut.cycle(), "monitor",
                      format("%s of window %zu pol %d is 0x%04x, the monitor input gives 0x%04x", field.name, window,
                             pol, field.got, field.expected));
      }
    }
  checks().info(format("%d codes compared with the monitor input, %d differ", compared, differ));

  // The monitor estimates the noise at its own input, after the equalizer,
  // over the symbols of its window. The channel phase leaves out the carrier
  // offset, so this is measured only without one.
  double input_noise = 0.0;
  if (check_estimates) {
    bool known = test.offset == 0.0;
    for (const WindowMeter::Window& window : measured)
      known = known && window.samples == kWindowBeats && window.unmatched == 0;
    if (!known) {
      checks().fail(bench.dut.cycle(), "monitor", "noise at the carrier recovery input not known for every window");
      return;
    }
    for (const WindowMeter::Window& window : measured)
      for (int pol = 0; pol < kPols; ++pol) input_noise += window.reference[pol] / (kPols * measured.size());
  }
  double sigma_p = 0.0;
  double sigma_n = 0.0;
  double offset = 0.0;
  for (const WindowResult& result : results) {
    for (int pol = 0; pol < kPols; ++pol) {
      sigma_p += result.sigma_p[pol];
      sigma_n += result.sigma_n[pol];
      check_implied(bench, result, pol, kCprLength);
    }
    offset += result.offset;
  }
  const double count = kPols * results.size();
  const double windows = std::sqrt(static_cast<double>(results.size()));
  if (check_estimates)
    within(bench, "sigma_p^2", sigma_p / count, test.phase_var,
           kDeviations * sigma_p_deviation(test.modulation, test.phase_var, sigma_n2) / windows + kSigmaPLsb);
  if (check_estimates)
    for (size_t window = 0; window < measured.size(); ++window)
      for (int pol = 0; pol < kPols; ++pol) {
        const double reference = measured[window].reference[pol];
        within(bench, format("sigma_n^2 of window %zu pol %d", window, pol).c_str(), results[window].sigma_n[pol],
               reference, kDeviations * reference * std::sqrt(2.0 / kWindowBeats) + kSigmaNLsb);
      }
  if (check_estimates)
    within(bench, "sigma_n^2", sigma_n / count, input_noise,
           kDeviations * input_noise * std::sqrt(2.0 / (kPols * kWindowBeats)) / windows + kSigmaNLsb);
  if (check_offset)
    within(bench, "offset", offset / results.size(), test.offset,
           kDeviations * drift_deviation(test.modulation, test.phase_var, sigma_n2) / (2.0 * M_PI) / windows +
               kOffsetLsb);
}

void run_grid(const RunOptions& options, Modulation modulation) {
  for (const double phase_var : {1e-3, 1e-4})
    for (const double snr_db : {15.0, 20.0}) run_case(options, {modulation, snr_db, phase_var, 0.0}, true, true);
}

// capture slot of one 12-bit component, as the capture chapter gives it
uint32_t capture_component(int64_t value) {
  const int64_t scaled = static_cast<int64_t>(std::floor((value + 2) / 4.0));
  return static_cast<uint32_t>(std::clamp<int64_t>(scaled, -128, 127)) & 0xff;
}

uint32_t capture_word(const CprTapBeat& beat, int lane) {
  return capture_component(beat.z[0][lane].re) | capture_component(beat.z[0][lane].im) << 8 |
         capture_component(beat.z[1][lane].re) << 16 | capture_component(beat.z[1][lane].im) << 24;
}

bool await_lock(Bench& bench, uint64_t budget) {
  const uint64_t end = bench.dut.cycle() + budget;
  while (MKB_STATE_ACQ(read_word(bench, MKB_STATE)) != MKB_ACQ_LOCKED) {
    if (!bench.running()) return false;
    if (bench.dut.cycle() >= end) {
      checks().fail(bench.dut.cycle(), "capture", "no lock within 2^17 symbols");
      return false;
    }
    bench.run(kPollCycles);
  }
  return true;
}

// capture chapter: 4,096 symbols, one RAM word per beat
constexpr int kCaptureSymbols = 4096;
constexpr int kCaptureBeats = kCaptureSymbols / kLanes;
constexpr uint64_t kFillLimit = 4 * kCaptureBeats + 4096;

// carrier recovery latency, ports to ports (carrier recovery chapter)
constexpr uint64_t kCprLatency = kLanes == 4 ? 77 : kLanes == 16 ? 84 : 92;
static_assert(kLanes == 4 || kLanes == 16 || kLanes == 64, "no latency figures for this lane count");

// Edges at which valid beats enter the carrier recovery. A beat there is at
// the capture tap kCprLatency edges later, so the end of a fill is known
// ahead of time.
class CprInputClock {
 public:
  explicit CprInputClock(Bench& bench) : bench_(bench) {
    on_cpr_input([this](const CprInput&) { edges_.push_back(bench_.dut.cycle()); });
  }
  ~CprInputClock() { on_cpr_input(nullptr); }

  // edge at which the last word of a fill triggered at trigger_edge is
  // written, or 0 while too few beats have entered
  uint64_t last_write(uint64_t trigger_edge) const {
    int count = 0;
    for (uint64_t edge : edges_) {
      if (edge + kCprLatency < trigger_edge + 2) continue;
      if (++count == kCaptureBeats) return edge + kCprLatency + 1;
    }
    return 0;
  }

 private:
  Bench& bench_;
  std::vector<uint64_t> edges_;
};

// A data read in the clock the fill starts: with start_clock the setup phase
// is the clock in which the trigger reaches the buffer, which must still
// answer with the old word at CAPTURE_ADDR (old_word, if known); otherwise it
// is the first clock of the fill, which must get PSLVERR and read 0.
// Returns the edge at which the trigger write completed.
uint64_t start_capture(Bench& bench, bool start_clock, const uint32_t* old_word) {
  bench.apb.write(MKB_CAPTURE_CMD, MKB_CAPTURE_CMD_ARM);
  const auto trigger = bench.apb.write(MKB_CAPTURE_CMD, MKB_CAPTURE_CMD_TRIGGER);
  std::shared_ptr<ApbTransfer> edge_read;
  if (start_clock) edge_read = bench.apb.read(MKB_CAPTURE_DATA);
  if (!bench.complete(trigger)) return 0;
  if (!start_clock) edge_read = bench.apb.read(MKB_CAPTURE_DATA);
  if (!bench.complete(edge_read)) return 0;
  const uint64_t trigger_edge = trigger->end_cycle;

  // the command reaches the buffer in the clock after the access phase
  const uint64_t setup = trigger_edge + (start_clock ? 1 : 2);
  if (edge_read->setup_cycle != setup) {
    checks().fail(edge_read->setup_cycle, "capture",
                  format("read set up at edge %llu, not %llu", static_cast<unsigned long long>(edge_read->setup_cycle),
                         static_cast<unsigned long long>(setup)));
  } else if (start_clock) {
    if (edge_read->error || (old_word && edge_read->read_data != *old_word))
      checks().fail(edge_read->end_cycle, "capture",
                    format("read in the trigger clock returned 0x%08x%s, old word 0x%08x", edge_read->read_data,
                           edge_read->error ? " with PSLVERR" : "", old_word ? *old_word : 0));
  } else if (!edge_read->error || edge_read->read_data != 0) {
    checks().fail(edge_read->end_cycle, "capture",
                  format("read in the first clock of the fill returned 0x%08x%s", edge_read->read_data,
                         edge_read->error ? "" : " without PSLVERR"));
  }

  bench.run(4);
  const auto status = bench.apb.read(MKB_CAPTURE_STATUS);
  const auto during = bench.apb.read(MKB_CAPTURE_DATA);
  if (!bench.complete(during)) return 0;
  if (!(status->read_data & MKB_CAPTURE_FILLING))
    checks().fail(status->end_cycle, "capture", format("CAPTURE_STATUS 0x%x after the trigger", status->read_data));
  else if (!during->error || during->read_data != 0)
    checks().fail(during->end_cycle, "capture",
                  format("data read during the fill returned 0x%08x%s", during->read_data,
                         during->error ? "" : " without PSLVERR"));
  return trigger_edge;
}

// A data read of the last symbol in the clock of the last write, which must
// get PSLVERR, or in the clock after it, which must return that word. The
// word is checked against the tap once the buffer has been read.
struct EndRead {
  std::shared_ptr<ApbTransfer> read;
  bool after = false;
};

EndRead end_capture(Bench& bench, const CprInputClock& clock, uint64_t trigger_edge, bool after) {
  EndRead end;
  end.after = after;
  const uint64_t limit = bench.dut.cycle() + kFillLimit;
  uint64_t last = 0;
  if (!bench.complete(bench.apb.write(MKB_CAPTURE_ADDR, kCaptureSymbols - 1))) return end;
  if (!bench.run_until([&] { return (last = clock.last_write(trigger_edge)) != 0; }, limit - bench.dut.cycle(),
                       "capture: too few beats entered the carrier recovery to end the fill"))
    return end;
  const uint64_t setup = last + (after ? 1 : 0);
  if (bench.dut.cycle() >= setup) {
    checks().fail(bench.dut.cycle(), "capture", "end of the fill known too late to place the read");
    return end;
  }
  bench.run(setup - 1 - bench.dut.cycle());
  end.read = bench.apb.read(MKB_CAPTURE_DATA);
  if (!bench.complete(end.read)) return end;
  if (end.read->setup_cycle != setup) {
    checks().fail(end.read->setup_cycle, "capture", "read at the end of the fill not placed");
    return end;
  }
  if (!after && (!end.read->error || end.read->read_data != 0))
    checks().fail(end.read->end_cycle, "capture",
                  format("read in the clock of the last write returned 0x%08x%s", end.read->read_data,
                         end.read->error ? "" : " without PSLVERR"));
  if (after && end.read->error)
    checks().fail(end.read->end_cycle, "capture", "read in the clock after the last write got PSLVERR");
  return end;
}

// Reads the whole buffer and compares it with the carrier recovery output
// beats that the tap saw from two edges after the trigger write on. Returns
// the expected words.
std::vector<uint32_t> check_capture(Bench& bench, uint64_t trigger_edge, const char* which,
                                    const EndRead* end = nullptr) {
  const uint64_t limit = bench.dut.cycle() + kFillLimit;
  while ((read_word(bench, MKB_CAPTURE_STATUS) & MKB_CAPTURE_DONE) == 0) {
    if (!bench.running()) return {};
    if (bench.dut.cycle() >= limit) {
      checks().fail(bench.dut.cycle(), "capture", format("%s capture never done", which));
      return {};
    }
    bench.run(kPollCycles);
  }
  bench.complete(bench.apb.write(MKB_CAPTURE_ADDR, 0));
  std::vector<std::shared_ptr<ApbTransfer>> reads;
  for (int symbol = 0; symbol < kCaptureSymbols; ++symbol) {
    reads.push_back(bench.apb.read(MKB_CAPTURE_DATA));
    if (symbol % 32 == 31 && !bench.complete(reads.back())) return {};
  }

  // tap calls of this bench run one per edge, after those of earlier benches
  const uint64_t base = cpr_tap_calls() - bench.dut.cycle();
  const auto& beats = cpr_tap_recorded();
  size_t first = 0;
  while (first < beats.size() && beats[first].call - base - 1 < trigger_edge + 2) ++first;
  if (beats.size() < first + kCaptureBeats) {
    checks().fail(bench.dut.cycle(), "capture", format("%s capture: only %zu tap beats after the trigger", which,
                                                       beats.size() - first));
    return {};
  }
  std::vector<uint32_t> expected(kCaptureSymbols);
  int differ = 0;
  for (int symbol = 0; symbol < kCaptureSymbols; ++symbol) {
    expected[symbol] = capture_word(beats[first + symbol / kLanes], symbol % kLanes);
    const auto& read = *reads[symbol];
    if (read.error || read.read_data != expected[symbol]) {
      if (differ == 0)
        checks().fail(read.end_cycle, "capture",
                      format("%s capture symbol %d reads 0x%08x%s, tap gives 0x%08x", which, symbol, read.read_data,
                             read.error ? " with PSLVERR" : "", expected[symbol]));
      ++differ;
    }
  }
  checks().info(format("%s capture: %d symbols read, %d differ from the tap", which, kCaptureSymbols, differ));

  // the last beat stored is the one the read at the end of the fill was timed on
  const uint64_t last_edge = beats[first + kCaptureBeats - 1].call - base - 1;
  if (end && end->read) {
    const uint64_t setup = end->read->setup_cycle;
    if (setup != last_edge + 1 + (end->after ? 1 : 0))
      checks().fail(setup, "capture",
                    format("%s capture: last beat at the tap at edge %llu, read at the end set up at %llu", which,
                           static_cast<unsigned long long>(last_edge), static_cast<unsigned long long>(setup)));
    else if (end->after && end->read->read_data != expected[kCaptureSymbols - 1])
      checks().fail(end->read->end_cycle, "capture",
                    format("%s capture: read in the clock after the last write returned 0x%08x, tap gives 0x%08x",
                           which, end->read->read_data, expected[kCaptureSymbols - 1]));
    checks().info(format("%s capture: read of the last symbol set up %s the last write", which,
                         end->after ? "in the clock after" : "in the clock of"));
  }
  return expected;
}

}  // namespace

// Design review finding 8: captures while traffic runs and the output stalls,
// reads in the clocks where a fill starts and ends and during each fill, a
// re-arm, and a software reset during a fill.
void test_capture(const RunOptions& options) {
  constexpr uint32_t kOldSymbol = 1234;
  const MonitorCase traffic{Modulation::qpsk, 20.0, 1e-4, 0.0};
  const ChannelConfig channel = monitor_channel(traffic, options.seed);
  // Each capture waits at most its fill limit twice and reads every symbol
  // over APB, which takes the same clocks at every build, so the watchdog
  // counts them apart from the two lock budgets.
  constexpr uint64_t kCaptureCycles = 2 * kFillLimit + 2 * kCaptureSymbols + kPollCycles;
  Bench bench(options, channel,
              kStartCycles + 2 * (kLockCycles + kPollCycles) + 2 * kCprLatency + 3 * kCaptureCycles);
  ReadyPolicy ready;
  ready.burst_min = 1;
  ready.burst_max = 6;
  ready.gap_min = 20;
  ready.gap_max = 60;
  bench.sink.set_policy(ready);

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  program_modulation(bench, traffic.modulation);
  if (!bench.complete(bench.apb.write(MKB_CAPTURE_CTRL, MKB_CAPTURE_ENABLE | MKB_CAPTURE_SOURCE_CPR |
                                                            MKB_CAPTURE_TRIG_SOFTWARE)))
    return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  if (!await_lock(bench, kLockCycles)) return;

  CprInputClock clock(bench);
  bench.run(2 * kCprLatency);
  cpr_tap_record(true);
  uint64_t trigger_edge = start_capture(bench, false, nullptr);
  EndRead end = end_capture(bench, clock, trigger_edge, false);
  const std::vector<uint32_t> first = check_capture(bench, trigger_edge, "first", &end);
  if (first.empty()) return;

  // the read in the trigger clock still sees the first capture
  bench.complete(bench.apb.write(MKB_CAPTURE_ADDR, kOldSymbol));
  cpr_tap_record(true);
  trigger_edge = start_capture(bench, true, &first[kOldSymbol]);
  end = end_capture(bench, clock, trigger_edge, true);
  check_capture(bench, trigger_edge, "re-armed", &end);

  // a software reset in mid-fill ends it, and the datapath locks again
  start_capture(bench, false, nullptr);
  bench.run(64);
  bench.complete(set_datapath_reset(bench, true));
  bench.run(16);
  const uint32_t status = read_word(bench, MKB_CAPTURE_STATUS);
  if (status & (MKB_CAPTURE_ARMED | MKB_CAPTURE_FILLING | MKB_CAPTURE_DONE))
    checks().fail(bench.dut.cycle(), "capture", format("CAPTURE_STATUS 0x%x during the software reset", status));
  bench.complete(set_datapath_reset(bench, false));
  bench.sink.expect_discontinuity();
  if (!await_lock(bench, kLockCycles)) return;
  cpr_tap_record(true);
  check_capture(bench, start_capture(bench, false, nullptr), "after reset");
  cpr_tap_record(false);
}

void test_monitor_qpsk(const RunOptions& options) { run_grid(options, Modulation::qpsk); }

void test_monitor_qam16(const RunOptions& options) { run_grid(options, Modulation::qam16); }

// The offset stays inside the estimator's range, where 257 steps of drift and
// four deviations of the lag-257 increment stay within 3/8 of a turn.
void test_monitor_offset(const RunOptions& options) {
  for (const double offset : {3e-4, -3e-4}) run_case(options, {Modulation::qpsk, 20.0, 1e-4, offset}, false, true);
}

}  // namespace mkb
