#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../model/frame.h"
#include "bench.h"
#include "carrier_truth.h"
#include "check.h"
#include "cpr_vtap.h"
#include "slip_log.h"

namespace mkb {

// Correction windows of the carrier slips in the bits counted since the
// scoreboard's last restart. It holds the carrier recovery's V(k) and entry
// listeners and the channel's phase listener, so a slip recorder that runs
// beside it takes its beats, tied to their symbols, from on_beat.
class CorrectionWindows {
 public:
  static constexpr int64_t kCorrection = 2 * kPilotPeriod;

  struct Window {
    SlipLog::Entry slip;
    int64_t step = 0;     // first symbol past the quadrant boundary
    int64_t confirm = 0;  // confirming pilot
    uint64_t bits = 0;    // counted bits inside, left out
    uint64_t errors = 0;
    int64_t placed = -1;  // symbol of the placed slip it belongs to
    int partner = -1;     // window of the other polarization in one joint slip
  };

  struct Result {
    std::vector<Window> windows;
    uint64_t bits = 0;
    uint64_t errors = 0;
    size_t slips = 0;  // carrier slips, placed ones left aside
  };

  struct Count {
    uint64_t bits = 0;
    uint64_t errors = 0;
  };

  using BeatListener = std::function<void(const VTap&, const CarrierTruth::Beat*)>;

  CorrectionWindows(Bench& bench, Modulation modulation)
      : bench_(bench), truth_(bench.adc), bits_per_pol_(bits_per_symbol(modulation)) {
    on_vtap([this](const VTap& beat) { take(beat); });
    bench_.score.on_polarization_symbol([this](int64_t symbol, int pol, int errors) { score(symbol, pol, errors); });
  }

  ~CorrectionWindows() {
    on_vtap(nullptr);
    bench_.score.on_polarization_symbol(nullptr);
  }

  CorrectionWindows(const CorrectionWindows&) = delete;
  CorrectionWindows& operator=(const CorrectionWindows&) = delete;

  const CarrierTruth& truth() const { return truth_; }
  const Result& last() const { return last_; }
  void on_beat(BeatListener listener) { beat_listener_ = std::move(listener); }

  // Slips of the channel that a test places as its stimulus. The carrier
  // recovery follows each one and the slip unit must correct it within two
  // pilot periods of its symbol.
  void place(std::vector<Slip> slips) { placed_ = std::move(slips); }

  // Prints every window and every event the rule leaves aside, and fails a
  // slip corrected late, a placed slip left uncorrected and a second slip in
  // the counted bits.
  const Result& apply() {
    const uint64_t cycle = bench_.dut.cycle();
    find();
    Result& result = last_;
    std::vector<bool> corrected(placed_.size(), false);
    for (Window& window : result.windows)
      for (size_t index = 0; index < placed_.size(); ++index)
        if (!natural(window, {placed_[index]})) {
          window.placed = placed_[index].symbol;
          corrected[index] = true;
          break;
        }
    pair_joint(result);

    for (const Window& window : result.windows) {
      const int64_t length = window.confirm - window.step;
      std::string kind;
      if (window.placed >= 0)
        kind = format(", placed at symbol %lld", static_cast<long long>(window.placed));
      else if (window.partner >= 0)
        kind = format(", with the window on %s one slip of the joint reference",
                      pol_name(result.windows[static_cast<size_t>(window.partner)].slip.event.pol));
      checks().info(format("slip windows: %s%s, quadrant step at symbol %lld, confirming pilot at %lld, %lld symbols, "
                           "%llu bits with %llu errors left out",
                           describe(window.slip).c_str(), kind.c_str(), static_cast<long long>(window.step),
                           static_cast<long long>(window.confirm), static_cast<long long>(length),
                           static_cast<unsigned long long>(window.bits),
                           static_cast<unsigned long long>(window.errors)));
      if (window.placed >= 0) {
        if (window.confirm - window.placed > kCorrection)
          checks().fail(cycle, "slip windows",
                        format("%s corrected %lld symbols after its placed symbol, more than two pilot periods",
                               describe(window.slip).c_str(), static_cast<long long>(window.confirm - window.placed)));
        continue;
      }
      if (length > kCorrection)
        checks().fail(cycle, "slip windows",
                      format("%s corrected %lld symbols after its step, more than two pilot periods",
                             describe(window.slip).c_str(), static_cast<long long>(length)));
    }

    for (size_t index = 0; index < placed_.size(); ++index) {
      const Slip& slip = placed_[index];
      if (corrected[index]) continue;
      bool stepped = false;
      for (const Step& step : steps_)
        stepped |= (slip.pol < 0 || step.pol == slip.pol) && step.symbol >= slip.symbol - kSearch &&
                   step.symbol <= slip.symbol + kCorrection;
      checks().fail(cycle, "slip windows",
                    format("placed slip of %s at symbol %lld has no window in the counted bits, %s",
                           slip.pol < 0 ? "X and Y" : pol_name(slip.pol), static_cast<long long>(slip.symbol),
                           stepped ? "so the slip unit did not correct it within two pilot periods"
                                   : "because the carrier recovery shows no quarter-turn step there"));
    }
    if (result.slips > 1)
      checks().fail(cycle, "slip windows",
                    format("%zu slips in the counted bits, at most one allowed", result.slips));
    return result;
  }

  // Natural carrier slips in the check window [from, to) of an injected slip.
  // The window of each one on its own polarization is left out and returned,
  // and the slip fails when corrected late or when a second one comes in the
  // same check window.
  Count leave_out(const std::vector<Slip>& injected, int64_t from, int64_t to, const std::string& what) const {
    Count total;
    int natural_slips = 0;
    for (const Window& window : last_.windows) {
      if (!natural(window, injected)) continue;
      const int64_t begin = std::max(window.step, from);
      const int64_t end = std::min(window.confirm, to);
      if (begin >= end) continue;
      const int pol = window.slip.event.pol;
      const Count left = count(pol, begin, end);
      ++natural_slips;
      total.bits += left.bits;
      total.errors += left.errors;

      const int64_t length = window.confirm - window.step;
      checks().info(format("%s: natural %s, quadrant step at symbol %lld, confirming pilot at %lld, symbols %lld to "
                           "%lld of the check window, %llu bits with %llu errors left out",
                           what.c_str(), describe(window.slip).c_str(), static_cast<long long>(window.step),
                           static_cast<long long>(window.confirm), static_cast<long long>(begin),
                           static_cast<long long>(end - 1), static_cast<unsigned long long>(left.bits),
                           static_cast<unsigned long long>(left.errors)));
      if (length > kCorrection)
        checks().fail(bench_.dut.cycle(), "slip windows",
                      format("%s: natural %s corrected %lld symbols after its step, more than two pilot periods",
                             what.c_str(), describe(window.slip).c_str(), static_cast<long long>(length)));
    }
    if (natural_slips > 1)
      checks().fail(bench_.dut.cycle(), "slip windows",
                    format("%s: %d natural slips in the check window, at most one allowed", what.c_str(),
                           natural_slips));
    return total;
  }

  // payload bits and errors of one polarization counted in [from, to)
  Count count(int pol, int64_t from, int64_t to) const {
    Count total;
    for (auto found = scored_.lower_bound(from); found != scored_.end() && found->first < to; ++found) {
      total.bits += bits_per_pol_;
      total.errors += found->second[pol];
    }
    return total;
  }

  static std::string describe(const SlipLog::Entry& entry) {
    return format("slip of %s %+d confirmed in the output beat at tag %u, superframe %lld position %d",
                  pol_name(entry.event.pol), signed_turns(entry.event.turns), entry.event.tag,
                  static_cast<long long>(entry.superframe), entry.event.sf_pos);
  }

  // A slip is natural when no injected slip of its polarization comes
  // between a pilot period before its step and its confirming pilot.
  static bool natural(const Window& window, const std::vector<Slip>& injected) {
    for (const Slip& slip : injected) {
      if (slip.pol >= 0 && slip.pol != window.slip.event.pol) continue;
      if (slip.symbol >= window.step - kPilotPeriod && slip.symbol <= window.confirm) return false;
    }
    return true;
  }

  // Matches every confirmed slip in the counted bits to its step and prints
  // the slips and steps left without a partner.
  const Result& find() {
    last_ = Result{};
    Result& result = last_;
    const uint64_t cycle = bench_.dut.cycle();
    if (bench_.score.bits() != tally_bits_ || bench_.score.bit_errors() != tally_errors_) {
      if (bench_.score.bits() != 0) {
        checks().fail(cycle, "slip windows",
                      format("%llu bits and %llu errors seen against %llu and %llu at the scoreboard",
                             static_cast<unsigned long long>(tally_bits_),
                             static_cast<unsigned long long>(tally_errors_),
                             static_cast<unsigned long long>(bench_.score.bits()),
                             static_cast<unsigned long long>(bench_.score.bit_errors())));
        return result;
      }
      scored_.clear();
    }
    if (scored_.empty()) return result;
    const int64_t first = scored_.begin()->first;
    const int64_t last = scored_.rbegin()->first;

    steps_ = find_steps();
    std::vector<Step>& steps = steps_;
    for (const SlipLog::Entry& entry : bench_.slips.entries()) {
      if (entry.event.preamble) continue;
      if (entry.superframe < 0) {
        checks().fail(cycle, "slip windows",
                      format("slip of %s at tag %u has no transmitted superframe", pol_name(entry.event.pol),
                             entry.event.tag));
        continue;
      }
      const std::vector<int64_t> pilots = pilots_of(entry);
      if (pilots.empty()) {
        checks().fail(cycle, "slip windows", format("slip of %s in the beat at tag %u, which holds no pilot",
                                                    pol_name(entry.event.pol), entry.event.tag));
        continue;
      }
      if (!scored_between(pilots.front() - kSearch, pilots.back())) continue;

      Window window;
      window.slip = entry;
      if (!match(entry, pilots, steps, window)) {
        trace_error(entry.event.pol, pilots.front() - kSearch, pilots.back() + kCorrection, 0.0);
        checks().info(format("slip windows: suspicious, %s is not a quarter-turn step of the carrier recovery "
                             "against the channel's phase before its confirming pilot, so its errors stay counted",
                             describe(entry).c_str()));
        continue;
      }
      for (int64_t symbol = std::max(window.step, first); symbol < window.confirm && symbol <= last; ++symbol) {
        const auto found = scored_.find(symbol);
        if (found == scored_.end()) continue;
        window.bits += bits_per_pol_;
        window.errors += found->second[entry.event.pol];
      }
      if (window.bits == 0) continue;
      result.windows.push_back(window);
      result.bits += window.bits;
      result.errors += window.errors;
    }

    for (const Step& step : steps)
      if (!step.used && scored_between(step.symbol - kCorrection, step.symbol + kCorrection))
        checks().info(format("slip windows: quarter-turn step of %+d on %s at symbol %lld (superframe %lld position "
                             "%lld) without a confirmed slip, its errors stay counted",
                             step.turns, pol_name(step.pol), static_cast<long long>(step.symbol),
                             static_cast<long long>(step.symbol / kSuperframe),
                             static_cast<long long>(step.symbol % kSuperframe)));
    return result;
  }

 private:
  // A recorded run of consecutive transmitted symbols, with the phase of V(k)
  // less the channel's carrier phase for each polarization.
  struct Segment {
    int64_t first = 0;
    std::array<std::vector<float>, kPols> error;
    std::vector<bool> joint;

    int64_t end() const { return first + static_cast<int64_t>(error[0].size()); }
    bool holds(int64_t symbol) const { return symbol >= first && symbol < end(); }
    double at(int pol, int64_t symbol) const { return error[pol][static_cast<size_t>(symbol - first)]; }
  };

  struct Step {
    int pol = 0;
    int turns = 0;
    int64_t symbol = 0;  // first symbol of the block that crossed the threshold
    double level = 0.0;  // level before the step, rad
    size_t segment = 0;
    bool used = false;
  };

  // Detector of dv/float/slip_rate.py, so that the steps seen here are those
  // that the slip-rate comparison counts.
  static constexpr int kBlock = 32;
  static constexpr double kTrack = 1.0 / 64.0;
  static constexpr double kQuarter = M_PI / 2.0;
  static constexpr double kThreshold = 0.75 * kQuarter;

  // the step of a slip lies at most this far before its confirming pilot to be looked for
  static constexpr int64_t kSearch = 8 * kPilotPeriod;
  static constexpr size_t kPendingBeats = kSuperframe / kLanes;
  static constexpr double kDelayChange = 1.0;

  static const char* pol_name(int pol) { return pol == 0 ? "X" : "Y"; }
  static int signed_turns(int turns) { return turns == 3 ? -1 : turns; }
  static double wrap(double angle) { return angle - 2.0 * M_PI * std::floor((angle + M_PI) / (2.0 * M_PI)); }


  static std::vector<int64_t> pilots_of(const SlipLog::Entry& entry) {
    std::vector<int64_t> pilots;
    const int64_t lane0 = entry.superframe * kSuperframe + entry.event.sf_pos;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int position = (entry.event.sf_pos + lane) % kSuperframe;
      if (position >= kPreamble && (position - kPreamble) % kPilotPeriod == 0) pilots.push_back(lane0 + lane);
    }
    return pilots;
  }

  bool scored_between(int64_t from, int64_t to) const {
    const auto found = scored_.lower_bound(from);
    return found != scored_.end() && found->first <= to;
  }

  void score(int64_t symbol, int pol, int errors) {
    tally_bits_ += bits_per_pol_;
    tally_errors_ += errors;
    if (bench_.score.bits() != tally_bits_) {
      scored_.clear();
      tally_bits_ = bench_.score.bits();
      tally_errors_ = bench_.score.bit_errors();
    }
    scored_[symbol][pol] = errors;
  }

  // A tag is tied to a transmitted symbol from a superframe start on, as long
  // as the ADC keeps its time against the tags. A reset or a gap moves that
  // time, so the beats from there are held until the next start ties them.
  // The beat listener gets each beat once tied, or without its entry when
  // it cannot be tied.
  void take(const VTap& beat) {
    CarrierTruth::Beat entry;
    double time = 0.0;
    if (!truth_.take(beat.tag, entry) || !bench_.adc.tx_time(beat.tag, time)) {
      if (beat_listener_) beat_listener_(beat, nullptr);
      return;
    }
    const double delay = time - static_cast<double>(beat.tag);
    if (tied_ && std::fabs(delay - delay_) > kDelayChange) tied_ = false;
    if (!tied_) {
      if (!entry.anchored || !entry.entry.framed || entry.entry.sf_start == 0) {
        pending_.push_back({beat, entry, delay});
        if (pending_.size() > kPendingBeats) {
          if (beat_listener_) beat_listener_(pending_.front().beat, nullptr);
          pending_.pop_front();
        }
        return;
      }
      tied_ = true;
      delay_ = delay;
      for (Pending& earlier : pending_) {
        if (std::fabs(earlier.delay - delay_) > kDelayChange) {
          if (beat_listener_) beat_listener_(earlier.beat, nullptr);
          continue;
        }
        earlier.entry.anchored = true;
        earlier.entry.offset = entry.offset;
        deliver(earlier.beat, earlier.entry);
      }
      pending_.clear();
    }
    deliver(beat, entry);
  }

  void deliver(const VTap& beat, const CarrierTruth::Beat& entry) {
    if (beat_listener_) beat_listener_(beat, &entry);
    record(beat, entry);
  }

  void record(const VTap& beat, const CarrierTruth::Beat& entry) {
    for (int lane = 0; lane < kLanes; ++lane) {
      int64_t symbol = 0;
      double truth = 0.0;
      if (!truth_.phase(entry, lane, symbol, truth)) continue;
      if (segments_.empty() || segments_.back().end() != symbol) {
        segments_.emplace_back();
        segments_.back().first = symbol;
      }
      for (int pol = 0; pol < kPols; ++pol) {
        const Complex64 v = beat.v[pol][lane];
        const double angle = std::atan2(static_cast<double>(v.im), static_cast<double>(v.re));
        segments_.back().error[pol].push_back(static_cast<float>(wrap(angle - truth)));
      }
      segments_.back().joint.push_back(((beat.joint_lanes >> lane) & 1) != 0);
    }
  }

  std::vector<Step> find_steps() const {
    std::vector<Step> steps;
    for (size_t index = 0; index < segments_.size(); ++index) {
      const Segment& segment = segments_[index];
      const int64_t begin = (segment.first + kBlock - 1) / kBlock * kBlock;
      for (int pol = 0; pol < kPols; ++pol) {
        bool started = false;
        double reference = 0.0;
        double previous = 0.0;
        for (int64_t block = begin; block + kBlock <= segment.end(); block += kBlock) {
          double re = 0.0;
          double im = 0.0;
          for (int64_t symbol = block; symbol < block + kBlock; ++symbol) {
            re += std::cos(segment.at(pol, symbol));
            im += std::sin(segment.at(pol, symbol));
          }
          const double mean = std::atan2(im, re);
          if (!started) {
            started = true;
            reference = previous = mean;
            continue;
          }
          const double level = previous + wrap(mean - previous);
          previous = level;
          double offset = level - reference;
          if (std::fabs(offset) > kThreshold) {
            const int turns = static_cast<int>(std::lround(offset / kQuarter));
            steps.push_back({pol, turns, block, reference, index, false});
            reference += turns * kQuarter;
            offset -= turns * kQuarter;
          }
          reference += kTrack * offset;
        }
      }
    }
    return steps;
  }

  // A symbol lies past the quadrant boundary when its error is more than an
  // eighth of a turn from the level before the step, in the step's direction.
  static bool past(const Step& step, double error) {
    const double offset = wrap(error - step.level);
    if (std::abs(step.turns) >= 2) return std::fabs(offset) > kQuarter / 2.0;
    return step.turns * offset > kQuarter / 2.0;
  }

  // A step before the pilot is preferred to a nearer one after it, which
  // can be a later slip of the same polarization.
  static bool closer(const Step& step, const Step& best, int64_t pilot) {
    const bool before = step.symbol < pilot;
    if (before != (best.symbol < pilot)) return before;
    return std::llabs(step.symbol - pilot) < std::llabs(best.symbol - pilot);
  }

  // The slip unit turns Q against the step, so a step of +1 is confirmed as
  // -1. The step of a window starts the last run of symbols past the
  // boundary before the confirming pilot.
  bool match(const SlipLog::Entry& entry, const std::vector<int64_t>& pilots, std::vector<Step>& steps,
             Window& window) const {
    const int pol = entry.event.pol;
    const int expected = -signed_turns(entry.event.turns);
    std::vector<Step*> candidates;
    for (Step& step : steps) {
      if (step.used || step.pol != pol || step.turns != expected) continue;
      if (step.symbol < pilots.front() - kSearch || step.symbol > pilots.back() + kCorrection) continue;
      candidates.push_back(&step);
    }
    std::stable_sort(candidates.begin(), candidates.end(),
                     [&](const Step* a, const Step* b) { return closer(*a, *b, pilots.front()); });

    // a step with no symbol past its boundary before the pilot belongs to another slip
    for (Step* step : candidates) {
      const Segment& segment = segments_[step->segment];
      Window found = window;
      for (int64_t confirm : pilots) {
        if (!segment.holds(confirm)) continue;
        int64_t symbol = confirm - 1;
        while (symbol >= segment.first && symbol >= confirm - kSearch && past(*step, segment.at(pol, symbol)))
          --symbol;
        found.step = symbol + 1;
        found.confirm = confirm;
        if (confirm - found.step >= kPilotPeriod) break;
      }
      if (found.confirm == 0 || found.step == found.confirm) continue;
      window = found;
      step->used = true;
      trace_error(pol, window.step - kCorrection, window.confirm, step->level);
      return true;
    }
    return false;
  }

  bool joint_at(int64_t symbol) const {
    for (const Segment& segment : segments_)
      if (segment.holds(symbol)) return segment.joint[static_cast<size_t>(symbol - segment.first)];
    return false;
  }

  // In joint mode one slip of the joint reference turns X and Y alike, so
  // the slip unit confirms it on both at the same pilot. The two windows are
  // one carrier slip.
  void pair_joint(Result& result) const {
    result.slips = 0;
    std::vector<Window>& windows = result.windows;
    for (size_t index = 0; index < windows.size(); ++index) {
      Window& window = windows[index];
      if (window.placed >= 0) continue;
      for (size_t other = 0; other < index && window.partner < 0; ++other) {
        Window& earlier = windows[other];
        if (earlier.placed >= 0 || earlier.partner >= 0) continue;
        if (earlier.slip.event.pol == window.slip.event.pol || earlier.confirm != window.confirm ||
            earlier.slip.event.turns != window.slip.event.turns || !joint_at(window.confirm))
          continue;
        window.partner = static_cast<int>(other);
        earlier.partner = static_cast<int>(index);
      }
      if (window.partner < 0) ++result.slips;
    }
  }

  // V(k) less the channel phase and a level, in degrees, from +trace=2
  void trace_error(int pol, int64_t from, int64_t to, double level) const {
    if (trace_level() < 2) return;
    for (const Segment& segment : segments_) {
      if (to < segment.first || from >= segment.end()) continue;
      const int64_t begin = std::max(from, segment.first);
      std::string text;
      for (int64_t symbol = begin; symbol <= to && symbol < segment.end(); ++symbol)
        text += format(" %.0f", wrap(segment.at(pol, symbol) - level) * 180.0 / M_PI);
      trace(bench_.dut.cycle(), "slip windows",
            format("%s V(k) less the channel phase, degrees from %.0f, from symbol %lld:%s", pol_name(pol),
                   level * 180.0 / M_PI, static_cast<long long>(begin), text.c_str()));
    }
  }

  struct Pending {
    VTap beat;
    CarrierTruth::Beat entry;
    double delay;
  };

  Bench& bench_;
  CarrierTruth truth_;
  const int bits_per_pol_;
  BeatListener beat_listener_;
  bool tied_ = false;
  double delay_ = 0.0;  // ADC time less the tag, in symbols, when tied
  std::deque<Pending> pending_;
  std::vector<Segment> segments_;
  std::map<int64_t, std::array<int, kPols>> scored_;
  uint64_t tally_bits_ = 0;
  uint64_t tally_errors_ = 0;
  std::vector<Slip> placed_;
  std::vector<Step> steps_;
  Result last_;
};

// Only the 16-QAM cases take the windows, because there one corrected slip
// costs most of the bit errors that the limit allows.
inline std::unique_ptr<CorrectionWindows> correction_windows(Bench& bench, Modulation modulation) {
  if (modulation != Modulation::qam16) return nullptr;
  return std::make_unique<CorrectionWindows>(bench, modulation);
}

}  // namespace mkb
