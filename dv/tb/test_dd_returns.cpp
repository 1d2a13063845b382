#include <algorithm>
#include <cmath>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "../model/acq_model.h"
#include "acq_watch.h"
#include "acquisition.h"
#include "check.h"
#include "regmap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

constexpr unsigned kReturns = 2;

// DD is lengthened to eight superframes so that a loss of frame lock always
// falls in it, with its timeout at twice its length
constexpr uint32_t kDdBlocks = 8 * kSuperframe / 64 + 1;
constexpr uint32_t kDdTimeout = 2 * kDdBlocks * 64 / kLanes;

// two preambles with random signs drop the frame lock at the reset miss
// limit, and the search needs a preamble and its confirmation after them
constexpr double kCorrupted = 2.0 * kSuperframe;
constexpr uint64_t kLossCycles = 5 * kFrameCycles;
constexpr uint64_t kRegainCycles = 6 * kFrameCycles;

// registered once in the register file, so irq_o follows a pulse by two clocks
constexpr uint64_t kIrqDelay = 2;

struct Transition {
  uint64_t cycle;
  unsigned from;
  unsigned to;
  bool reseed;
  bool timeout;
  bool return_limit;
};

class ReturnWatch {
 public:
  explicit ReturnWatch(Bench& bench) : bench_(bench) {
    on_acq_cycle([this](const AcqCycle& now) { cycle(now); });
  }
  ~ReturnWatch() { on_acq_cycle(nullptr); }

  unsigned state() const { return state_; }
  const std::vector<Transition>& transitions() const { return transitions_; }
  const std::vector<uint64_t>& return_limits() const { return return_limits_; }
  uint64_t timeouts() const { return timeouts_; }

 private:
  void cycle(const AcqCycle& now) {
    if (now.reset) {
      state_ = now.state;
      return;
    }
    const uint64_t clock = bench_.dut.cycle();
    if (now.return_limit) return_limits_.push_back(clock);
    timeouts_ += now.timeout;
    if (now.state != state_ || now.timeout)
      transitions_.push_back({clock, state_, now.state, now.reseed, now.timeout, now.return_limit});
    state_ = now.state;
  }

  Bench& bench_;
  unsigned state_ = MKB_ACQ_LOS;
  std::vector<Transition> transitions_;
  std::vector<uint64_t> return_limits_;
  uint64_t timeouts_ = 0;
};

// clocks from each pulse to the rise of irq_o
class IrqLog {
 public:
  IrqLog(Bench& bench, const ReturnWatch& watch) : bench_(bench), watch_(watch) {}

  bool run_until(const std::function<bool()>& done, uint64_t budget, const std::string& what) {
    return bench_.run_until(
        [&] {
          const bool high = bench_.dut.top().irq_o;
          if (high && !before_) {
            const auto& pulses = watch_.return_limits();
            if (pulses.size() == rises_.size())
              checks().fail(bench_.dut.cycle(), "irq", "irq_o rose without a return_limit pulse");
            else
              rises_.push_back(bench_.dut.cycle() - pulses[rises_.size()]);
          }
          before_ = high;
          return done();
        },
        budget, what);
  }

  const std::vector<uint64_t>& delays() const { return rises_; }

 private:
  Bench& bench_;
  const ReturnWatch& watch_;
  bool before_ = false;
  std::vector<uint64_t> rises_;
};

bool settings_before_start(Bench& bench, const ChannelConfig& channel) {
  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released"))
    return false;
  CaseSettings settings;
  settings.modulation = channel.modulation;
  settings.dd_blocks = kDdBlocks;
  if (!program_case(bench, channel, settings)) return false;
  if (!write_register(bench, MKB_ACQ_RETURNS, MKB_ACQ_RETURNS_FRAME(kReturns)) ||
      !write_register(bench, MKB_ACQ_TIMEOUT_DD, kDdTimeout) ||
      !write_register(bench, MKB_IRQ_ENABLE, MKB_ST_RETURN_LIMIT))
    return false;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  return true;
}

// preambles with random signs from the channel's present symbol on
void corrupt_preambles(Bench& bench) {
  Channel& line = bench.adc.channel();
  const double from = line.symbol_time();
  line.add_false_preambles({from, from + kCorrupted});
}

}  // namespace

// Frame lock is broken during DD by preambles with random signs, FRAME must
// regain it, and the attempt's returns run out after ACQ_RETURNS of them. The
// next loss in DD ends the attempt in TIMING with a reseed and a return_limit
// pulse, which STATUS, irq_o and CNT_RETURN_LIMIT must show. The new attempt
// starts with its count cleared, so one more loss returns to FRAME, and the
// block then locks and delivers.
void test_dd_returns(const RunOptions& options) {
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.rotation = Rotation::fixed;
  channel.rotation_angle = 0.3;
  channel.rotation_phase = 0.5;
  const uint64_t dd_cycles = static_cast<uint64_t>(kDdBlocks) * 64 / kLanes;
  const uint64_t limit = kStartCycles + 2 * kLockCycles + (kReturns + 2) * (kLossCycles + kRegainCycles) +
                         2 * dd_cycles + 8 * kFrameCycles;
  Bench bench(options, channel, limit);
  FrameLog log(bench);
  ReturnWatch watch(bench);
  IrqLog irq(bench, watch);
  if (!settings_before_start(bench, channel)) return;

  const auto in_dd = [&] { return watch.state() == MKB_ACQ_DD; };
  const auto out_of_dd = [&] { return watch.state() != MKB_ACQ_DD; };

  // first attempt: kReturns returns to FRAME, then the limit
  std::vector<unsigned> ends;
  for (unsigned loss = 0; loss <= kReturns; ++loss) {
    const uint64_t budget = loss == 0 ? kLockCycles : kRegainCycles;
    if (!irq.run_until(in_dd, budget, format("DD not reached before loss %u", loss + 1))) return;
    corrupt_preambles(bench);
    if (!irq.run_until(out_of_dd, kLossCycles, format("frame lock not lost in DD at loss %u", loss + 1))) return;
    ends.push_back(watch.state());
    checks().info(format("loss %u in DD at cycle %llu, to %s", loss + 1,
                         static_cast<unsigned long long>(watch.transitions().back().cycle),
                         acq_state_name(watch.state())));
  }
  for (unsigned loss = 0; loss <= kReturns; ++loss) {
    const unsigned expected = loss < kReturns ? MKB_ACQ_FRAME : MKB_ACQ_TIMING;
    if (ends[loss] != expected)
      checks().fail(bench.dut.cycle(), "returns",
                    format("loss %u of frame lock in DD went to %s, ACQ_RETURNS %u gives %s", loss + 1,
                           acq_state_name(ends[loss]), kReturns, acq_state_name(expected)));
  }
  const Transition limit_exit = watch.transitions().back();
  if (limit_exit.from != MKB_ACQ_DD || !limit_exit.reseed || limit_exit.timeout || !limit_exit.return_limit)
    checks().fail(limit_exit.cycle, "returns",
                  format("the refused return left %s with reseed %d, timeout %d, return_limit %d",
                         acq_state_name(limit_exit.from), limit_exit.reseed, limit_exit.timeout,
                         limit_exit.return_limit));

  // second attempt: the count starts again at 0
  if (!irq.run_until(in_dd, kLockCycles, "DD not reached in the attempt after the return limit")) return;
  corrupt_preambles(bench);
  if (!irq.run_until(out_of_dd, kLossCycles, "frame lock not lost in DD in the second attempt")) return;
  if (watch.state() != MKB_ACQ_FRAME)
    checks().fail(bench.dut.cycle(), "returns",
                  format("the first loss of the new attempt went to %s, not FRAME", acq_state_name(watch.state())));
  if (!irq.run_until([&] { return watch.state() == MKB_ACQ_LOCKED; }, kRegainCycles + 2 * dd_cycles,
                     "no lock after the last return"))
    return;
  const uint64_t locked_at = bench.dut.cycle();
  checks().info(format("locked at cycle %llu", static_cast<unsigned long long>(locked_at)));

  // status, interrupt and counters against the model's pulses
  const AcqTally tally = acq_tally();
  const auto& pulses = watch.return_limits();
  checks().info(format("model: %llu returns, %llu return_limit, %llu timeouts, %llu reseeds; unit: %zu return_limit, "
                       "%llu timeouts",
                       static_cast<unsigned long long>(tally.returns),
                       static_cast<unsigned long long>(tally.return_limits),
                       static_cast<unsigned long long>(tally.timeouts), static_cast<unsigned long long>(tally.reseeds),
                       pulses.size(), static_cast<unsigned long long>(watch.timeouts())));
  if (tally.return_limits != 1 || tally.returns != kReturns + 1)
    checks().fail(bench.dut.cycle(), "returns",
                  format("the model took %llu returns and %llu return limits, the stimulus calls for %u and 1",
                         static_cast<unsigned long long>(tally.returns),
                         static_cast<unsigned long long>(tally.return_limits), kReturns + 1));
  if (pulses.size() != tally.return_limits)
    checks().fail(bench.dut.cycle(), "returns",
                  format("%zu return_limit pulses from the unit, %llu from the model", pulses.size(),
                         static_cast<unsigned long long>(tally.return_limits)));
  if (irq.delays().size() != pulses.size())
    checks().fail(bench.dut.cycle(), "irq",
                  format("irq_o rose %zu times for %zu return_limit pulses", irq.delays().size(), pulses.size()));
  for (uint64_t delay : irq.delays())
    if (delay != kIrqDelay)
      checks().fail(bench.dut.cycle(), "irq",
                    format("irq_o rose %llu clocks after return_limit, the register map gives %llu",
                           static_cast<unsigned long long>(delay), static_cast<unsigned long long>(kIrqDelay)));

  uint32_t status = 0;
  uint32_t count = 0;
  uint32_t timeouts = 0;
  if (!read_register(bench, MKB_STATUS, status) || !read_register(bench, MKB_CNT_RETURN_LIMIT, count) ||
      !read_register(bench, MKB_CNT_TIMEOUTS, timeouts))
    return;
  checks().info(format("STATUS 0x%05x, CNT_RETURN_LIMIT %u, CNT_TIMEOUTS %u", status, count, timeouts));
  if (!(status & MKB_ST_RETURN_LIMIT))
    checks().fail(bench.dut.cycle(), "status", format("RETURN_LIMIT not set in STATUS 0x%05x", status));
  if (count != tally.return_limits)
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_RETURN_LIMIT %u, model %llu", count,
                         static_cast<unsigned long long>(tally.return_limits)));
  if (timeouts != tally.timeouts)
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_TIMEOUTS %u, model %llu", timeouts, static_cast<unsigned long long>(tally.timeouts)));
  if (!write_register(bench, MKB_STATUS, MKB_ST_RETURN_LIMIT)) return;
  bench.run(2);
  if (!read_register(bench, MKB_STATUS, status)) return;
  if (status & MKB_ST_RETURN_LIMIT)
    checks().fail(bench.dut.cycle(), "status", format("RETURN_LIMIT still set after its clear, STATUS 0x%05x", status));
  if (bench.dut.top().irq_o) checks().fail(bench.dut.cycle(), "irq", "irq_o high after RETURN_LIMIT was cleared");

  // output after the lock
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the lock")) return;
  if (!await_frames(bench, 3)) return;
  for (const OutputFrame& frame : log.frames())
    if (frame.first_cycle < locked_at)
      checks().fail(frame.first_cycle, "axi",
                    format("a superframe at tag %lld started before the lock", static_cast<long long>(frame.tag)));
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation));
}

}  // namespace mkb
