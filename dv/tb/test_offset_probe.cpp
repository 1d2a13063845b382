#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "foe_watch.h"
#include "regmap.h"
#include "svdpi.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

using Sample = std::complex<double>;

constexpr int kWindow = 1024;
constexpr int kSearch = 40;
constexpr int kNcoTurn = 1 << 20;

const char* plusarg_string(const RunOptions& options, const char* name) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < options.argc; ++i) {
    const char* arg = options.argv[i];
    if (arg[0] == '+' && std::strncmp(arg + 1, name, length) == 0 && arg[1 + length] == '=') return arg + 2 + length;
  }
  return nullptr;
}

// carrier phase of every transmitted symbol, the offset's rotation included
class PhaseHistory {
 public:
  PhaseHistory(AdcDriver& adc, double offset) : adc_(adc), offset_(offset) {
    period_ = 1.0 / (1.0 + adc.channel().config().tx_clock_ppm * 1e-6);
    adc_.channel().on_phase([this](int64_t symbol, double phase) {
      if (phases_.empty()) first_ = symbol;
      phases_.push_back(phase);
      if (keep_all_) all_.push_back(phase);
      if (phases_.size() > kHistory) {
        phases_.pop_front();
        ++first_;
      }
    });
  }

  ~PhaseHistory() { adc_.channel().on_phase(nullptr); }

  PhaseHistory(const PhaseHistory&) = delete;
  PhaseHistory& operator=(const PhaseHistory&) = delete;

  void keep_all() { keep_all_ = true; }
  const std::vector<double>& all() const { return all_; }

  bool at(int64_t symbol, double& phase) const {
    if (symbol < first_ || symbol >= first_ + static_cast<int64_t>(phases_.size())) return false;
    const double turns = offset_ * period_ * static_cast<double>(symbol);
    phase = phases_[static_cast<size_t>(symbol - first_)] + 2.0 * M_PI * (turns - std::floor(turns));
    return true;
  }

  double period() const { return period_; }

 private:
  static constexpr size_t kHistory = 1 << 17;

  AdcDriver& adc_;
  double offset_;
  double period_ = 1.0;
  std::deque<double> phases_;
  int64_t first_ = 0;
  bool keep_all_ = false;
  std::vector<double> all_;
};

// Error power of one tap against the sent symbols after the known phase is
// taken out. The complex gain of each output polarization on its stronger
// transmitted polarization is fitted per window of kWindow symbols, so the
// equalizer's own phase and gain do not count, and every other departure
// from the sent symbol does.
class ErrorMeter {
 public:
  ErrorMeter(Bench& bench, const PhaseHistory& phases)
      : bench_(bench), phases_(phases), lane_error_(kLanes, 0.0), lane_count_(kLanes, 0.0) {}

  // turn is the phase taken off the sent symbol's carrier phase, in turns
  void add(const FoeBeat& beat, const std::vector<double>& turn) {
    if (!on_) return;
    for (int lane = 0; lane < kLanes; ++lane) {
      Entry entry;
      entry.tag = static_cast<int64_t>(beat.tag) + lane;
      entry.lane = lane;
      entry.turn = turn.empty() ? 0.0 : turn[lane];
      for (int pol = 0; pol < kPols; ++pol)
        entry.y[pol] = Sample(static_cast<double>(beat.symbol[pol][lane].re), static_cast<double>(beat.symbol[pol][lane].im));
      pending_.push_back(entry);
    }
    if (pending_.size() >= kWindow) {
      measure();
      pending_.clear();
    }
  }

  void start() { on_ = true; }
  void stop() {
    on_ = false;
    pending_.clear();
  }

  int windows() const { return windows_; }

  // windows whose sent symbols lay a symbol from those of the window before
  int moves() const { return moves_; }

  double power_db(int pol) const { return 10.0 * std::log10(error_[pol] / signal_[pol]); }
  double total_db() const { return 10.0 * std::log10((error_[0] + error_[1]) / (signal_[0] + signal_[1])); }
  // error power of every four windows in turn
  std::string timeline() const {
    std::string text;
    for (size_t first = 0; first < history_.size(); first += 4) {
      double error = 0.0;
      double signal = 0.0;
      for (size_t i = first; i < std::min(first + 4, history_.size()); ++i) {
        error += history_[i].first;
        signal += history_[i].second;
      }
      text += format("%s%.2f", text.empty() ? "" : " ", 10.0 * std::log10(error / signal));
    }
    return text;
  }

  double crosstalk_db() const { return 10.0 * std::log10((cross_[0] + cross_[1]) / (signal_[0] + signal_[1])); }

  // Power of the lanes in four equal groups, first lanes first, against the
  // mean power of all sent symbols. Pilots keep their lanes from superframe
  // to superframe, so the lane's own sent power would favour their lanes.
  std::string lane_groups() const {
    std::string text;
    const int group = std::max(1, kLanes / 4);
    for (int first = 0; first < kLanes; first += group) {
      double error = 0.0;
      double count = 0.0;
      for (int lane = first; lane < first + group; ++lane) {
        error += lane_error_[lane];
        count += lane_count_[lane];
      }
      text += format("%s%.2f", text.empty() ? "" : " ", lane_db(error, count));
    }
    return text;
  }

  std::string worst_lanes() const {
    int best = 0;
    int worst = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const double ratio = lane_error_[lane] / lane_count_[lane];
      if (ratio < lane_error_[best] / lane_count_[best]) best = lane;
      if (ratio > lane_error_[worst] / lane_count_[worst]) worst = lane;
    }
    return format("best lane %d %.2f, worst lane %d %.2f", best, lane_db(lane_error_[best], lane_count_[best]), worst,
                  lane_db(lane_error_[worst], lane_count_[worst]));
  }

 private:
  struct Entry {
    int64_t tag;
    int lane;
    double turn;
    std::array<Sample, kPols> y;
  };

  struct Fit {
    bool complete = false;
    double score = 0.0;
    std::array<int, kPols> sent{};
    std::array<Sample, kPols> gain{};
    std::array<Sample, kPols> other{};
  };

  // every entry turned back by the carrier phase of its sent symbol, with both sent symbols
  bool derotated(int64_t shift, std::vector<std::array<Sample, kPols>>& y, std::vector<std::array<cplx, kPols>>& sent) {
    y.clear();
    sent.clear();
    for (const Entry& entry : pending_) {
      const int64_t symbol = entry.tag + shift;
      double phase = 0.0;
      if (symbol < 0 || !phases_.at(symbol, phase)) return false;
      const Sample turn = std::polar(1.0, -(phase - 2.0 * M_PI * entry.turn));
      y.push_back({entry.y[0] * turn, entry.y[1] * turn});
      sent.push_back(bench_.adc.transmitter().symbol(symbol));
    }
    return true;
  }

  Fit fit(const std::vector<std::array<Sample, kPols>>& y, const std::vector<std::array<cplx, kPols>>& sent) const {
    Fit result;
    std::array<std::array<Sample, kPols>, kPols> cross{};
    std::array<double, kPols> sent_power{};
    std::array<double, kPols> out_power{};
    for (size_t i = 0; i < y.size(); ++i)
      for (int p = 0; p < kPols; ++p) {
        out_power[p] += std::norm(y[i][p]);
        sent_power[p] += std::norm(sent[i][p]);
        for (int q = 0; q < kPols; ++q) cross[p][q] += y[i][p] * std::conj(Sample(sent[i][q]));
      }
    for (int p = 0; p < kPols; ++p) {
      const int q = std::norm(cross[p][0]) / sent_power[0] >= std::norm(cross[p][1]) / sent_power[1] ? 0 : 1;
      result.sent[p] = q;
      result.gain[p] = cross[p][q] / sent_power[q];
      result.other[p] = cross[p][1 - q] / sent_power[1 - q];
      result.score += std::norm(cross[p][q]) / (sent_power[q] * out_power[p]);
    }
    result.complete = true;
    return result;
  }

  void measure() {
    std::vector<std::array<Sample, kPols>> y;
    std::vector<std::array<cplx, kPols>> sent;
    Fit best;
    int64_t best_shift = 0;

    // the first window searches the tag's place among the sent symbols, the
    // later ones follow it by a symbol either way
    double first_time = 0.0;
    if (!bench_.adc.tx_time(static_cast<uint64_t>(pending_.front().tag), first_time)) return;
    const int64_t centre = found_ ? shift_ : std::llround(first_time) - pending_.front().tag;
    const int64_t reach = found_ ? 1 : kSearch;
    for (int64_t shift = centre - reach; shift <= centre + reach; ++shift) {
      if (!derotated(shift, y, sent)) continue;
      const Fit candidate = fit(y, sent);
      if (!best.complete || candidate.score > best.score) {
        best = candidate;
        best_shift = shift;
      }
    }
    if (!best.complete) return;
    if (found_ && best_shift != shift_) ++moves_;
    found_ = true;
    shift_ = best_shift;
    derotated(shift_, y, sent);

    double window_error = 0.0;
    double window_signal = 0.0;
    for (size_t i = 0; i < y.size(); ++i)
      for (int p = 0; p < kPols; ++p) {
        const Sample gain = best.gain[p];
        const Sample expected = gain * Sample(sent[i][best.sent[p]]);
        const double error = std::norm(y[i][p] - expected) / std::norm(gain);
        const double signal = std::norm(sent[i][best.sent[p]]);
        error_[p] += error;
        signal_[p] += signal;
        cross_[p] += std::norm(best.other[p] / gain) * std::norm(sent[i][1 - best.sent[p]]);
        lane_error_[pending_[i].lane] += error;
        lane_count_[pending_[i].lane] += 1.0;
        symbols_ += 1.0;
        window_error += error;
        window_signal += signal;
      }
    history_.emplace_back(window_error, window_signal);
    ++windows_;
  }

  Bench& bench_;
  const PhaseHistory& phases_;
  bool on_ = false;
  std::vector<Entry> pending_;
  bool found_ = false;
  int64_t shift_ = 0;
  int moves_ = 0;
  int windows_ = 0;
  std::array<double, kPols> error_{};
  std::array<double, kPols> signal_{};
  std::array<double, kPols> cross_{};
  double lane_db(double error, double count) const {
    const double mean_signal = (signal_[0] + signal_[1]) / (symbols_ > 0 ? symbols_ : 1.0);
    return 10.0 * std::log10(error / (count * mean_signal));
  }

  double symbols_ = 0.0;
  std::vector<double> lane_error_;
  std::vector<double> lane_count_;
  std::vector<std::pair<double, double>> history_;
};

// strobe phase of every ADC beat against the channel's symbol instants
class StrobeMeter {
 public:
  void add(double first_symbol) {
    if (on_) times_.push_back(first_symbol - std::floor(first_symbol));
  }

  void start() { on_ = true; }
  void stop() { on_ = false; }

  bool empty() const { return times_.empty(); }

  // circular mean in symbols, and the rms and peak deviation from it
  void result(double& mean, double& rms, double& peak) const {
    Sample sum = 0.0;
    for (double t : times_) sum += std::polar(1.0, 2.0 * M_PI * t);
    mean = std::arg(sum) / (2.0 * M_PI);
    double square = 0.0;
    peak = 0.0;
    for (double t : times_) {
      double d = t - mean;
      d -= std::round(d);
      square += d * d;
      peak = std::max(peak, std::abs(d));
    }
    rms = std::sqrt(square / static_cast<double>(times_.size()));
  }

 private:
  bool on_ = false;
  std::vector<double> times_;
};

bool hold_ingress = false;
uint64_t hold_polls = 0;
uint64_t held_clocks = 0;

struct Freezes {
  bool ingress = false;
  bool timing = false;
  bool adapt = false;
  bool dd = false;
  bool nco = false;
};

Freezes parse_freezes(const char* text) {
  Freezes freezes;
  if (!text) return freezes;
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    if (item == "ingress") freezes.ingress = true;
    else if (item == "timing") freezes.timing = true;
    else if (item == "adapt") freezes.adapt = true;
    else if (item == "dd") freezes.dd = true;
    else if (item == "nco") freezes.nco = true;
    else if (item != "none") checks().fail(0, "offset probe", "unknown freeze " + item);
  }
  return freezes;
}

std::string freeze_names(const Freezes& freezes) {
  std::string text;
  auto add = [&](bool on, const char* name) {
    if (on) text += text.empty() ? name : std::string(",") + name;
  };
  add(freezes.ingress, "ingress");
  add(freezes.timing, "timing");
  add(freezes.adapt, "adapt");
  add(freezes.dd, "dd");
  add(freezes.nco, "nco");
  return text.empty() ? "none" : text;
}

// nearest NCO step to the channel's offset, in 2^-20 turn per symbol
int32_t exact_step(double offset, double period) {
  return static_cast<int32_t>(std::lround(offset * period * kNcoTurn));
}

bool apply_freezes(Bench& bench, const Freezes& freezes, double offset, const PhaseHistory& phases) {
  hold_ingress = freezes.ingress;
  if (freezes.timing) bench.adc.hold_period(phases.period());
  if (freezes.adapt && !write_register(bench, MKB_ADAPT_MU, 0)) return false;
  if (freezes.dd && !freezes.adapt &&
      !write_register(bench, MKB_ADAPT_MU, reset_value("ADAPT_MU").value & 0xffffu))
    return false;
  if (freezes.nco) {
    const auto step = static_cast<uint32_t>(exact_step(offset, phases.period())) & (kNcoTurn - 1);
    if (!write_register(bench, MKB_FOE_STEP, MKB_FOE_STEP_OVERRIDE | step)) return false;
  }
  return true;
}

}  // namespace

// The 16-QAM front-end case at one carrier offset (+offset=, a fraction of
// the symbol rate). Prints the error power at the equalizer and
// frequency-offset outputs, the strobe jitter, the bit errors and the slips
// over +frames= superframes. +freeze= lists the loops held from one
// superframe after the first output beat: ingress (I/Q and AGC, in a model
// built with PROBE_HOLD=1), timing (sampling at the channel's own rate),
// adapt (both step sizes zero), dd (the DD step zero) and nco (the exact
// step). The measurement starts one superframe after that. +dump=FOLDER
// writes the ADC record with the time of every beat, the sent symbols and the
// carrier phase for the float chain model.
void test_offset_probe(const RunOptions& options) {
  const char* offset_text = plusarg_string(options, "offset");
  const char* frames_text = plusarg_string(options, "frames");
  const char* folder = plusarg_string(options, "dump");
  const double offset = offset_text ? std::strtod(offset_text, nullptr) : 0.0;
  const uint64_t frames = frames_text ? std::strtoull(frames_text, nullptr, 0) : 8;
  const Freezes freezes = parse_freezes(plusarg_string(options, "freeze"));

  ChannelConfig channel = traffic_channel(Modulation::qam16, options.seed);
  channel.freq_offset = offset;
  checks().info(format("offset probe: %d lanes, seed %llu, offset %+.4f, freeze %s, %llu superframes", kLanes,
                       static_cast<unsigned long long>(options.seed), offset, freeze_names(freezes).c_str(),
                       static_cast<unsigned long long>(frames)));

  Bench bench(options, channel, kStartCycles + kFirstBeatCycles + (frames + 6) * kFrameCycles);
  PhaseHistory phases(bench.adc, offset);
  if (folder) phases.keep_all();
  ErrorMeter equalizer(bench, phases);
  ErrorMeter derotated(bench, phases);
  StrobeMeter strobes;
  int64_t last_step = 0;
  uint32_t last_phase = 0;

  std::ofstream samples;
  std::vector<double> times;
  const std::string stem = folder ? format("%s/offset%+.4f-seed%llu", folder, offset,
                                           static_cast<unsigned long long>(options.seed))
                                  : "";
  if (folder) {
    samples.open(stem + ".adc", std::ios::binary);
    if (!samples) {
      checks().fail(0, "offset probe", "cannot write " + stem + ".adc");
      return;
    }
  }
  bench.adc.on_beat([&](const AdcBeat& beat) {
    strobes.add(beat.first_symbol);
    if (!folder) return;
    times.push_back(beat.first_symbol);
    for (const auto& rail : beat.rail) samples.write(reinterpret_cast<const char*>(rail.data()), rail.size());
  });
  on_foe_beats([&](const FoeBeat& beat) { equalizer.add(beat, {}); },
               [&](const FoeBeat& beat) {
                 std::vector<double> turn(kLanes);
                 for (int lane = 0; lane < kLanes; ++lane)
                   turn[lane] = static_cast<double>((beat.nco_phase + static_cast<uint32_t>(lane * beat.nco_step)) &
                                                    (kNcoTurn - 1)) / kNcoTurn;
                 derotated.add(beat, turn);
                 last_step = beat.nco_step;
                 last_phase = beat.nco_phase;
               });

  // slips by polarization and superframe from the scoreboard
  std::map<std::pair<int64_t, int>, int> frame_errors;
  bool counting = false;
  bench.score.on_polarization_symbol([&](int64_t symbol, int pol, int errors) {
    if (counting && errors) frame_errors[{symbol / kSuperframe, pol}] += errors;
  });

  CaseSettings settings;
  settings.modulation = Modulation::qam16;
  StatusWatch watch(bench);
  auto finish = [&] {
    on_foe_beats(nullptr, nullptr);
    bench.adc.on_beat(nullptr);
    bench.score.on_polarization_symbol(nullptr);
  };
  if (!start_case(bench, channel, settings)) return finish();
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return finish();
  checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));
  if (!await_first_beat(bench) || !await_frames(bench, 1)) return finish();

  if (!apply_freezes(bench, freezes, offset, phases) || !await_frames(bench, 1)) return finish();
  uint32_t slips_before[kPols] = {};
  if (!read_register(bench, MKB_CNT_SLIP_X, slips_before[0]) || !read_register(bench, MKB_CNT_SLIP_Y, slips_before[1]))
    return finish();
  const size_t measure_beat = times.size();
  equalizer.start();
  derotated.start();
  strobes.start();
  bench.score.restart_counts();
  counting = true;
  if (!await_frames(bench, frames)) return finish();
  equalizer.stop();
  derotated.stop();
  strobes.stop();
  counting = false;
  const size_t end_beat = times.size();
  uint32_t slips_after[kPols] = {};
  if (!read_register(bench, MKB_CNT_SLIP_X, slips_after[0]) || !read_register(bench, MKB_CNT_SLIP_Y, slips_after[1]))
    return finish();
  finish();

  if (freezes.ingress && hold_polls == 0) {
    checks().fail(bench.dut.cycle(), "offset probe", "the ingress hold is not in this model, build it with PROBE_HOLD=1");
    return;
  }
  if (freezes.ingress) checks().info(format("I/Q and AGC loops held for %llu clocks", static_cast<unsigned long long>(held_clocks)));
  if (equalizer.windows() == 0 || derotated.windows() == 0 || strobes.empty()) {
    checks().fail(bench.dut.cycle(), "offset probe",
                  format("nothing measured: %d equalizer windows, %d frequency-offset windows", equalizer.windows(),
                         derotated.windows()));
    return;
  }

  double mean = 0.0;
  double rms = 0.0;
  double peak = 0.0;
  strobes.result(mean, rms, peak);
  const int32_t exact = exact_step(offset, phases.period());
  checks().info(format("equalizer error power %.2f dB (X %.2f, Y %.2f), crosstalk %.1f dB, lane quarters %s, %s, "
                       "%d windows, %d alignment moves",
                       equalizer.total_db(), equalizer.power_db(0), equalizer.power_db(1), equalizer.crosstalk_db(),
                       equalizer.lane_groups().c_str(), equalizer.worst_lanes().c_str(), equalizer.windows(),
                       equalizer.moves()));
  checks().info(format("frequency-offset error power %.2f dB (X %.2f, Y %.2f), lane quarters %s, %s",
                       derotated.total_db(), derotated.power_db(0), derotated.power_db(1),
                       derotated.lane_groups().c_str(), derotated.worst_lanes().c_str()));
  checks().info(format("equalizer error power per %d symbols: %s", 4 * kWindow, equalizer.timeline().c_str()));
  checks().info(format("NCO step %lld, exact %d, phase 0x%05x", static_cast<long long>(last_step), exact, last_phase));
  checks().info(format("strobe phase mean %+.4f symbol, jitter rms %.5f, peak %.4f symbol", mean, rms, peak));
  std::string bursts;
  for (const auto& [key, errors] : frame_errors)
    if (errors >= 40) bursts += format(" superframe %lld pol %c %d errors;", static_cast<long long>(key.first),
                                       key.second ? 'Y' : 'X', errors);
  checks().info(format("bits %llu, errors %llu, BER %.3e, slips X %u Y %u,%s", static_cast<unsigned long long>(bench.score.bits()),
                       static_cast<unsigned long long>(bench.score.bit_errors()), bench.score.ber(),
                       slips_after[0] - slips_before[0], slips_after[1] - slips_before[1],
                       bursts.empty() ? " no burst of 40 errors in a superframe" : bursts.c_str()));
  std::printf("probe lanes %d seed %llu offset %+.4f freeze %s eq %.3f foe %.3f eqX %.3f eqY %.3f jitter %.5f "
              "strobe %+.4f bits %llu errors %llu slips %u step %lld exact %d\n",
              kLanes, static_cast<unsigned long long>(options.seed), offset, freeze_names(freezes).c_str(),
              equalizer.total_db(), derotated.total_db(), equalizer.power_db(0), equalizer.power_db(1), rms, mean,
              static_cast<unsigned long long>(bench.score.bits()), static_cast<unsigned long long>(bench.score.bit_errors()),
              slips_after[0] - slips_before[0] + slips_after[1] - slips_before[1], static_cast<long long>(last_step), exact);

  if (!folder) return;
  samples.close();
  const int64_t first_symbol = std::max<int64_t>(static_cast<int64_t>(std::floor(times.front())) - 64, 0);
  const int64_t last_symbol = static_cast<int64_t>(std::ceil(times.back())) + kLanes + 64;
  const bool symbols = write_sent_symbols(bench.adc.transmitter(), stem + ".tx", first_symbol, last_symbol);
  std::ofstream carrier(stem + ".phase", std::ios::binary);
  const auto& all = phases.all();
  for (int64_t n = first_symbol; n < last_symbol; ++n) {
    const double phase = n < static_cast<int64_t>(all.size()) ? all[static_cast<size_t>(n)] : NAN;
    carrier.write(reinterpret_cast<const char*>(&phase), sizeof phase);
  }
  std::ofstream instants(stem + ".times", std::ios::binary);
  instants.write(reinterpret_cast<const char*>(times.data()), static_cast<std::streamsize>(times.size() * sizeof(double)));
  std::ofstream info(stem + ".txt");
  info.precision(17);
  info << "snr_db " << channel.snr_db << "\nlanes " << kLanes << "\nbeats " << times.size() << "\nlocked_beat "
       << measure_beat << "\nlocked_time " << times[measure_beat] << "\nfirst_symbol " << first_symbol
       << "\nadc_time " << times.front()
       << "\nend_time " << times[std::min(end_beat, times.size() - 1)] << "\noffset " << offset << "\nperiod "
       << phases.period() << "\nblock_bits " << bench.score.bits() << "\nblock_errors " << bench.score.bit_errors()
       << "\nblock_eq_db " << equalizer.total_db() << "\nblock_foe_db " << derotated.total_db() << "\n";
  if (!info || !symbols || !carrier || !instants) checks().fail(bench.dut.cycle(), "offset probe", "cannot write " + stem);
}

}  // namespace mkb

// polled every clock by the ingress hold, which only a PROBE_HOLD=1 model contains
extern "C" svBit mkb_probe_hold_ingress(svBit held) {
  ++mkb::hold_polls;
  mkb::held_clocks += held;
  return mkb::hold_ingress;
}
