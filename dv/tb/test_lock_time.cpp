#include <algorithm>
#include <cmath>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// Target (c): lock within 2^17 symbols of the preamble. No chapter says where
// the count starts, so it starts at the first ADC beat, which is never later
// than the first preamble. The time from the first preamble is reported too.
constexpr uint64_t kLockSymbols = 1u << 17;

struct LockTime {
  bool locked = false;
  double from_start = 0.0;
  double from_preamble = 0.0;
};

LockTime lock_run(const RunOptions& options, const ChannelConfig& channel, const std::string& label) {
  LockTime result;
  Bench bench(options, channel, kLockCycles + kSettleCycles + 1024);
  StatusWatch watch(bench);
  CaseSettings settings;
  settings.modulation = channel.modulation;
  if (!start_case(bench, channel, settings)) return result;
  const uint64_t start = bench.dut.cycle();
  result.locked = watch.poll(MKB_ST_LOCKED, kLockSymbols / kLanes);
  checks().info(label + ", " + seed_orientation_text(bench.adc.channel()));
  if (!result.locked) {
    uint32_t state = 0;
    uint32_t timeouts = 0;
    read_register(bench, MKB_STATE, state);
    read_register(bench, MKB_CNT_TIMEOUTS, timeouts);
    checks().fail(bench.dut.cycle(), "lock",
                  format("%s: no lock within %llu symbols, STATE 0x%x, %u timeouts", label.c_str(),
                         static_cast<unsigned long long>(kLockSymbols), state, timeouts));
    return result;
  }
  const double preamble = std::ceil(channel.start_symbol / kSuperframe) * kSuperframe - channel.start_symbol;
  result.from_start = static_cast<double>((watch.cycle() - start) * kLanes);
  result.from_preamble = result.from_start - preamble;
  checks().info(format("%s: lock after %.0f symbols, %.0f after the first preamble", label.c_str(), result.from_start,
                       result.from_preamble));
  return result;
}

void lock_times(const RunOptions& options, Modulation modulation, int runs) {
  constexpr double kMaxSkew = 16.0;
  constexpr double kMaxOffset = 0.1;
  std::vector<double> from_start;
  std::vector<double> from_preamble;

  for (int run = 0; run < runs; ++run) {
    const uint64_t seed = options.seed * 1000 + run;
    ChannelConfig channel = traffic_channel(modulation, seed);
    Rng rng(seed * 0xd1342543de82ef95ULL + 29);
    for (double& skew : channel.skew) skew = rng.uniform(0.0, kMaxSkew);
    channel.freq_offset = rng.uniform(-kMaxOffset, kMaxOffset);

    RunOptions run_options = options;
    run_options.seed = seed;
    const std::string label =
        format("%s seed %llu, skew %.2f/%.2f/%.2f/%.2f samples, offset %+.4f", name_of(modulation),
               static_cast<unsigned long long>(seed), channel.skew[0], channel.skew[1], channel.skew[2], channel.skew[3],
               channel.freq_offset);
    const LockTime time = lock_run(run_options, channel, label);
    if (!time.locked) continue;
    from_start.push_back(time.from_start);
    from_preamble.push_back(time.from_preamble);
  }

  if (from_start.empty()) return;
  checks().info(format("%s, %d runs, %d without lock in time: lock after %.0f symbols median and %.0f worst from the "
                       "first ADC beat (%.0f and %.0f from the first preamble), target %llu",
                       name_of(modulation), runs, runs - static_cast<int>(from_start.size()), median(from_start),
                       *std::max_element(from_start.begin(), from_start.end()), median(from_preamble),
                       *std::max_element(from_preamble.begin(), from_preamble.end()),
                       static_cast<unsigned long long>(kLockSymbols)));
}

}  // namespace

void test_lock_time(const RunOptions& options) {
  constexpr int kRuns = 20;
  lock_times(options, Modulation::qpsk, kRuns);
  lock_times(options, Modulation::qam16, kRuns);
}

// fixed rotations at and near 45 degrees, where each received polarization
// carries both transmitted ones at equal power
void test_lock_rotation(const RunOptions& options) {
  struct Case {
    double angle;
    double phase;
    double snr_db;
  };
  const Case cases[] = {
      {M_PI / 8.0, 0.0, 11.0},        {M_PI / 4.0 - 0.05, 0.0, 11.0}, {M_PI / 4.0, 0.0, 11.0},
      {M_PI / 4.0, M_PI / 2.0, 11.0}, {M_PI / 4.0, 0.0, 16.0},        {M_PI / 4.0, M_PI / 2.0, 16.0},
  };
  for (const Case& entry : cases) {
    ChannelConfig channel = traffic_channel(Modulation::qpsk, options.seed);
    channel.rotation = Rotation::fixed;
    channel.rotation_angle = entry.angle;
    channel.rotation_phase = entry.phase;
    channel.snr_db = entry.snr_db;
    lock_run(options, channel,
             format("rotation %.3f rad, phase %.3f rad, %.0f dB", entry.angle, entry.phase, entry.snr_db));
  }
}

}  // namespace mkb
