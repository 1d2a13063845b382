#include <algorithm>
#include <cmath>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "regmap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// The perturbation acts on the ingress loops and the TED per beat, so its
// steps take the same clocks at every build.
constexpr uint64_t kStepCycles = 3000;
constexpr uint64_t kGapCycles = 20;
constexpr uint64_t kLockSymbols = 1u << 17;

constexpr uint32_t kPerturbedLoop = 0x00060305;
constexpr uint32_t kPerturbedLos = 0x02420000;
constexpr uint32_t kTargetMax = 65535;
constexpr uint32_t kTargetMin = 36;

int8_t clamp_code(int value) { return static_cast<int8_t>(std::clamp(value, -128, 127)); }

double word_ppm(int32_t word) { return static_cast<double>(word) * 1e6 * 0x1.0p-32; }

bool write_all(Bench& bench, std::initializer_list<std::pair<uint32_t, uint32_t>> writes) {
  for (const auto& [address, value] : writes)
    if (!write_register(bench, address, value)) return false;
  return true;
}

}  // namespace

// The ingress loops are driven to their ends by three kinds of input while
// acquisition is held in TIMING, then returned to their reset settings and
// released across a gap of adc_valid_i, which restarts the TED while the
// loops are still coming back. A clean QPSK channel follows, and the block
// must lock within 2^17 symbols of its first preamble (target (c)).
void test_timing_restart(const RunOptions& options) {
  Rng rng(options.seed * 0xbf58476d1ce4e5b9ULL + 17);
  ChannelConfig channel = plain_channel(Modulation::qpsk, options.seed);
  channel.snr_db = 22.0;
  channel.freq_offset = rng.uniform(-0.02, 0.02);
  channel.tx_clock_ppm = rng.uniform(-20.0, 20.0);
  channel.raised_cosine = true;
  const uint64_t budget = (kSuperframe + kLockSymbols) / kLanes;
  Bench bench(options, channel, kStartCycles + 4 * kStepCycles + 256 + budget);
  checks().info(format("offset %+.4f, ADC clock %+.1f ppm, %s", channel.freq_offset, channel.tx_clock_ppm,
                       seed_orientation_text(bench.adc.channel()).c_str()));

  CaseSettings settings;
  settings.modulation = Modulation::qpsk;
  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released")) return;
  if (!program_case(bench, channel, settings)) return;
  bench.run(kSettleCycles);

  // manual TIMING, a random input with XQ tied to XI and YQ zero
  if (!write_all(bench, {{MKB_ACQ_CTRL, MKB_ACQ_MANUAL | MKB_ACQ_MANUAL_STATE(MKB_ACQ_TIMING)},
                         {MKB_INGRESS_LOOP, kPerturbedLoop}}))
    return;
  bench.adc.set_source([&](AdcBeat& beat) {
    for (int i = 0; i < kSamples; ++i) {
      const int x = static_cast<int>(rng.range(-60, 60));
      const int y = static_cast<int>(rng.range(-60, 60));
      beat.rail[rail_xi][i] = static_cast<int8_t>(x);
      beat.rail[rail_xq][i] = clamp_code(3 * x);
      beat.rail[rail_yi][i] = static_cast<int8_t>(y);
      beat.rail[rail_yq][i] = 0;
    }
  });
  bench.adc.enable(true);
  bench.run(kStepCycles);

  // samples of -1, 0 and 1
  if (!write_all(bench, {{MKB_INGRESS_LOS_THRESHOLD, kPerturbedLos}, {MKB_INGRESS_AGC_TARGET, kTargetMax}})) return;
  bench.adc.set_source([&](AdcBeat& beat) {
    for (auto& rail : beat.rail)
      for (int8_t& sample : rail) sample = static_cast<int8_t>(rng.range(-1, 1));
  });
  bench.run(kStepCycles);

  // full-scale square wave, 127 and -100 in pairs of samples
  if (!write_register(bench, MKB_INGRESS_AGC_TARGET, kTargetMin)) return;
  uint64_t sample_count = 0;
  bench.adc.set_source([&](AdcBeat& beat) {
    for (int i = 0; i < kSamples; ++i, ++sample_count) {
      const int x = (sample_count / 2) % 2 == 0 ? 127 : -100;
      beat.rail[rail_xi][i] = static_cast<int8_t>(x);
      beat.rail[rail_xq][i] = static_cast<int8_t>(-x / 2);
      beat.rail[rail_yi][i] = static_cast<int8_t>(x);
      beat.rail[rail_yq][i] = static_cast<int8_t>(x);
    }
  });
  bench.run(kStepCycles);

  // reset settings, then automatic acquisition written inside a gap
  if (!write_all(bench, {{MKB_INGRESS_LOOP, reset_value("INGRESS_LOOP").value},
                         {MKB_INGRESS_AGC_TARGET, reset_value("INGRESS_AGC_TARGET").value},
                         {MKB_INGRESS_LOS_THRESHOLD, reset_value("INGRESS_LOS_THRESHOLD").value}}))
    return;
  const uint64_t gap_start = bench.dut.cycle() + 1;
  const uint64_t gap_end = gap_start + kGapCycles;
  bench.adc.add_gap(gap_start, gap_end);
  const auto release = bench.apb.write(MKB_ACQ_CTRL, 0);
  if (!bench.complete(release)) return;
  if (release->end_cycle + 1 >= gap_end) {
    checks().fail(release->end_cycle, "apb", "the ACQ_CTRL write ended after the gap");
    return;
  }
  bench.run(gap_end - 2 - bench.dut.cycle());
  bench.adc.set_source(nullptr);

  // clean channel from the end of the gap
  Channel& line = bench.adc.channel();
  const double first = line.symbol_time();
  const double preamble = std::ceil(first / kSuperframe) * kSuperframe;
  const uint64_t clean = bench.dut.cycle() + 2;
  const uint64_t deadline = clean + static_cast<uint64_t>((preamble - first + kLockSymbols) / kLanes);
  StatusWatch watch(bench);
  const bool locked = watch.poll(MKB_ST_LOCKED, deadline - bench.dut.cycle());
  uint32_t timeouts = 0;
  uint32_t state = 0;
  if (!read_register(bench, MKB_CNT_TIMEOUTS, timeouts) || !read_register(bench, MKB_STATE, state)) return;
  const double ppm = word_ppm(bench.adc.word());
  if (!locked) {
    checks().fail(bench.dut.cycle(), "acq",
                  format("no lock within %llu symbols of the first preamble of the clean channel, STATE 0x%x, "
                         "CNT_TIMEOUTS %u, PLL word %+.1f ppm",
                         static_cast<unsigned long long>(kLockSymbols), state, timeouts, ppm));
    return;
  }
  const double symbols = static_cast<double>((watch.cycle() - clean) * kLanes) - (preamble - first);
  checks().info(format("lock %.0f symbols after the first preamble of the clean channel, CNT_TIMEOUTS %u, PLL word "
                       "%+.1f ppm",
                       symbols, timeouts, ppm));
}

}  // namespace mkb
