#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "frame_watch.h"
#include "slip_windows.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

constexpr uint64_t kCaseFrames = 4;

// a whole-number plusarg such as +case_frames=12, or fallback when it is absent
uint64_t plusarg_count(const RunOptions& options, const char* name, uint64_t fallback) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < options.argc; ++i) {
    const char* arg = options.argv[i];
    if (arg[0] == '+' && std::strncmp(arg + 1, name, length) == 0 && arg[1 + length] == '=')
      return std::strtoull(arg + 2 + length, nullptr, 10);
  }
  return fallback;
}

struct FrontEndCase {
  const char* name;
  std::array<double, kRails> skew;
  bool strong_imbalance;
  double offset;  // fraction of the symbol rate
};

// the estimator's range is 1/8 of the symbol rate, so the edge cases sit 2 %
// inside it
constexpr double kEdgeOffset = 0.98 / 8.0;

const FrontEndCase kFrontEndCases[] = {
    {"no skew, no offset", {0.0, 0.0, 0.0, 0.0}, false, 0.0},
    {"skew up to 16.25 samples", {0.0, 16.25, 3.5, 9.75}, false, 5e-3},
    {"strong I/Q imbalance", {0.0, 0.0, 0.0, 0.0}, true, 5e-3},
    {"offset +1/10", {0.0, 0.0, 0.0, 0.0}, false, 0.1},
    {"offset -1/10", {0.0, 0.0, 0.0, 0.0}, false, -0.1},
    {"offset just inside +1/8", {0.0, 0.0, 0.0, 0.0}, false, kEdgeOffset},
    {"offset just inside -1/8", {0.0, 0.0, 0.0, 0.0}, false, -kEdgeOffset},
};

// errors, limit and slips of one case, for the table at the end of its test
struct CaseReport {
  const char* name = "";
  bool measured = false;
  bool passed = false;  // no check of the case failed
  uint64_t bits = 0;                // outside the slip windows
  uint64_t errors = 0;
  uint64_t left_bits = 0;           // inside them
  uint64_t left_errors = 0;
  size_t windows = 0;
  bool windowed = false;            // the slip windows were applied
  double limit = 0.0;              // errors allowed in the bits outside the windows
  std::string frame_errors;        // per counted superframe
  std::vector<std::string> slips;  // in the counted superframes
  size_t other_slips = 0;          // before or after them
};

// A slip confirmed by pilots costs bits in its own superframe, and one that a
// preamble corrects costs them in the superframe before.
bool in_counted(const SlipLog::Entry& entry, int64_t first, int64_t last) {
  const int64_t superframe = entry.superframe - (entry.event.preamble ? 1 : 0);
  return entry.superframe >= 0 && superframe >= first && superframe <= last;
}

// lock, the first superframe, then the BER over the next ones
void locked_traffic(const RunOptions& options, const ChannelConfig& channel, const CaseSettings& settings,
                    CaseReport* report = nullptr) {
  // +case_frames lengthens the run to follow the errors per superframe after lock
  const uint64_t frames = std::max<uint64_t>(plusarg_count(options, "case_frames", kCaseFrames), 3);
  Bench bench(options, channel, kStartCycles + kFirstBeatCycles + (frames + 3) * kFrameCycles);
  const auto windows = correction_windows(bench, settings.modulation);
  StatusWatch watch(bench);
  std::map<int64_t, int> frame_errors;
  bool counting = false;
  bench.score.on_symbol([&](int64_t symbol, int errors) {
    if (counting) frame_errors[symbol / kSuperframe] += errors;
  });
  if (!start_case(bench, channel, settings)) return;
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return;
  checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));
  if (!await_first_beat(bench) || !await_frames(bench, 1)) return;
  bench.score.restart_counts();
  const int64_t first = bench.score.last_superframe() + 1;
  counting = true;
  if (!await_frames(bench, frames - 1)) return;
  check_clean_stream(bench);
  check_ber(bench, settings.modulation, channel.snr_db, (frames - 2) * frame_bits(settings.modulation),
            windows.get());
  if (!report) return;

  report->measured = true;
  report->windowed = windows != nullptr;
  if (windows) {
    report->left_bits = windows->last().bits;
    report->left_errors = windows->last().errors;
    report->windows = windows->last().windows.size();
  }
  report->bits = bench.score.bits() - report->left_bits;
  report->errors = bench.score.bit_errors() - report->left_errors;
  report->limit = ber_theory(settings.modulation, channel.snr_db - kMarginDb) * static_cast<double>(report->bits);
  for (const auto& [frame, errors] : frame_errors)
    report->frame_errors += format(" %lld:%d", static_cast<long long>(frame), errors);
  const int64_t last = bench.score.last_superframe();
  for (const SlipLog::Entry& entry : bench.slips.entries()) {
    if (in_counted(entry, first, last))
      report->slips.push_back(SlipLog::brief(entry));
    else
      ++report->other_slips;
  }
  checks().info(format("case %s: %llu errors in %llu bits%s, limit %.1f, errors per superframe%s, %zu slip%s in the "
                       "counted superframes %lld to %lld and %zu outside them%s",
                       report->name, static_cast<unsigned long long>(report->errors),
                       static_cast<unsigned long long>(report->bits),
                       report->windowed ? " outside the slip windows" : "", report->limit, report->frame_errors.c_str(),
                       report->slips.size(), report->slips.size() == 1 ? "" : "s", static_cast<long long>(first),
                       static_cast<long long>(last), report->other_slips, report->slips.empty() ? "" : ":"));
  for (const std::string& slip : report->slips) checks().info("  " + slip);
}

void front_end(const RunOptions& options, Modulation modulation) {
  std::vector<CaseReport> reports;
  // +front_end_case=N runs case N alone, counted from 1
  const uint64_t only = plusarg_count(options, "front_end_case", 0);
  if (only > std::size(kFrontEndCases)) {
    checks().fail(0, "front end", format("no case %llu of %zu", static_cast<unsigned long long>(only),
                                         std::size(kFrontEndCases)));
    return;
  }
  for (const FrontEndCase& entry : kFrontEndCases) {
    if (only != 0 && &entry != &kFrontEndCases[only - 1]) continue;
    ChannelConfig channel = traffic_channel(modulation, options.seed);
    channel.skew = entry.skew;
    channel.freq_offset = entry.offset;
    if (entry.strong_imbalance) {
      channel.iq_gain = {1.12, 0.90};
      channel.iq_phase = {0.12, -0.10};
    }
    checks().info(format("case %s, %s", name_of(modulation), entry.name));
    CaseSettings settings;
    settings.modulation = modulation;
    CaseReport report;
    report.name = entry.name;
    const int failures = checks().errors();
    locked_traffic(options, channel, settings, &report);
    report.passed = checks().errors() == failures;
    reports.push_back(report);
  }

  // The table only reports. Each case was checked against its own limit above.
  checks().info(format("%s front-end cases, seed %llu: errors against the limit over the counted superframes%s, and "
                       "the slips that the slip unit made in them",
                       name_of(modulation), static_cast<unsigned long long>(options.seed),
                       modulation == Modulation::qam16 ? " outside the slip windows" : ""));
  for (const CaseReport& report : reports) {
    if (!report.measured) {
      checks().info(format("  %-26s %4s not measured", report.name, report.passed ? "pass" : "FAIL"));
      continue;
    }
    std::string slips;
    for (const std::string& slip : report.slips) slips += (slips.empty() ? "" : ", ") + slip;
    const std::string left =
        report.windowed ? format(", %zu window%s with %llu bits and %llu errors left out", report.windows,
                                 report.windows == 1 ? "" : "s", static_cast<unsigned long long>(report.left_bits),
                                 static_cast<unsigned long long>(report.left_errors))
                        : "";
    checks().info(format("  %-26s %4s %4llu errors, limit %6.1f%s, %zu slip%s%s%s", report.name,
                         report.passed ? "pass" : "FAIL", static_cast<unsigned long long>(report.errors), report.limit,
                         left.c_str(), report.slips.size(), report.slips.size() == 1 ? "" : "s",
                         slips.empty() ? "" : ": ", slips.c_str()));
  }
}

// payload errors from two pilot periods after each slip, over eight periods
class SlipWindows {
 public:
  static constexpr int64_t kSettle = 2 * kPilotPeriod;
  static constexpr int64_t kCheck = 8 * kPilotPeriod;

  void attach(Bench& bench, Modulation modulation) {
    bench.score.on_symbol([this, modulation](int64_t symbol, int errors) {
      for (size_t i = 0; i < at_.size(); ++i)
        if (symbol >= at_[i] + kSettle && symbol < at_[i] + kSettle + kCheck) {
          windows_[i].first += errors;
          windows_[i].second += kPols * bits_per_symbol(modulation);
        }
    });
  }

  void add(int64_t symbol) {
    at_.push_back(symbol);
    windows_.emplace_back(0, 0);
  }

  int64_t last() const { return at_.empty() ? 0 : at_.back(); }

  // a slip counts as corrected when at most 5 % of the bits of its window are
  // wrong, far above the payload error rate at 11 dB and far below the half
  // of a slip left in place
  void check(Bench& bench, const std::string& what) const {
    constexpr double kCorrectedErrorRate = 0.05;
    int corrected = 0;
    int seen = 0;
    for (const auto& [errors, bits] : windows_) {
      if (bits == 0) continue;
      ++seen;
      if (static_cast<double>(errors) / bits <= kCorrectedErrorRate) ++corrected;
    }
    const int count = static_cast<int>(windows_.size());
    checks().info(format("%s: %d of %d slips corrected within two pilot periods (%d in the output)", what.c_str(),
                         corrected, count, seen));
    if (corrected < count)
      checks().fail(bench.dut.cycle(), "slips", format("%s: %d of %d slips corrected", what.c_str(), corrected, count));
  }

 private:
  std::vector<int64_t> at_;
  std::vector<std::pair<int, int>> windows_;
};

// The pilot after a slip sees it and the next pilot confirms it, so a slip is
// counted when both pilots lie in its superframe. Otherwise the next preamble
// sets the quadrant, which the slip counters do not count. A slip inside a
// preamble is taken by that preamble or by the pilots after it, as the frame
// unit's check threshold decides, so it may count once or not at all.
struct SlipCount {
  uint32_t low = 0;
  uint32_t high = 0;

  void add(int64_t symbol) {
    const int64_t position = symbol % kSuperframe;
    if (position < kPreamble) {
      ++high;
      return;
    }
    const int64_t seen = kPreamble + (position - kPreamble + kPilotPeriod - 1) / kPilotPeriod * kPilotPeriod;
    if (seen + kPilotPeriod < kSuperframe) {
      ++low;
      ++high;
    }
  }

  bool holds(uint32_t count) const { return count >= low && count <= high; }
};

struct BackEndCase {
  const char* name;
  int pol;             // slipped transmitted polarization, -1 for both
  bool joint;
  bool before_pilot;   // every slip one symbol before a pilot
};

const BackEndCase kBackEndCases[] = {
    {"X slips one symbol before a pilot", 0, false, true},
    {"Y slips one symbol before a pilot", 1, false, true},
    {"common slips in joint mode", -1, true, false},
    {"common slips, half one symbol before a pilot", -1, false, false},
};

// Runs with the ADC start moved so that the superframe (and with it every
// pilot, 32 being a multiple of the lanes) starts in the first and in the
// last lane. A start one symbol later moves the superframe one lane down, so
// each run aims at its lane from the lane the run before it gave: lane 0,
// the last lane, then whichever of the two is still missing or else the
// first lane not yet seen.
void back_end_slips(const RunOptions& options, std::set<int>& lanes) {
  constexpr int kSlips = 4;
  constexpr int64_t kSpacing = 20 * kPilotPeriod;
  // 256 pilots at the reset value of ACQ_PILOT_WINDOW, two superframes on every build
  constexpr int64_t kFirstPilotWindow = 2 * kSuperframe;
  const Modulation modulation = Modulation::qpsk;

  constexpr int kFirstStart = 1000;
  int delay = 0;
  int base = -1;  // lane of a superframe for a start at kFirstStart
  for (int run = 0; run < 4; ++run) {
    const BackEndCase& entry = kBackEndCases[run];
    ChannelConfig channel = traffic_channel(modulation, options.seed);
    if (run > 0) {
      int aim = run == 1 ? 0 : kLanes - 1;
      if (run == 3) {
        aim = !lanes.count(0) ? 0 : kLanes - 1;
        if (lanes.count(aim)) {
          aim = 0;
          while (aim < kLanes - 1 && lanes.count(aim)) ++aim;
        }
      }
      delay = base < 0 ? run : (base - aim + kLanes) % kLanes;
    }
    channel.start_symbol = kFirstStart + delay;
    checks().info(format("case %s, ADC start at symbol %.0f", entry.name, channel.start_symbol));
    CaseSettings settings;
    settings.modulation = modulation;
    settings.joint = entry.joint;

    Bench bench(options, channel, kStartCycles + kFirstBeatCycles + 10 * kFrameCycles);
    FrameLog log(bench);
    SlipWindows slips;
    slips.attach(bench, modulation);
    std::array<SlipCount, kPols> expected;
    StatusWatch watch(bench);
    if (!start_case(bench, channel, settings)) continue;
    if (await_lock(bench, watch, kLockCycles) < 0 || !await_first_beat(bench)) continue;

    // Slips start a superframe after the first pilot window of the LOCKED visit, which has begun by now, so that the
    // pilot errors of the injected slips stay out of the window that judges the lock as an early loss.
    Rng rng(options.seed * 0x94d049bb133111ebULL + 11 + run);
    int64_t symbol = static_cast<int64_t>(bench.adc.channel().symbol_time()) + kFirstPilotWindow + kSuperframe;
    for (int i = 0; i < kSlips; ++i) {
      symbol += kSpacing + rng.range(0, kSpacing / 2);
      const int64_t position = symbol % kSuperframe;
      if ((entry.before_pilot || i % 2 == 0) && position > kPreamble)
        symbol += kPilotPeriod - 1 - (position - kPreamble) % kPilotPeriod;
      const int turns = rng.bit() ? 1 : -1;
      bench.adc.channel().add_slip({symbol, turns, entry.pol});
      slips.add(symbol);
      for (int pol = 0; pol < kPols; ++pol)
        if (entry.pol < 0 || entry.pol == pol) expected[pol].add(symbol);
      checks().info(format("slip of %+d quarter turns at transmitted symbol %lld", turns, static_cast<long long>(symbol)));
    }

    const int64_t end = slips.last() + SlipWindows::kSettle + SlipWindows::kCheck + kSuperframe;
    if (!bench.run_until([&] { return bench.score.last_superframe() * kSuperframe > end; }, 4 * kFrameCycles + 4096,
                         "output did not reach the last slip"))
      continue;
    slips.check(bench, entry.name);
    check_clean_stream(bench);

    // slip counters against the channel
    uint32_t count_x = 0;
    uint32_t count_y = 0;
    if (!read_register(bench, MKB_CNT_SLIP_X, count_x) || !read_register(bench, MKB_CNT_SLIP_Y, count_y)) continue;
    checks().info(format("CNT_SLIP_X %u, CNT_SLIP_Y %u", count_x, count_y));
    if (!expected[0].holds(count_x) || !expected[1].holds(count_y))
      checks().fail(bench.dut.cycle(), "slips",
                    format("%s: slip counters X %u and Y %u, expected X %u to %u and Y %u to %u", entry.name, count_x,
                           count_y, expected[0].low, expected[0].high, expected[1].low, expected[1].high));
    if (!log.frames().empty()) {
      const int lane = static_cast<int>(((log.frames().front().tag % kLanes) + kLanes) % kLanes);
      checks().info(format("superframe and pilots in lane %d", lane));
      lanes.insert(lane);
      base = (lane + delay) % kLanes;
    }
  }
}

// transmitted X arrives on the Y rails and the reverse. The frame unit must
// report the swap and the equalizer rows change places before lock.
void back_end_swap(const RunOptions& options) {
  const Modulation modulation = Modulation::qpsk;
  ChannelConfig channel = traffic_channel(modulation, options.seed);
  channel.rotation = Rotation::swap;
  checks().info("case polarization swap");
  const uint64_t swaps = frame_watch().swaps;
  CaseSettings settings;
  settings.modulation = modulation;
  locked_traffic(options, channel, settings);
  const uint64_t seen = frame_watch().swaps - swaps;
  checks().info(format("%llu swap detections", static_cast<unsigned long long>(seen)));
  if (seen == 0) checks().fail(0, "frame", "the frame unit never reported the polarization swap");
}

}  // namespace

// the 16-QAM gap and zero cases are test_gap and test_zero
void test_frontend_qpsk(const RunOptions& options) {
  front_end(options, Modulation::qpsk);
  checks().info("case one-beat and 3,000-cycle gaps");
  discontinuity(options, {1, 3000}, false, Modulation::qpsk);
  checks().info("case all-zero input for one and a half superframes, then relock");
  discontinuity(options, {3 * kFrameCycles / 2}, true, Modulation::qpsk);
}

void test_frontend_qam16(const RunOptions& options) { front_end(options, Modulation::qam16); }

void test_backend(const RunOptions& options) {
  std::set<int> lanes;
  back_end_slips(options, lanes);
  std::string seen;
  for (int lane : lanes) seen += format(" %d", lane);
  if (!lanes.count(0) || !lanes.count(kLanes - 1))
    checks().fail(0, "lanes", format("superframes did not start in both the first and the last lane (lanes%s)",
                                     seen.c_str()));
  back_end_swap(options);
}

}  // namespace mkb
