#include <algorithm>
#include <array>
#include <cmath>
#include <deque>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "ingress_watch.h"
#include "regmap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// n of the ingress chapter
constexpr int kShift = kSamples == 8 ? 3 : (kSamples == 32 ? 5 : 7);
constexpr uint64_t kStatusDelay = 4 + kShift;
constexpr int kGainDelay = 10 + kShift;

constexpr int kSampleMax = 511;
constexpr int kSampleMin = -512;
constexpr uint32_t kTargetDefault = 32768;
constexpr uint32_t kTargetMax = 65535;
constexpr uint32_t kLosDefault = 64;
constexpr uint32_t kDcLeakField = 0xfu;
constexpr uint32_t kIqShiftField = 0xfu << 8;
constexpr uint32_t kAgcShiftField = 0xfu << 16;

// A new threshold acts four clocks after it reaches the unit, so the weak
// flags of the beats around a write mix the two values. This monitor leaves
// those beats out of its counts for this many cycles after the write
// completed, and the model comparison at the ingress tap checks them exactly.
constexpr uint64_t kSettingCycles = 32;

// The DC mean subtracted from the I rail stays below 8 ADC LSB (the channel's
// offset is 0.02 of the unit amplitude, 3.2 LSB at the largest ADC gain used,
// and the mean's own noise is far below 1 LSB), so an input sample of 8 LSB
// or more must give an output of its own sign or 0.
constexpr int kSignMargin = 8;

// In a steady window of 4,096 beats the mean output power is within 5 % of
// the target. One beat's power has a relative spread of about 0.5 (8 samples
// per rail at two per symbol) and the AGC's loop gain in log power is
// T·2^-(15 + s_agc), at most 2^-5 here, so the gain jitters by about 6 % and
// the window mean by about 1.5 %. The clamp of err moves the mean up by about
// 1 % at most.
constexpr double kPowerTolerance = 0.05;
constexpr uint64_t kWindowBeats = 4096;

// Settling after a step, from the AGC step shift s of the default settings.
// At T = 2^15 an overloaded output slews the gain down by 2^-(1+s) of itself
// per beat, so a +12 dB step (about 1 natural-log unit of amplitude gain to
// shed before the output is within 2T) takes about 2·2^s beats, and the
// linear loop, whose time constant is 2^s beats, then needs about 4.2 time
// constants to come within 1 %. 8·2^s beats covers both.
uint64_t settle_beats(uint32_t loop) { return std::max<uint64_t>(2048, uint64_t{8} << ((loop >> 16) & 0xf)); }

// After an input step up the overload slew leaves the gain above its target
// (see below) and the linear loop is far inside its stability bound, so no
// 64-beat mean of the output power may fall below half the target. The
// spread of such a mean is about 8 %.
constexpr uint64_t kBlockBeats = 64;
constexpr double kUndershootFloor = 0.5;

struct InputBeat {
  uint32_t tag = 0;
  std::array<std::array<int, kSamples>, 2> in_phase{};
  std::array<uint32_t, 2> power{};
};

// statistics of the beats since the last take()
struct Span {
  uint64_t beats = 0;
  std::array<double, 2> output_power{};
  std::array<double, 2> input_power{};
  std::array<double, 2> lowest_block{};
  uint64_t clamped = 0;
  uint64_t status_beats = 0;
  uint64_t los_beats = 0;
  uint64_t weak_beats = 0;
  uint64_t edge_beats = 0;
  std::vector<uint32_t> mean_power;  // mean of the two powers per beat, as loss of signal compares it
};

// Every input beat's power and loss of signal against the status port, cycle
// for cycle, and every output beat against its input beat.
class RangeMonitor {
 public:
  explicit RangeMonitor(Bench& bench) : bench_(bench) {
    bench_.adc.on_beat([this](const AdcBeat& beat) { input(beat); });
    on_ingress([this](const IngressCycle& cycle) { ingress(cycle); });
  }

  ~RangeMonitor() {
    on_ingress(nullptr);
    bench_.adc.on_beat(nullptr);
  }

  // the weak flags are left uncounted from now until the new value acts
  void threshold_pending() { los_known_ = false; }
  void threshold_written(uint32_t value, uint64_t cycle) {
    threshold_ = value;
    los_known_ = true;
    los_from_ = cycle + kSettingCycles;
  }

  uint32_t threshold() const { return threshold_; }

  // whether a status word seen in the cycles before this one carried the value
  bool recent_status(uint32_t word, uint64_t cycles) const {
    for (const auto& [cycle, value] : status_words_)
      if (cycle + cycles >= bench_.dut.cycle() && value == word) return true;
    return false;
  }

  Span take();

  void summary(uint64_t cycle) const {
    checks().info(format("%llu status words and %llu output beats compared with their input beats",
                         static_cast<unsigned long long>(status_total_), static_cast<unsigned long long>(output_total_)));
    if (status_total_ == 0 || output_total_ == 0)
      checks().fail(cycle, "ingress", "no status word or no output beat was compared");
  }

 private:
  void input(const AdcBeat& beat);
  void ingress(const IngressCycle& now);
  void output(const IngressCycle& now);

  struct Pending {
    uint64_t cycle;
    std::array<uint32_t, 2> power;
  };

  Bench& bench_;
  uint64_t accepted_ = 0;
  std::deque<InputBeat> inputs_;
  std::deque<Pending> pending_;
  std::deque<std::pair<uint64_t, uint32_t>> status_words_;
  uint32_t threshold_ = kLosDefault;
  bool los_known_ = true;
  uint64_t los_from_ = 0;

  std::vector<std::array<double, 2>> output_power_;
  std::vector<std::array<uint32_t, 2>> input_power_;
  uint64_t clamped_ = 0;
  uint64_t status_beats_ = 0;
  uint64_t los_beats_ = 0;
  uint64_t weak_beats_ = 0;
  uint64_t edge_beats_ = 0;
  uint64_t status_errors_ = 0;
  uint64_t output_errors_ = 0;
  uint64_t status_total_ = 0;
  uint64_t output_total_ = 0;
};

void RangeMonitor::input(const AdcBeat& beat) {
  InputBeat entry;
  entry.tag = static_cast<uint32_t>(accepted_++ * kLanes);
  const int rails[2][2] = {{rail_xi, rail_xq}, {rail_yi, rail_yq}};
  for (int pol = 0; pol < 2; ++pol) {
    int64_t sum = 0;
    for (int s = 0; s < kSamples; ++s) {
      const int in_phase = beat.rail[rails[pol][0]][s];
      const int quadrature = beat.rail[rails[pol][1]][s];
      entry.in_phase[pol][s] = in_phase;
      sum += in_phase * in_phase + quadrature * quadrature;
    }
    entry.power[pol] = static_cast<uint32_t>(sum >> kShift);
  }
  pending_.push_back({bench_.dut.cycle(), entry.power});
  input_power_.push_back(entry.power);
  inputs_.push_back(entry);
  while (inputs_.size() > 64) inputs_.pop_front();
}

void RangeMonitor::ingress(const IngressCycle& now) {
  const uint64_t cycle = bench_.dut.cycle();
  status_words_.emplace_back(cycle, now.power_x | (now.power_y << 16));
  while (status_words_.size() > 32) status_words_.pop_front();

  // status of the beat accepted kStatusDelay cycles ago
  while (!pending_.empty() && pending_.front().cycle + kStatusDelay < cycle) pending_.pop_front();
  if (!pending_.empty() && pending_.front().cycle + kStatusDelay == cycle && !now.reset) {
    const Pending beat = pending_.front();
    pending_.pop_front();
    if (now.power_x != beat.power[0] || now.power_y != beat.power[1]) {
      if (status_errors_++ < 8)
        checks().fail(cycle, "ingress status",
                      format("power x/y %u/%u, the beat accepted in cycle %llu has %u/%u", now.power_x, now.power_y,
                             static_cast<unsigned long long>(beat.cycle), beat.power[0], beat.power[1]));
    }
    // The weak flag compares the sum of the two polarizations with twice the
    // threshold. It reaches no port, and los follows windows of beats, so
    // the flags are counted here and their effect on the loops is compared
    // at the ingress tap.
    const uint32_t sum = beat.power[0] + beat.power[1];
    if (los_known_ && cycle >= los_from_) {
      if (sum < 2 * threshold_) ++weak_beats_;
      if (sum == 2 * threshold_) ++edge_beats_;
    }
    ++status_beats_;
    ++status_total_;
    if (now.los) ++los_beats_;
  }

  if (now.valid && !now.reset) output(now);
}

void RangeMonitor::output(const IngressCycle& now) {
  const auto found = std::find_if(inputs_.begin(), inputs_.end(), [&](const InputBeat& beat) { return beat.tag == now.tag; });
  if (found == inputs_.end()) {
    if (output_errors_++ < 8)
      checks().fail(bench_.dut.cycle(), "ingress output", format("no input beat with tag %u", now.tag));
    return;
  }

  std::array<double, 2> power{};
  for (int pol = 0; pol < 2; ++pol) {
    const auto& re = now.re[pol];
    const auto& im = now.im[pol];
    for (int s = 0; s < kSamples; ++s) {
      power[pol] += re[s] * re[s] + im[s] * im[s];
      clamped_ += (re[s] == kSampleMax || re[s] == kSampleMin) + (im[s] == kSampleMax || im[s] == kSampleMin);
    }
    power[pol] /= kSamples;

    // With zero deskew settings output sample s carries input sample s - 1,
    // and within a beat I_out is a non-decreasing function of it: one gain,
    // one DC mean and a clamp, never a wrap.
    const auto& x = found->in_phase[pol];
    for (int s = 1; s < kSamples; ++s) {
      const bool wrong_sign = (x[s - 1] >= kSignMargin && re[s] < 0) || (x[s - 1] <= -kSignMargin && re[s] > 0);
      bool inverted = false;
      for (int r = 1; r < kSamples; ++r)
        if (x[r - 1] > x[s - 1] && re[r] < re[s]) inverted = true;
      if ((wrong_sign || inverted) && output_errors_++ < 8)
        checks().fail(bench_.dut.cycle(), "ingress output",
                      format("tag %u pol %d: input %d gives I_out %d%s", now.tag, pol, x[s - 1], re[s],
                             wrong_sign ? ", of the opposite sign" : ", above the output of a larger input"));
    }
  }
  output_power_.push_back(power);
  ++output_total_;
}

Span RangeMonitor::take() {
  Span span;
  span.beats = output_power_.size();
  span.clamped = clamped_;
  span.status_beats = status_beats_;
  span.los_beats = los_beats_;
  span.weak_beats = weak_beats_;
  span.edge_beats = edge_beats_;
  for (int pol = 0; pol < 2; ++pol) {
    double sum = 0.0;
    double input_sum = 0.0;
    double lowest = 1e30;
    double block = 0.0;
    for (size_t i = 0; i < output_power_.size(); ++i) {
      sum += output_power_[i][pol];
      block += output_power_[i][pol];
      if ((i + 1) % kBlockBeats == 0) {
        lowest = std::min(lowest, block / kBlockBeats);
        block = 0.0;
      }
    }
    for (const auto& beat : input_power_) input_sum += beat[pol];
    span.output_power[pol] = span.beats ? sum / span.beats : 0.0;
    span.input_power[pol] = input_power_.empty() ? 0.0 : input_sum / input_power_.size();
    span.lowest_block[pol] = lowest;
  }
  for (const auto& beat : input_power_) span.mean_power.push_back((beat[0] + beat[1]) / 2);
  output_power_.clear();
  input_power_.clear();
  clamped_ = 0;
  status_beats_ = 0;
  los_beats_ = 0;
  weak_beats_ = 0;
  edge_beats_ = 0;
  return span;
}

// the threshold field alone, the window fields kept at their reset values
bool set_threshold(Bench& bench, RangeMonitor& monitor, uint32_t value) {
  monitor.threshold_pending();
  const uint32_t word = (reset_value("INGRESS_LOS_THRESHOLD").value & ~MKB_LOS_THRESHOLD(~0u)) | value;
  if (!write_register(bench, MKB_INGRESS_LOS_THRESHOLD, word)) return false;
  monitor.threshold_written(value, bench.dut.cycle());
  return true;
}

Span run_span(Bench& bench, RangeMonitor& monitor, uint64_t beats) {
  monitor.take();
  bench.run(beats);
  return monitor.take();
}

const char* pol_name(int pol) { return pol ? "Y" : "X"; }

void check_power(Bench& bench, const Span& span, const std::array<double, 2>& expected, double tolerance,
                 const std::string& what) {
  for (int pol = 0; pol < 2; ++pol) {
    const double ratio = span.output_power[pol] / expected[pol];
    checks().info(format("%s, %s: output power %.0f against %.0f (%+.1f %%), input power %.0f ADC LSB^2",
                         what.c_str(), pol_name(pol), span.output_power[pol], expected[pol], 100.0 * (ratio - 1.0),
                         span.input_power[pol]));
    if (std::fabs(ratio - 1.0) > tolerance)
      checks().fail(bench.dut.cycle(), "agc",
                    format("%s: %s output power %.0f, expected %.0f within %.0f %%", what.c_str(), pol_name(pol),
                           span.output_power[pol], expected[pol], 100.0 * tolerance));
  }
}

// INGRESS_POWER shows the status word of the last measured beat
void check_power_register(Bench& bench, const RangeMonitor& monitor) {
  constexpr uint64_t kReadCycles = 16;
  uint32_t value = 0;
  if (!read_register(bench, MKB_INGRESS_POWER, value)) return;
  checks().info(format("INGRESS_POWER x/y %u/%u", value & 0xffff, value >> 16));
  if (!monitor.recent_status(value, kReadCycles))
    checks().fail(bench.dut.cycle(), "registers",
                  format("INGRESS_POWER 0x%08x is no status word of the last %llu cycles", value,
                         static_cast<unsigned long long>(kReadCycles)));
}

uint32_t acquisition_state(Bench& bench) {
  uint32_t state = 0;
  read_register(bench, MKB_STATE, state);
  return state;
}

}  // namespace

void test_ingress_range(const RunOptions& options) {
  const Modulation modulation = Modulation::qpsk;
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  const double adc_gain = channel.adc_gain;
  const uint32_t loop_default = reset_value("INGRESS_LOOP").value;
  const uint64_t kSettleBeats = settle_beats(loop_default);
  // The spans below take one clock per beat at every build: ten settling
  // spans at most (the fastest loop settles no slower than the default),
  // seven windows, the shift changes, two spans of 1,024 beats and the gain
  // delay twice. The start, two lock budgets, the superframes after the
  // relock and the register accesses come on top.
  constexpr uint64_t kAccessCycles = 1024;
  const uint64_t spans = 10 * kSettleBeats + 7 * kWindowBeats + 3 * kBlockBeats + 2 * 1024 + 2 * kGainDelay;
  Bench bench(options, channel, kStartCycles + 2 * kLockCycles + spans + 4 * kFrameCycles + kAccessCycles);
  RangeMonitor monitor(bench);
  StatusWatch watch(bench);

  // lock at the defaults
  if (!start_case(bench, channel, CaseSettings{})) return;
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return;
  checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));
  check_power_register(bench, monitor);

  // Highest target. The output can carry up to 2·511² LSB² per sample, so
  // 65,535 is reachable and the clamp removes only the peaks.
  checks().info("case AGC target 65535");
  if (!write_register(bench, MKB_INGRESS_AGC_TARGET, kTargetMax)) return;
  run_span(bench, monitor, kSettleBeats);
  Span span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetMax, kTargetMax}, kPowerTolerance, "target 65535");
  checks().info(format("%llu clamped output samples, acquisition state %u", static_cast<unsigned long long>(span.clamped),
                       MKB_STATE_ACQ(acquisition_state(bench))));
  check_power_register(bench, monitor);

  // Input step of +12 dB at the default target. The gain before the step is
  // about sqrt(T/P_in), 4.4 at 1,700 LSB², and it cannot change for the loop
  // delay of 13 beats, so every input sample of 117 LSB or more reaches the
  // rail. At 4 times the ADC gain the rails clip, which gives many of them.
  checks().info("case input step of +12 dB, ADC clipping");
  if (!write_register(bench, MKB_INGRESS_AGC_TARGET, kTargetDefault)) return;
  run_span(bench, monitor, kSettleBeats);
  bench.adc.channel().set_adc_gain(4.0 * adc_gain);
  span = run_span(bench, monitor, kBlockBeats);
  checks().info(format("%llu clamped output samples in the %llu beats after the step",
                       static_cast<unsigned long long>(span.clamped), static_cast<unsigned long long>(kBlockBeats)));
  if (span.clamped == 0) checks().fail(bench.dut.cycle(), "agc", "no output sample reached the clamp after the step");

  // While the output is overloaded err is -T, so the gain falls by the factor
  // 1 - T·2^-(16 + s_agc) per beat (2^-7 at the defaults) and keeps falling
  // for the loop delay after the power crosses 2T. From sqrt(2) times its
  // target that leaves it above 1.27 times the target gain.
  span = run_span(bench, monitor, kSettleBeats - kBlockBeats);
  for (int pol = 0; pol < 2; ++pol) {
    checks().info(format("%s: lowest %llu-beat output power after the step %.0f", pol_name(pol),
                         static_cast<unsigned long long>(kBlockBeats), span.lowest_block[pol]));
    if (span.lowest_block[pol] < kUndershootFloor * kTargetDefault)
      checks().fail(bench.dut.cycle(), "agc",
                    format("%s: output power fell to %.0f after the step, below half the target", pol_name(pol),
                           span.lowest_block[pol]));
  }
  span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetDefault, kTargetDefault}, kPowerTolerance, "after +12 dB");
  bench.adc.channel().set_adc_gain(adc_gain);
  run_span(bench, monitor, kSettleBeats);
  span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetDefault, kTargetDefault}, kPowerTolerance, "back at the nominal input");

  // DC leak and I/Q step changed under traffic, one at a time, so that the
  // model comparison at the ingress tap checks the clock at which each new
  // value first acts. The I/Q step stays at 3 or more, inside the stable
  // range of the ingress chapter.
  checks().info("case DC leak and I/Q step shifts changed under traffic");
  const uint32_t dc_leak = (loop_default & kDcLeakField) - 4;
  const uint32_t iq_step = std::max<uint32_t>(3, ((loop_default & kIqShiftField) >> 8) - 2);
  const uint32_t loop_dc = (loop_default & ~kDcLeakField) | dc_leak;
  const uint32_t loop_both = (loop_dc & ~kIqShiftField) | (iq_step << 8);
  if (!write_register(bench, MKB_INGRESS_LOOP, loop_dc)) return;
  run_span(bench, monitor, kBlockBeats);
  if (!write_register(bench, MKB_INGRESS_LOOP, loop_both)) return;
  run_span(bench, monitor, kBlockBeats);
  if (!write_register(bench, MKB_INGRESS_LOOP, loop_dc)) return;
  run_span(bench, monitor, kBlockBeats);
  if (!write_register(bench, MKB_INGRESS_LOOP, loop_default)) return;
  run_span(bench, monitor, kSettleBeats);
  span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetDefault, kTargetDefault}, kPowerTolerance, "shifts restored");

  // The lowest AGC step shift and target that the register file accepts keep
  // A_acc off its floor in every build (ingress chapter, Settings). A shift
  // below that minimum and a target below its own are refused and leave the
  // register as it was, and the fastest accepted loop runs at the highest
  // target.
  checks().info("case AGC step shifts 0 and 5 and target 35 refused, shift 6 at target 65535");
  if (!write_register(bench, MKB_INGRESS_AGC_TARGET, kTargetMax)) return;
  for (const uint32_t shift : {0u, MKB_INGRESS_AGC_STEP_MIN - 1}) {
    const uint32_t refused = (loop_default & ~kAgcShiftField) | MKB_INGRESS_AGC_STEP(shift);
    const auto write = bench.apb.write(MKB_INGRESS_LOOP, refused);
    if (!bench.complete(write)) return;
    uint32_t loop = 0;
    if (!read_register(bench, MKB_INGRESS_LOOP, loop)) return;
    if (!write->error || loop != loop_default)
      checks().fail(bench.dut.cycle(), "registers",
                    format("agc_step_shift %u: PSLVERR %d, INGRESS_LOOP reads 0x%08x", shift, write->error, loop));
  }
  {
    const auto write = bench.apb.write(MKB_INGRESS_AGC_TARGET, MKB_INGRESS_AGC_TARGET_MIN - 1);
    if (!bench.complete(write)) return;
    uint32_t target = 0;
    if (!read_register(bench, MKB_INGRESS_AGC_TARGET, target)) return;
    if (!write->error || target != kTargetMax)
      checks().fail(bench.dut.cycle(), "registers",
                    format("agc_target %u: PSLVERR %d, INGRESS_AGC_TARGET reads %u", MKB_INGRESS_AGC_TARGET_MIN - 1,
                           write->error, target));
  }
  const uint32_t fastest = (loop_default & ~kAgcShiftField) | MKB_INGRESS_AGC_STEP(MKB_INGRESS_AGC_STEP_MIN);
  if (!write_register(bench, MKB_INGRESS_LOOP, fastest)) return;
  span = run_span(bench, monitor, settle_beats(fastest));
  span = run_span(bench, monitor, kWindowBeats);
  checks().info(format("agc_step_shift %u at target 65535: output power %.0f and %.0f, %llu clamped samples",
                       MKB_INGRESS_AGC_STEP_MIN, span.output_power[0], span.output_power[1],
                       static_cast<unsigned long long>(span.clamped)));

  // back to the defaults
  checks().info("case defaults restored");
  if (!write_register(bench, MKB_INGRESS_AGC_TARGET, kTargetDefault)) return;
  if (!write_register(bench, MKB_INGRESS_LOOP, loop_default)) return;
  run_span(bench, monitor, kSettleBeats);
  span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetDefault, kTargetDefault}, kPowerTolerance, "defaults restored");
  const uint64_t restored = bench.dut.cycle();
  if (!await_state(bench, MKB_ACQ_LOCKED, kLockCycles)) {
    checks().fail(bench.dut.cycle(), "acquisition",
                  format("no lock within %llu cycles of the restored defaults",
                         static_cast<unsigned long long>(kLockCycles)));
    return;
  }
  checks().info(format("locked %llu symbols after the restored defaults",
                       static_cast<unsigned long long>((bench.dut.cycle() - restored) * kLanes)));
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the relock") || !await_frames(bench, 2))
    return;
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation) - kLlrsPerBeat);

  // Threshold at the median of the beats' mean power, so beats fall on both
  // sides of it and some on it exactly, where a beat is not weak. The
  // windows fall on both sides as well, so los may come and go.
  checks().info("case loss-of-signal threshold at the input power");
  span = run_span(bench, monitor, 1024);
  std::vector<uint32_t> means = span.mean_power;
  std::nth_element(means.begin(), means.begin() + means.size() / 2, means.end());
  const uint32_t median = means[means.size() / 2];
  const double nominal_power = std::min(span.input_power[0], span.input_power[1]);
  if (!set_threshold(bench, monitor, median)) return;
  span = run_span(bench, monitor, kSettleBeats);
  checks().info(format("threshold %u: %llu of %llu beats weak, %llu exactly at it, los in %llu status words", median,
                       static_cast<unsigned long long>(span.weak_beats), static_cast<unsigned long long>(span.beats),
                       static_cast<unsigned long long>(span.edge_beats),
                       static_cast<unsigned long long>(span.los_beats)));
  if (span.weak_beats == 0 || span.weak_beats >= span.status_beats)
    checks().fail(bench.dut.cycle(), "los", "the beats did not fall on both sides of the threshold");

  // Input 10 dB below the threshold. One beat of 8 samples at two per symbol
  // never reaches 10 times the mean power, so every beat is weak, every
  // window is low and acquisition goes to LOS within 1,024 beats.
  checks().info("case input 10 dB below the threshold");
  const auto below = static_cast<uint32_t>(std::min(65535.0, std::ceil(10.0 * nominal_power)));
  if (!set_threshold(bench, monitor, below)) return;
  run_span(bench, monitor, 1024);
  const uint32_t state = acquisition_state(bench);
  checks().info(format("threshold %u: STATE 0x%x", below, state));
  if (!(state & MKB_STATE_LOS) || MKB_STATE_ACQ(state) != MKB_ACQ_LOS)
    checks().fail(bench.dut.cycle(), "los", format("STATE 0x%x with every beat below the threshold", state));

  // Loss of signal restarts the timing loop, so the superframe grid may move.
  // It is expected only now, because at 16 and 64 lanes superframes still
  // start in the 1,024 beats before LOS.
  bench.sink.expect_discontinuity();

  // LOS holds the ingress loops at their reset values, a gain of 1.0 with no
  // DC or I/Q correction, so the output carries the ADC samples and its power
  // is the input power. A trained gain would keep it near the target, which
  // must lie well outside the tolerance for the check to tell.
  constexpr double kHeldTolerance = 0.10;
  const Span restarted = run_span(bench, monitor, kSettleBeats);
  for (int pol = 0; pol < 2; ++pol)
    if (std::abs(kTargetDefault / restarted.input_power[pol] - 1.0) < 3 * kHeldTolerance)
      checks().fail(bench.dut.cycle(), "los",
                    format("input power %.0f of %s too close to the target to tell a reset gain",
                           restarted.input_power[pol], pol_name(pol)));
  check_power(bench, restarted, restarted.input_power, kHeldTolerance, "reset gains in LOS");

  // A beat below the threshold updates no loop, so a change of the input
  // level inside the span passes to the output unchanged. Both spans of
  // 2,048 beats have a spread near 1 %, so 10 % holds it. An AGC that kept
  // adapting would restore the power, 4.4 dB away.
  checks().info("case input level lowered by 4.4 dB while below the threshold");
  bench.adc.channel().set_adc_gain(0.6 * adc_gain);
  run_span(bench, monitor, 2 * kGainDelay);
  span = run_span(bench, monitor, kSettleBeats);
  if (span.status_beats == 0 || span.los_beats != span.status_beats || span.weak_beats != span.status_beats) {
    checks().fail(bench.dut.cycle(), "los",
                  format("of %llu beats %llu are weak and %llu status words show los, with a threshold 10 dB over "
                         "the input power",
                         static_cast<unsigned long long>(span.status_beats),
                         static_cast<unsigned long long>(span.weak_beats),
                         static_cast<unsigned long long>(span.los_beats)));
  } else {
    std::array<double, 2> expected{};
    for (int pol = 0; pol < 2; ++pol)
      expected[pol] = restarted.output_power[pol] * span.input_power[pol] / restarted.input_power[pol];
    check_power(bench, span, expected, kHeldTolerance, "gain held");
  }

  // back above the threshold, the AGC acquires from its reset value
  checks().info("case threshold restored");
  if (!set_threshold(bench, monitor, kLosDefault)) return;
  run_span(bench, monitor, kSettleBeats);
  span = run_span(bench, monitor, kWindowBeats);
  check_power(bench, span, {kTargetDefault, kTargetDefault}, kPowerTolerance, "threshold restored");
  check_power_register(bench, monitor);
  monitor.summary(bench.dut.cycle());
}

}  // namespace mkb
