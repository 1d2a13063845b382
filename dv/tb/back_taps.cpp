#include <algorithm>
#include <array>
#include <map>
#include <string>

#include "../model/frame.h"
#include "../model/frame_model.h"
#include "../model/slip_model.h"
#include "check.h"
#include "frame_watch.h"
#include "slip_watch.h"
#include "tap_bits.h"

namespace mkb {

namespace {

constexpr int kPilotsPerBeat = kLanes > kPilotPeriod ? kLanes / kPilotPeriod : 1;
constexpr int kPilotCountBits = kPilotsPerBeat > 1 ? 2 : 1;

std::string compare_symbols(const SymbolBeat& expected, const SymbolBeat& got) {
  for (int pol = 0; pol < 2; ++pol)
    for (int lane = 0; lane < kLanes; ++lane) {
      const Complex64& e = expected.z[pol][lane];
      const Complex64& g = got.z[pol][lane];
      if (e != g)
        return format("z pol %d lane %d is (%lld, %lld), model (%lld, %lld)", pol, lane, static_cast<long long>(g.re),
                      static_cast<long long>(g.im), static_cast<long long>(e.re), static_cast<long long>(e.im));
      if (expected.decision[pol][lane] != got.decision[pol][lane])
        return format("decision pol %d lane %d is 0x%x, model 0x%x", pol, lane, got.decision[pol][lane],
                      expected.decision[pol][lane]);
    }
  return "";
}

// valid, marks and annotation always; tag, quadrant and data of valid beats
std::string compare_meta(const BeatMeta& e, const BeatMeta& g) {
  if (e.valid != g.valid) return format("valid %d, model %d", g.valid, e.valid);
  if (e.restart != g.restart || e.stop != g.stop)
    return format("restart/stop %d/%d, model %d/%d", g.restart, g.stop, e.restart, e.stop);
  if (e.valid && e.tag != g.tag) return format("tag %u, model %u", g.tag, e.tag);
  if (e.valid && e.quadrant != g.quadrant)
    return format("quadrant %d/%d, model %d/%d", g.quadrant[0], g.quadrant[1], e.quadrant[0], e.quadrant[1]);
  if (e.valid && e.qam16 != g.qam16) return format("modulation %d, model %d", g.qam16, e.qam16);
  if (e.framed != g.framed) return format("framed %d, model %d", g.framed, e.framed);
  if (e.sf_pos != g.sf_pos) return format("sf_pos %d, model %d", g.sf_pos, e.sf_pos);
  if (e.sf_start != g.sf_start || e.preamble != g.preamble || e.pilot != g.pilot)
    return format("sf_start/preamble/pilot 0x%llx/0x%llx/0x%llx, model 0x%llx/0x%llx/0x%llx",
                  static_cast<unsigned long long>(g.sf_start), static_cast<unsigned long long>(g.preamble),
                  static_cast<unsigned long long>(g.pilot), static_cast<unsigned long long>(e.sf_start),
                  static_cast<unsigned long long>(e.preamble), static_cast<unsigned long long>(e.pilot));
  return "";
}

class Comparison {
 public:
  explicit Comparison(const char* name) : name_(name) {}

  void result(uint64_t cycle, bool input_valid, bool valid, uint32_t tag, const std::string& what) {
    ++compared_;
    input_beats_ += input_valid;
    beats_ += valid;
    last_cycle_ = cycle;
    if (what.empty()) return;
    if (differ_ == 0) checks().fail(cycle, name_, format("beat at tag %u: ", tag) + what);
    else if (differ_ < kShown)
      checks().info(format("%s cycle %llu, beat at tag %u: ", name_, static_cast<unsigned long long>(cycle), tag) + what);
    ++differ_;
  }

  void summary(const std::string& extra) const {
    checks().info(format("%s: %llu cycles and %llu beats compared, %llu differ%s", name_,
                         static_cast<unsigned long long>(compared_), static_cast<unsigned long long>(beats_),
                         static_cast<unsigned long long>(differ_), extra.c_str()));
    require_compared(last_cycle_, name_, input_beats_, beats_);
  }

 private:
  static constexpr uint64_t kShown = 6;
  const char* name_;
  uint64_t compared_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t beats_ = 0;
  uint64_t differ_ = 0;
  uint64_t last_cycle_ = 0;
};

struct FrameTap {
  FrameModel model{kLanes};
  Comparison comparison{"frame tap"};
  uint64_t cycles = 0;
  uint64_t framed = 0;
  uint64_t locks = 0;
  uint64_t eq_starts = 0;  // predicted at the equalizer output
  uint64_t modulation_changes = 0;
  bool was_framed = false;
  bool was_qam16 = false;
  FrameWatch watch;
};

// a preamble result waits for its beat at the output
struct PendingPreamble {
  int age = -1;
  bool counted = false;
  SlipEvent event;
};

struct SlipTap {
  SlipModel model{kLanes};
  Comparison comparison{"slip tap"};
  uint64_t cycles = 0;
  uint64_t pilots = 0;
  uint64_t slips = 0;
  uint64_t preamble_moves = 0;

  // quadrant_o one and two clocks back, before and after the output beat changed Q
  std::array<std::array<int, 2>, 2> history{};
  PendingPreamble preamble;
  int framed_results = 0;  // preamble results since the input was last unframed
};

std::map<int, SlipListener>& slip_listeners() {
  static std::map<int, SlipListener> listeners;
  return listeners;
}

void tell_slip_listeners(const SlipEvent& event) {
  for (const auto& [id, listener] : slip_listeners()) listener(event);
}

int lowest_lane(uint64_t mask) {
  for (int lane = 0; lane < kLanes; ++lane)
    if ((mask >> lane) & 1) return lane;
  return 0;
}

// The imports carry no scope, so the two DUT copies of the smoke test feed
// the same models. That holds only while both stay idle, as they do there.
std::map<const void*, FrameTap>& frame_taps() {
  static std::map<const void*, FrameTap> instances;
  return instances;
}

std::map<const void*, SlipTap>& slip_taps() {
  static std::map<const void*, SlipTap> instances;
  return instances;
}

FrameTap& frame_tap() { return frame_taps()[nullptr]; }
SlipTap& slip_tap() { return slip_taps()[nullptr]; }

}  // namespace

const FrameWatch& frame_watch() { return frame_tap().watch; }

int add_slip_listener(SlipListener listener) {
  static int next = 0;
  slip_listeners()[next] = std::move(listener);
  return next++;
}

void remove_slip_listener(int id) { slip_listeners().erase(id); }

void report_back_taps() {
  const FrameTap& frame = frame_tap();
  frame.comparison.summary(format(", %llu framed beats, %llu locks, %llu starts predicted at the equalizer output, "
                                  "%llu modulation changes there",
                                  static_cast<unsigned long long>(frame.framed),
                                  static_cast<unsigned long long>(frame.locks),
                                  static_cast<unsigned long long>(frame.eq_starts),
                                  static_cast<unsigned long long>(frame.modulation_changes)));
  const SlipTap& slip = slip_tap();
  slip.comparison.summary(format(", %llu pilot beats, %llu slips, %llu quadrants moved by a later preamble",
                                 static_cast<unsigned long long>(slip.pilots),
                                 static_cast<unsigned long long>(slip.slips),
                                 static_cast<unsigned long long>(slip.preamble_moves)));
}

}  // namespace mkb

extern "C" void mkb_frame_tap(svBit in_reset, svBit in_srst, unsigned meta_bits, const svBitVecVal* in_meta,
                              const svBitVecVal* in_z, const svBitVecVal* in_decision, svBit cpr_in_valid,
                              unsigned cpr_in_tag, svBit eq_valid, unsigned eq_tag, svBit qam16,
                              unsigned detect_threshold, unsigned check_threshold,
                              unsigned miss_limit, svBit search, const svBitVecVal* out_meta,
                              const svBitVecVal* out_z, const svBitVecVal* out_decision,
                              unsigned long long out_cpr_sf_start, svBit out_cpr_framed, svBit out_eq_qam16,
                              svBit out_quadrant_valid,
                              const svBitVecVal* out_quadrant, svBit status_locked, svBit status_swap,
                              svBit status_miss, svBit status_boundary, const svBitVecVal* status_quadrant) {
  using namespace mkb;
  FrameTap& tap = frame_tap();
  ++tap.cycles;
  if (static_cast<int>(meta_bits) != kMetaBits) {
    checks().fail(tap.cycles, "frame tap", format("meta_t has %u bits, the tap decodes %d", meta_bits, kMetaBits));
    return;
  }
  if (in_reset) {
    // M is loaded with the setting in every clock of the software reset
    if (in_srst && out_eq_qam16 != tap.model.eq_qam16())
      tap.comparison.result(tap.cycles, false, false, 0,
                            format("eq_modulation_o %d in the software reset, model %d", out_eq_qam16,
                                   tap.model.eq_qam16()));
    if (in_srst)
      tap.model.software_reset(qam16);
    else
      tap.model.reset();
    return;
  }

  FrameInput input;
  input.beat = tap_beat(in_meta, in_z, in_decision);
  input.cpr_in_valid = cpr_in_valid;
  input.cpr_in_tag = cpr_in_tag;
  input.eq_valid = eq_valid;
  input.eq_tag = eq_tag;
  input.qam16 = qam16;
  input.settings = {static_cast<int>(detect_threshold), static_cast<int>(check_threshold), static_cast<int>(miss_limit)};
  input.search = search;
  const FrameOutput expected = tap.model.step(input);
  const FrameModel::Probe& probe = tap.model.probe();
  if (trace_level() > 0 && probe.evaluated) {
    const auto& best = probe.result.best;
    const int strength = std::max(best[0] + best[3], best[1] + best[2]);
    if (!probe.search || strength >= 80 || trace_level() >= 3)
      trace(tap.cycles, "frame model",
            format("%s lane %d, beat tag %u (start at tag mod %d = %u), X/PX %d X/PY %d Y/PX %d Y/PY %d, "
                   "direct %d swap %d check %d",
                   probe.search ? "search" : "check", probe.lane, probe.tag, kSuperframe,
                   (probe.tag + static_cast<uint32_t>(probe.lane)) % kSuperframe, best[0], best[1], best[2], best[3],
                   probe.result.direct, probe.result.swap, probe.result.check));
  }

  const SymbolBeat got = tap_beat(out_meta, out_z, out_decision);
  const std::array<int, 2> quadrant = {static_cast<int>(tap_bits(out_quadrant, 0, 2)),
                                       static_cast<int>(tap_bits(out_quadrant, 2, 2))};
  const std::array<int, 2> status_q = {static_cast<int>(tap_bits(status_quadrant, 0, 2)),
                                       static_cast<int>(tap_bits(status_quadrant, 2, 2))};
  tap.framed += got.meta.framed;
  tap.locks += got.meta.framed && !tap.was_framed;
  tap.was_framed = got.meta.framed;
  tap.watch.swaps += status_swap && !tap.watch.swap_detected;
  tap.watch.swap_detected = status_swap;
  tap.watch.quadrant = status_q;
  if (eq_valid) tap.watch.eq_tag = eq_tag;
  if (got.meta.valid) tap.watch.out_tag = got.meta.tag;
  std::string what = compare_meta(expected.beat.meta, got.meta);
  if (what.empty() && expected.beat.meta.valid) what = compare_symbols(expected.beat, got);
  if (what.empty() && out_cpr_framed != expected.cpr_framed)
    what = format("cpr_framed_o %d, model %d", out_cpr_framed, expected.cpr_framed);
  if (what.empty() && out_eq_qam16 != expected.eq_qam16)
    what = format("eq_modulation_o %d at equalizer output tag %u, model %d", out_eq_qam16, eq_tag, expected.eq_qam16);
  tap.eq_starts += expected.eq_sf_start != 0;
  tap.modulation_changes += out_eq_qam16 != tap.was_qam16;
  tap.was_qam16 = out_eq_qam16;
  if (what.empty() && out_cpr_sf_start != expected.cpr_sf_start)
    what = format("cpr_sf_start_o 0x%llx at input tag %u, model 0x%llx", out_cpr_sf_start, cpr_in_tag,
                  static_cast<unsigned long long>(expected.cpr_sf_start));
  if (what.empty() && (out_quadrant_valid != expected.quadrant_valid || quadrant != expected.quadrant))
    what = format("preamble quadrant %d (%d/%d), model %d (%d/%d)", out_quadrant_valid, quadrant[0], quadrant[1],
                  expected.quadrant_valid, expected.quadrant[0], expected.quadrant[1]);
  const FrameStatus& s = expected.status;
  if (what.empty() && (status_locked != s.locked || status_swap != s.swap_detected || status_miss != s.preamble_miss ||
                       status_boundary != s.sf_boundary || status_q != s.quadrant))
    what = format("status locked/swap/miss/boundary/quadrant %d/%d/%d/%d/%d%d, model %d/%d/%d/%d/%d%d", status_locked,
                  status_swap, status_miss, status_boundary, status_q[0], status_q[1], s.locked, s.swap_detected,
                  s.preamble_miss, s.sf_boundary, s.quadrant[0], s.quadrant[1]);
  tap.comparison.result(tap.cycles, input.beat.meta.valid, expected.beat.meta.valid && got.meta.valid, got.meta.tag,
                        what);
}

extern "C" void mkb_slip_tap(svBit in_reset, const svBitVecVal* in_meta, const svBitVecVal* in_z,
                             const svBitVecVal* in_decision, svBit in_quadrant_valid, const svBitVecVal* in_quadrant,
                             svBit enable, const svBitVecVal* out_quadrant, const svBitVecVal* out_meta,
                             const svBitVecVal* out_z, const svBitVecVal* out_decision, const svBitVecVal* slip_event,
                             const svBitVecVal* pilot_seen, const svBitVecVal* pilot_count,
                             const svBitVecVal* pilot_bit_errors) {
  using namespace mkb;
  SlipTap& tap = slip_tap();
  ++tap.cycles;
  if (in_reset) {
    tap.model.reset();
    tap.history = {};
    tap.preamble.age = -1;
    tap.framed_results = 0;
    return;
  }

  SlipInput input;
  input.beat = tap_beat(in_meta, in_z, in_decision);
  input.quadrant_valid = in_quadrant_valid;
  input.quadrant = {static_cast<int>(tap_bits(in_quadrant, 0, 2)), static_cast<int>(tap_bits(in_quadrant, 2, 2))};
  input.enable = enable;
  const SlipOutput expected = tap.model.step(input);

  const SymbolBeat got = tap_beat(out_meta, out_z, out_decision);
  const std::array<int, 2> quadrant = {static_cast<int>(tap_bits(out_quadrant, 0, 2)),
                                       static_cast<int>(tap_bits(out_quadrant, 2, 2))};
  SlipStatus status;
  for (int pol = 0; pol < 2; ++pol) {
    status.slip_event[pol] = tap_bits(slip_event, pol, 1);
    status.pilot_seen[pol] = tap_bits(pilot_seen, pol, 1);
    status.pilot_bit_errors[pol] = static_cast<int>(tap_bits(pilot_bit_errors, 3 * pol, 3));
  }
  status.pilot_count = static_cast<int>(tap_bits(pilot_count, 0, kPilotCountBits));
  tap.pilots += status.pilot_seen[0];
  tap.slips += status.slip_event[0] + status.slip_event[1];

  // quadrant changes of the output beat, whose Q changed two clocks back
  PendingPreamble& pending = tap.preamble;
  const bool preamble_out = pending.age >= 0 && ++pending.age == SlipModel::kLatency;
  if (preamble_out) pending.age = -1;
  for (int pol = 0; pol < 2; ++pol) {
    const int before = tap.history[1][pol];
    const int after = tap.history[0][pol];

    // The preamble result of a beat sets Q after its pilots, so a slip
    // confirmed in the same beat takes its turn from the model's Q between
    // the two and the preamble lists only what it moved beyond that.
    int pilots = before;
    if (status.slip_event[pol]) {
      pilots = expected.pilot_quadrant[pol];
      SlipEvent event;
      event.tag = got.meta.tag;
      event.sf_pos = got.meta.sf_pos;
      event.pol = pol;
      event.turns = (pilots - before) & 3;
      tell_slip_listeners(event);
    }

    // preamble results after the first of a frame lock
    if (!preamble_out || !pending.counted || after == pilots) continue;
    ++tap.preamble_moves;
    SlipEvent event = pending.event;
    event.pol = pol;
    event.turns = (after - pilots) & 3;
    tell_slip_listeners(event);
  }
  if (input.beat.meta.valid && !input.beat.meta.framed) tap.framed_results = 0;
  if (in_quadrant_valid) {
    pending.age = 0;
    pending.counted = tap.framed_results > 0;
    pending.event = SlipEvent{};
    pending.event.tag = input.beat.meta.tag;
    pending.event.sf_pos = input.beat.meta.sf_pos;
    pending.event.lane = lowest_lane(input.beat.meta.sf_start);
    pending.event.preamble = true;
    ++tap.framed_results;
  }
  tap.history[1] = tap.history[0];
  tap.history[0] = quadrant;

  std::string what;
  if (quadrant != expected.quadrant)
    what = format("quadrant_o %d/%d, model %d/%d", quadrant[0], quadrant[1], expected.quadrant[0], expected.quadrant[1]);
  if (what.empty()) what = compare_meta(expected.beat.meta, got.meta);
  if (what.empty() && expected.beat.meta.valid) what = compare_symbols(expected.beat, got);
  const SlipStatus& s = expected.status;
  if (what.empty() && (status.slip_event != s.slip_event || status.pilot_seen != s.pilot_seen ||
                       status.pilot_count != s.pilot_count || status.pilot_bit_errors != s.pilot_bit_errors))
    what = format("status slip %d%d seen %d%d pilots %d errors %d/%d, model slip %d%d seen %d%d pilots %d errors %d/%d",
                  status.slip_event[0], status.slip_event[1], status.pilot_seen[0], status.pilot_seen[1],
                  status.pilot_count, status.pilot_bit_errors[0], status.pilot_bit_errors[1], s.slip_event[0],
                  s.slip_event[1], s.pilot_seen[0], s.pilot_seen[1], s.pilot_count, s.pilot_bit_errors[0],
                  s.pilot_bit_errors[1]);
  tap.comparison.result(tap.cycles, input.beat.meta.valid, expected.beat.meta.valid && got.meta.valid, got.meta.tag,
                        what);
}
