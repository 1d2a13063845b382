#include <cmath>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "check.h"
#include "regmap.h"
#include "tests.h"

namespace mkb {

namespace {

constexpr uint64_t kLockCycles = (1u << 17) / kLanes;
constexpr uint64_t kFrameCycles = kSuperframe / kLanes;
constexpr uint64_t kSettleCycles = 512;
// reset, the register writes and the settle time before the first ADC beat,
// the same clocks at every build
constexpr uint64_t kStartCycles = kSettleCycles + 256;
constexpr double kTargetBer = 1e-3;
constexpr double kTarget = 0.99;

// slips per run, each on both polarizations; +slips sets another count
constexpr int kSlips = 1000;

// A slip just after a pilot is confirmed 63 symbols later, and every symbol
// from the confirming pilot on leaves corrected, so the check starts two pilot
// periods after the slip.
constexpr int64_t kCorrectedAfter = 2 * kPilotPeriod;
constexpr int64_t kCheck = 4 * kPilotPeriod;

// One slip per segment, at a random offset that leaves the whole check window
// inside the segment. A slip costs one pilot bit error per polarization, so a
// window of 256 pilots (21 segments) collects about 43 bits from the slips,
// below the lock-loss limit of 100.
constexpr int64_t kSegment = 12 * kPilotPeriod;
constexpr int64_t kOffsetRange = kSegment - kCorrectedAfter - kCheck;

// An uncorrected quarter turn leaves about half of the bits wrong in both
// formats, and the check window holds up to 248 payload bits per polarization
// in QPSK. A corrected window at BER 1e-3 (even at ten times that) reaches 5 %
// with a probability below 1e-5, and an uncorrected one stays below it with a
// probability below 1e-40.
constexpr double kCorrectedErrorRate = 0.05;

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

double ber_theory(Modulation modulation, double snr_db) {
  const double snr = std::pow(10.0, snr_db / 10.0);
  if (modulation == Modulation::qpsk) return q_function(std::sqrt(snr));
  const double x = std::sqrt(snr / 5.0);
  return (3.0 * q_function(x) + 2.0 * q_function(3.0 * x) - q_function(5.0 * x)) / 4.0;
}

// symbol SNR at which the erfc curve gives the target BER
double snr_at_target(Modulation modulation) {
  double low = 0.0;
  double high = 30.0;
  for (int i = 0; i < 60; ++i) {
    const double middle = 0.5 * (low + high);
    if (ber_theory(modulation, middle) > kTargetBer)
      low = middle;
    else
      high = middle;
  }
  return 0.5 * (low + high);
}

int plusarg_int(const RunOptions& options, const char* name, int fallback) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < options.argc; ++i) {
    const char* arg = options.argv[i];
    if (arg[0] == '+' && std::strncmp(arg + 1, name, length) == 0 && arg[1 + length] == '=')
      return std::atoi(arg + 2 + length);
  }
  return fallback;
}

struct SlipWindow {
  int64_t symbol = 0;
  int quarter_turns = 0;
  std::array<int, kPols> errors{};
  std::array<int, kPols> bits{};
  std::array<std::array<int, kCheck / kPilotPeriod>, kPols> period_errors{};
};

// Target (d) at the conditions of target (b): quarter-turn slips of the
// common carrier phase, so each one slips both polarizations, at random
// positions in the superframe. Each polarization of each slip is one event.
void slip_target(const RunOptions& options, Modulation modulation, int default_slips) {
  const int slips = plusarg_int(options, "slips", default_slips);
  const double snr_db = snr_at_target(modulation);

  Rng rng(options.seed * 0xd1342543de82ef95ULL + 11);
  ChannelConfig channel;
  channel.modulation = modulation;
  channel.seed = options.seed;
  channel.lanes = kLanes;
  channel.snr_db = snr_db;
  channel.tx_clock_ppm = 20.0;
  channel.phase_noise_var = 2.0 * M_PI * 6.35e-5;
  channel.freq_offset = 5e-3;
  channel.initial_phase = rng.uniform(-M_PI, M_PI);
  channel.rotation = Rotation::random;
  channel.start_symbol = rng.uniform(500.0, 4000.0);

  // slips from three superframes after the lock budget
  const int64_t first =
      static_cast<int64_t>(channel.start_symbol) + static_cast<int64_t>(kLockCycles * kLanes) + 3 * kSuperframe;
  std::vector<SlipWindow> windows(slips);
  for (int i = 0; i < slips; ++i) {
    windows[i].symbol = first + i * kSegment + rng.range(0, kOffsetRange - 1);
    windows[i].quarter_turns = rng.bit() ? 1 : -1;
    channel.slips.push_back({windows[i].symbol, windows[i].quarter_turns});
  }
  const int64_t last_symbol = first + static_cast<int64_t>(slips) * kSegment;

  const uint64_t cycles =
      static_cast<uint64_t>(last_symbol - static_cast<int64_t>(channel.start_symbol)) / kLanes + 4 * kFrameCycles;
  Bench bench(options, channel, kStartCycles + cycles + kFrameCycles);
  bench.score.on_polarization_symbol([&](int64_t symbol, int pol, int errors) {
    if (symbol < first + kCorrectedAfter) return;
    const int64_t segment = (symbol - first) / kSegment;
    if (segment >= slips) return;
    SlipWindow& window = windows[segment];
    if (symbol < window.symbol + kCorrectedAfter || symbol >= window.symbol + kCorrectedAfter + kCheck) return;
    window.errors[pol] += errors;
    window.bits[pol] += bits_per_symbol(modulation);
    window.period_errors[pol][(symbol - window.symbol - kCorrectedAfter) / kPilotPeriod] += errors;
  });

  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  const auto transfer = program_modulation(bench, modulation);
  if (!transfer || !bench.complete(transfer)) return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  bench.run_until([&] { return bench.score.last_superframe() * kSuperframe > last_symbol; }, cycles,
                  "output did not reach the last slip");

  // counters, to tell a lost lock from a late confirmation
  const auto slips_x = bench.apb.read(MKB_CNT_SLIP_X);
  const auto slips_y = bench.apb.read(MKB_CNT_SLIP_Y);
  const auto pilot_errors_x = bench.apb.read(MKB_CNT_PILOT_ERRORS_X);
  const auto pilot_errors_y = bench.apb.read(MKB_CNT_PILOT_ERRORS_Y);
  const auto misses = bench.apb.read(MKB_CNT_PREAMBLE_MISSES);
  const auto losses = bench.apb.read(MKB_CNT_LOCK_LOSSES);
  if (bench.complete(losses))
    checks().info(format("counters: slips %u and %u, pilot bit errors %u and %u, preamble misses %u, lock losses %u",
                         slips_x->read_data, slips_y->read_data, pilot_errors_x->read_data, pilot_errors_y->read_data,
                         misses->read_data, losses->read_data));

  const char* name = modulation == Modulation::qam16 ? "16-QAM" : "QPSK";
  int corrected = 0;
  int missed = 0;
  uint64_t window_errors = 0;
  uint64_t window_bits = 0;
  for (int i = 0; i < slips; ++i) {
    const SlipWindow& window = windows[i];
    for (int pol = 0; pol < kPols; ++pol) {
      window_errors += window.errors[pol];
      window_bits += window.bits[pol];
      const bool seen = window.bits[pol] > 0;
      const double rate = seen ? static_cast<double>(window.errors[pol]) / window.bits[pol] : 1.0;
      if (seen && rate <= kCorrectedErrorRate) {
        ++corrected;
        continue;
      }
      ++missed;
      std::string detail = "not in the output";
      if (seen) {
        detail = format("%d of %d bits wrong after two pilot periods, by pilot period", window.errors[pol],
                        window.bits[pol]);
        for (int errors : window.period_errors[pol]) detail += format(" %d", errors);
      }
      checks().info(format("%s miss: slip %d at symbol %lld (superframe position %lld, %+d turn), pol %d, %s", name, i,
                           static_cast<long long>(window.symbol), static_cast<long long>(window.symbol % kSuperframe),
                           window.quarter_turns, pol, detail.c_str()));
    }
  }

  const int events = kPols * slips;
  checks().info(format("%s at %.2f dB (erfc BER %.1e): %d of %d slip events corrected within two pilot periods "
                       "(%d slips on both polarizations), %d missed, BER %.3g in the checked windows",
                       name, snr_db, kTargetBer, corrected, events, slips, missed,
                       window_bits ? static_cast<double>(window_errors) / static_cast<double>(window_bits) : 0.0));
  if (corrected < kTarget * events)
    checks().fail(bench.dut.cycle(), "slips",
                  format("%d of %d slip events corrected, %.0f%% needed", corrected, events, 100 * kTarget));
}

}  // namespace

void test_slip_target_qpsk(const RunOptions& options) { slip_target(options, Modulation::qpsk, kSlips); }

void test_slip_target_qam16(const RunOptions& options) { slip_target(options, Modulation::qam16, kSlips); }

}  // namespace mkb
