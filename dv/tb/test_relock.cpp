#include <algorithm>
#include <cmath>
#include <set>

#include "../../sw/mkb_regs.h"
#include "../model/eq_params.h"
#include "acq_watch.h"
#include "acquisition.h"
#include "check.h"
#include "frame_watch.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// The lock-lost flag and the start of output are decided at the gearbox, and
// only the skid buffer and output register follow it, so a beat that left the
// gearbox before an event can reach the port this many cycles later with
// tready high.
constexpr uint64_t kOutputSlack = 16;

// At the reset settings a pilot window is 2^8 pilot beats of 32 symbols. A
// disturbance fills a whole window within two windows of its start, and two
// missed preambles take at most three superframes. One superframe more covers
// the pipeline from the ADC to acquisition control.
constexpr uint64_t kWindowCycles = (1u << 8) * kPilotPeriod / kLanes;
constexpr uint64_t kDetectCycles = std::max<uint64_t>(2 * kWindowCycles, 3 * kFrameCycles) + kFrameCycles;

// DD error power against the noise variance at the channel's SNR, with the
// end-to-end allowance of the BER limit; 4,096 is 1.0
uint32_t error_power_limit(double snr_db) { return static_cast<uint32_t>(4096.0 * std::pow(10.0, -(snr_db - kMarginDb) / 10.0)); }

enum class Disturbance { polarization_jump, snr_drop, preamble_misses, all_zero };

struct RelockCase {
  const char* name;
  Disturbance kind;
  double length;  // symbols
};

const RelockCase kRelockCases[] = {
    {"polarization jump exchanging X and Y", Disturbance::polarization_jump, 0.0},
    {"SNR drop to -3 dB for three superframes", Disturbance::snr_drop, 3.0 * kSuperframe},
    {"four preambles with random signs", Disturbance::preamble_misses, 4.0 * kSuperframe},
    {"all-zero input for one and a half superframes", Disturbance::all_zero, 1.5 * kSuperframe},
};

void check_recovery_read(const StatusWatch& watch, const char* event) {
  const ApbTransfer& read = watch.read();
  checks().info(format("%s seen at cycle %llu, STATUS 0x%04x read from cycle %llu", event,
                       static_cast<unsigned long long>(watch.cycle()), watch.status(),
                       static_cast<unsigned long long>(read.setup_cycle)));
  if (read.setup_cycle > watch.cycle() + 1 || read.end_cycle != read.setup_cycle + 1)
    checks().fail(read.end_cycle, "apb",
                  format("the STATUS read after %s took cycles %llu to %llu, irq_o rose at %llu", event,
                         static_cast<unsigned long long>(read.setup_cycle),
                         static_cast<unsigned long long>(read.end_cycle),
                         static_cast<unsigned long long>(watch.cycle())));
}

// Superframes around a loss of lock at cycle lost and a relock at relocked.
// The superframe open at the loss must carry the lock-lost flag to its end,
// the closing beat included, unless tlast came so soon that its beats had
// already left the gearbox.
void check_lock_lost_flags(const FrameLog& log, uint64_t lost, uint64_t relocked, const char* name) {
  int flagged = 0;
  for (const OutputFrame& frame : log.frames()) {
    const bool open_at_loss = frame.first_cycle <= lost && frame.last_cycle > lost;
    const bool started_unlocked = frame.first_cycle > lost + kOutputSlack && frame.first_cycle <= relocked;
    if (open_at_loss)
      checks().info(format("superframe at tag %lld open at the loss ends %llu cycles after it with %s%s",
                           static_cast<long long>(frame.tag), static_cast<unsigned long long>(frame.last_cycle - lost),
                           frame.complete ? "tlast" : "a closing beat", frame.lock_lost ? " and the flag" : ""));
    if (open_at_loss && !frame.lock_lost && (!frame.complete || frame.last_cycle > lost + kOutputSlack))
      checks().fail(frame.last_cycle, "axi",
                    format("%s: the superframe at tag %lld was open when lock was lost and ends without the "
                           "lock-lost flag",
                           name, static_cast<long long>(frame.tag)));
    if (started_unlocked)
      checks().fail(frame.first_cycle, "axi",
                    format("%s: a superframe at tag %lld started at cycle %llu, between the loss of lock and "
                           "the relock",
                           name, static_cast<long long>(frame.tag), static_cast<unsigned long long>(frame.first_cycle)));
    if (frame.first_cycle > relocked && frame.lock_lost)
      checks().fail(frame.last_cycle, "axi",
                    format("%s: the superframe at tag %lld after the relock has the lock-lost flag", name,
                           static_cast<long long>(frame.tag)));
    flagged += frame.lock_lost;
  }
  checks().info(format("%d superframes with the lock-lost flag", flagged));
}

void relock_case(const RunOptions& options, const RelockCase& entry) {
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.rotation = Rotation::fixed;
  channel.rotation_angle = 0.3;
  channel.rotation_phase = 0.5;
  checks().info(format("case %s", entry.name));
  const uint64_t limit = 2 * kFirstBeatCycles + 2 * kDetectCycles + 8 * kFrameCycles;
  Bench bench(options, channel, limit);
  FrameLog log(bench);
  StatusWatch watch(bench);
  CaseSettings settings;
  settings.modulation = modulation;
  if (!start_case(bench, channel, settings)) return;
  if (await_lock(bench, watch, kLockCycles) < 0 || !await_first_beat(bench) || !await_frames(bench, 1)) return;

  // the disturbance starts a superframe ahead of the channel's present symbol
  Channel& line = bench.adc.channel();
  const double from = line.symbol_time() + kSuperframe;
  switch (entry.kind) {
    case Disturbance::polarization_jump:
      line.add_jump({from, channel.rotation_angle + M_PI / 2.0, channel.rotation_phase});
      break;
    case Disturbance::snr_drop:
      line.add_snr_step({from, -3.0});
      line.add_snr_step({from + entry.length, channel.snr_db});
      break;
    case Disturbance::preamble_misses:
      line.add_false_preambles({from, from + entry.length});
      break;
    case Disturbance::all_zero:
      line.add_zero_span({from, from + entry.length});
      break;
  }
  const auto cycles_to = [&](double symbol) {
    return static_cast<uint64_t>(std::max(0.0, symbol - line.symbol_time()) / kLanes);
  };

  if (!watch.await(MKB_ST_LOCK_LOST, cycles_to(from) + kDetectCycles, format("%s: lock never lost", entry.name)))
    return;
  const uint64_t lost = watch.cycle();

  // timing is acquired afresh after loss of signal, so superframes may move
  if (entry.kind == Disturbance::all_zero) bench.sink.expect_discontinuity();
  const uint64_t relock_budget = cycles_to(from + entry.length) + kLockCycles;
  if (!watch.await(MKB_ST_RELOCK, relock_budget, format("%s: no relock without reset", entry.name))) return;
  const uint64_t relocked = watch.cycle();
  check_recovery_read(watch, "the relock");
  if (!(watch.status() & MKB_ST_LOCKED))
    checks().fail(relocked, "status", format("%s: RELOCK without LOCKED in STATUS 0x%04x", entry.name, watch.status()));
  checks().info(format("lock lost at cycle %llu, relocked %llu symbols later", static_cast<unsigned long long>(lost),
                       static_cast<unsigned long long>((relocked - lost) * kLanes)));

  uint32_t state = 0;
  if (!read_register(bench, MKB_STATE, state)) return;
  if (MKB_STATE_ACQ(state) != MKB_ACQ_LOCKED)
    checks().fail(bench.dut.cycle(), "state", format("%s: acquisition state %u after the relock", entry.name,
                                                     MKB_STATE_ACQ(state)));

  // output after the relock
  if (!await_frame_after(bench, bench.adc.next_tag(), format("%s: no superframe after the relock", entry.name)))
    return;
  if (!await_frames(bench, 3)) return;
  check_lock_lost_flags(log, lost, relocked, entry.name);
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation));

  uint32_t losses = 0;
  uint32_t relocks = 0;
  if (!read_register(bench, MKB_CNT_LOCK_LOSSES, losses) || !read_register(bench, MKB_CNT_RELOCKS, relocks)) return;
  checks().info(format("CNT_LOCK_LOSSES %u, CNT_RELOCKS %u", losses, relocks));
  if (losses < 1 || relocks < 1)
    checks().fail(bench.dut.cycle(), "counters", format("%s: %u lock losses and %u relocks counted", entry.name,
                                                        losses, relocks));

  // two misses drop the frame lock at the reset value of FRAME_THRESHOLD
  if (entry.kind != Disturbance::preamble_misses) return;
  constexpr uint32_t kMissLimit = 2;
  uint32_t misses = 0;
  if (!read_register(bench, MKB_CNT_PREAMBLE_MISSES, misses)) return;
  checks().info(format("CNT_PREAMBLE_MISSES %u", misses));
  if (misses < kMissLimit)
    checks().fail(bench.dut.cycle(), "counters", format("%s: %u preamble misses counted", entry.name, misses));
}

// mean of a few ADAPT_ERROR reads one block apart
bool error_power(Bench& bench, double& mean) {
  constexpr int kReads = 8;
  double sum = 0.0;
  for (int i = 0; i < kReads; ++i) {
    uint32_t value = 0;
    if (!read_register(bench, MKB_ADAPT_ERROR, value)) return false;
    sum += value & 0xffff;
    bench.run(64 / kLanes);
  }
  mean = sum / kReads;
  return true;
}

// Also keeps the clocks that accepted guard restarts repeated in the
// attempt under way: from its entry to CMA out of TIMING to the entry to CMA
// of its last accepted restart.
class CollapseChannel {
 public:
  explicit CollapseChannel(Bench& bench) : bench_(bench) {
    on_acq_cycle([this](const AcqCycle& now) { cycle(now); });
  }
  ~CollapseChannel() { on_acq_cycle(nullptr); }

  uint64_t repeated_cycles() const { return repeated_; }
  unsigned restarts() const { return restarts_; }

 private:
  void cycle(const AcqCycle& now) {
    track_restarts(now);
    const std::vector<int> seeds = eq_seed_orientations();
    if (now.reset || seeds.size() <= seen_) {
      seen_ = std::min(seen_, seeds.size());
      return;
    }
    seen_ = seeds.size();

    const int orientation = seeds.back();
    const double phase = orientation == eq::kSeedReal ? M_PI / 2.0 : 0.0;
    Channel& line = bench_.adc.channel();
    line.add_jump({line.symbol_time(), M_PI / 4.0, phase});
    checks().info(format("shifted seed in orientation %d at cycle %llu, channel turned to 45 degrees with phase %.2f rad",
                         orientation, static_cast<unsigned long long>(bench_.dut.cycle()), phase));
  }

  // An accepted event shows as CMA in the next clock. A refused one in CMA
  // would too, so events past the attempt's restarts are not taken.
  void track_restarts(const AcqCycle& now) {
    const uint64_t clock = bench_.dut.cycle();
    if (now.reset || now.state == MKB_ACQ_LOS || now.state == MKB_ACQ_TIMING) {
      pass_start_ = 0;
      repeated_ = 0;
      restarts_ = 0;
    } else if (now.state == MKB_ACQ_CMA && previous_state_ == MKB_ACQ_TIMING) {
      pass_start_ = clock;
    } else if (event_ && now.state == MKB_ACQ_CMA && pass_start_ != 0) {
      repeated_ = clock - pass_start_;
      ++restarts_;
    }
    event_ = !now.reset && now.singular_event && now.state != MKB_ACQ_LOS && now.state != MKB_ACQ_TIMING &&
             restarts_ < now.guard_restarts;
    previous_state_ = now.state;
  }

  Bench& bench_;
  size_t seen_ = 0;
  unsigned previous_state_ = MKB_ACQ_LOS;
  bool event_ = false;
  uint64_t pass_start_ = 0;
  uint64_t repeated_ = 0;
  unsigned restarts_ = 0;
};

}  // namespace

void test_relock(const RunOptions& options) {
  for (const RelockCase& entry : kRelockCases) relock_case(options, entry);
}

// DD acquisition after each preamble quadrant, then a slip while the
// adaptation runs DD in LOCKED. The carrier phase is k quarter turns plus
// 0.2 rad, so with no offset and no phase noise the constellation mostly
// reaches the frame unit turned by j^k and the preamble sets Q = k. Blind
// adaptation leaves the equalizer's output phase free, so a run can land on
// another quadrant. After the four quarter turns, further runs with new noise
// aim at the first quadrant not yet set, up to kMaxRuns in all, and the runs
// must give four different quadrants on X. The taps cannot be read through
// the registers, so their health is judged by ADAPT_ERROR and the BER.
void test_dd_quadrants(const RunOptions& options) {
  constexpr uint32_t kDdBlocks = 64;
  constexpr int kQuarterTurns = 4;
  constexpr int kMaxRuns = 12;
  const Modulation modulation = Modulation::qpsk;
  std::set<int> quadrants;

  for (int run = 0; run < kMaxRuns && static_cast<int>(quadrants.size()) < kQuarterTurns; ++run) {
    int k = run;
    if (run >= kQuarterTurns) {
      k = 0;
      while (quadrants.count(k)) ++k;
    }
    ChannelConfig channel = traffic_channel(modulation, options.seed + static_cast<uint32_t>(run / kQuarterTurns));
    channel.snr_db = 16.0;
    channel.rotation = Rotation::identity;
    channel.freq_offset = 0.0;
    channel.phase_noise_var = 0.0;
    channel.initial_phase = k * M_PI / 2.0 + 0.2;
    checks().info(format("case carrier phase %d quarter turns and 0.2 rad", k));
    CaseSettings settings;
    settings.modulation = modulation;
    settings.dd_blocks = kDdBlocks;

    Bench bench(options, channel, kFirstBeatCycles + 10 * kFrameCycles);
    StatusWatch watch(bench);
    if (!start_case(bench, channel, settings)) continue;
    if (await_lock(bench, watch, kLockCycles) < 0) continue;
    const auto quadrant = frame_watch().quadrant;
    quadrants.insert(quadrant[0]);
    checks().info(format("preamble quadrant X %d, Y %d", quadrant[0], quadrant[1]));
    if (quadrant[0] != k || quadrant[1] != k)
      checks().info(format("the quadrants differ from the %d of the channel phase", k));
    if (!await_first_beat(bench) || !await_frames(bench, 1)) continue;

    const uint32_t limit = error_power_limit(channel.snr_db);
    double before = 0.0;
    if (!error_power(bench, before)) continue;
    bench.score.restart_counts();
    if (!await_frames(bench, 2)) continue;
    check_ber(bench, modulation, channel.snr_db, frame_bits(modulation));

    // one slip a superframe ahead, then the error power two superframes on
    const int64_t slip = static_cast<int64_t>(bench.adc.channel().symbol_time()) + kSuperframe;
    bench.adc.channel().add_slip({slip, k % 2 ? -1 : 1});
    if (!await_frames(bench, 3)) continue;
    double after = 0.0;
    if (!error_power(bench, after)) continue;
    bench.score.restart_counts();
    if (!await_frames(bench, 2)) continue;
    check_ber(bench, modulation, channel.snr_db, frame_bits(modulation));
    check_clean_stream(bench);

    checks().info(format("DD error power %.0f before the slip, %.0f after it, limit %u", before, after, limit));
    if (before > limit || after > limit)
      checks().fail(bench.dut.cycle(), "adapt",
                    format("DD error power %.0f and %.0f against a limit of %u with Q = %d", before, after, limit,
                           quadrant[0]));
  }
  if (quadrants.size() != 4)
    checks().fail(0, "frame", format("the preamble set %zu distinct quadrants on X, 4 needed", quadrants.size()));
}

// The seed orientation is chosen on a channel whose transmitted Y loses 6 dB
// ahead of a 34 degree rotation, and at every shifted seed the channel turns
// to 45 degrees, with a phase of a quarter turn after the real orientation and
// none after the others, so that the seed's first row splits transmitted X
// equally. Both rows of the seed then see transmitted X at four times the
// power of Y, and CMA takes both outputs there. Without the guard the
// equalizer output is captured once acquisition reaches FRAME, with it once
// the block has locked. Independent sources correlate at about 1/64 over
// 4,096 symbols and one source with itself at nearly 1, so 0.5 tells the two
// apart. Without the guard the outputs must show the collapse, and with it Y
// is re-seeded orthogonal to X and the block locks within the target. The
// target's 2^17 symbols from the first ADC beat hold one pass through the
// states from CMA on, and an accepted guard restart sends acquisition back to
// CMA, so the clocks of the passes it cut short are added to the budget.
void test_singular(const RunOptions& options) {
  // capture fill and one APB read per symbol, two clocks each with margin
  constexpr uint64_t kCaptureCycles = 2 * MKB_CAPTURE_SYMBOLS / kLanes + 4 * MKB_CAPTURE_SYMBOLS;
  // the threshold is Q0.16 of the normalized DC determinant: 1/8
  constexpr uint32_t kThreshold = 0x2000;
  constexpr double kPdlDb = 6.0;
  constexpr double kCollapsed = 0.5;
  const Modulation modulation = Modulation::qpsk;

  for (const bool guard : {false, true}) {
    ChannelConfig channel = traffic_channel(modulation, options.seed);
    channel.snr_db = 16.0;
    channel.rotation = Rotation::fixed;
    channel.rotation_angle = 0.6;
    channel.rotation_phase = 0.0;
    channel.pdl_db = kPdlDb;
    checks().info(format("case singularity guard %s", guard ? "enabled" : "disabled"));
    CaseSettings settings;
    settings.modulation = modulation;
    settings.adapt_singular = guard ? (MKB_ADAPT_SINGULAR_ENABLE | MKB_ADAPT_SINGULAR_THRESHOLD(kThreshold)) : 0;

    // one more lock budget for the passes cut short by the guard
    Bench bench(options, channel, kStartCycles + kLockCycles + kFirstBeatCycles + 8 * kFrameCycles + kCaptureCycles);
    StatusWatch watch(bench);
    CollapseChannel collapse(bench);
    if (!start_case(bench, channel, settings)) continue;
    const uint64_t start = bench.dut.cycle();

    // the capture's APB reads take about as many clocks at every build, so at
    // 16 and 64 lanes they would eat the lock budget: with the guard the lock
    // is awaited first and the outputs are captured after it
    double correlation = -1.0;
    std::vector<std::array<cplx, kPols>> symbols;
    bool locked = false;
    const auto lock_end = [&] { return start + kLockCycles + collapse.repeated_cycles(); };
    if (guard) {
      while (!locked && bench.running() && bench.dut.cycle() < lock_end())
        locked = watch.poll(MKB_ST_LOCKED, std::min<uint64_t>(kFrameCycles, lock_end() - bench.dut.cycle()));
      if (locked && capture_equalizer(bench, symbols)) {
        correlation = output_correlation(symbols);
        checks().info(format("equalizer outputs correlate at %.3f after lock", correlation));
      }
    } else if (await_state(bench, MKB_ACQ_FRAME, kLockCycles) && capture_equalizer(bench, symbols)) {
      correlation = output_correlation(symbols);
      checks().info(format("equalizer outputs correlate at %.3f in FRAME", correlation));
    } else {
      checks().info("acquisition never reached FRAME");
    }
    const uint32_t status = watch.status();

    // Y after equalization carries the loss as extra noise
    const double limit = 0.5 * (ber_theory(modulation, channel.snr_db - kMarginDb) +
                                ber_theory(modulation, channel.snr_db - kPdlDb - kMarginDb));
    bool clean = false;
    if (guard)
      checks().info(format("%u guard restart%s accepted, repeating %llu symbols of the attempt", collapse.restarts(),
                           collapse.restarts() == 1 ? "" : "s",
                           static_cast<unsigned long long>(collapse.repeated_cycles() * kLanes)));
    if (locked) {
      checks().info(format("locked after %llu symbols", static_cast<unsigned long long>((watch.cycle() - start) * kLanes)));
      if (await_first_beat(bench) && await_frames(bench, 1)) {
        bench.score.restart_counts();
        if (await_frames(bench, 2)) {
          checks().info(format("BER %.3g over %llu bits, limit %.3g", bench.score.ber(),
                               static_cast<unsigned long long>(bench.score.bits()), limit));
          clean = bench.score.bits() >= frame_bits(modulation) && bench.score.ber() <= limit;
        }
      }
    }
    uint32_t singular = 0;
    uint32_t timeouts = 0;
    if (!read_register(bench, MKB_CNT_SINGULAR, singular) || !read_register(bench, MKB_CNT_TIMEOUTS, timeouts)) continue;
    checks().info(format("CNT_SINGULAR %u, CNT_TIMEOUTS %u", singular, timeouts));

    if (!guard && correlation < kCollapsed)
      checks().fail(bench.dut.cycle(), "singular",
                    format("without the guard the outputs correlate at %.3f, so the channel did not collapse the "
                           "equalizer",
                           correlation));
    if (!guard) continue;
    if (correlation < 0.0 || correlation >= kCollapsed)
      checks().fail(bench.dut.cycle(), "singular", format("with the guard the outputs correlate at %.3f after lock", correlation));
    if (!locked)
      checks().fail(bench.dut.cycle(), "singular",
                    format("with the guard no lock within %llu symbols and the %llu that guard restarts repeated",
                           static_cast<unsigned long long>(kLockCycles * kLanes),
                           static_cast<unsigned long long>(collapse.repeated_cycles() * kLanes)));
    else if (!clean)
      checks().fail(bench.dut.cycle(), "singular", format("with the guard the output BER is %.3g", bench.score.ber()));
    if (singular == 0 || !(status & MKB_ST_SINGULAR))
      checks().fail(bench.dut.cycle(), "singular",
                    format("with the guard CNT_SINGULAR is %u and STATUS 0x%04x", singular, status));
  }
}

}  // namespace mkb
