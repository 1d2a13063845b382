#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>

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

// A window closed by the beat accepted in cycle c, or a gap in cycle c, is
// decided at the edge that ends cycle c + 5 + n and shows on status_o from
// the next cycle.
constexpr uint64_t kDecisionDelay = 6 + kShift;

// INGRESS_LOS_THRESHOLD fields
constexpr uint32_t kThresholdField = 0xffffu;
uint32_t window_shift_of(uint32_t word) { return (word >> 16) & 0xf; }
uint32_t set_windows_of(uint32_t word) { return (word >> 20) & 0xf; }
uint32_t clear_windows_of(uint32_t word) { return (word >> 24) & 0xf; }

// Mean input power of both polarizations in ADC LSB^2 per sample. The normal
// signal carries about 1,700, so a threshold of 256 leaves it 8 dB clear and
// noise at half the threshold still spans 8 LSB per rail.
constexpr uint32_t kThreshold = 256;

// The generator's noise level is that of the complex noise ahead of the I/Q
// imbalance (gains 1.02 and 0.98) and the DC offsets, which add about 0.6 %
// at half the threshold. A window of 256 symbols has a spread of about 3 %,
// and a phase holds hundreds of them, so 0.2 dB bounds the measured mean.
constexpr double kLevelToleranceDb = 0.2;

// phase lengths, 128 and 512 windows of 256 symbols
constexpr uint64_t kThresholdCycles = 128 * 256 / kLanes;
constexpr uint64_t kAboveCycles = 512 * 256 / kLanes;

constexpr uint64_t kStatePollCycles = 128;

// Exact loss-of-signal rule of the ingress chapter on the accepted beats,
// with the settings fixed before the first beat. It assumes a beat in every
// cycle from the first one on and fails on a gap, which the test never makes.
class WindowMonitor {
 public:
  WindowMonitor(Bench& bench, uint32_t word) : bench_(bench), word_(word) {
    bench_.adc.on_beat([this](const AdcBeat& beat) { input(beat); });
    on_ingress([this](const IngressCycle& cycle) { status(cycle); });
  }

  ~WindowMonitor() {
    on_ingress(nullptr);
    bench_.adc.on_beat(nullptr);
  }

  struct Phase {
    uint64_t beats = 0;
    double mean_power = 0.0;  // of both polarizations, per sample
    uint64_t low_windows = 0;
    uint64_t good_windows = 0;
    uint64_t rises = 0;
    uint64_t falls = 0;
    uint64_t los_cycles = 0;
  };

  // counts since the last take()
  Phase take() {
    Phase phase = phase_;
    phase.mean_power = phase_.beats ? power_sum_ / static_cast<double>(phase_.beats) : 0.0;
    phase_ = Phase{};
    power_sum_ = 0.0;
    return phase;
  }

  bool los() const { return observed_; }
  uint64_t last_rise() const { return last_rise_; }
  uint64_t last_fall() const { return last_fall_; }

  void summary() const {
    checks().info(format("loss-of-signal rule: %llu windows, %llu cycles compared, %llu differ",
                         static_cast<unsigned long long>(windows_), static_cast<unsigned long long>(compared_),
                         static_cast<unsigned long long>(differ_)));
    if (windows_ == 0 || compared_ == 0) checks().fail(bench_.dut.cycle(), "los", "no window was decided");
  }

 private:
  void input(const AdcBeat& beat) {
    const uint64_t cycle = bench_.dut.cycle();
    if (started_ && cycle != last_beat_ + 1 && gap_errors_++ == 0)
      checks().fail(cycle, "los", "the ADC stream has a gap, which the window rule here does not follow");
    started_ = true;
    last_beat_ = cycle;

    int64_t power[2] = {0, 0};
    for (int pol = 0; pol < 2; ++pol) {
      int64_t sum = 0;
      for (int s = 0; s < kSamples; ++s) {
        const int in_phase = beat.rail[2 * pol][s];
        const int quadrature = beat.rail[2 * pol + 1][s];
        sum += in_phase * in_phase + quadrature * quadrature;
      }
      power[pol] = sum >> kShift;
    }
    const int64_t beat_power = power[0] + power[1];
    power_sum_ += 0.5 * static_cast<double>(beat_power);
    ++phase_.beats;

    const uint32_t shift = window_shift_of(word_);
    window_sum_ += beat_power;
    if (++window_beats_ < (uint64_t{1} << shift)) return;

    const int64_t limit = static_cast<int64_t>(word_ & kThresholdField) << (shift + 1);
    const bool low = window_sum_ < limit;
    window_sum_ = 0;
    window_beats_ = 0;
    ++windows_;
    if (low) {
      ++phase_.low_windows;
      good_count_ = 0;
      low_count_ = std::min(low_count_ + 1, 15u);
      if (low_count_ >= set_windows_of(word_)) expected_ = true;
    } else {
      ++phase_.good_windows;
      low_count_ = 0;
      good_count_ = std::min(good_count_ + 1, 15u);
      if (good_count_ >= clear_windows_of(word_)) expected_ = false;
    }
    decisions_.push_back({cycle + kDecisionDelay, expected_});
  }

  void status(const IngressCycle& now) {
    const uint64_t cycle = bench_.dut.cycle();
    if (now.reset) {
      decisions_.clear();
      shown_ = true;
      return;
    }
    while (!decisions_.empty() && decisions_.front().first <= cycle) {
      shown_ = decisions_.front().second;
      decisions_.pop_front();
    }
    ++compared_;
    if (now.los != shown_ && differ_++ < 8)
      checks().fail(cycle, "los", format("los %d, the window rule gives %d", now.los, shown_));
    if (now.los && !observed_) {
      ++phase_.rises;
      last_rise_ = cycle;
    }
    if (!now.los && observed_) {
      ++phase_.falls;
      last_fall_ = cycle;
    }
    phase_.los_cycles += now.los;
    observed_ = now.los;
  }

  Bench& bench_;
  uint32_t word_;
  bool started_ = false;
  uint64_t last_beat_ = 0;
  uint64_t gap_errors_ = 0;

  int64_t window_sum_ = 0;
  uint64_t window_beats_ = 0;
  uint32_t low_count_ = 0;
  uint32_t good_count_ = 0;
  bool expected_ = true;
  std::deque<std::pair<uint64_t, bool>> decisions_;
  bool shown_ = true;
  bool observed_ = true;
  uint64_t last_rise_ = 0;
  uint64_t last_fall_ = 0;

  uint64_t windows_ = 0;
  uint64_t compared_ = 0;
  uint64_t differ_ = 0;
  Phase phase_;
  double power_sum_ = 0.0;
};

// +los_window=SHIFT,SET,CLEAR replaces the window fields of the reset value.
// A shift of 0 with counts of 1 decides on every beat, as a unit without
// windows or counts would, and the checks above the threshold must then fail.
uint32_t threshold_word(const RunOptions& options) {
  uint32_t word = (reset_value("INGRESS_LOS_THRESHOLD").value & ~kThresholdField) | kThreshold;
  for (int i = 1; i < options.argc; ++i) {
    unsigned shift = 0;
    unsigned set = 0;
    unsigned clear = 0;
    if (std::strncmp(options.argv[i], "+los_window=", 12) != 0) continue;
    if (std::sscanf(options.argv[i] + 12, "%u,%u,%u", &shift, &set, &clear) != 3) {
      checks().fail(0, "los", format("cannot read %s", options.argv[i]));
      continue;
    }
    word = MKB_LOS_THRESHOLD(kThreshold) | MKB_LOS_WINDOW_SHIFT(shift) | MKB_LOS_SET_WINDOWS(set) |
           MKB_LOS_CLEAR_WINDOWS(clear);
    checks().info(format("window fields from the command line: INGRESS_LOS_THRESHOLD 0x%08x", word));
  }
  return word;
}

void check_level(Bench& bench, const WindowMonitor::Phase& phase, double level_db, const char* name) {
  const double expected = kThreshold * std::pow(10.0, level_db / 10.0);
  const double measured_db = 10.0 * std::log10(phase.mean_power / expected);
  checks().info(format("%s: mean input power %.1f LSB^2 against %.1f (%+.2f dB), %llu low and %llu good windows, "
                       "los rose %llu and fell %llu times",
                       name, phase.mean_power, expected, measured_db, static_cast<unsigned long long>(phase.low_windows),
                       static_cast<unsigned long long>(phase.good_windows), static_cast<unsigned long long>(phase.rises),
                       static_cast<unsigned long long>(phase.falls)));
  if (std::fabs(measured_db) > kLevelToleranceDb)
    checks().fail(bench.dut.cycle(), "channel",
                  format("%s: the input power is %+.2f dB from the intended level", name, measured_db));
}

// runs for a number of cycles, reading STATE at a fixed interval; returns
// the reads that found acquisition in LOS or STATE showing loss of signal
uint64_t run_polling(Bench& bench, uint64_t cycles) {
  uint64_t in_los = 0;
  const uint64_t until = bench.dut.cycle() + cycles;
  while (bench.running() && bench.dut.cycle() < until) {
    uint32_t state = 0;
    if (!read_register(bench, MKB_STATE, state)) break;
    if (MKB_STATE_ACQ(state) == MKB_ACQ_LOS || (state & MKB_STATE_LOS)) ++in_los;
    bench.run(std::min<uint64_t>(kStatePollCycles, until > bench.dut.cycle() ? until - bench.dut.cycle() : 0));
  }
  return in_los;
}

}  // namespace

// Noise alone at the loss-of-signal threshold, 3 dB above it and 3 dB below
// it, then the normal signal again. Above the threshold no window is low, so
// loss of signal must never be set over a long stretch. Below it every window
// is low, so los must rise within the time the ingress chapter gives and
// acquisition must go to LOS. When the signal returns los must fall and the
// block relock and deliver within the BER limit.
void test_los(const RunOptions& options) {
  const Modulation modulation = Modulation::qpsk;
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  const uint32_t word = threshold_word(options);
  const uint64_t window = uint64_t{1} << window_shift_of(word);
  const uint64_t set_windows = std::max<uint32_t>(1, set_windows_of(word));
  const uint64_t clear_windows = std::max<uint32_t>(1, clear_windows_of(word));

  // los rises at the latest (set + 1) windows and 4 + n cycles after the input
  // drops, and needs at least set - 1 whole windows of low input; the same
  // holds for the fall with the clear count and one cycle more
  const uint64_t rise_latest = (set_windows + 1) * window + 4 + kShift;
  const uint64_t rise_earliest = (set_windows - 1) * window;
  const uint64_t fall_latest = (clear_windows + 1) * window + 5 + kShift;
  const uint64_t fall_earliest = (clear_windows - 1) * window;

  const uint64_t limit = 2 * kFirstBeatCycles + kThresholdCycles + kAboveCycles + 4 * set_windows * window +
                         2 * fall_latest + 8 * kFrameCycles;
  Bench bench(options, channel, limit);
  WindowMonitor monitor(bench, word);
  StatusWatch watch(bench);

  // threshold before the first beat, so every window is judged against it
  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released")) return;
  if (!write_register(bench, MKB_INGRESS_LOS_THRESHOLD, word)) return;
  if (!start_case(bench, channel, CaseSettings{})) return;
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return;
  checks().info(format("threshold %u, windows of %llu beats, set after %llu and cleared after %llu; locked after "
                       "%lld symbols",
                       kThreshold, static_cast<unsigned long long>(window),
                       static_cast<unsigned long long>(set_windows), static_cast<unsigned long long>(clear_windows),
                       static_cast<long long>(lock)));
  if (!await_first_beat(bench) || !await_frames(bench, 1)) return;
  monitor.take();

  // noise at the threshold, where windows fall on both sides of the limit
  Channel& line = bench.adc.channel();
  checks().info("case noise at the threshold");
  bench.sink.expect_discontinuity();
  line.set_noise_only(kThreshold);
  bench.run(1);
  monitor.take();
  bench.run(kThresholdCycles);
  const WindowMonitor::Phase at = monitor.take();
  check_level(bench, at, 0.0, "at the threshold");
  if (at.low_windows == 0 || at.good_windows == 0)
    checks().fail(bench.dut.cycle(), "los", "at the threshold the windows did not fall on both sides of the limit");

  // 3 dB above: los clears from the last state within the clear time, and
  // then no window may be low
  checks().info("case noise 3 dB above the threshold");
  line.set_noise_only(kThreshold * std::pow(10.0, 0.3));
  const uint64_t raised = bench.dut.cycle() + 1;
  bench.run(fall_latest);
  if (monitor.los())
    checks().fail(bench.dut.cycle(), "los",
                  format("los still set %llu cycles after the input rose 3 dB above the threshold",
                         static_cast<unsigned long long>(bench.dut.cycle() - raised)));
  if (!write_register(bench, MKB_STATUS, MKB_ST_LOS)) return;
  monitor.take();
  uint32_t losses_before = 0;
  if (!read_register(bench, MKB_CNT_LOCK_LOSSES, losses_before)) return;
  const uint64_t polls_in_los = run_polling(bench, kAboveCycles);
  const WindowMonitor::Phase above = monitor.take();
  check_level(bench, above, 3.0, "3 dB above");
  uint32_t status = 0;
  uint32_t losses_after = 0;
  if (!read_register(bench, MKB_STATUS, status) || !read_register(bench, MKB_CNT_LOCK_LOSSES, losses_after)) return;
  checks().info(format("3 dB above for %llu symbols: STATUS 0x%04x, %llu STATE reads in LOS, CNT_LOCK_LOSSES %u to %u",
                       static_cast<unsigned long long>(kAboveCycles * kLanes), status,
                       static_cast<unsigned long long>(polls_in_los), losses_before, losses_after));
  if (above.rises > 0 || above.low_windows > 0)
    checks().fail(bench.dut.cycle(), "los",
                  format("3 dB above the threshold: los rose %llu times, %llu low windows",
                         static_cast<unsigned long long>(above.rises),
                         static_cast<unsigned long long>(above.low_windows)));
  if (status & MKB_ST_LOS)
    checks().fail(bench.dut.cycle(), "status", "3 dB above the threshold STATUS shows loss of signal");
  if (polls_in_los > 0)
    checks().fail(bench.dut.cycle(), "acquisition",
                  format("3 dB above the threshold %llu STATE reads found loss of signal",
                         static_cast<unsigned long long>(polls_in_los)));

  // 3 dB below: every window is low
  checks().info("case noise 3 dB below the threshold");
  if (!write_register(bench, MKB_STATUS, MKB_ST_LOS)) return;
  line.set_noise_only(kThreshold * std::pow(10.0, -0.3));
  const uint64_t lowered = bench.dut.cycle() + 1;
  if (!watch.await(MKB_ST_LOS, rise_latest + 64, "no LOS in STATUS with the input 3 dB below the threshold")) return;
  const uint64_t flagged = watch.cycle();
  bench.run(window);
  if (monitor.los() && monitor.last_rise() < lowered) {
    checks().fail(bench.dut.cycle(), "los", "los was already set when the input fell 3 dB below the threshold");
  } else if (monitor.los()) {
    const uint64_t entry = monitor.last_rise() - lowered;
    checks().info(format("los rose %llu cycles after the input fell, irq_o %llu cycles after it",
                         static_cast<unsigned long long>(entry), static_cast<unsigned long long>(flagged - lowered)));
    if (entry > rise_latest || entry < rise_earliest)
      checks().fail(monitor.last_rise(), "los",
                    format("los rose %llu cycles after the input fell 3 dB below the threshold, expected %llu to %llu",
                           static_cast<unsigned long long>(entry), static_cast<unsigned long long>(rise_earliest),
                           static_cast<unsigned long long>(rise_latest)));
  } else {
    checks().fail(bench.dut.cycle(), "los", "los is not set with the input 3 dB below the threshold");
  }
  uint32_t state = 0;
  if (!read_register(bench, MKB_STATE, state)) return;
  if (MKB_STATE_ACQ(state) != MKB_ACQ_LOS || !(state & MKB_STATE_LOS))
    checks().fail(bench.dut.cycle(), "acquisition",
                  format("STATE 0x%x with the input 3 dB below the threshold", state));
  // the window open at the drop may still be good, so it is left out here
  monitor.take();
  bench.run(2 * set_windows * window);
  const WindowMonitor::Phase below = monitor.take();
  check_level(bench, below, -3.0, "3 dB below");
  if (below.good_windows > 0 || below.falls > 0)
    checks().fail(bench.dut.cycle(), "los",
                  format("3 dB below the threshold: %llu good windows, los fell %llu times",
                         static_cast<unsigned long long>(below.good_windows),
                         static_cast<unsigned long long>(below.falls)));

  // the signal returns; timing is acquired afresh, so superframes may move
  checks().info("case normal signal restored");
  bench.sink.expect_discontinuity();
  line.restore_signal();
  const uint64_t restored = bench.dut.cycle() + 1;
  if (!bench.run_until([&] { return !monitor.los(); }, fall_latest + 1, "los never fell after the signal returned"))
    return;
  const uint64_t clear = monitor.last_fall() - restored;
  checks().info(format("los fell %llu cycles after the signal returned", static_cast<unsigned long long>(clear)));
  if (clear < fall_earliest)
    checks().fail(monitor.last_fall(), "los",
                  format("los fell %llu cycles after the signal returned, expected %llu or more",
                         static_cast<unsigned long long>(clear), static_cast<unsigned long long>(fall_earliest)));
  if (!watch.await(MKB_ST_LOCKED, kLockCycles, "no relock after the signal returned")) return;
  checks().info(format("relocked %llu symbols after the signal returned",
                       static_cast<unsigned long long>((watch.cycle() - restored) * kLanes)));
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the relock") || !await_frames(bench, 2))
    return;
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation) - kLlrsPerBeat);

  uint32_t losses = 0;
  uint32_t relocks = 0;
  if (!read_register(bench, MKB_CNT_LOCK_LOSSES, losses) || !read_register(bench, MKB_CNT_RELOCKS, relocks)) return;
  checks().info(format("CNT_LOCK_LOSSES %u, CNT_RELOCKS %u", losses, relocks));
  if (losses < 1 || relocks < 1)
    checks().fail(bench.dut.cycle(), "counters", format("%u lock losses and %u relocks counted", losses, relocks));
  monitor.summary();
}

}  // namespace mkb
