#include <map>
#include <string>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

// 16-QAM on a clean channel whose payload holds bursts of 20 middle-ring
// symbols, long enough for tentative windows without a ring symbol. The
// frequency-offset step is forced to 20 NCO units with no carrier offset, so
// the carrier turns slowly through the bursts. After lock every payload bit
// must be right and neither slip counter may move.
void test_qam16_middle_bursts(const RunOptions& options) {
  constexpr uint32_t kForcedStep = 20;
  constexpr MiddleRingBursts kBursts = {1000, 263, 20};
  const uint64_t frames = kLanes >= 64 ? 12 : 8;
  const Modulation modulation = Modulation::qam16;

  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.snr_db = 35.0;
  channel.phase_noise_var = 0.0;
  channel.freq_offset = 0.0;
  Bench bench(options, channel, kStartCycles + kFirstBeatCycles + (frames + 3) * kFrameCycles);
  bench.adc.transmitter().set_middle_ring_bursts(kBursts);

  // errors per superframe
  std::map<int64_t, int> frame_errors;
  bool counting = false;
  bench.score.on_symbol([&](int64_t symbol, int errors) {
    if (counting && errors) frame_errors[symbol / kSuperframe] += errors;
  });

  // start with the forced step
  CaseSettings settings;
  settings.modulation = modulation;
  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released"))
    return;
  if (!program_case(bench, channel, settings)) return;
  if (!write_register(bench, MKB_FOE_STEP, MKB_FOE_STEP_OVERRIDE | kForcedStep)) return;
  bench.run(kSettleCycles);
  bench.adc.enable(true);

  StatusWatch watch(bench);
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return;
  checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));
  if (!await_first_beat(bench) || !await_frames(bench, 1)) return;

  // count from the next superframe on
  uint32_t slips_before[kPols] = {0, 0};
  if (!read_register(bench, MKB_CNT_SLIP_X, slips_before[0]) || !read_register(bench, MKB_CNT_SLIP_Y, slips_before[1]))
    return;
  bench.score.restart_counts();
  const int64_t first = bench.score.last_superframe() + 1;
  const uint64_t slip_entries = bench.slips.entries().size();
  counting = true;
  if (!await_frames(bench, frames)) return;
  counting = false;
  uint32_t slips_after[kPols] = {0, 0};
  if (!read_register(bench, MKB_CNT_SLIP_X, slips_after[0]) || !read_register(bench, MKB_CNT_SLIP_Y, slips_after[1]))
    return;

  const uint32_t slips_x = slips_after[0] - slips_before[0];
  const uint32_t slips_y = slips_after[1] - slips_before[1];
  std::string per_frame;
  for (const auto& [frame, errors] : frame_errors)
    per_frame += format(" %lld:%d", static_cast<long long>(frame), errors);
  checks().info(format("superframes %lld to %lld: %llu bits, %llu errors%s%s, CNT_SLIP_X %u, CNT_SLIP_Y %u",
                       static_cast<long long>(first), static_cast<long long>(bench.score.last_superframe()),
                       static_cast<unsigned long long>(bench.score.bits()),
                       static_cast<unsigned long long>(bench.score.bit_errors()),
                       per_frame.empty() ? "" : ", per superframe", per_frame.c_str(), slips_x, slips_y));
  for (size_t i = slip_entries; i < bench.slips.entries().size(); ++i)
    checks().info("  slip unit: " + SlipLog::brief(bench.slips.entries()[i]));

  check_clean_stream(bench);
  if (bench.score.bits() < frames * frame_bits(modulation))
    checks().fail(bench.dut.cycle(), "scoreboard",
                  format("only %llu payload bits checked, %llu needed", static_cast<unsigned long long>(bench.score.bits()),
                         static_cast<unsigned long long>(frames * frame_bits(modulation))));
  if (bench.score.bit_errors() > 0)
    checks().fail(bench.dut.cycle(), "scoreboard",
                  format("%llu bit errors in %llu superframes of a clean channel",
                         static_cast<unsigned long long>(bench.score.bit_errors()),
                         static_cast<unsigned long long>(frames)));
  if (slips_x > 0 || slips_y > 0)
    checks().fail(bench.dut.cycle(), "slips", format("%u X and %u Y slips confirmed", slips_x, slips_y));
}

}  // namespace mkb
