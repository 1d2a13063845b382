#include <algorithm>
#include <cstdint>
#include <functional>
#include <map>
#include <string>

#include "../model/acq_model.h"
#include "acq_watch.h"
#include "check.h"
#include "svdpi.h"

#ifndef MKB_LANES
#define MKB_LANES 4
#endif

namespace mkb {

unsigned dd_settle_of_build() {
  switch (MKB_LANES) {
    case 4: return 11;
    case 16: return 34;
    default: return 133;
  }
}

namespace {

// SWAP_HOLD of each build (acquisition chapter, Swap and relock)
unsigned swap_hold_of_build() {
  switch (MKB_LANES) {
    case 4: return 134;
    case 16: return 117;
    default: return 119;
  }
}

std::string text_of(const AcqOutput& out) {
  return format("state %s, ted_enable %d, freeze dc/iq/agc/adapt/foe %d%d%d%d%d, ingress restart %d, mode %u, "
                "reseed %d, swap %d, search %d, joint %d, locked %d, foe_restart %d, seed estimate/restart/shift "
                "%d%d%d, orientation %u, lock_lost %d, relock %d, timeout %d, guard_limit %d, return_limit %d, "
                "early_loss %d",
                acq_state_name(out.state), out.ted_enable, out.dc_freeze, out.iq_freeze, out.agc_freeze,
                out.adapt_freeze, out.foe_freeze, out.ingress_restart, out.adapt_mode, out.adapt_reseed,
                out.adapt_swap_rows, out.frame_search, out.cpr_joint_allowed, out.locked, out.foe_restart,
                out.seed_estimate, out.seed_restart, out.adapt_shift_seed, out.seed_orientation, out.lock_lost,
                out.relock, out.timeout, out.guard_limit, out.return_limit, out.early_loss);
}

// The model runs clock for clock beside the unit on the unit's own inputs,
// so every state change, command and status pulse is compared in the clock
// it shows. The mode is compared only while the adaptation runs.
class AcqTap {
 public:
  AcqTap() : model_(swap_hold_of_build(), dd_settle_of_build()) {}

  void cycle(bool reset, bool srst, const AcqInput& input, const AcqOutput& got) {
    ++cycles_;
    if (reset) {
      model_.reset();
      started_ = false;
      return;
    }
    blocks_ += input.block;
    // the clock of a software reset is left out, its edge sends the unit to LOS
    if (!srst) compare(got, model_.output(input));
    model_.clock(input);
    started_ = true;
  }

  AcqTally& tally() { return tally_; }

  uint64_t cycles() const { return cycles_; }
  uint64_t blocks() const { return blocks_; }
  uint64_t events() const { return events_; }

  std::string counts() const {
    return format("%llu clocks, %llu state changes, %llu reseeds, %llu shifted seeds, %llu row swaps, %llu foe restarts, "
                  "%llu mode changes, %llu search changes, %llu lock changes, %llu lock_lost, %llu relock, "
                  "%llu timeout, %llu guard_limit, %llu return_limit, %llu returns, %llu early losses, "
                  "%llu seed turns",
                  static_cast<unsigned long long>(tally_.clocks), static_cast<unsigned long long>(tally_.state_changes),
                  static_cast<unsigned long long>(tally_.reseeds), static_cast<unsigned long long>(shift_seeds_),
                  static_cast<unsigned long long>(swaps_),
                  static_cast<unsigned long long>(foe_restarts_), static_cast<unsigned long long>(mode_changes_),
                  static_cast<unsigned long long>(search_changes_), static_cast<unsigned long long>(lock_changes_),
                  static_cast<unsigned long long>(tally_.lock_losses), static_cast<unsigned long long>(tally_.relocks),
                  static_cast<unsigned long long>(tally_.timeouts),
                  static_cast<unsigned long long>(tally_.guard_limits),
                  static_cast<unsigned long long>(tally_.return_limits),
                  static_cast<unsigned long long>(model_.returns_taken()),
                  static_cast<unsigned long long>(model_.early_losses()),
                  static_cast<unsigned long long>(tally_.turns));
  }

  uint64_t returns_taken() const { return model_.returns_taken(); }
  uint64_t early_losses() const { return model_.early_losses(); }

  std::string differences() const {
    return format("clocks with the state, other commands, frame_search and status pulses differing %llu/%llu/%llu/%llu",
                  static_cast<unsigned long long>(state_differ_), static_cast<unsigned long long>(command_differ_),
                  static_cast<unsigned long long>(search_differ_), static_cast<unsigned long long>(pulse_differ_));
  }

 private:
  static constexpr uint64_t kShown = 6;

  void compare(const AcqOutput& got, const AcqOutput& expected) {
    ++tally_.clocks;
    const bool running = !expected.adapt_freeze;
    const bool state_differs = got.state != expected.state;
    const bool commands_differ =
        got.ted_enable != expected.ted_enable || got.dc_freeze != expected.dc_freeze ||
        got.iq_freeze != expected.iq_freeze || got.agc_freeze != expected.agc_freeze ||
        got.ingress_restart != expected.ingress_restart ||
        got.adapt_freeze != expected.adapt_freeze || (running && got.adapt_mode != expected.adapt_mode) ||
        got.adapt_reseed != expected.adapt_reseed || got.adapt_swap_rows != expected.adapt_swap_rows ||
        got.foe_freeze != expected.foe_freeze || got.cpr_joint_allowed != expected.cpr_joint_allowed ||
        got.locked != expected.locked || got.foe_restart != expected.foe_restart ||
        got.seed_estimate != expected.seed_estimate || got.seed_restart != expected.seed_restart ||
        got.adapt_shift_seed != expected.adapt_shift_seed || got.seed_orientation != expected.seed_orientation;
    const bool search_differs = got.frame_search != expected.frame_search;
    const bool pulses_differ = got.lock_lost != expected.lock_lost || got.relock != expected.relock ||
                               got.timeout != expected.timeout || got.guard_limit != expected.guard_limit ||
                               got.return_limit != expected.return_limit ||
                               got.early_loss != expected.early_loss;
    state_differ_ += state_differs;
    command_differ_ += commands_differ;
    search_differ_ += search_differs;
    pulse_differ_ += pulses_differ;
    if (state_differs || commands_differ || search_differs || pulses_differ) {
      ++tally_.differ;
      const std::string what = "unit " + text_of(got) + "; model " + text_of(expected);
      if (tally_.differ == 1)
        checks().fail(cycles_, "acq tap", what);
      else if (tally_.differ <= kShown)
        checks().info(format("acq tap cycle %llu: ", static_cast<unsigned long long>(cycles_)) + what);
    }

    // events of the model, each matched by the unit in a clock without a difference
    if (started_) {
      const bool changed = expected.state != last_.state;
      const bool mode_change = running && !last_.adapt_freeze && expected.adapt_mode != last_.adapt_mode;
      tally_.state_changes += changed;
      tally_.reseeds += expected.adapt_reseed;
      swaps_ += expected.adapt_swap_rows;
      foe_restarts_ += expected.foe_restart;
      shift_seeds_ += expected.adapt_shift_seed;
      mode_changes_ += mode_change;
      search_changes_ += expected.frame_search != last_.frame_search;
      lock_changes_ += expected.locked != last_.locked;
      tally_.timeouts += expected.timeout;
      tally_.lock_losses += expected.lock_lost;
      tally_.relocks += expected.relock;
      tally_.guard_limits += expected.guard_limit;
      tally_.return_limits += expected.return_limit;
      tally_.turns += expected.seed_orientation != last_.seed_orientation && expected.state != kAcqLos;
      events_ += changed + expected.adapt_reseed + expected.adapt_swap_rows + expected.foe_restart +
                 expected.seed_restart + expected.adapt_shift_seed + mode_change +
                 (expected.locked != last_.locked) + expected.timeout + expected.lock_lost + expected.relock +
                 expected.guard_limit + expected.return_limit + expected.early_loss;
    }
    last_ = expected;
  }

  AcqModel model_;
  AcqOutput last_;
  bool started_ = false;
  AcqTally tally_;
  uint64_t cycles_ = 0;
  uint64_t blocks_ = 0;
  uint64_t events_ = 0;
  uint64_t swaps_ = 0;
  uint64_t foe_restarts_ = 0;
  uint64_t shift_seeds_ = 0;
  uint64_t mode_changes_ = 0;
  uint64_t search_changes_ = 0;
  uint64_t lock_changes_ = 0;
  uint64_t state_differ_ = 0;
  uint64_t command_differ_ = 0;
  uint64_t search_differ_ = 0;
  uint64_t pulse_differ_ = 0;
};

std::map<const void*, AcqTap>& acq_taps() {
  static std::map<const void*, AcqTap> instances;
  return instances;
}

// Acquisition events with their clock, printed only with +trace set. Level 1
// gives state changes and commands, level 2 adds the error power and the
// FOE step every 16 blocks.
struct AcqTrace {
  uint64_t cycles = 0;
  uint64_t blocks = 0;
  bool started = false;
  unsigned state = 0;
  bool los = false;
  bool ted_locked = false;
  bool frame_locked = false;
  bool frame_swap = false;
  bool frame_search = false;
  unsigned adapt_mode = 0;

  // error power and FOE step summed over the blocks since the last superframe boundary
  uint64_t frame_blocks = 0;
  double frame_error_power = 0.0;
  double frame_foe_step = 0.0;
};

AcqTrace& acq_trace() {
  static AcqTrace instance;
  return instance;
}

std::function<void(const AcqCycle&)>& cycle_listener() {
  static std::function<void(const AcqCycle&)> listener;
  return listener;
}

}  // namespace

void on_acq_cycle(std::function<void(const AcqCycle&)> listener) { cycle_listener() = std::move(listener); }

AcqTally acq_tally() {
  AcqTally sum;
  for (auto& entry : acq_taps()) {
    const AcqTally& one = entry.second.tally();
    sum.clocks += one.clocks;
    sum.state_changes += one.state_changes;
    sum.returns += entry.second.returns_taken();
    sum.early_losses += entry.second.early_losses();
    sum.turns += one.turns;
    sum.reseeds += one.reseeds;
    sum.timeouts += one.timeouts;
    sum.lock_losses += one.lock_losses;
    sum.relocks += one.relocks;
    sum.guard_limits += one.guard_limits;
    sum.return_limits += one.return_limits;
    sum.differ += one.differ;
  }
  return sum;
}

// A run with block ticks or output beats must have compared at least one
// event of the model with the unit.
void report_acq_tap() {
  for (auto& entry : acq_taps()) {
    AcqTap& tap = entry.second;
    checks().info(format("acq tap: %llu events compared, %llu clocks differ, ",
                         static_cast<unsigned long long>(tap.events()),
                         static_cast<unsigned long long>(tap.tally().differ)) +
                  tap.counts());
    if (tap.tally().differ) checks().info("acq tap: " + tap.differences());
    if (tap.events() == 0 && tap.blocks() > 0)
      checks().fail(tap.cycles(), "acq tap",
                    format("%llu block ticks at the unit, but no event was compared",
                           static_cast<unsigned long long>(tap.blocks())));
    else
      require_compared(tap.cycles(), "acq tap", 0, tap.events());
  }
  if (acq_taps().empty()) require_compared(0, "acq tap", 0, 0);
}

}  // namespace mkb

extern "C" void mkb_acq_tap(svBit in_reset, svBit in_srst, unsigned state, svBit block, svBit los, svBit ted_locked,
                            int ted_freq_word, unsigned error_power, svBit singular_event, int foe_step,
                            svBit frame_locked, svBit frame_swap, svBit frame_miss, svBit frame_boundary,
                            unsigned frame_quadrant, unsigned pilot_count, unsigned pilot_errors, svBit qam16,
                            svBit manual, unsigned manual_state, unsigned timeout_timing, unsigned timeout_cma,
                            unsigned timeout_foe, unsigned timeout_rde, unsigned timeout_frame, unsigned timeout_dd,
                            unsigned cma_blocks, unsigned foe_settle_blocks, unsigned rde_blocks, unsigned dd_blocks,
                            unsigned pilot_error_limit, unsigned pilot_window_log2, unsigned guard_restarts,
                            unsigned frame_returns, svBit ted_enable, svBit dc_freeze, svBit iq_freeze,
                            svBit agc_freeze, svBit ingress_restart, svBit adapt_freeze, unsigned adapt_mode,
                            svBit reseed, svBit swap_rows,
                            svBit foe_freeze, svBit frame_search, svBit joint_allowed, svBit locked, svBit foe_restart,
                            svBit seed_estimate, svBit seed_restart, svBit shift_seed, unsigned orientation, svBit lock_lost, svBit relock, svBit timeout, svBit guard_limit, svBit return_limit,
                            svBit early_loss) {
  using namespace mkb;
  AcqInput input;
  input.srst = in_srst;
  AcqSettings& settings = input.settings;
  settings.manual = manual;
  settings.manual_state = manual_state;
  settings.timeout_timing = timeout_timing;
  settings.timeout_cma = timeout_cma;
  settings.timeout_foe = timeout_foe;
  settings.timeout_rde = timeout_rde;
  settings.timeout_frame = timeout_frame;
  settings.timeout_dd = timeout_dd;
  settings.cma_blocks = cma_blocks;
  settings.foe_settle_blocks = foe_settle_blocks;
  settings.rde_blocks = rde_blocks;
  settings.dd_blocks = dd_blocks;
  settings.pilot_error_limit = pilot_error_limit;
  settings.pilot_window_log2 = pilot_window_log2;
  settings.guard_restarts = guard_restarts;
  settings.frame_returns = frame_returns;
  input.qam16 = qam16;
  input.block = block;
  input.los = los;
  input.ted_locked = ted_locked;
  input.singular_event = singular_event;
  input.frame_locked = frame_locked;
  input.swap_detected = frame_swap;
  input.pilot_count = pilot_count;
  input.pilot_bit_errors = {pilot_errors & 7, (pilot_errors >> 3) & 7};

  AcqOutput got;
  got.state = state;
  got.ted_enable = ted_enable;
  got.dc_freeze = dc_freeze;
  got.iq_freeze = iq_freeze;
  got.agc_freeze = agc_freeze;
  got.ingress_restart = ingress_restart;
  got.adapt_freeze = adapt_freeze;
  got.adapt_mode = adapt_mode;
  got.adapt_reseed = reseed;
  got.adapt_swap_rows = swap_rows;
  got.foe_freeze = foe_freeze;
  got.frame_search = frame_search;
  got.cpr_joint_allowed = joint_allowed;
  got.locked = locked;
  got.foe_restart = foe_restart;
  got.seed_estimate = seed_estimate;
  got.seed_restart = seed_restart;
  got.adapt_shift_seed = shift_seed;
  got.seed_orientation = orientation;
  got.lock_lost = lock_lost;
  got.relock = relock;
  got.timeout = timeout;
  got.guard_limit = guard_limit;
  got.return_limit = return_limit;
  got.early_loss = early_loss;
  acq_taps()[svGetScope()].cycle(in_reset, in_srst, input, got);

  if (cycle_listener()) {
    AcqCycle now;
    now.reset = in_reset || in_srst;
    now.state = state;
    now.block = block;
    now.los = los;
    now.ted_locked = ted_locked;
    now.singular_event = singular_event;
    now.frame_locked = frame_locked;
    now.sf_boundary = frame_boundary;
    now.reseed = reseed;
    now.timeout = timeout;
    now.lock_lost = lock_lost;
    now.relock = relock;
    now.guard_limit = guard_limit;
    now.return_limit = return_limit;
    now.locked = locked;
    now.manual = manual;
    now.guard_restarts = guard_restarts;
    now.frame_returns = frame_returns;
    now.orientation = orientation;
    cycle_listener()(now);
  }
  AcqTrace& t = acq_trace();
  ++t.cycles;
  if (trace_level() == 0) return;
  if (in_reset || in_srst) {
    t.started = false;
    return;
  }
  const uint64_t cycle = t.cycles;
  if (!t.started || state != t.state)
    trace(cycle, "acq", format("state %s -> %s, ted locked %d, freq word %d, foe step %d, error power %u",
                               t.started ? acq_state_name(t.state) : "reset", acq_state_name(state), ted_locked,
                               ted_freq_word, foe_step, error_power));
  if (t.started) {
    if (los != t.los) trace(cycle, "acq", format("los %d", los));
    if (ted_locked != t.ted_locked) trace(cycle, "acq", format("ted locked %d, freq word %d", ted_locked, ted_freq_word));
    if (frame_locked != t.frame_locked)
      trace(cycle, "acq", format("frame locked %d, quadrant 0x%x", frame_locked, frame_quadrant));
    if (frame_swap && !t.frame_swap) trace(cycle, "acq", "frame swap detected");
    if (!frame_swap && t.frame_swap) trace(cycle, "acq", "frame swap cleared");
    if (frame_search != t.frame_search) trace(cycle, "acq", format("frame search %d", frame_search));
    if (adapt_mode != t.adapt_mode) trace(cycle, "acq", format("adaptation mode %u", adapt_mode));
  }
  if (frame_miss) trace(cycle, "acq", "preamble miss");
  if (frame_boundary && trace_level() >= 2) {
    const double blocks = static_cast<double>(std::max<uint64_t>(t.frame_blocks, 1));
    trace(cycle, "acq",
          format("superframe boundary, pilot errors 0x%x, mean error power %.1f and foe step %.1f over %llu blocks",
                 pilot_errors, t.frame_error_power / blocks, t.frame_foe_step / blocks,
                 static_cast<unsigned long long>(t.frame_blocks)));
    t.frame_blocks = 0;
    t.frame_error_power = 0.0;
    t.frame_foe_step = 0.0;
  }
  if (swap_rows) trace(cycle, "acq", format("row swap command, error power %u", error_power));
  if (reseed) trace(cycle, "acq", "reseed command");
  if (foe_restart) trace(cycle, "acq", "foe average restart command");
  if (seed_restart) trace(cycle, "acq", "offset estimate restart command");
  if (shift_seed) trace(cycle, "acq", format("shifted seed command, orientation %u", orientation));
  if (timeout) trace(cycle, "acq", format("timeout in %s", acq_state_name(t.state)));
  if (return_limit) trace(cycle, "acq", "return limit");
  if (early_loss) trace(cycle, "acq", "early loss");
  if (singular_event) trace(cycle, "acq", "singular event");
  if (guard_limit) trace(cycle, "acq", "guard limit");
  if (block) {
    ++t.frame_blocks;
    t.frame_error_power += error_power;
    t.frame_foe_step += foe_step;
    if (trace_level() >= 2 && t.blocks % 16 == 0)
      trace(cycle, "acq", format("block %llu in %s, error power %u, foe step %d, freq word %d",
                                 static_cast<unsigned long long>(t.blocks), acq_state_name(state), error_power,
                                 foe_step, ted_freq_word));
    ++t.blocks;
  }
  t.started = true;
  t.state = state;
  t.los = los;
  t.ted_locked = ted_locked;
  t.frame_locked = frame_locked;
  t.frame_swap = frame_swap;
  t.frame_search = frame_search;
  t.adapt_mode = adapt_mode;
}
