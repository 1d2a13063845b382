#include <cstdint>
#include <functional>
#include <string>

#include "acq_watch.h"
#include "check.h"
#include "svdpi.h"

namespace mkb {

namespace {

const char* state_name(unsigned state) {
  static const char* const kNames[] = {"LOS", "TIMING", "CMA", "FOE", "RDE", "FRAME", "DD", "LOCKED"};
  return state < 8 ? kNames[state] : "?";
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

}  // namespace mkb

extern "C" void mkb_acq_tap(svBit in_reset, unsigned state, svBit block, svBit los, svBit ted_locked, int ted_freq_word,
                            unsigned error_power, svBit singular_event, int foe_step, svBit frame_locked,
                            svBit frame_swap, svBit frame_miss, svBit frame_boundary, unsigned frame_quadrant,
                            unsigned pilot_errors, svBit frame_search, svBit swap_rows, svBit reseed,
                            svBit foe_restart, unsigned adapt_mode, svBit timeout, svBit lock_lost,
                            svBit relock, svBit guard_limit, svBit locked, svBit manual,
                            unsigned guard_restarts) {
  using namespace mkb;
  if (cycle_listener()) {
    AcqCycle now;
    now.reset = in_reset;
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
    now.locked = locked;
    now.manual = manual;
    now.guard_restarts = guard_restarts;
    cycle_listener()(now);
  }
  AcqTrace& t = acq_trace();
  ++t.cycles;
  if (trace_level() == 0) return;
  if (in_reset) {
    t.started = false;
    return;
  }
  const uint64_t cycle = t.cycles;
  if (!t.started || state != t.state)
    trace(cycle, "acq", format("state %s -> %s, ted locked %d, freq word %d, foe step %d, error power %u",
                               t.started ? state_name(t.state) : "reset", state_name(state), ted_locked, ted_freq_word,
                               foe_step, error_power));
  if (t.started) {
    if (los != t.los) trace(cycle, "acq", format("los %d", los));
    if (ted_locked != t.ted_locked) trace(cycle, "acq", format("ted locked %d, freq word %d", ted_locked, ted_freq_word));
    if (frame_locked != t.frame_locked)
      trace(cycle, "acq", format("frame locked %d, quadrant 0x%x", frame_locked, frame_quadrant));
    if (frame_swap && !t.frame_swap) trace(cycle, "acq", "frame swap detected");
    if (frame_search != t.frame_search) trace(cycle, "acq", format("frame search %d", frame_search));
    if (adapt_mode != t.adapt_mode) trace(cycle, "acq", format("adaptation mode %u", adapt_mode));
  }
  if (frame_miss) trace(cycle, "acq", "preamble miss");
  if (frame_boundary && trace_level() >= 2)
    trace(cycle, "acq", format("superframe boundary, pilot errors 0x%x", pilot_errors));
  if (swap_rows) trace(cycle, "acq", format("row swap command, error power %u", error_power));
  if (reseed) trace(cycle, "acq", "reseed command");
  if (foe_restart) trace(cycle, "acq", "foe average restart command");
  if (timeout) trace(cycle, "acq", format("timeout in %s", state_name(t.state)));
  if (singular_event) trace(cycle, "acq", "singular event");
  if (guard_limit) trace(cycle, "acq", "guard limit");
  if (block) {
    if (trace_level() >= 2 && t.blocks % 16 == 0)
      trace(cycle, "acq", format("block %llu in %s, error power %u, foe step %d, freq word %d",
                                 static_cast<unsigned long long>(t.blocks), state_name(state), error_power, foe_step,
                                 ted_freq_word));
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
