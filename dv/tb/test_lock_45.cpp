#include <cmath>

#include "../../sw/mkb_regs.h"
#include "acq_watch.h"
#include "acquisition.h"
#include "check.h"
#include "slip_windows.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// Phase between the columns of random channel 114, whose power split of
// 0.505 left the diagonal seed at the saddle of the CMA cost at 64 lanes.
// Here the split is exactly one half.
constexpr double kSaddlePhase = -0.195;

// one attempt on each seed orientation and one more
constexpr uint64_t kAttempts = 4;
constexpr uint64_t kLockBudget = kAttempts * kLockCycles;

// the first pilot window of a lock closes within two superframes
constexpr uint64_t kHoldFrames = 3;

constexpr uint64_t kCountedFrames = 4;

}  // namespace

void test_lock_45_degrees(const RunOptions& options) {
  ChannelConfig channel = traffic_channel(Modulation::qam16, options.seed);
  channel.rotation = Rotation::fixed;
  channel.rotation_angle = M_PI / 4.0;
  channel.rotation_phase = kSaddlePhase;
  CaseSettings settings;
  settings.modulation = Modulation::qam16;
  Bench bench(options, channel, kStartCycles + kLockBudget + (kHoldFrames + kCountedFrames + 4) * kFrameCycles);
  const auto windows = correction_windows(bench, settings.modulation);
  StatusWatch watch(bench);
  if (!start_case(bench, channel, settings)) return;

  // locks until one holds through its first pilot window
  const uint64_t start = bench.dut.cycle();
  int64_t lock = -1;
  int visits = 0;
  while (lock < 0 && bench.dut.cycle() - start < kLockBudget) {
    if (!watch.poll(MKB_ST_LOCKED, kLockBudget - (bench.dut.cycle() - start))) break;
    ++visits;
    const int64_t entered = static_cast<int64_t>(watch.cycle() - start) * kLanes;
    if (!watch.poll(MKB_ST_LOCK_LOST, kHoldFrames * kFrameCycles)) {
      lock = entered;
      break;
    }
    checks().info(format("lock after %lld symbols lost %lld symbols later", static_cast<long long>(entered),
                         static_cast<long long>(watch.cycle() - start) * kLanes - entered));
  }
  checks().info(seed_orientation_text(bench.adc.channel()));
  const AcqTally tally = acq_tally();
  checks().info(format("%d visits to LOCKED, %llu timeouts, %llu early losses, %llu seed turns",
                       visits, static_cast<unsigned long long>(tally.timeouts),
                       static_cast<unsigned long long>(tally.early_losses),
                       static_cast<unsigned long long>(tally.turns)));
  if (lock < 0) {
    uint32_t state = 0;
    read_register(bench, MKB_STATE, state);
    checks().fail(bench.dut.cycle(), "lock",
                  format("no lock held within %llu symbols, STATE 0x%x",
                         static_cast<unsigned long long>(kLockBudget * kLanes), state));
    return;
  }
  checks().info(format("lock held from %lld symbols after the first ADC beat, target (c) %u", static_cast<long long>(lock),
                       1u << 17));

  // BER and lock over the counted superframes
  uint32_t losses_before = 0;
  if (!read_register(bench, MKB_CNT_LOCK_LOSSES, losses_before)) return;
  const uint64_t flagged_before = bench.sink.lock_lost_beats();
  const uint64_t aborted_before = bench.sink.aborted_frames();
  if (!await_frames(bench, 1)) return;
  bench.score.restart_counts();
  if (!await_frames(bench, kCountedFrames)) return;
  check_ber(bench, settings.modulation, channel.snr_db, (kCountedFrames - 1) * frame_bits(settings.modulation),
            windows.get());
  uint32_t losses_after = 0;
  if (!read_register(bench, MKB_CNT_LOCK_LOSSES, losses_after)) return;
  if (losses_after != losses_before)
    checks().fail(bench.dut.cycle(), "lock", format("%u lock losses after the lock held", losses_after - losses_before));
  if (bench.sink.lock_lost_beats() != flagged_before || bench.sink.aborted_frames() != aborted_before)
    checks().fail(bench.dut.cycle(), "axi",
                  format("%llu beats flagged lock lost and %llu superframes aborted after the lock held",
                         static_cast<unsigned long long>(bench.sink.lock_lost_beats() - flagged_before),
                         static_cast<unsigned long long>(bench.sink.aborted_frames() - aborted_before)));
}

}  // namespace mkb
