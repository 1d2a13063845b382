#include <algorithm>
#include <cmath>
#include <vector>

#include "acq_watch.h"
#include "acquisition.h"
#include "check.h"
#include "regmap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// Acquisition attempts replayed from the acquisition tap. An attempt starts
// at every entry to TIMING or LOCKED. Per attempt the watch counts the clocks
// in CMA, the entries to CMA from a state other than TIMING (guard restarts),
// the guard events of unfrozen states and the guard_limit pulses, and it
// checks the bounds of the acquisition chapter (Guard restarts) as each
// attempt ends.
class GuardWatch {
 public:
  struct Attempt {
    uint64_t start = 0;
    uint64_t end = 0;
    uint64_t cma_clocks = 0;
    uint64_t longest_cma = 0;
    int guard_entries = 0;
    int events = 0;
    int pulses = 0;
    int timeouts = 0;
    bool ambiguous = false;  // an event met a timeout, so it was neither accepted nor refused
    int64_t expected_pulse = -1;  // clock of the pulse after the first refused event
    int64_t pulse = -1;
  };

  GuardWatch(Bench& bench, uint64_t cma_timeout) : bench_(bench), cma_timeout_(cma_timeout) {
    const char* const names[] = {"ACQ_TIMEOUT_TIMING", "ACQ_TIMEOUT_CMA", "ACQ_TIMEOUT_FOE",
                                 "ACQ_TIMEOUT_RDE",    "ACQ_TIMEOUT_FRAME", "ACQ_TIMEOUT_DD"};
    for (int i = 0; i < 6; ++i) timeouts_of_[kTiming + i] = reset_value(names[i]).value;
    on_acq_cycle([this](const AcqCycle& now) { cycle(now); });
  }
  ~GuardWatch() { on_acq_cycle(nullptr); }

  // attempts ended so far, and the one in progress
  const std::vector<Attempt>& attempts() const { return attempts_; }
  const Attempt& current() const { return current_; }
  bool started() const { return started_; }
  unsigned restarts() const { return restarts_; }
  uint64_t pulses() const { return pulses_; }
  uint64_t timeouts() const { return timeouts_; }
  uint64_t locked_clocks() const { return locked_clocks_; }
  uint64_t last_pulse() const { return last_pulse_; }
  unsigned state() const { return state_; }

  // the clocks in CMA allowed to one attempt with the settings held
  uint64_t cma_bound() const { return (uint64_t{restarts_} + 1) * (cma_timeout_ + 1); }

  // guard_limit pulses expected from the events of the ended attempts
  uint64_t expected_pulses() const {
    uint64_t count = 0;
    for (const Attempt& attempt : attempts_) count += attempt.events > static_cast<int>(restarts_);
    return count;
  }

 private:
  void cycle(const AcqCycle& now) {
    const uint64_t clock = bench_.dut.cycle();
    if (now.reset) {
      started_ = false;
      event_pending_ = false;
      state_ = now.state;
      return;
    }
    restarts_ = now.guard_restarts;

    // status pulses are registered, so they belong to the attempt of the
    // clock before
    if (started_ && now.timeout) {
      ++current_.timeouts;
      ++timeouts_;
      if (event_pending_) current_.ambiguous = true;
    }
    if (started_ && now.guard_limit) {
      ++current_.pulses;
      ++pulses_;
      last_pulse_ = clock;
      if (current_.pulse < 0) current_.pulse = static_cast<int64_t>(clock);
    }

    const bool attempt_entry = now.state != state_ && (now.state == kTiming || now.state == kLocked);
    if (attempt_entry) {
      if (started_) finish(clock);
      current_ = Attempt{};
      current_.start = clock;
      started_ = true;
    }
    if (now.locked || now.state == kLocked) ++locked_clocks_;
    if (!started_) {
      state_ = now.state;
      event_pending_ = false;
      return;
    }

    // a visit outside CMA ends by its timeout and one clock at the latest
    visit_ = now.state == state_ ? visit_ + 1 : 1;
    if (now.state != kCma && now.state > kLos && now.state < kLocked && timeouts_of_[now.state] != 0 &&
        visit_ == timeouts_of_[now.state] + 2)
      checks().fail(clock, "acq",
                    format("state %u held for more than its timeout of %llu clocks and one", now.state,
                           static_cast<unsigned long long>(timeouts_of_[now.state])));

    if (now.state == kCma) {
      ++current_.cma_clocks;
      cma_run_ = state_ == kCma ? cma_run_ + 1 : 1;
      current_.longest_cma = std::max(current_.longest_cma, cma_run_);
      if (state_ != kCma && state_ != kTiming) ++current_.guard_entries;
    }

    // an event in clock c is decided by the state register at c + 1, and the
    // pulse of a refused one is registered like the state
    event_pending_ = false;
    if (now.singular_event && now.state != kLos && now.state != kTiming && !now.manual) {
      ++current_.events;
      event_pending_ = true;
      if (current_.events == static_cast<int>(restarts_) + 1) current_.expected_pulse = static_cast<int64_t>(clock) + 1;
    }
    state_ = now.state;
  }

  void finish(uint64_t clock) {
    current_.end = clock;
    const Attempt& a = current_;
    const auto number = static_cast<unsigned long long>(attempts_.size() + 1);
    if (a.cma_clocks > cma_bound())
      checks().fail(clock, "acq",
                    format("attempt %llu spent %llu clocks in CMA, bound (%u + 1)(%llu + 1) = %llu", number,
                           static_cast<unsigned long long>(a.cma_clocks), restarts_,
                           static_cast<unsigned long long>(cma_timeout_), static_cast<unsigned long long>(cma_bound())));
    if (a.longest_cma > cma_timeout_ + 1 && a.guard_entries == 0 && a.events == 0)
      checks().fail(clock, "acq",
                    format("attempt %llu stayed %llu clocks in CMA without a guard event, timeout %llu", number,
                           static_cast<unsigned long long>(a.longest_cma), static_cast<unsigned long long>(cma_timeout_)));
    if (a.guard_entries > static_cast<int>(restarts_))
      checks().fail(clock, "acq",
                    format("attempt %llu entered CMA %d times on guard events, %u allowed", number, a.guard_entries,
                           restarts_));
    if (a.pulses > 1)
      checks().fail(clock, "acq", format("attempt %llu gave %d guard_limit pulses", number, a.pulses));
    if (!a.ambiguous) {
      const bool refused = a.events > static_cast<int>(restarts_);
      if (refused != (a.pulses == 1))
        checks().fail(clock, "acq",
                      format("attempt %llu: %d guard events against %u restarts and %d guard_limit pulses", number,
                             a.events, restarts_, a.pulses));
      if (refused && a.pulse >= 0 && a.pulse != a.expected_pulse)
        checks().fail(static_cast<uint64_t>(a.pulse), "acq",
                      format("attempt %llu: guard_limit at clock %lld, the refused event asks for %lld", number,
                             static_cast<long long>(a.pulse), static_cast<long long>(a.expected_pulse)));
    }
    attempts_.push_back(current_);
  }

  static constexpr unsigned kLos = 0;
  static constexpr unsigned kTiming = 1;
  static constexpr unsigned kCma = 2;
  static constexpr unsigned kLocked = 7;

  Bench& bench_;
  uint64_t cma_timeout_;
  std::vector<Attempt> attempts_;
  Attempt current_;
  bool started_ = false;
  bool event_pending_ = false;
  unsigned state_ = kLos;
  unsigned restarts_ = 0;
  uint64_t cma_run_ = 0;
  uint64_t visit_ = 0;
  uint64_t timeouts_of_[8] = {};
  uint64_t pulses_ = 0;
  uint64_t timeouts_ = 0;
  uint64_t locked_clocks_ = 0;
  uint64_t last_pulse_ = 0;
};

// The longest attempt that never locks. TIMING comes once, and each guard
// restart can take the unit once more through CMA to DD, every visit ending
// by its timeout and one clock at the latest.
uint64_t attempt_clocks(uint32_t restarts) {
  uint64_t pass = 0;
  for (const char* name : {"ACQ_TIMEOUT_CMA", "ACQ_TIMEOUT_FOE", "ACQ_TIMEOUT_RDE", "ACQ_TIMEOUT_FRAME", "ACQ_TIMEOUT_DD"})
    pass += reset_value(name).value + 1;
  return reset_value("ACQ_TIMEOUT_TIMING").value + 1 + (uint64_t{restarts} + 1) * pass;
}

}  // namespace

// Transmitted Y switched off from the start, so both received rows carry X
// alone and CMA takes both equalizer outputs onto it. The singularity guard
// then fires after every re-seed. Acquisition control must spend at most
// ACQ_GUARD restarts per attempt, stay in CMA no longer than its bound, give
// one guard_limit pulse per attempt that runs out of restarts, and start
// again from TIMING after FRAME times out, with no lock and no output. The
// pulse must show in STATUS, in CNT_GUARD_LIMIT and on irq_o. Y is then
// switched on again, and the block must lock within the rest of one attempt
// and the lock target, and deliver within the QPSK BER limit.
void test_pol_off(const RunOptions& options) {
  constexpr int kAttempts = 3;
  constexpr int kOffPol = 1;
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.rotation = Rotation::fixed;
  channel.rotation_angle = 0.6;
  channel.rotation_phase = 0.0;
  channel.polarization_off.push_back({kOffPol, 0.0, 1e18});

  const uint32_t restarts = reset_value("ACQ_GUARD").value;
  const uint64_t cma_timeout = reset_value("ACQ_TIMEOUT_CMA").value;
  const uint64_t attempt = attempt_clocks(restarts);
  const uint64_t lock_limit = attempt + kLockCycles;
  Bench bench(options, channel, kStartCycles + (kAttempts + 2) * attempt + lock_limit + 6 * kFrameCycles);
  GuardWatch watch(bench, cma_timeout);

  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released")) return;
  if (!write_register(bench, MKB_IRQ_ENABLE, MKB_ST_GUARD_LIMIT)) return;
  if (!start_case(bench, channel, CaseSettings{})) return;
  const uint64_t first_beat = bench.dut.cycle();

  // irq_o follows every guard_limit pulse a fixed number of clocks later and
  // falls when the bit is cleared
  auto& top = bench.dut.top();
  std::vector<uint64_t> irq_delays;
  uint64_t handled = 0;
  bool irq_before = false;
  while (bench.running() && watch.attempts().size() < static_cast<size_t>(kAttempts)) {
    if (bench.dut.cycle() > first_beat + (kAttempts + 1) * attempt) {
      bench.stop(format("%zu attempts ended in %llu clocks with Y off, %d expected", watch.attempts().size(),
                        static_cast<unsigned long long>(bench.dut.cycle() - first_beat), kAttempts));
      return;
    }
    bench.step();
    if (top.irq_o && !irq_before) {
      if (watch.pulses() == handled) {
        checks().fail(bench.dut.cycle(), "irq", "irq_o rose without a guard_limit pulse");
      } else {
        handled = watch.pulses();
        irq_delays.push_back(bench.dut.cycle() - watch.last_pulse());
        uint32_t status = 0;
        if (!read_register(bench, MKB_STATUS, status)) return;
        if (!(status & MKB_ST_GUARD_LIMIT))
          checks().fail(bench.dut.cycle(), "status", format("irq_o high with STATUS 0x%05x", status));
        if (!write_register(bench, MKB_STATUS, MKB_ST_GUARD_LIMIT)) return;
        if (top.irq_o) checks().fail(bench.dut.cycle(), "irq", "irq_o still high after GUARD_LIMIT was cleared");
      }
    }
    irq_before = top.irq_o;
  }
  if (!bench.running()) return;

  // registers at the start of the next attempt, far from any guard event
  uint32_t status = 0;
  uint32_t guard_count = 0;
  uint32_t timeouts = 0;
  uint32_t state = 0;
  const auto enable = bench.apb.write(MKB_IRQ_ENABLE, 0);
  if (!bench.complete(enable)) return;
  if (!read_register(bench, MKB_STATUS, status) || !read_register(bench, MKB_CNT_GUARD_LIMIT, guard_count) ||
      !read_register(bench, MKB_CNT_TIMEOUTS, timeouts) || !read_register(bench, MKB_STATE, state))
    return;

  for (size_t i = 0; i < watch.attempts().size(); ++i) {
    const auto& a = watch.attempts()[i];
    checks().info(format("attempt %zu: %llu clocks, %llu in CMA (longest stay %llu), %d guard events, %d guard "
                         "restarts, %d guard_limit pulses, %d timeouts",
                         i + 1, static_cast<unsigned long long>(a.end - a.start),
                         static_cast<unsigned long long>(a.cma_clocks), static_cast<unsigned long long>(a.longest_cma),
                         a.events, a.guard_entries, a.pulses, a.timeouts));
    if (a.timeouts == 0)
      checks().fail(a.end, "acq", format("attempt %zu ended without a timeout while Y was off", i + 1));
  }
  std::string delays;
  for (uint64_t delay : irq_delays) delays += format(" %llu", static_cast<unsigned long long>(delay));
  checks().info(format("ACQ_GUARD restarts %u at the acquisition input, CMA bound %llu clocks, STATUS 0x%05x, "
                       "CNT_GUARD_LIMIT %u, CNT_TIMEOUTS %u, STATE 0x%04x; irq_o after guard_limit in%s clocks",
                       watch.restarts(), static_cast<unsigned long long>(watch.cma_bound()), status, guard_count,
                       timeouts, state, delays.empty() ? " no" : delays.c_str()));

  if (watch.restarts() != restarts)
    checks().fail(bench.dut.cycle(), "regs",
                  format("guard_restarts %u at the acquisition input, ACQ_GUARD resets to %u", watch.restarts(),
                         restarts));
  if (watch.expected_pulses() == 0)
    checks().fail(bench.dut.cycle(), "acq", "no attempt with Y off ran out of guard restarts");
  if (guard_count != watch.pulses() || guard_count < watch.expected_pulses())
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_GUARD_LIMIT %u, %llu guard_limit pulses, %llu attempts out of restarts", guard_count,
                         static_cast<unsigned long long>(watch.pulses()),
                         static_cast<unsigned long long>(watch.expected_pulses())));
  if (timeouts != watch.timeouts() || timeouts < kAttempts)
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_TIMEOUTS %u, %llu timeout pulses in %d attempts", timeouts,
                         static_cast<unsigned long long>(watch.timeouts()), kAttempts));
  if (irq_delays.size() != watch.pulses())
    checks().fail(bench.dut.cycle(), "irq",
                  format("irq_o rose %zu times for %llu guard_limit pulses", irq_delays.size(),
                         static_cast<unsigned long long>(watch.pulses())));
  for (uint64_t delay : irq_delays)
    if (delay != irq_delays.front() || delay > 3)
      checks().fail(bench.dut.cycle(), "irq", format("irq_o rose%s clocks after guard_limit", delays.c_str()));
  if (watch.locked_clocks() > 0 || bench.sink.beats() > 0)
    checks().fail(bench.dut.cycle(), "acq",
                  format("with Y off: %llu clocks locked, %llu output beats",
                         static_cast<unsigned long long>(watch.locked_clocks()),
                         static_cast<unsigned long long>(bench.sink.beats())));

  // Y back a superframe ahead of the channel's present symbol
  Channel& line = bench.adc.channel();
  const double on = line.symbol_time() + kSuperframe;
  line.end_polarization_off(kOffPol, on);
  const uint64_t restored = bench.dut.cycle() + static_cast<uint64_t>(kSuperframe / kLanes);
  const uint64_t silent_beats = bench.sink.beats();
  checks().info(format("Y on again from transmitted symbol %.0f", on));
  StatusWatch lock(bench);
  if (!lock.await(MKB_ST_LOCKED, lock_limit + kFrameCycles, "no lock after Y returned")) return;
  const uint64_t locked = lock.cycle();
  const uint64_t lock_symbols = (locked > restored ? locked - restored : 0) * kLanes;
  checks().info(format("locked %llu symbols after Y returned, limit %llu", static_cast<unsigned long long>(lock_symbols),
                       static_cast<unsigned long long>(lock_limit * kLanes)));
  if (lock_symbols > lock_limit * kLanes)
    checks().fail(locked, "acq", format("lock %llu symbols after Y returned", static_cast<unsigned long long>(lock_symbols)));
  if (bench.sink.beats() != silent_beats)
    checks().fail(locked, "axi",
                  format("%llu output beats before the lock", static_cast<unsigned long long>(bench.sink.beats() - silent_beats)));
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the lock") || !await_frames(bench, 2)) return;
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation) - kLlrsPerBeat);
  check_clean_stream(bench);
}

}  // namespace mkb
