#include <algorithm>
#include <cmath>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

constexpr uint64_t kBypassFrames = 4;
constexpr double kSymbolSnrDb = 11.0;

// reads STATE until it shows the wanted acquisition state, and fails with the
// state it stopped in
bool await_acquisition(Bench& bench, uint32_t state, uint64_t until, const char* what) {
  if (await_state(bench, state, until - std::min(until, bench.dut.cycle()))) return true;
  uint32_t value = 0;
  read_register(bench, MKB_STATE, value);
  checks().fail(bench.dut.cycle(), "acquisition", format("%s (STATE 0x%04x)", what, value));
  return false;
}

}  // namespace

// QPSK with ADAPT_BYPASS set from reset. The channel has no polarization
// rotation, so the identity taps separate the polarizations, and it sends
// raised-cosine pulses, which have no intersymbol interference at the symbol
// instants. Without the equalizer's matched filter the symbol samples keep
// the noise of both samples of a symbol, so the channel is set 3 dB higher
// and the carrier recovery sees the stated symbol SNR.
void test_bypass(const RunOptions& options) {
  ChannelConfig channel = traffic_channel(Modulation::qpsk, options.seed);
  channel.rotation = Rotation::identity;
  channel.raised_cosine = true;
  channel.snr_db = kSymbolSnrDb + 10.0 * std::log10(2.0);
  Bench bench(options, channel, kFirstBeatCycles + (kBypassFrames + 3) * kFrameCycles);
  StatusWatch watch(bench);

  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released"))
    return;
  const auto bypass = bench.apb.write(MKB_ADAPT_BYPASS, 1);
  if (!program_case(bench, channel, CaseSettings{}) || !bench.complete(bypass)) return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);

  // every adaptation state passes on block ticks alone, within the lock budget
  const uint64_t start = bench.dut.cycle();
  const uint64_t until = start + kLockCycles;
  if (!await_acquisition(bench, MKB_ACQ_FOE, until, "acquisition did not leave CMA with the equalizer bypassed") ||
      !await_acquisition(bench, MKB_ACQ_FRAME, until, "acquisition did not leave FOE with the equalizer bypassed"))
    return;
  const int64_t lock = await_lock(bench, watch, until - std::min(until, bench.dut.cycle()));
  if (lock < 0) return;
  checks().info(format("locked with the equalizer bypassed after %llu symbols",
                       static_cast<unsigned long long>((watch.cycle() - start) * kLanes)));

  uint32_t adapt_bypass = 0;
  if (!read_register(bench, MKB_ADAPT_BYPASS, adapt_bypass)) return;
  if (adapt_bypass != 1) checks().fail(bench.dut.cycle(), "apb", format("ADAPT_BYPASS reads %u", adapt_bypass));

  if (!await_first_beat(bench) || !await_frames(bench, 1)) return;
  bench.score.restart_counts();
  if (!await_frames(bench, kBypassFrames - 1)) return;
  check_clean_stream(bench);
  check_ber(bench, Modulation::qpsk, kSymbolSnrDb, (kBypassFrames - 2) * frame_bits(Modulation::qpsk));
}

}  // namespace mkb
