#include <algorithm>
#include <cmath>
#include <vector>

#include "acq_watch.h"
#include "acquisition.h"
#include "../model/eq_params.h"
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
// attempt ends. It also records how many clocks of blind adaptation came
// before each guard event, counted from the last entry to CMA or re-seed.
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

  // a timeout written during the run, for the per-state check
  void set_timeout(unsigned state, uint64_t clocks) { timeouts_of_[state] = clocks; }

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

  // guard_limit pulses expected from the events of the ended attempts from
  // attempt first on
  uint64_t expected_pulses(size_t first = 0) const {
    uint64_t count = 0;
    for (size_t i = first; i < attempts_.size(); ++i) count += attempts_[i].events > static_cast<int>(restarts_);
    return count;
  }

  // clocks from the last entry to CMA or re-seed to a guard event, over the
  // events seen since the last call
  struct Seeding {
    uint64_t events = 0;
    uint64_t shortest = 0;
    uint64_t longest = 0;
  };
  Seeding take_seeding() {
    const Seeding seeding = seeding_;
    seeding_ = Seeding{};
    return seeding;
  }

 private:
  void cycle(const AcqCycle& now) {
    const uint64_t clock = bench_.dut.cycle();
    if (now.reset) {
      started_ = false;
      event_pending_ = false;
      seeded_ = false;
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

    if (now.state == kCma && state_ != kCma) {
      seed_clock_ = clock;
      seeded_ = true;
    }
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
      if (seeded_) {
        const uint64_t gap = clock - seed_clock_;
        seeding_.shortest = seeding_.events == 0 ? gap : std::min(seeding_.shortest, gap);
        seeding_.longest = std::max(seeding_.longest, gap);
        ++seeding_.events;
      }
      seed_clock_ = clock;
      seeded_ = true;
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
  uint64_t seed_clock_ = 0;
  bool seeded_ = false;
  Seeding seeding_;
};

// The longest attempt that never locks. TIMING comes once, and each guard
// restart can take the unit once more through CMA to DD, every visit ending
// by its timeout and one clock at the latest.
uint64_t attempt_clocks(uint32_t restarts, uint64_t frame_timeout) {
  uint64_t pass = frame_timeout + 1;
  for (const char* name : {"ACQ_TIMEOUT_CMA", "ACQ_TIMEOUT_FOE", "ACQ_TIMEOUT_RDE", "ACQ_TIMEOUT_DD"})
    pass += reset_value(name).value + 1;
  return reset_value("ACQ_TIMEOUT_TIMING").value + 1 + (uint64_t{restarts} + 1) * pass;
}

// Blind adaptation of one QPSK pass from the entry to CMA to the FRAME
// timeout, as the sum of G mu over its blocks. The acquisition chapter (Guard
// restarts) gives the guard bound from a pass of 3 * 2^24 and no guard event
// below 2^24.
constexpr uint64_t kGuardPass = uint64_t{3} << 24;
constexpr uint64_t kSilentPass = uint64_t{1} << 24;

uint64_t pass_blocks(uint64_t frame_timeout) {
  return reset_value("ACQ_CMA_BLOCKS").value + reset_value("ACQ_FOE_BLOCKS").value + frame_timeout / eq::kBlockBeats;
}

uint64_t pass_adaptation(uint64_t frame_timeout) {
  const uint64_t mu = MKB_ADAPT_MU_BLIND(reset_value("ADAPT_MU").value);
  return pass_blocks(frame_timeout) * eq::kGradPerBlock * mu;
}

// irq_o rises after each guard_limit pulse and is handled by a STATUS read
// and a clear
struct IrqLog {
  std::vector<uint64_t> delays;
  uint64_t handled = 0;
  bool before = false;
};

// One stretch with Y off, from the first attempt that begins at or after
// clock from. Its checks cover the attempts that ended in it.
struct OffPhase {
  size_t first = 0;
  uint64_t start = 0;
  uint64_t beats = 0;
  uint64_t locked_clocks = 0;
  uint64_t pulses = 0;
  uint64_t timeouts = 0;
  uint64_t irq_count = 0;
  uint32_t guard_count = 0;
  uint32_t timeout_count = 0;
};

// runs until attempts have ended in the phase, handling irq_o on the way
bool run_off(Bench& bench, GuardWatch& watch, OffPhase& phase, int attempts, uint64_t from, uint64_t limit,
             IrqLog& irq) {
  auto& top = bench.dut.top();
  const uint64_t begin = bench.dut.cycle();
  bool open = false;
  while (bench.running()) {
    if (!open && watch.started() && watch.current().start >= from) {
      open = true;
      phase.first = watch.attempts().size();
      phase.start = watch.current().start;
      phase.beats = bench.sink.beats();
      phase.locked_clocks = watch.locked_clocks();
      phase.pulses = watch.pulses();
      phase.timeouts = watch.timeouts();
      phase.irq_count = irq.delays.size();
      watch.take_seeding();
    }
    if (open && watch.attempts().size() >= phase.first + static_cast<size_t>(attempts)) return true;
    if (bench.dut.cycle() > begin + limit) {
      bench.stop(format("%zu attempts ended in %llu clocks with Y off, %d expected",
                        open ? watch.attempts().size() - phase.first : 0,
                        static_cast<unsigned long long>(bench.dut.cycle() - begin), attempts));
      return false;
    }
    bench.step();
    if (top.irq_o && !irq.before) {
      if (watch.pulses() == irq.handled) {
        checks().fail(bench.dut.cycle(), "irq", "irq_o rose without a guard_limit pulse");
      } else {
        irq.handled = watch.pulses();
        irq.delays.push_back(bench.dut.cycle() - watch.last_pulse());
        uint32_t status = 0;
        if (!read_register(bench, MKB_STATUS, status)) return false;
        if (!(status & MKB_ST_GUARD_LIMIT))
          checks().fail(bench.dut.cycle(), "status", format("irq_o high with STATUS 0x%05x", status));
        if (!write_register(bench, MKB_STATUS, MKB_ST_GUARD_LIMIT)) return false;
        if (top.irq_o) checks().fail(bench.dut.cycle(), "irq", "irq_o still high after GUARD_LIMIT was cleared");
      }
    }
    irq.before = top.irq_o;
  }
  return false;
}

// Registers at the start of the next attempt, far from any guard event, and
// the checks of every phase. With guard set the phase must run out of
// restarts, with silent it must see no guard event.
bool check_off(Bench& bench, GuardWatch& watch, OffPhase& phase, int attempts, uint32_t restarts, bool guard,
               bool silent, const IrqLog& irq) {
  uint32_t status = 0;
  uint32_t state = 0;
  const auto enable = bench.apb.write(MKB_IRQ_ENABLE, 0);
  if (!bench.complete(enable)) return false;
  if (!read_register(bench, MKB_STATUS, status) || !read_register(bench, MKB_CNT_GUARD_LIMIT, phase.guard_count) ||
      !read_register(bench, MKB_CNT_TIMEOUTS, phase.timeout_count) || !read_register(bench, MKB_STATE, state))
    return false;

  uint64_t events = 0;
  for (size_t i = phase.first; i < watch.attempts().size(); ++i) {
    const auto& a = watch.attempts()[i];
    events += a.events;
    checks().info(format("attempt %zu: %llu clocks, %llu in CMA (longest stay %llu), %d guard events, %d guard "
                         "restarts, %d guard_limit pulses, %d timeouts",
                         i + 1, static_cast<unsigned long long>(a.end - a.start),
                         static_cast<unsigned long long>(a.cma_clocks), static_cast<unsigned long long>(a.longest_cma),
                         a.events, a.guard_entries, a.pulses, a.timeouts));
    if (a.timeouts == 0)
      checks().fail(a.end, "acq", format("attempt %zu ended without a timeout while Y was off", i + 1));
  }
  const GuardWatch::Seeding seeding = watch.take_seeding();
  if (seeding.events > 0)
    checks().info(format("%llu guard events %llu to %llu clocks after entering CMA or the re-seed before, "
                         "%llu to %llu blocks",
                         static_cast<unsigned long long>(seeding.events),
                         static_cast<unsigned long long>(seeding.shortest),
                         static_cast<unsigned long long>(seeding.longest),
                         static_cast<unsigned long long>(seeding.shortest / eq::kBlockBeats),
                         static_cast<unsigned long long>(seeding.longest / eq::kBlockBeats)));
  const std::vector<uint64_t> delays(irq.delays.begin() + static_cast<std::ptrdiff_t>(phase.irq_count),
                                     irq.delays.end());
  std::string delay_text;
  for (uint64_t delay : delays) delay_text += format(" %llu", static_cast<unsigned long long>(delay));
  checks().info(format("ACQ_GUARD restarts %u at the acquisition input, CMA bound %llu clocks, STATUS 0x%05x, "
                       "CNT_GUARD_LIMIT %u, CNT_TIMEOUTS %u, STATE 0x%04x; irq_o after guard_limit in%s clocks",
                       watch.restarts(), static_cast<unsigned long long>(watch.cma_bound()), status, phase.guard_count,
                       phase.timeout_count, state, delays.empty() ? " no" : delay_text.c_str()));

  const uint64_t pulses = watch.pulses() - phase.pulses;
  const uint64_t timeouts = watch.timeouts() - phase.timeouts;
  if (watch.restarts() != restarts)
    checks().fail(bench.dut.cycle(), "regs",
                  format("guard_restarts %u at the acquisition input, ACQ_GUARD resets to %u", watch.restarts(),
                         restarts));
  if (guard && watch.expected_pulses(phase.first) == 0)
    checks().fail(bench.dut.cycle(), "acq", "no attempt with Y off ran out of guard restarts");
  if (silent && (events > 0 || pulses > 0))
    checks().fail(bench.dut.cycle(), "acq",
                  format("%llu guard events and %llu guard_limit pulses with Y off, where a pass is too short for "
                         "the guard",
                         static_cast<unsigned long long>(events), static_cast<unsigned long long>(pulses)));
  if (phase.guard_count != watch.pulses() || pulses < watch.expected_pulses(phase.first))
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_GUARD_LIMIT %u, %llu guard_limit pulses, %llu attempts out of restarts",
                         phase.guard_count, static_cast<unsigned long long>(watch.pulses()),
                         static_cast<unsigned long long>(watch.expected_pulses(phase.first))));
  if (phase.timeout_count != watch.timeouts() || timeouts < static_cast<uint64_t>(attempts))
    checks().fail(bench.dut.cycle(), "counters",
                  format("CNT_TIMEOUTS %u, %llu timeout pulses, %llu in %d attempts", phase.timeout_count,
                         static_cast<unsigned long long>(watch.timeouts()), static_cast<unsigned long long>(timeouts),
                         attempts));
  if (delays.size() != pulses)
    checks().fail(bench.dut.cycle(), "irq",
                  format("irq_o rose %zu times for %llu guard_limit pulses", delays.size(),
                         static_cast<unsigned long long>(pulses)));
  for (uint64_t delay : delays)
    if (delay != irq.delays.front() || delay > 3)
      checks().fail(bench.dut.cycle(), "irq", format("irq_o rose%s clocks after guard_limit", delay_text.c_str()));
  const uint64_t locked = watch.locked_clocks() - phase.locked_clocks;
  const uint64_t beats = bench.sink.beats() - phase.beats;
  if (locked > 0 || beats > 0)
    checks().fail(bench.dut.cycle(), "acq",
                  format("with Y off: %llu clocks locked, %llu output beats", static_cast<unsigned long long>(locked),
                         static_cast<unsigned long long>(beats)));
  return bench.running();
}

// Y back a superframe ahead of the channel's present symbol, then the lock
// within the rest of one attempt and the lock target, no output before it and
// the QPSK BER after it
bool check_return(Bench& bench, const ChannelConfig& channel, int pol, uint64_t lock_limit) {
  Channel& line = bench.adc.channel();
  const double on = line.symbol_time() + kSuperframe;
  line.end_polarization_off(pol, on);
  const uint64_t restored = bench.dut.cycle() + static_cast<uint64_t>(kSuperframe / kLanes);
  const uint64_t silent_beats = bench.sink.beats();
  const uint64_t aborted = bench.sink.aborted_frames();
  const uint64_t lost_beats = bench.sink.lock_lost_beats();
  checks().info(format("Y on again from transmitted symbol %.0f", on));
  StatusWatch lock(bench);
  if (!lock.await(MKB_ST_LOCKED, lock_limit + kFrameCycles, "no lock after Y returned")) return false;
  const uint64_t locked = lock.cycle();
  const uint64_t lock_symbols = (locked > restored ? locked - restored : 0) * kLanes;
  checks().info(format("locked %llu symbols after Y returned, limit %llu", static_cast<unsigned long long>(lock_symbols),
                       static_cast<unsigned long long>(lock_limit * kLanes)));
  if (lock_symbols > lock_limit * kLanes)
    checks().fail(locked, "acq", format("lock %llu symbols after Y returned", static_cast<unsigned long long>(lock_symbols)));
  if (bench.sink.beats() != silent_beats)
    checks().fail(locked, "axi",
                  format("%llu output beats before the lock", static_cast<unsigned long long>(bench.sink.beats() - silent_beats)));
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the lock") || !await_frames(bench, 2))
    return false;
  check_ber(bench, channel.modulation, channel.snr_db, 2 * frame_bits(channel.modulation) - kLlrsPerBeat);
  if (bench.sink.aborted_frames() != aborted)
    checks().fail(bench.dut.cycle(), "axi",
                  format("%llu superframes aborted after Y returned",
                         static_cast<unsigned long long>(bench.sink.aborted_frames() - aborted)));
  if (bench.sink.lock_lost_beats() != lost_beats)
    checks().fail(bench.dut.cycle(), "axi",
                  format("%llu beats flagged lock lost after Y returned",
                         static_cast<unsigned long long>(bench.sink.lock_lost_beats() - lost_beats)));
  return bench.running();
}

}  // namespace

// Transmitted Y switched off from the start, so both received rows carry X
// alone and CMA takes both equalizer outputs onto it. Acquisition control
// must stay in CMA no longer than its bound and start again from TIMING after
// a timeout, with no lock and no output, and the block must lock after Y is
// switched on again. Where a pass with the reset values is long enough for
// CMA to converge, the guard fires after every re-seed, and the first phase
// checks that the unit spends at most ACQ_GUARD restarts per attempt and
// gives one guard_limit pulse per attempt that runs out of them, shown in
// STATUS, in CNT_GUARD_LIMIT and on irq_o. Where the pass is too short, the
// first phase checks that no guard event comes, and a second phase with Y
// off again and ACQ_TIMEOUT_FRAME raised checks the guard bound. The reset
// value is restored before Y returns the second time.
void test_pol_off(const RunOptions& options) {
  constexpr int kAttempts = 3;
  constexpr int kGuardAttempts = 2;
  constexpr int kOffPol = 1;
  constexpr uint64_t kLongFrameTimeout = 8000;
  constexpr unsigned kFrameState = 5;
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.rotation = Rotation::fixed;
  channel.rotation_angle = 0.6;
  channel.rotation_phase = 0.0;
  channel.polarization_off.push_back({kOffPol, 0.0, 1e18});

  const uint32_t restarts = reset_value("ACQ_GUARD").value;
  const uint64_t cma_timeout = reset_value("ACQ_TIMEOUT_CMA").value;
  const uint64_t frame_timeout = reset_value("ACQ_TIMEOUT_FRAME").value;
  const uint64_t attempt = attempt_clocks(restarts, frame_timeout);
  const uint64_t long_attempt = attempt_clocks(restarts, kLongFrameTimeout);
  const uint64_t lock_limit = attempt + kLockCycles;
  const uint64_t adaptation = pass_adaptation(frame_timeout);
  const bool guard = adaptation >= kGuardPass;
  const bool silent = adaptation < kSilentPass;
  checks().info(format("a pass holds %llu blocks, %llu of blind adaptation with the reset values, so %s",
                       static_cast<unsigned long long>(pass_blocks(frame_timeout)),
                       static_cast<unsigned long long>(adaptation),
                       guard    ? "the guard bound applies"
                       : silent ? "no guard event comes"
                                : "the guard may fire"));

  uint64_t cycles = kStartCycles + (kAttempts + 2) * attempt + lock_limit + 6 * kFrameCycles;
  if (!guard) cycles += (kGuardAttempts + 3) * long_attempt + lock_limit + 6 * kFrameCycles;
  Bench bench(options, channel, cycles);
  GuardWatch watch(bench, cma_timeout);
  IrqLog irq;

  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released")) return;
  if (!write_register(bench, MKB_IRQ_ENABLE, MKB_ST_GUARD_LIMIT)) return;
  if (!start_case(bench, channel, CaseSettings{})) return;

  OffPhase first;
  if (!run_off(bench, watch, first, kAttempts, 0, (kAttempts + 1) * attempt, irq)) return;
  if (!check_off(bench, watch, first, kAttempts, restarts, guard, silent, irq)) return;
  if (!check_return(bench, channel, kOffPol, lock_limit)) return;
  check_clean_stream(bench);
  if (guard) return;

  // Y off again while locked, with a FRAME timeout that lets blind CMA
  // converge; the phase starts with the first attempt after the lock is lost
  const uint64_t long_adaptation = pass_adaptation(kLongFrameTimeout);
  checks().info(format("ACQ_TIMEOUT_FRAME %llu: a pass holds %llu blocks, %llu of blind adaptation",
                       static_cast<unsigned long long>(kLongFrameTimeout),
                       static_cast<unsigned long long>(pass_blocks(kLongFrameTimeout)),
                       static_cast<unsigned long long>(long_adaptation)));
  if (long_adaptation < kGuardPass) {
    checks().fail(bench.dut.cycle(), "acq",
                  format("ACQ_TIMEOUT_FRAME %llu is too short for the guard bound",
                         static_cast<unsigned long long>(kLongFrameTimeout)));
    return;
  }
  if (!write_register(bench, MKB_ACQ_TIMEOUT_FRAME, static_cast<uint32_t>(kLongFrameTimeout))) return;
  watch.set_timeout(kFrameState, kLongFrameTimeout);
  if (!write_register(bench, MKB_IRQ_ENABLE, MKB_ST_GUARD_LIMIT)) return;
  Channel& line = bench.adc.channel();
  const double off = line.symbol_time() + kSuperframe;
  line.add_polarization_off({kOffPol, off, 1e18});
  checks().info(format("Y off again from transmitted symbol %.0f", off));
  const uint64_t off_cycle = bench.dut.cycle() + static_cast<uint64_t>(kSuperframe / kLanes);

  OffPhase second;
  if (!run_off(bench, watch, second, kGuardAttempts, off_cycle, kLockCycles + (kGuardAttempts + 2) * long_attempt, irq))
    return;
  if (!write_register(bench, MKB_ACQ_TIMEOUT_FRAME, static_cast<uint32_t>(frame_timeout))) return;
  watch.set_timeout(kFrameState, frame_timeout);
  if (!check_off(bench, watch, second, kGuardAttempts, restarts, true, false, irq)) return;
  if (!check_return(bench, channel, kOffPol, lock_limit)) return;
}

}  // namespace mkb

namespace mkb {

// Transmitted Y is off from the start for 6,000 clocks of 64 lanes, the same
// symbols at every build, so acquisition times out several times on a channel
// whose rows both carry X. After Y returns the attempt in progress may run to
// its end, within the acquisition chapter's attempt bound, and the block must
// then lock without a reset within one superframe and the 2^17 symbols of
// target (c), the wait for a preamble and one lock time.
void test_pol_return(const RunOptions& options) {
  constexpr int kOffPol = 1;
  constexpr uint64_t kOffCycles = 6000 * 64 / kLanes;
  constexpr unsigned kTimingState = 1;
  constexpr unsigned kLockedState = 7;
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = plain_channel(modulation, options.seed);
  Rng rng(options.seed * 0x9fb21c651e98df25ULL + 13);
  channel.freq_offset = rng.uniform(-0.01, 0.01);
  channel.tx_clock_ppm = rng.uniform(-20.0, 20.0);
  channel.polarization_off.push_back({kOffPol, 0.0, 1e18});

  const uint64_t attempt = attempt_clocks(reset_value("ACQ_GUARD").value, reset_value("ACQ_TIMEOUT_FRAME").value);
  const uint64_t lock_limit = kFrameCycles + kLockCycles;
  Bench bench(options, channel, kStartCycles + kOffCycles + attempt + lock_limit + 8 * kFrameCycles);
  checks().info(format("offset %+.4f, ADC clock %+.1f ppm, %s", channel.freq_offset, channel.tx_clock_ppm,
                       seed_orientation_text(bench.adc.channel()).c_str()));
  if (!start_case(bench, channel, CaseSettings{})) return;
  bench.run(kOffCycles);

  const auto counters = [&](const char* when) {
    uint32_t timeouts = 0;
    uint32_t singular = 0;
    uint32_t guard = 0;
    uint32_t state = 0;
    if (!read_register(bench, MKB_CNT_TIMEOUTS, timeouts) || !read_register(bench, MKB_CNT_SINGULAR, singular) ||
        !read_register(bench, MKB_CNT_GUARD_LIMIT, guard) || !read_register(bench, MKB_STATE, state))
      return false;
    checks().info(format("%s: CNT_TIMEOUTS %u, CNT_SINGULAR %u, CNT_GUARD_LIMIT %u, STATE 0x%04x", when, timeouts,
                         singular, guard, state));
    return true;
  };
  if (!counters("Y off")) return;

  // Y back a superframe ahead, then the end of the attempt in progress and the lock
  Channel& line = bench.adc.channel();
  const double on = line.symbol_time() + kSuperframe;
  line.end_polarization_off(kOffPol, on);
  const uint64_t restored = bench.dut.cycle() + static_cast<uint64_t>(kSuperframe / kLanes);
  const uint64_t silent_beats = bench.sink.beats();
  uint64_t attempt_end = 0;
  uint64_t locked = 0;
  unsigned state = kTimingState;
  on_acq_cycle([&](const AcqCycle& now) {
    const uint64_t clock = bench.dut.cycle();
    const bool entry = !now.reset && (now.state != state || now.timeout);
    if (clock >= restored && entry && attempt_end == 0 && (now.state == kTimingState || now.state == kLockedState))
      attempt_end = clock;
    if (clock >= restored && locked == 0 && now.state == kLockedState) locked = clock;
    state = now.state;
  });
  bench.run_until(
      [&] {
        const uint64_t clock = bench.dut.cycle();
        return locked != 0 || (attempt_end != 0 && clock > attempt_end + lock_limit) || clock > restored + attempt;
      },
      kFrameCycles + attempt + lock_limit, "the lock wait ran out");
  on_acq_cycle(nullptr);
  if (!bench.running()) return;
  checks().info(format("Y on again from transmitted symbol %.0f, the attempt in progress ended %llu symbols later",
                       on, static_cast<unsigned long long>(attempt_end > restored ? (attempt_end - restored) * kLanes : 0)));
  if (attempt_end == 0) {
    checks().fail(bench.dut.cycle(), "acq",
                  format("the attempt in progress at the return lasted over its bound of %llu clocks",
                         static_cast<unsigned long long>(attempt)));
    return;
  }
  if (locked == 0 || locked > attempt_end + lock_limit) {
    counters("no lock");
    checks().fail(bench.dut.cycle(), "acq",
                  format("no lock within %llu symbols of the end of the attempt in progress at the return",
                         static_cast<unsigned long long>(lock_limit * kLanes)));
    return;
  }
  checks().info(format("locked %llu symbols after Y returned, %llu after the attempt in progress ended",
                       static_cast<unsigned long long>((locked - restored) * kLanes),
                       static_cast<unsigned long long>((locked - attempt_end) * kLanes)));
  if (bench.sink.beats() != silent_beats)
    checks().fail(locked, "axi",
                  format("%llu output beats before the lock",
                         static_cast<unsigned long long>(bench.sink.beats() - silent_beats)));
  if (!await_frame_after(bench, bench.adc.next_tag(), "no superframe after the lock") || !await_frames(bench, 2))
    return;
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation) - kLlrsPerBeat);
  counters("after the lock");
}

}  // namespace mkb
