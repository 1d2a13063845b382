#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "acq_watch.h"
#include "carrier_truth.h"
#include "check.h"
#include "cpr_vtap.h"
#include "../../sw/mkb_regs.h"
#include "regmap.h"
#include "slip_windows.h"
#include "tests.h"

namespace mkb {

bool write_sent_symbols(Transmitter& transmitter, const std::string& path, int64_t first, int64_t last) {
  std::ofstream symbols(path, std::ios::binary);
  for (int64_t n = first; n < last; ++n) {
    const auto clean = transmitter.symbol(n);
    const int position = static_cast<int>(n % kSuperframe);
    const int payload = payload_index(position);
    for (int pol = 0; pol < kPols; ++pol) {
      const float word =
          payload < 0 ? -1.0f : static_cast<float>(transmitter.payload_word(n / kSuperframe, pol, payload));
      const float values[4] = {static_cast<float>(clean[pol].real()), static_cast<float>(clean[pol].imag()), word,
                               static_cast<float>(position)};
      symbols.write(reinterpret_cast<const char*>(values), sizeof values);
    }
  }
  return static_cast<bool>(symbols);
}

namespace {

constexpr uint64_t kLockCycles = (1u << 17) / kLanes;
constexpr uint64_t kFrameCycles = kSuperframe / kLanes;
constexpr uint64_t kSettleCycles = 512;
// reset, register writes and settle time ahead of the first ADC beat
constexpr uint64_t kStartCycles = kSettleCycles + 256;

// longer than the carrier recovery's latency on every build, so the V(k) taps
// hold only beats that entered after a table switch
constexpr uint64_t kSwitchMargin = 256;

constexpr uint32_t kAlphaOne = MKB_CPR_ALPHA_ONE;

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

double ber_theory(double snr_db) {
  const double x = std::sqrt(std::pow(10.0, snr_db / 10.0) / 5.0);
  return (3.0 * q_function(x) + 2.0 * q_function(3.0 * x) - q_function(5.0 * x)) / 4.0;
}

// phase-error variance of the forgetting-factor estimator (Eq. 3 of the
// forgetting-factor paper, section 2, and Eq. 1 at alpha = 1). The window
// ends at k - 1, so the decision delay of the extended form is zero.
double eq3_variance(double alpha, int window, double phase_var, double noise_var) {
  const double length = window;
  if (alpha >= 1.0)
    return (length + 1) * (2 * length + 1) / (6 * length) * phase_var + noise_var / (2 * length);
  const double power = std::pow(alpha, length);
  const double walk = ((1 - power * power) / (1 - alpha * alpha) + length * power * power -
                       2 * power * (1 - power) / (1 - alpha)) /
                      ((1 - power) * (1 - power));
  const double noise = 0.5 * (1 - alpha) * (1 + power) / ((1 - power) * (1 + alpha));
  return walk * phase_var + noise * noise_var;
}

const char* plusarg_text(const RunOptions& options, const char* name) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < options.argc; ++i) {
    const char* arg = options.argv[i];
    if (arg[0] == '+' && std::strncmp(arg + 1, name, length) == 0 && arg[1 + length] == '=') return arg + 2 + length;
  }
  return nullptr;
}

uint64_t plusarg_number(const RunOptions& options, const char* name, uint64_t fallback) {
  const char* text = plusarg_text(options, name);
  return text ? std::strtoull(text, nullptr, 0) : fallback;
}

// Carrier phase error of every V(k) against the channel's own phase. Errors are folded into a quarter turn because the
// tentative reference has the fourfold ambiguity that the pilots resolve.
class PhaseMeter {
 public:
  struct Result {
    uint64_t count = 0;
    double mean = 0.0;
    double std = 0.0;
  };

  explicit PhaseMeter(AdcDriver& adc) : truth_(adc) {
    on_vtap([this](const VTap& beat) { measure(beat); });
  }

  ~PhaseMeter() { on_vtap(nullptr); }

  bool anchored() const { return truth_.anchored(); }
  uint64_t reanchors() const { return truth_.reanchors(); }
  uint64_t unmatched() const { return unmatched_; }

  void start() {
    measuring_ = true;
    for (auto& sum : sums_) sum = {};
  }

  void stop() { measuring_ = false; }

  uint64_t measured() const { return std::min(sums_[0].count, sums_[1].count); }

  // The mean is taken on the quarter-turn circle and the errors are folded
  // again around it, so an offset near the fold does not split them.
  Result result(int pol) const {
    const Sums& sum = sums_[pol];
    Result out;
    out.count = sum.count;
    if (sum.count == 0) return out;
    double re = 0.0;
    double im = 0.0;
    for (double error : sum.errors) {
      re += std::cos(4.0 * error);
      im += std::sin(4.0 * error);
    }
    out.mean = std::atan2(im, re) / 4.0;
    double squares = 0.0;
    for (double error : sum.errors) {
      const double centred = std::remainder(error - out.mean, M_PI / 2.0);
      squares += centred * centred;
    }
    out.std = std::sqrt(squares / sum.count);
    return out;
  }

 private:
  struct Sums {
    uint64_t count = 0;
    std::vector<double> errors;
  };

  void measure(const VTap& beat) {
    CarrierTruth::Beat entry;
    if (!truth_.take(beat.tag, entry)) {
      unmatched_ += measuring_ ? kLanes * kPols : 0;
      return;
    }
    if (!measuring_) return;
    if (!entry.anchored) {
      unmatched_ += kLanes * kPols;
      return;
    }

    for (int lane = 0; lane < kLanes; ++lane) {
      int64_t symbol = 0;
      double truth = 0.0;
      if (!truth_.phase(entry, lane, symbol, truth)) {
        unmatched_ += kPols;
        continue;
      }
      for (int pol = 0; pol < kPols; ++pol) {
        const Complex64 v = beat.v[pol][lane];
        if (v.re == 0 && v.im == 0) {
          ++unmatched_;
          continue;
        }
        const double error = std::remainder(std::atan2(static_cast<double>(v.im), static_cast<double>(v.re)) - truth,
                                            M_PI / 2.0);
        Sums& sum = sums_[pol];
        ++sum.count;
        sum.errors.push_back(error);
      }
    }
  }

  CarrierTruth truth_;
  uint64_t unmatched_ = 0;
  bool measuring_ = false;
  std::array<Sums, kPols> sums_{};
};

// A table recompute and the guard after a switch take clocks that do not
// shrink with the superframe, 323 of them at 64 lanes (carrier recovery
// chapter, Forgetting-factor switch delay), so they come on top of the
// allowance in superframes.
constexpr uint64_t kTableCycles = 2 * (2 * kLanes > 33 ? 2 * kLanes : 33) - 1 + 68;

// waits until no shadowed setting and no carrier-recovery table is pending
bool await_settings(Bench& bench, uint64_t budget) {
  const uint64_t end = bench.dut.cycle() + budget + kTableCycles;
  // A read can fall in the clocks after the register file applies the copy and
  // before the carrier recovery shows its table pending, so the settings count
  // as applied only after two clear reads. The table stays pending for longer
  // than a poll.
  bool clear = false;
  while (bench.running() && bench.dut.cycle() < end) {
    const auto state = bench.apb.read(MKB_STATE);
    if (!bench.complete(state)) return false;
    const bool idle = (state->read_data & (MKB_STATE_CPR_PENDING | MKB_STATE_SHADOW_PENDING)) == 0;
    if (idle && clear) return true;
    clear = idle;
    bench.run(32);
  }
  bench.stop("the carrier-recovery settings were still pending after the allowance");
  return false;
}

// runs until done() within the lock allowance, reading STATE on the way so a
// failure can name the acquisition state it stopped in
bool await_lock(Bench& bench, const std::function<bool()>& done, const std::string& what) {
  constexpr uint64_t kPoll = 1024;
  const uint64_t end = bench.dut.cycle() + kLockCycles + 2 * kFrameCycles;
  uint32_t state = 0;
  while (bench.running() && !done()) {
    if (bench.dut.cycle() >= end) {
      bench.stop(format("%s (STATE 0x%04x)", what.c_str(), state));
      return false;
    }
    const auto read = bench.apb.read(MKB_STATE);
    if (!bench.complete(read)) return false;
    state = read->read_data;
    for (uint64_t i = 0; i < kPoll && bench.running() && !done(); ++i) bench.step();
  }
  return bench.running();
}

bool write_and_wait(Bench& bench, uint32_t address, uint32_t value) {
  return bench.complete(bench.apb.write(address, value));
}

// mean power per sample of unit-power symbols through raised-cosine pulses at
// two samples per symbol, with the channel's noise of the given symbol SNR
double raised_cosine_sample_power(double beta, double symbol_snr_db) {
  double between = 0.0;
  for (int n = -64; n < 64; ++n) {
    const double t = n + 0.5;
    const double edge = 2.0 * beta * t;
    const double sinc = std::sin(M_PI * t) / (M_PI * t);
    const double value = std::fabs(std::fabs(edge) - 1.0) < 1e-9 ? M_PI / 4.0 * sinc
                                                                   : sinc * std::cos(M_PI * beta * t) / (1.0 - edge * edge);
    between += value * value;
  }
  return (1.0 + between) / 2.0 + std::pow(10.0, -symbol_snr_db / 10.0);
}

// The equalizer is bypassed, so its taps are the centre spike throughout,
// whatever acquisition re-seeds. Without the equalizer's gain the
// AGC target sets the symbol scale, so it is set for unit symbol power at the
// carrier recovery, where the 16-QAM slicer expects it.
bool start_bypassed(Bench& bench, const ChannelConfig& channel, double symbol_snr_db, uint32_t alpha,
                    uint32_t window, uint32_t loop = 0) {
  constexpr double kSampleOneSquared = 65536.0;
  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  program_modulation(bench, Modulation::qam16);
  if (loop) bench.apb.write(MKB_INGRESS_LOOP, loop);
  const double power = raised_cosine_sample_power(channel.rolloff, symbol_snr_db);
  bench.apb.write(MKB_INGRESS_AGC_TARGET, static_cast<uint32_t>(std::lround(kSampleOneSquared * power)));
  bench.apb.write(MKB_ADAPT_BYPASS, 1);
  bench.apb.write(MKB_CPR_WINDOW, window);
  if (!write_and_wait(bench, MKB_CPR_ALPHA, alpha)) return false;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  return true;
}

// The channel adds noise to every sample at two samples per symbol, sized
// for Es/N0 after a matched filter. With the equalizer bypassed there is no
// matched filter, so the symbol samples keep twice that noise. The channel is
// set 3 dB higher and sends raised-cosine pulses, which have no intersymbol
// interference at the symbol instants, so the carrier recovery sees the
// stated symbol SNR.
ChannelConfig bypass_channel(uint64_t seed, double symbol_snr_db, double phase_noise_var) {
  Rng rng(seed * 0x7fb5d329728ea185ULL + 11);
  ChannelConfig channel;
  channel.modulation = Modulation::qam16;
  channel.seed = seed;
  channel.lanes = kLanes;
  channel.raised_cosine = true;
  channel.snr_db = symbol_snr_db + 10.0 * std::log10(2.0);
  channel.phase_noise_var = phase_noise_var;
  channel.initial_phase = rng.uniform(-M_PI, M_PI);
  channel.start_symbol = rng.uniform(500.0, 4000.0);
  return channel;
}

// DP-16QAM with the linewidth-symbol product 6.35e-5 and offset-symbol product
// 5e-3 of target (b), and no other impairment
ChannelConfig ber_channel(uint64_t seed, double snr_db) {
  Rng rng(seed * 0x2545f4914f6cdd1dULL + 29);
  ChannelConfig channel;
  channel.modulation = Modulation::qam16;
  channel.seed = seed;
  channel.lanes = kLanes;
  channel.snr_db = snr_db;
  channel.phase_noise_var = 2.0 * M_PI * 6.35e-5;
  channel.freq_offset = 5e-3;
  channel.initial_phase = rng.uniform(-M_PI, M_PI);
  channel.start_symbol = rng.uniform(500.0, 4000.0);
  return channel;
}

}  // namespace

// Target (a): phase-error standard deviation of every V(k) within 10 % of
// Eq. 3 at alpha 0.5, 0.7, 0.9 and 1 (16-QAM, phase-noise variance 1e-3,
// L = 10, 20 dB, equalizer bypassed). alpha is rewritten under traffic
// between the points, so the V(k) and output taps also check the switches.
// +symbols= shortens the run from the requirement's 10^6 symbols per point.
// +ingress_loop= replaces the INGRESS_LOOP setting, which otherwise keeps its
// reset value.
void test_target_cpr(const RunOptions& options) {
  constexpr double kPhaseVar = 1e-3;
  constexpr double kSnrDb = 20.0;
  constexpr int kWindow = 10;
  constexpr double kTolerance = 0.10;
  const uint32_t alphas[] = {0x4000, 0x599a, 0x7333, kAlphaOne};

  const uint64_t symbols = plusarg_number(options, "symbols", 1000000);
  const auto loop = static_cast<uint32_t>(plusarg_number(options, "ingress_loop", 0));
  const uint64_t point_cycles = symbols / kLanes + 4 * kFrameCycles;
  const ChannelConfig channel = bypass_channel(options.seed, kSnrDb, kPhaseVar);
  // each point also waits for its settings, the table switch and the margin,
  // and the run starts some 768 clocks before the first ADC beat
  const uint64_t switch_cycles = 64 + 4 * kFrameCycles + kTableCycles + kSwitchMargin;
  Bench bench(options, channel, 768 + kLockCycles + 4 * kFrameCycles + 4 * (point_cycles + switch_cycles));
  PhaseMeter meter(bench.adc);
  if (!start_bypassed(bench, channel, kSnrDb, alphas[0], kWindow, loop)) return;
  if (!await_lock(bench, [&] { return meter.anchored(); }, "no superframe start reached the carrier recovery")) return;
  checks().info(format("first superframe start at the carrier recovery after %llu cycles",
                       static_cast<unsigned long long>(bench.dut.cycle())));

  const double noise_var = std::pow(10.0, -kSnrDb / 10.0);
  for (uint32_t alpha : alphas) {
    if (alpha != alphas[0] && !write_and_wait(bench, MKB_CPR_ALPHA, alpha)) return;
    bench.run(64);
    if (!await_settings(bench, 4 * kFrameCycles)) return;
    bench.run(kSwitchMargin);
    meter.start();
    if (!bench.run_until([&] { return meter.measured() >= symbols; }, point_cycles,
                         format("fewer than %llu V(k) measured at alpha 0x%04x",
                                static_cast<unsigned long long>(symbols), alpha)))
      return;
    meter.stop();

    const double value = alpha / 32768.0;
    const double theory = std::sqrt(eq3_variance(value, kWindow, kPhaseVar, noise_var));
    for (int pol = 0; pol < kPols; ++pol) {
      const auto result = meter.result(pol);
      const double deviation = result.std / theory - 1.0;
      checks().info(format("alpha %.4f pol %c: %llu V(k), std %.4f rad against Eq. 3 %.4f (%+.1f %%), mean %+.4f rad",
                           value, pol ? 'Y' : 'X', static_cast<unsigned long long>(result.count), result.std, theory,
                           100.0 * deviation, result.mean));
      if (std::fabs(deviation) > kTolerance)
        checks().fail(bench.dut.cycle(), "target a",
                      format("alpha %.4f pol %c: std %.4f rad is %+.1f %% from Eq. 3", value, pol ? 'Y' : 'X',
                             result.std, 100.0 * deviation));
    }
  }
  if (meter.unmatched() > 0)
    checks().fail(bench.dut.cycle(), "target a",
                  format("%llu V(k) in the measured spans had no transmitted symbol or were zero",
                         static_cast<unsigned long long>(meter.unmatched())));
  if (meter.reanchors() > 0)
    checks().fail(bench.dut.cycle(), "target a",
                  format("%llu superframe starts moved against the transmitted symbols",
                         static_cast<unsigned long long>(meter.reanchors())));
  if (bench.adc.channel().saturated() > bench.adc.channel().samples() / 10000)
    checks().fail(bench.dut.cycle(), "target a",
                  format("%llu of %llu ADC samples clipped", static_cast<unsigned long long>(bench.adc.channel().saturated()),
                         static_cast<unsigned long long>(bench.adc.channel().samples())));
}

// The carrier recovery's table switch rule (carrier recovery chapter,
// Forgetting factor and window), replayed from every cycle at the unit's
// input. It finds the cycle of the next switch, so a rewrite can be timed to
// reach the unit in that cycle, and counts the cycles where a new setting
// arrived just as the rule would have switched.
class SwitchWatch {
 public:
  static constexpr uint64_t kRecompute = kLanes == 64 ? 255 : 65;
  static constexpr uint64_t kGuard = kLanes == 4 ? 53 : (kLanes == 16 ? 60 : 68);
  static constexpr int kBlockBeats = 64 / kLanes > 1 ? 64 / kLanes : 1;

  explicit SwitchWatch(Bench& bench) : bench_(bench) {
    on_cpr_cycle([this](bool reset, const CprInput& input) { cycle(reset, input); });
  }
  ~SwitchWatch() { on_cpr_cycle(nullptr); }

  // a new setting at the unit's input
  struct Change {
    uint64_t cycle;
    uint32_t alpha;
    int window;
  };

  uint64_t collisions() const { return collisions_; }
  uint64_t switches() const { return switches_; }
  uint64_t last_change() const { return last_change_; }
  const std::vector<Change>& changes() const { return changes_; }

  // cycle of the next switch when every later cycle holds a valid unframed
  // beat and the setting stays as it is, or 0 when none is due
  uint64_t next_switch() const {
    Rule rule = rule_;
    for (uint64_t cycle = cycle_ + 1; cycle < cycle_ + 4 * kRecompute + 4 * kBlockBeats; ++cycle)
      if (rule.step(cycle, requested_, true, false, false, 0)) return cycle;
    return 0;
  }

 private:
  struct Setting {
    uint32_t alpha = kAlphaOne;
    int window = 32;
    bool joint = false;
    bool operator==(const Setting& other) const {
      return alpha == other.alpha && window == other.window && joint == other.joint;
    }
    bool operator!=(const Setting& other) const { return !(*this == other); }
  };

  struct Rule {
    bool busy = false;
    Setting applied;
    Setting target;
    uint64_t ready_at = 0;
    uint64_t guard_end = 0;
    int block = 0;

    bool ready(uint64_t cycle, const Setting& requested) const {
      return busy && cycle >= ready_at && requested == target;
    }

    bool step(uint64_t cycle, const Setting& requested, bool valid, bool restart, bool framed, uint64_t sf_start) {
      const int position = restart ? 0 : block;
      const bool point = framed ? sf_start != 0 : position == 0;
      const bool switched = valid && ready(cycle, requested) && point;
      if (valid) block = (position + 1) % kBlockBeats;
      if (switched) {
        applied = target;
        busy = false;
        guard_end = cycle + 1 + kGuard;
      } else if (!busy) {
        if (requested != applied && cycle >= guard_end) {
          busy = true;
          target = requested;
          ready_at = cycle + kRecompute;
        }
      } else if (requested != target) {
        if (cycle >= ready_at && requested == applied) {
          busy = false;
        } else {
          target = requested;
          ready_at = cycle + kRecompute;
        }
      }
      return switched;
    }
  };

  void cycle(bool reset, const CprInput& input) {
    cycle_ = bench_.dut.cycle();
    if (reset) {
      rule_ = Rule();
      requested_ = Setting();
      return;
    }
    Setting requested;
    requested.alpha = std::clamp<uint32_t>(input.alpha, 0x2000, kAlphaOne);
    requested.window = std::clamp(input.window, 1, 32);
    requested.joint = input.joint;
    if (requested != requested_) {
      last_change_ = cycle_;
      changes_.push_back({cycle_, input.alpha, input.window});
      const bool point = input.framed ? input.sf_start != 0 : (input.restart ? 0 : rule_.block) == 0;
      if (input.valid && rule_.ready(cycle_, requested_) && point) ++collisions_;
    }
    requested_ = requested;
    if (rule_.step(cycle_, requested, input.valid, input.restart, input.framed, input.sf_start)) ++switches_;
  }

  Bench& bench_;
  Rule rule_;
  Setting requested_;
  uint64_t cycle_ = 0;
  uint64_t last_change_ = 0;
  uint64_t collisions_ = 0;
  uint64_t switches_ = 0;
  std::vector<Change> changes_;
};

// superframe boundaries while the frame unit is locked, as acquisition
// control sees them, which are the application events of the shadowed
// settings in traffic
class BoundaryWatch {
 public:
  explicit BoundaryWatch(Bench& bench) : bench_(bench) {
    on_acq_cycle([this](const AcqCycle& now) {
      if (!now.reset && now.frame_locked && now.sf_boundary) boundaries_.push_back(bench_.dut.cycle());
    });
  }
  ~BoundaryWatch() { on_acq_cycle(nullptr); }

  uint64_t last() const { return boundaries_.empty() ? 0 : boundaries_.back(); }

  // the first boundary after a cycle, or 0 when none came yet
  uint64_t after(uint64_t cycle) const {
    for (uint64_t boundary : boundaries_)
      if (boundary > cycle) return boundary;
    return 0;
  }

  // runs to a third of the way through a superframe, away from both boundaries
  bool mid_frame() {
    const uint64_t before = last();
    if (!bench_.run_until([&] { return last() != before; }, 2 * kFrameCycles, "no superframe boundary while framed"))
      return false;
    bench_.run(kFrameCycles / 3);
    return bench_.running();
  }

 private:
  Bench& bench_;
  std::vector<uint64_t> boundaries_;
};

namespace {

// alpha and L written in separate transfers under HOLD with a superframe
// boundary between them, then one commit. Nothing may reach the carrier
// recovery before the commit. Both must reach it in one cycle, as many cycles
// after the first boundary that follows the commit as a write without HOLD
// takes from its boundary, and the unit must switch to the pair once.
void held_commit(Bench& bench, SwitchWatch& watch, const uint64_t& switch_beats) {
  constexpr uint32_t kReferenceAlpha = 0x6000;
  constexpr uint32_t kAlpha = 0x4ccd;
  constexpr uint32_t kWindow = 24;
  constexpr uint64_t kMaxDelay = 8;
  BoundaryWatch boundaries(bench);
  if (!await_settings(bench, 4 * kFrameCycles)) return;
  bench.run(kSwitchMargin);

  // delay from the boundary to the unit's input without HOLD
  if (!boundaries.mid_frame()) return;
  const auto reference = bench.apb.write(MKB_CPR_ALPHA, kReferenceAlpha);
  if (!bench.complete(reference)) return;
  size_t seen = watch.changes().size();
  if (!bench.run_until([&] { return watch.changes().size() > seen; }, 2 * kFrameCycles,
                       "alpha written without HOLD did not reach the carrier recovery"))
    return;
  const uint64_t reference_event = boundaries.after(reference->end_cycle);
  const uint64_t reached = watch.changes()[seen].cycle;
  if (reference_event == 0 || reached < reference_event || reached > reference_event + kMaxDelay) {
    checks().fail(reached, "commit",
                  format("alpha written without HOLD at cycle %llu reached the carrier recovery at %llu, boundary at "
                         "%llu",
                         static_cast<unsigned long long>(reference->end_cycle), static_cast<unsigned long long>(reached),
                         static_cast<unsigned long long>(reference_event)));
    return;
  }
  // the copies move to the units in the clock after the event
  const uint64_t delay = reached - reference_event;
  if (delay != 1)
    checks().fail(reached, "commit",
                  format("alpha written without HOLD reached the carrier recovery %llu cycles after its boundary",
                         static_cast<unsigned long long>(delay)));
  if (!await_settings(bench, 4 * kFrameCycles)) return;
  bench.run(kSwitchMargin);

  // the pair under HOLD, one boundary after each write
  if (!write_and_wait(bench, MKB_CTRL, MKB_CTRL_HOLD)) return;
  const auto ctrl = bench.apb.read(MKB_CTRL);
  if (!bench.complete(ctrl)) return;
  if (ctrl->error || ctrl->read_data != MKB_CTRL_HOLD)
    checks().fail(ctrl->end_cycle, "commit", format("CTRL reads 0x%08x with HOLD written", ctrl->read_data));
  const uint64_t switches = watch.switches();
  const uint64_t restarts = switch_beats;
  seen = watch.changes().size();
  if (!boundaries.mid_frame()) return;
  if (!write_and_wait(bench, MKB_CPR_ALPHA, kAlpha)) return;
  if (!boundaries.mid_frame()) return;
  if (!write_and_wait(bench, MKB_CPR_WINDOW, kWindow)) return;
  if (!boundaries.mid_frame()) return;
  const auto held = bench.apb.read(MKB_STATE);
  const auto copy = bench.apb.read(MKB_CPR_ALPHA);
  if (!bench.complete(copy)) return;
  if ((held->read_data & (MKB_STATE_SHADOW_PENDING | MKB_STATE_COMMIT_PENDING)) != MKB_STATE_SHADOW_PENDING ||
      copy->read_data != kAlpha)
    checks().fail(copy->end_cycle, "commit",
                  format("under HOLD after two boundaries STATE reads 0x%04x and CPR_ALPHA 0x%04x", held->read_data,
                         copy->read_data));
  if (watch.changes().size() != seen)
    checks().fail(bench.dut.cycle(), "commit",
                  format("a setting reached the carrier recovery at cycle %llu under HOLD before the commit",
                         static_cast<unsigned long long>(watch.changes()[seen].cycle)));
  seen = watch.changes().size();

  // the commit
  const auto commit = bench.apb.write(MKB_CTRL, MKB_CTRL_HOLD | MKB_CTRL_COMMIT);
  const auto pending = bench.apb.read(MKB_STATE);
  if (!bench.complete(pending)) return;
  if (!(pending->read_data & MKB_STATE_COMMIT_PENDING))
    checks().fail(pending->end_cycle, "commit", format("STATE 0x%04x after the commit write", pending->read_data));
  if (!bench.run_until([&] { return watch.changes().size() > seen; }, 2 * kFrameCycles,
                       "the committed pair did not reach the carrier recovery"))
    return;
  if (!await_settings(bench, 4 * kFrameCycles)) return;
  bench.run(kSwitchMargin);
  const auto after = bench.apb.read(MKB_STATE);
  if (!bench.complete(after)) return;

  const uint64_t event = boundaries.after(commit->end_cycle);
  const SwitchWatch::Change& change = watch.changes()[seen];
  checks().info(format("pair alpha 0x%04x L %u committed at cycle %llu, boundary at %llu, at the carrier recovery "
                       "at %llu (%llu cycles after its boundary, as without HOLD), %llu switches",
                       kAlpha, kWindow, static_cast<unsigned long long>(commit->end_cycle),
                       static_cast<unsigned long long>(event), static_cast<unsigned long long>(change.cycle),
                       static_cast<unsigned long long>(delay),
                       static_cast<unsigned long long>(watch.switches() - switches)));
  if (watch.changes().size() != seen + 1 || change.alpha != kAlpha || change.window != static_cast<int>(kWindow))
    checks().fail(change.cycle, "commit",
                  format("%zu setting changes at the carrier recovery after the commit, the first alpha 0x%04x L %d",
                         watch.changes().size() - seen, change.alpha, change.window));
  if (change.cycle != event + delay)
    checks().fail(change.cycle, "commit",
                  format("the pair reached the carrier recovery at cycle %llu, expected %llu",
                         static_cast<unsigned long long>(change.cycle), static_cast<unsigned long long>(event + delay)));
  if (watch.switches() != switches + 1 || switch_beats != restarts + 1)
    checks().fail(bench.dut.cycle(), "commit",
                  format("%llu switches by the rule and %llu V(k) beats with a window restart for one committed pair",
                         static_cast<unsigned long long>(watch.switches() - switches),
                         static_cast<unsigned long long>(switch_beats - restarts)));
  if (after->read_data & (MKB_STATE_SHADOW_PENDING | MKB_STATE_COMMIT_PENDING | MKB_STATE_CPR_PENDING))
    checks().fail(after->end_cycle, "commit", format("STATE 0x%04x after the pair was switched in", after->read_data));
  write_and_wait(bench, MKB_CTRL, 0);
}

}  // namespace

// alpha and L rewritten under traffic, some writes landing while a table is
// still pending. Every V(k), phasor and decision is compared with the model by
// the taps; the test also requires that every setting that settles is
// switched in and seen as window restarts at the V(k) taps.
void test_cpr_rewrite(const RunOptions& options) {
  struct Setting {
    uint32_t alpha;
    uint32_t window;
    bool wait;  // let it switch before the next write
  };
  const Setting settings[] = {
      {0x6000, 4, true},  {0x2000, 32, true},  {kAlphaOne, 1, false}, {0x7fff, 17, true},
      {0x4000, 10, false}, {0x5555, 3, false}, {kAlphaOne, 32, true}, {0x7333, 10, true},
  };

  // every wait of kSwitchMargin and every table switch comes on top of the
  // superframes, about 24 of them in all
  const ChannelConfig channel = bypass_channel(options.seed, 20.0, 1e-3);
  Bench bench(options, channel, kLockCycles + 60 * kFrameCycles + 24 * (kSwitchMargin + kTableCycles));
  SwitchWatch watch(bench);
  uint64_t switch_beats = 0;
  uint64_t joint_beats = 0;
  on_vtap([&](const VTap& beat) {
    if (beat.restart) ++switch_beats;
    if (beat.joint_lanes) ++joint_beats;
  });
  if (!start_bypassed(bench, channel, 20.0, 0x7333, 10)) return;
  if (!bench.run_until([&] { return bench.sink.frames() > 0; }, kLockCycles + 3 * kFrameCycles, "no superframe delivered"))
    return;

  Rng rng(options.seed * 0x5851f42d4c957f2dULL + 3);
  int settled = 0;
  for (const Setting& setting : settings) {
    bench.run(rng.range(1, 3 * kFrameCycles / 2));
    const uint64_t before = switch_beats;
    bench.apb.write(MKB_CPR_WINDOW, setting.window);
    if (!write_and_wait(bench, MKB_CPR_ALPHA, setting.alpha)) return;
    if (!setting.wait) continue;
    if (!await_settings(bench, 4 * kFrameCycles)) return;
    bench.run(kSwitchMargin);
    ++settled;
    if (switch_beats == before)
      checks().fail(bench.dut.cycle(), "rewrite",
                    format("alpha 0x%04x L %u settled without a window restart at the V(k) taps", setting.alpha,
                           setting.window));
  }
  const uint64_t frames = bench.sink.frames() + 2;
  if (!bench.run_until([&] { return bench.sink.frames() >= frames; }, 3 * kFrameCycles + 512,
                       "output stopped after the rewrites"))
    return;
  checks().info(format("%d settled rewrites, %llu V(k) beats with a window restart", settled,
                       static_cast<unsigned long long>(switch_beats)));
  if (joint_beats) checks().fail(bench.dut.cycle(), "rewrite", "joint lanes without the joint setting");

  held_commit(bench, watch, switch_beats);
  if (!bench.running()) return;

  // A rewrite that reaches the unit in the cycle of the switch of the one
  // before it. Acquisition is held in TIMING, where every shadowed write
  // applies at once and the unit is not framed. The taps compare every V(k)
  // and window restart with the model, and STATE must show the new setting
  // pending until it is switched in.
  if (!write_and_wait(bench, MKB_ACQ_CTRL, MKB_ACQ_MANUAL | MKB_ACQ_MANUAL_STATE(MKB_ACQ_TIMING))) return;
  const uint32_t pairs[][2] = {{0x6000, 0x4000}, {0x5000, 0x7000}, {0x7800, 0x3000}};
  const uint64_t earlier = watch.collisions();
  for (const auto& pair : pairs) {
    if (watch.collisions() > earlier) break;
    bench.run(kSwitchMargin);
    if (!await_settings(bench, 4 * kFrameCycles)) return;
    bench.run(kSwitchMargin);
    const auto first = bench.apb.write(MKB_CPR_ALPHA, pair[0]);
    if (!bench.complete(first)) return;
    if (!bench.run_until([&] { return watch.last_change() > first->end_cycle; }, 64,
                         "the first alpha did not reach the carrier recovery"))
      return;
    const uint64_t latency = watch.last_change() - first->end_cycle;
    const uint64_t at = watch.next_switch();
    if (at == 0 || at < bench.dut.cycle() + latency + 2) continue;
    bench.run(at - latency - 2 - bench.dut.cycle());
    const auto second = bench.apb.write(MKB_CPR_ALPHA, pair[1]);
    if (!bench.complete(second)) return;
    bench.run(latency + 1);
    if (watch.collisions() == earlier) continue;
    const auto state = bench.apb.read(MKB_STATE);
    if (bench.complete(state) && !(state->read_data & MKB_STATE_CPR_PENDING))
      checks().fail(state->end_cycle, "rewrite", "no setting pending after the rewrite in the switch cycle");
    if (!await_settings(bench, 4 * kFrameCycles)) return;
    bench.run(kSwitchMargin);
    checks().info(format("alpha 0x%04x reached the carrier recovery in the switch cycle of 0x%04x", pair[1],
                         pair[0]));
  }
  on_vtap(nullptr);
  checks().info(format("%llu switches and %llu rewrites in a switch cycle by the rule at the carrier recovery input",
                       static_cast<unsigned long long>(watch.switches()),
                       static_cast<unsigned long long>(watch.collisions())));
  if (watch.collisions() == earlier)
    checks().fail(bench.dut.cycle(), "rewrite", "no rewrite reached the carrier recovery in a switch cycle");
  bench.complete(bench.apb.write(MKB_ACQ_CTRL, 0));
}

namespace {

// Runs a joint case programmed from reset in 16-QAM until kJointFrames
// superframes are out. Joint mode must stay off until acquisition is LOCKED,
// must then come on, and the output must meet the end-to-end 16-QAM limit of
// the traffic tests on the bits outside the slip windows.
constexpr uint64_t kJointFrames = 8;
constexpr uint64_t kJointPoll = 256;

// the start, lock, first beat two superframes later, the superframes and two
// more, and the STATE poll that sees the last of them
constexpr uint64_t kJointCycles = kStartCycles + kLockCycles + (kJointFrames + 4) * kFrameCycles + kJointPoll;

void run_joint_from_reset(Bench& bench, const ChannelConfig& channel, const uint64_t& joint_beats,
                          CorrectionWindows& windows) {
  constexpr double kMarginDb = 1.5;

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  program_modulation(bench, Modulation::qam16);
  if (!write_and_wait(bench, MKB_CPR_WINDOW, 10 | MKB_CPR_JOINT)) return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);

  uint64_t early = 0;
  uint64_t active = 0;
  uint64_t reads = 0;
  while (bench.running() && bench.sink.frames() < kJointFrames) {
    const auto state = bench.apb.read(MKB_STATE);
    if (!bench.complete(state)) break;
    ++reads;
    const bool locked = MKB_STATE_ACQ(state->read_data) == MKB_ACQ_LOCKED;
    const bool joint = (state->read_data & MKB_STATE_JOINT_ACTIVE) != 0;
    if (joint && !locked && early++ == 0)
      checks().fail(bench.dut.cycle(), "joint", format("joint mode active in acquisition state %u", MKB_STATE_ACQ(state->read_data)));
    active += joint && locked;
    bench.run(kJointPoll);
  }
  if (!bench.running()) return;

  checks().info(format("%llu STATE reads, joint active in %llu, %llu V(k) beats with joint lanes",
                       static_cast<unsigned long long>(reads), static_cast<unsigned long long>(active),
                       static_cast<unsigned long long>(joint_beats)));
  if (active == 0 || joint_beats == 0) checks().fail(bench.dut.cycle(), "joint", "joint mode never came on after lock");
  const double limit = ber_theory(channel.snr_db - kMarginDb);
  checks().info(format("16-QAM at %.1f dB: %llu bits, %llu errors, BER %.3g (limit %.3g)", channel.snr_db,
                       static_cast<unsigned long long>(bench.score.bits()),
                       static_cast<unsigned long long>(bench.score.bit_errors()), bench.score.ber(), limit));
  const CorrectionWindows::Result& result = windows.apply();
  const uint64_t bits = bench.score.bits() - result.bits;
  const uint64_t errors = bench.score.bit_errors() - result.errors;
  const double ber = bits ? static_cast<double>(errors) / static_cast<double>(bits) : 0.0;
  checks().info(format("outside %zu slip window%s: %llu bits, %llu errors, BER %.3g, limit %.3g, with %llu bits and "
                       "%llu errors left out",
                       result.windows.size(), result.windows.size() == 1 ? "" : "s",
                       static_cast<unsigned long long>(bits), static_cast<unsigned long long>(errors), ber, limit,
                       static_cast<unsigned long long>(result.bits), static_cast<unsigned long long>(result.errors)));
  if (bench.score.bits() < (kJointFrames - 1) * kPayload * kPols * 4)
    checks().fail(bench.dut.cycle(), "scoreboard", "too few payload bits checked");
  else if (ber > limit)
    checks().fail(bench.dut.cycle(), "scoreboard", format("BER %.3g > %.3g outside the slip windows", ber, limit));
}

}  // namespace

// Design review R2: joint carrier recovery programmed from reset in 16-QAM,
// with Y 45 degrees from X, where a joint fourth-power reference would cancel.
void test_joint_r2(const RunOptions& options) {
  ChannelConfig channel = ber_channel(options.seed, 18.0);
  channel.y_phase = M_PI / 4.0;
  Bench bench(options, channel, kJointCycles);
  CorrectionWindows windows(bench, Modulation::qam16);
  uint64_t joint_beats = 0;
  windows.on_beat([&](const VTap& beat, const CarrierTruth::Beat*) { joint_beats += beat.joint_lanes != 0; });
  run_joint_from_reset(bench, channel, joint_beats, windows);
  windows.on_beat(nullptr);
}

// The R2 case with a slip of the carrier recovery's Y reference a few blocks
// before joint mode comes on. Y's carrier turns by a quarter turn over 64
// symbols, which the carrier recovery follows, and then jumps back by a
// quarter turn, which its fourth-power reference cannot see, so the channel
// ends where it was and Y's reference a quarter turn away. The slip is placed
// while acquisition counts its DD blocks, from the blocks still to come and
// the sampling time of the beat at the carrier recovery input. DD ends before
// the first framed superframe start reaches that input, so the place is
// checked afterwards against the transmitted symbols of those starts, and the
// test fails when the first joint lane does not come lead symbols (+lead=,
// default 192) after the slip, to within a block.
//
// Output starts with the first superframe whose start reaches the gearbox
// after DD, and DD starts at a superframe boundary, so the DD length decides
// whether the slip is sent. ACQ_DD_BLOCKS is raised until DD lasts one block
// less than a whole number of superframes. LOCKED then comes after a
// superframe start has entered the carrier recovery and before it reaches the
// gearbox, so that superframe is sent and holds the slip after its preamble.
//
// The placed slip belongs to the stimulus, so its window is left out and the
// slip unit must correct it within two pilot periods of the jump. From a
// pilot period after that correction the relative phase of V_X and V_Y, with
// the quadrants applied at the carrier recovery input, must keep its level
// from before the slip to within an eighth of a turn, apart from runs of at
// most two pilot periods.
void test_joint_entry_y_slip(const RunOptions& options) {
  constexpr int64_t kBlock = 64;
  // 64 symbols, because the fourth power turns a full turn over the ramp. At
  // 32 the outer-ring terms of a 16-symbol tentative window can cancel and the
  // quadrant count misses the turn. At 128 the relative-phase average (2^s
  // beats, 64 symbols at 4 lanes) follows the ramp instead of folding it, and
  // psi turns a quadrant E cycles later, inside joint mode.
  constexpr int64_t kRamp = 64;
  // the ADC runs about 32 beats ahead of the carrier recovery's input, 2,048 symbols at 64 lanes
  constexpr uint64_t kPlaceBlocks = 40;
  // clocks from the last DD block tick to the first joint beat at the carrier recovery's input, as measured
  constexpr int64_t kJointDelay = 3;
  constexpr int64_t kAhead = 64;
  constexpr int64_t kLevelSymbols = 8 * kPilotPeriod;
  constexpr double kTrack = 1.0 / 64.0;
  const auto lead = static_cast<int64_t>(plusarg_number(options, "lead", 3 * kBlock));

  ChannelConfig channel = ber_channel(options.seed, 18.0);
  channel.y_phase = M_PI / 4.0;
  // DD is lengthened below by less than a superframe
  Bench bench(options, channel, kJointCycles + kFrameCycles);
  CorrectionWindows windows(bench, Modulation::qam16);
  Rng rng(options.seed * 0x2545f4914f6cdd1dULL + 11);
  const int turn = rng.bit() ? 1 : -1;

  // transmitted symbol less tag at the carrier recovery input, from its superframe starts
  int64_t offset = 0;
  uint64_t anchors = 0;
  uint32_t last_tag = 0;
  std::deque<std::pair<uint32_t, std::array<int, kPols>>> quadrants;
  on_cpr_input([&](const CprInput& input) {
    last_tag = input.tag;
    quadrants.push_back({input.tag, {input.quadrant[0] & 3, input.quadrant[1] & 3}});
    if (quadrants.size() > 4 * kFrameCycles) quadrants.pop_front();
    if (!input.framed || input.sf_start == 0) return;
    int lane = 0;
    while (!((input.sf_start >> lane) & 1)) ++lane;
    const uint32_t start_tag = input.tag + static_cast<uint32_t>(lane);
    double time = 0.0;
    if (!bench.adc.tx_time(start_tag, time)) return;
    const int64_t anchor = std::llround(time / kSuperframe) * kSuperframe - static_cast<int64_t>(start_tag);
    if (anchors++ > 0 && anchor != offset)
      checks().fail(bench.dut.cycle(), "slip", "the tags moved against the transmitted symbols");
    offset = anchor;
  });

  // the slip, placed from the DD blocks still to come
  uint64_t dd_blocks = 0;
  uint64_t blocks = 0;
  bool placed = false;
  int64_t slip_end = 0;
  int64_t guess = 0;
  on_acq_cycle([&](const AcqCycle& now) {
    if (now.state != MKB_ACQ_DD) {
      blocks = 0;
      return;
    }
    if (!now.block) return;
    ++blocks;
    double time = 0.0;
    if (placed || blocks + kPlaceBlocks != dd_settle_of_build() + dd_blocks || !bench.adc.tx_time(last_tag, time))
      return;
    placed = true;
    guess = std::llround(time) - static_cast<int64_t>(last_tag);
    slip_end = static_cast<int64_t>(last_tag) + guess + static_cast<int64_t>(kPlaceBlocks) * kBlock +
               kJointDelay * kLanes - lead;
    if (slip_end - kRamp < static_cast<int64_t>(bench.adc.channel().symbol_time()) + kAhead) {
      checks().fail(bench.dut.cycle(), "slip",
                    format("symbol %lld already sampled", static_cast<long long>(slip_end - kRamp)));
      return;
    }
    bench.adc.channel().add_ramp({1, slip_end - kRamp, kRamp, turn * M_PI / 2.0});
    bench.adc.channel().add_slip({slip_end, -turn, 1});
    windows.place({{slip_end, -turn, 1}});
    checks().info(format("Y turned by %+d quarter turn over symbols %lld to %lld and back at %lld", turn,
                         static_cast<long long>(slip_end - kRamp), static_cast<long long>(slip_end - 1),
                         static_cast<long long>(slip_end)));
  });

  // first joint lane, and the relative phase of every tied symbol from the placed slip's ramp on
  uint64_t joint_beats = 0;
  int64_t first_joint = -1;
  struct Relative {
    double phase = 0.0;
    std::array<int, kPols> quadrant{};  // at the carrier recovery input
  };
  std::map<int64_t, Relative> relative;
  windows.on_beat([&](const VTap& beat, const CarrierTruth::Beat* entry) {
    if (beat.joint_lanes != 0 && joint_beats++ == 0) {
      int lane = 0;
      while (!((beat.joint_lanes >> lane) & 1)) ++lane;
      first_joint = static_cast<int64_t>(beat.tag) + lane;
    }
    if (!placed || !entry || !entry->anchored) return;
    // A beat held until a superframe start ties it can be older than the
    // whole history, and it must not empty it.
    while (!quadrants.empty() && static_cast<int32_t>(quadrants.front().first - beat.tag) < 0) quadrants.pop_front();
    if (quadrants.empty() || quadrants.front().first != beat.tag) return;
    const std::array<int, kPols>& quadrant = quadrants.front().second;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int64_t symbol = static_cast<int64_t>(beat.tag) + lane + entry->offset;
      std::array<double, kPols> turned{};
      for (int pol = 0; pol < kPols; ++pol) {
        const Complex64 v = beat.v[pol][lane];
        turned[pol] = std::atan2(static_cast<double>(v.im), static_cast<double>(v.re)) + quadrant[pol] * M_PI / 2.0;
      }
      relative[symbol] = {turned[0] - turned[1], quadrant};
    }
  });

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  const auto read = bench.apb.read(MKB_ACQ_DD_BLOCKS);
  const auto timeout = bench.apb.read(MKB_ACQ_TIMEOUT_DD);
  if (!bench.complete(read) || !bench.complete(timeout)) return;

  // DD one block short of whole superframes, never shorter than the reset value
  constexpr uint64_t kFrameBlocks = static_cast<uint64_t>(kSuperframe / kBlock);
  dd_blocks = read->read_data & 0xffff;
  while ((dd_settle_of_build() + dd_blocks) % kFrameBlocks != kFrameBlocks - 1) ++dd_blocks;
  const uint64_t dd_clocks = (dd_settle_of_build() + dd_blocks) * static_cast<uint64_t>(kBlock / kLanes);
  if (dd_clocks >= (timeout->read_data & 0xfffff)) {
    checks().fail(bench.dut.cycle(), "slip", format("a DD state of %llu clocks does not fit in ACQ_TIMEOUT_DD %u",
                                                     static_cast<unsigned long long>(dd_clocks),
                                                     timeout->read_data & 0xfffff));
    return;
  }
  if (!write_and_wait(bench, MKB_ACQ_DD_BLOCKS, static_cast<uint32_t>(dd_blocks))) return;
  checks().info(format("ACQ_DD_BLOCKS %llu, DD state %llu blocks",
                       static_cast<unsigned long long>(dd_blocks),
                       static_cast<unsigned long long>(dd_settle_of_build() + dd_blocks)));
  run_joint_from_reset(bench, channel, joint_beats, windows);
  windows.on_beat(nullptr);
  on_acq_cycle(nullptr);
  on_cpr_input(nullptr);
  if (!bench.running()) return;

  if (!placed || anchors == 0 || first_joint < 0) {
    checks().fail(bench.dut.cycle(), "slip", "the slip or the first joint lane could not be placed in the symbols");
    return;
  }
  const int64_t entry = first_joint + offset;
  checks().info(format("first joint lane at symbol %lld, %lld symbols after the slip (%lld intended, sampling "
                       "time %lld symbols from the superframe starts)",
                       static_cast<long long>(entry), static_cast<long long>(entry - slip_end),
                       static_cast<long long>(lead), static_cast<long long>(guess - offset)));
  if (std::llabs(entry - slip_end - lead) > kBlock)
    checks().fail(bench.dut.cycle(), "slip", "joint mode did not come on a lead after the slip");

  // relative phase against its level before the ramp, in blocks of a pilot period
  auto block_mean = [&](int64_t from, int64_t to, double& mean) {
    double re = 0.0;
    double im = 0.0;
    int64_t count = 0;
    for (auto found = relative.lower_bound(from); found != relative.end() && found->first < to; ++found) {
      re += std::cos(found->second.phase);
      im += std::sin(found->second.phase);
      ++count;
    }
    mean = std::atan2(im, re);
    return count;
  };
  auto wrap = [](double angle) { return angle - 2.0 * M_PI * std::floor((angle + M_PI) / (2.0 * M_PI)); };
  // A natural slip stepped before the ramp leaves the relative phase a
  // quarter turn off until its correction reaches the carrier recovery input,
  // which can come after the ramp, so the level takes that correction early.
  int64_t settled = -1;  // where Y's input quadrant last followed such a slip
  for (const CorrectionWindows::Window& window : windows.last().windows) {
    if (window.placed >= 0 || window.step >= slip_end - kRamp) continue;
    const int pol = window.slip.event.pol;
    const auto before = relative.lower_bound(window.step);
    if (before == relative.end() || before->first > window.step + kPilotPeriod) continue;
    auto after = relative.lower_bound(window.confirm);
    while (after != relative.end() && after->second.quadrant[pol] == before->second.quadrant[pol]) ++after;
    if (after == relative.end()) continue;
    const int turns = (after->second.quadrant[pol] - before->second.quadrant[pol]) & 3;
    const double shift = (turns == 3 ? -1 : turns) * (pol == 0 ? 1.0 : -1.0) * M_PI / 2.0;
    checks().info(format("natural slip of %s stepped at symbol %lld before the ramp, its quadrant reaching the carrier "
                         "recovery input at symbol %lld, taken into the level",
                         pol == 0 ? "X" : "Y", static_cast<long long>(window.step),
                         static_cast<long long>(after->first)));
    for (auto found = before; found != after; ++found) found->second.phase += shift;
    if (pol == 1) settled = std::max(settled, after->first);
  }
  double level = 0.0;
  if (block_mean(slip_end - kRamp - kLevelSymbols, slip_end - kRamp, level) < kLevelSymbols / 2) {
    checks().fail(bench.dut.cycle(), "relative phase", "too few tied symbols before the placed slip for a level");
    return;
  }
  if (trace_level() >= 2) {
    std::string text;
    for (int64_t block = slip_end - kRamp - kLevelSymbols; block < entry + 2 * kLevelSymbols; block += kPilotPeriod) {
      double mean = 0.0;
      if (block_mean(block, block + kPilotPeriod, mean) > 0)
        text += format(" %lld:%.0f", static_cast<long long>(block), wrap(mean - level) * 180.0 / M_PI);
    }
    trace(bench.dut.cycle(), "relative phase", "offset from the level by block, degrees:" + text);
  }

  // The slip unit corrects the symbols in flight, and the quadrant at the
  // carrier recovery input follows later, so the check starts a pilot period
  // after Y's input quadrant has changed, and after it has followed a natural
  // slip taken into the level.
  int64_t corrected = slip_end + 2 * kPilotPeriod;
  for (const CorrectionWindows::Window& window : windows.last().windows) {
    if (window.placed != slip_end) continue;
    const auto before = relative.lower_bound(std::max(window.confirm, settled));
    corrected = -1;
    for (auto found = before; found != relative.end(); ++found)
      if (found->second.quadrant[1] != before->second.quadrant[1]) {
        corrected = found->first;
        break;
      }
  }
  if (corrected < 0) {
    checks().fail(bench.dut.cycle(), "relative phase",
                  "Y's quadrant at the carrier recovery input never followed the placed slip's correction");
    return;
  }
  const int64_t from = corrected + kPilotPeriod;
  const int64_t last = relative.empty() ? from : relative.rbegin()->first;
  const double start_level = level;
  int64_t checked = 0;
  int64_t off = 0;
  int64_t run = 0;
  int64_t longest = 0;
  int64_t longest_at = -1;
  double worst = 0.0;
  double final_offset = 0.0;
  bool final_off = false;
  for (int64_t block = from; block + kPilotPeriod <= last + 1; block += kPilotPeriod) {
    double mean = 0.0;
    if (block_mean(block, block + kPilotPeriod, mean) < kPilotPeriod / 2) {
      run = 0;
      continue;
    }
    const double offset_now = wrap(mean - level);
    ++checked;
    final_offset = offset_now;
    worst = std::max(worst, std::fabs(offset_now));
    final_off = std::fabs(offset_now) > M_PI / 4.0;
    if (final_off) {
      ++off;
      if (++run > longest) {
        longest = run;
        longest_at = block - (run - 1) * kPilotPeriod;
      }
      continue;
    }
    run = 0;
    level += kTrack * offset_now;
  }
  checks().info(format("relative phase of V_X and V_Y with the quadrants, level %.1f degrees before the ramp, %lld "
                       "blocks of a pilot period from symbol %lld: %lld an eighth of a turn or more off, longest run "
                       "%lld, worst %.1f degrees, %.1f at the end",
                       start_level * 180.0 / M_PI, static_cast<long long>(checked), static_cast<long long>(from),
                       static_cast<long long>(off), static_cast<long long>(longest), worst * 180.0 / M_PI,
                       final_offset * 180.0 / M_PI));
  if (checked == 0)
    checks().fail(bench.dut.cycle(), "relative phase", "no block after the placed slip's correction");
  else if (longest > 2 || final_off)
    checks().fail(bench.dut.cycle(), "relative phase",
                  format("a quadrant error of the relative phase stays %lld symbols from symbol %lld%s",
                         static_cast<long long>(longest * kPilotPeriod), static_cast<long long>(longest_at),
                         final_off ? " and at the end of the run" : ""));
}

// Target (b), the block's half: BER at one SNR (+snr=) over +frames=
// superframes of output. The ADC samples, the transmitted symbols and the BER
// go to the folder given by +dump=, where the float model reads them.
// +ingress_loop= replaces the INGRESS_LOOP setting.
void test_target_ber(const RunOptions& options) {
  const char* folder = plusarg_text(options, "dump");
  const char* snr_text = plusarg_text(options, "snr");
  const uint64_t frames = plusarg_number(options, "frames", 34);
  if (!folder || !snr_text) {
    checks().fail(0, "target b", "needs +dump=FOLDER and +snr=DB");
    return;
  }
  const double snr_db = std::strtod(snr_text, nullptr);
  const std::string stem = format("%s/snr%.2f", folder, snr_db);
  std::ofstream samples(stem + ".adc", std::ios::binary);
  if (!samples) {
    checks().fail(0, "target b", "cannot write " + stem + ".adc");
    return;
  }

  const ChannelConfig channel = ber_channel(options.seed, snr_db);
  Bench bench(options, channel, kLockCycles + (frames + 4) * kFrameCycles);
  std::vector<double> times;
  bench.adc.on_beat([&](const AdcBeat& beat) {
    times.push_back(beat.first_symbol);
    for (const auto& rail : beat.rail) samples.write(reinterpret_cast<const char*>(rail.data()), rail.size());
  });

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  const auto loop = static_cast<uint32_t>(plusarg_number(options, "ingress_loop", 0));
  if (loop) bench.apb.write(MKB_INGRESS_LOOP, loop);
  if (!write_and_wait(bench, MKB_MODULATION, MKB_MODULATION_QAM16) ||
      !write_and_wait(bench, MKB_ADAPT_CMA_RADIUS, kQam16CmaRadius))
    return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  if (!bench.run_until([&] { return bench.sink.frames() > 0; }, kLockCycles + 3 * kFrameCycles, "no superframe delivered"))
    return;
  const size_t locked_beat = times.size();
  bench.score.restart_counts();
  const uint64_t target = bench.sink.frames() + frames;
  if (!bench.run_until([&] { return bench.sink.frames() >= target; }, (frames + 1) * kFrameCycles + 512,
                       "fewer superframes delivered than asked"))
    return;
  bench.adc.on_beat(nullptr);
  samples.close();

  // transmitted symbols over the sampled span with a margin for the pulse
  const uint64_t beats = times.size();
  const int64_t first_symbol = static_cast<int64_t>(std::floor(times.front())) - 64;
  const int64_t last_symbol = static_cast<int64_t>(std::ceil(times.back())) + kLanes + 64;
  write_sent_symbols(bench.adc.transmitter(), stem + ".tx", std::max<int64_t>(first_symbol, 0), last_symbol);

  std::ofstream info(stem + ".txt");
  info.precision(17);
  info << "snr_db " << snr_db << "\nlanes " << kLanes << "\nbeats " << beats << "\nlocked_beat " << locked_beat
       << "\nlocked_time " << times[locked_beat] << "\nfirst_symbol " << std::max<int64_t>(first_symbol, 0) << "\nblock_bits " << bench.score.bits()
       << "\nblock_errors " << bench.score.bit_errors() << "\n";
  checks().info(format("16-QAM at %.2f dB: %llu bits, %llu errors, BER %.3g, %llu ADC beats written", snr_db,
                       static_cast<unsigned long long>(bench.score.bits()),
                       static_cast<unsigned long long>(bench.score.bit_errors()), bench.score.ber(),
                       static_cast<unsigned long long>(beats)));
  if (!info) checks().fail(bench.dut.cycle(), "target b", "cannot write " + stem + ".txt");
}

}  // namespace mkb
