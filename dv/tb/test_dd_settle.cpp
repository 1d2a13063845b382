#include <array>
#include <cmath>
#include <map>
#include <string>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "regmap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// a software reset of 16 clocks, after which tags count from 0 again
bool software_reset(Bench& bench) {
  const auto enter = set_datapath_reset(bench, true);
  if (!enter || !bench.complete(enter)) return false;
  bench.run(16);
  const auto leave = set_datapath_reset(bench, false);
  if (!leave || !bench.complete(leave)) return false;
  bench.adc.restart_tags();
  bench.sink.expect_discontinuity();
  return true;
}

// bit errors per polarization in the output superframes first + from to
// first + to - 1, where first is the first superframe delivered after arm()
class FrameErrors {
 public:
  explicit FrameErrors(Bench& bench) {
    bench.score.on_polarization_symbol([this](int64_t symbol, int pol, int errors) { add(symbol, pol, errors); });
  }

  void arm(int64_t from, int64_t to) {
    armed_ = true;
    first_ = -1;
    from_ = from;
    to_ = to;
    errors_.clear();
  }

  std::array<uint64_t, kPols> total() const {
    std::array<uint64_t, kPols> sum{};
    for (const auto& [frame, errors] : errors_)
      for (int pol = 0; pol < kPols; ++pol) sum[pol] += errors[pol];
    return sum;
  }

  std::string text() const {
    std::string out;
    for (const auto& [frame, errors] : errors_)
      out += format(" %lld:%d/%d", static_cast<long long>(frame - first_), errors[0], errors[1]);
    return out.empty() ? " none" : out;
  }

 private:
  void add(int64_t symbol, int pol, int errors) {
    if (!armed_) return;
    const int64_t frame = symbol / kSuperframe;
    if (first_ < 0) first_ = frame;
    if (frame < first_ + from_ || frame >= first_ + to_) return;
    errors_[frame][pol] += errors;
  }

  bool armed_ = false;
  int64_t first_ = -1;
  int64_t from_ = 0;
  int64_t to_ = 0;
  std::map<int64_t, std::array<int, kPols>> errors_;
};

// Case A: six acquisitions of one 16-QAM channel at 35 dB, each started by a
// software reset, with runs of middle-ring symbols held to 8 so that the
// fourth-power window is never empty. The first three superframes after
// every entry to LOCKED must carry no bit error.
void settle_after_lock(const RunOptions& options) {
  constexpr int kAcquisitions = 6;
  constexpr int64_t kFrames = 3;
  const Modulation modulation = Modulation::qam16;
  ChannelConfig channel = plain_channel(modulation, options.seed);
  Rng rng(options.seed * 0xd6e8feb86659fd93ULL + 19);
  channel.snr_db = 35.0;
  channel.freq_offset = rng.uniform(-0.05, 0.05);
  channel.tx_clock_ppm = rng.uniform(-20.0, 20.0);
  channel.middle_run_limit = 8;
  const uint64_t per_lock = kLockCycles + (kFrames + 4) * kFrameCycles + 64;
  Bench bench(options, channel, kStartCycles + kAcquisitions * per_lock);
  FrameErrors errors(bench);
  checks().info(format("case A: offset %+.4f, ADC clock %+.1f ppm, %s", channel.freq_offset, channel.tx_clock_ppm,
                       seed_orientation_text(bench.adc.channel()).c_str()));
  CaseSettings settings;
  settings.modulation = modulation;
  if (!start_case(bench, channel, settings)) return;

  for (int run = 0; run < kAcquisitions; ++run) {
    if (run > 0 && !software_reset(bench)) return;
    const uint64_t start = bench.dut.cycle();
    StatusWatch watch(bench);
    if (!watch.await(MKB_ST_LOCKED, kLockCycles + kFrameCycles, format("acquisition %d: no lock", run + 1))) return;
    errors.arm(0, kFrames);
    if (!await_first_beat(bench) || !await_frames(bench, kFrames)) return;
    uint32_t slip_x = 0;
    uint32_t slip_y = 0;
    if (!read_register(bench, MKB_CNT_SLIP_X, slip_x) || !read_register(bench, MKB_CNT_SLIP_Y, slip_y)) return;
    const auto total = errors.total();
    checks().info(format("acquisition %d: lock after %llu symbols, bit errors X/Y per superframe after it%s, "
                         "CNT_SLIP_X %u, CNT_SLIP_Y %u",
                         run + 1, static_cast<unsigned long long>((watch.cycle() - start) * kLanes),
                         errors.text().c_str(), slip_x, slip_y));
    if (total[0] + total[1] > 0)
      checks().fail(bench.dut.cycle(), "dd",
                    format("acquisition %d: %llu bit errors in the first %lld superframes after LOCKED", run + 1,
                           static_cast<unsigned long long>(total[0] + total[1]), static_cast<long long>(kFrames)));
  }
}

// Case B: four 16-QAM channels at 28 dB whose received Y loses 2.5 dB
// between two random rotations, two of them with 0.3 symbol of differential
// group delay ahead of the first. Each is acquired from a software reset, and
// both polarizations must be decoded without error from the fourth superframe
// after LOCKED for 16 superframes.
void settle_with_loss(const RunOptions& options) {
  constexpr int kChannels = 4;
  constexpr int64_t kSkipped = 3;
  constexpr int64_t kCounted = 16;
  const Modulation modulation = Modulation::qam16;

  for (int index = 0; index < kChannels; ++index) {
    const uint64_t seed = options.seed * 16 + static_cast<uint64_t>(index);
    ChannelConfig channel = plain_channel(modulation, seed);
    Rng rng(seed * 0xd6e8feb86659fd93ULL + 23);
    channel.snr_db = 28.0;
    channel.freq_offset = rng.uniform(-0.03, 0.03);
    channel.tx_clock_ppm = rng.uniform(-20.0, 20.0);
    channel.received_pdl_db = 2.5;
    channel.second_rotation = true;
    channel.dgd = index < 2 ? 0.3 : 0.0;
    Bench bench(options, channel, kStartCycles + kLockCycles + (kSkipped + kCounted + 4) * kFrameCycles);
    FrameErrors errors(bench);
    checks().info(format("case B channel %d: offset %+.4f, ADC clock %+.1f ppm, DGD %.1f symbol, %s", index + 1,
                         channel.freq_offset, channel.tx_clock_ppm, channel.dgd,
                         seed_orientation_text(bench.adc.channel()).c_str()));
    CaseSettings settings;
    settings.modulation = modulation;
    if (!start_case(bench, channel, settings)) continue;
    bench.run(64);
    if (!software_reset(bench)) continue;
    const uint64_t start = bench.dut.cycle();
    StatusWatch watch(bench);
    if (!watch.await(MKB_ST_LOCKED, kLockCycles + kFrameCycles, format("channel %d: no lock", index + 1))) continue;
    errors.arm(kSkipped, kSkipped + kCounted);
    if (!await_first_beat(bench) || !await_frames(bench, kSkipped + kCounted)) continue;
    uint32_t snr = 0;
    uint32_t losses = 0;
    if (!read_register(bench, MKB_MON_SNR, snr) || !read_register(bench, MKB_CNT_LOCK_LOSSES, losses)) continue;
    const auto total = errors.total();
    checks().info(format("channel %d: lock after %llu symbols, bit errors X/Y per superframe from the fourth%s, "
                         "MON_SNR 0x%08x, CNT_LOCK_LOSSES %u",
                         index + 1, static_cast<unsigned long long>((watch.cycle() - start) * kLanes),
                         errors.text().c_str(), snr, losses));
    for (int pol = 0; pol < kPols; ++pol)
      if (total[pol] > 0)
        checks().fail(bench.dut.cycle(), "dd",
                      format("channel %d: %llu bit errors on %c in superframes 4 to %lld after LOCKED", index + 1,
                             static_cast<unsigned long long>(total[pol]), pol ? 'Y' : 'X',
                             static_cast<long long>(kSkipped + kCounted)));
  }
}

}  // namespace

void test_dd_settle(const RunOptions& options) {
  settle_after_lock(options);
  settle_with_loss(options);
}

}  // namespace mkb
