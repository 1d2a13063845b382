#include "acq_model.h"

namespace mkb {

namespace {

constexpr uint32_t kDwellMax = (1u << 20) - 1;
constexpr unsigned kPilotHoldClocks = 3;

bool searching_state(unsigned state) { return state == kAcqFrame || state == kAcqDd || state == kAcqLocked; }

}  // namespace

const char* acq_state_name(unsigned state) {
  static const char* const kNames[] = {"LOS", "TIMING", "CMA", "FOE", "RDE", "FRAME", "DD", "LOCKED"};
  return state < 8 ? kNames[state] : "?";
}

AcqModel::AcqModel(unsigned swap_hold, unsigned dd_settle) : swap_hold_(swap_hold), dd_settle_(dd_settle) { reset(); }

void AcqModel::reset() {
  state_ = kAcqLos;
  ted_restart_ = false;
  previous_ = kAcqLos;
  pulses_ = AcqOutput{};
  dwell_ = 0;
  blocks_ = 0;
  restarts_ = 0;
  refused_seen_ = false;
  returns_ = 0;
  relock_pending_ = false;
  swap_hold_left_ = 0;
  swap_waiting_ = false;
  pilot_hold_left_ = 0;
  window_pilots_ = 0;
  window_errors_ = 0;
  window_closed_ = false;
  closed_errors_ = 0;
  joint_withdrawn_ = false;
  window_passed_ = false;
  orientation_ = kOrientDiagonal;
}

uint32_t AcqModel::timeout_of(const AcqSettings& settings) const {
  switch (state_) {
    case kAcqTiming: return settings.timeout_timing;
    case kAcqCma: return settings.timeout_cma;
    case kAcqFoe: return settings.timeout_foe;
    case kAcqRde: return settings.timeout_rde;
    case kAcqFrame: return settings.timeout_frame;
    case kAcqDd: return settings.timeout_dd;
    default: return 0;
  }
}

AcqOutput AcqModel::output(const AcqInput& now) const {
  AcqOutput out = pulses_;
  out.state = state_;
  out.ted_enable = state_ != kAcqLos && !ted_restart_;
  out.dc_freeze = state_ == kAcqLos;
  out.iq_freeze = state_ == kAcqLos;
  out.agc_freeze = state_ == kAcqLos;
  out.ingress_restart = state_ == kAcqLos;
  out.adapt_freeze = state_ == kAcqLos || state_ == kAcqTiming;
  out.foe_freeze = state_ == kAcqLos || state_ == kAcqTiming || state_ == kAcqCma;

  const unsigned acquiring = now.qam16 ? kAdaptRde : kAdaptCma;
  switch (state_) {
    case kAcqRde: out.adapt_mode = kAdaptRde; break;
    case kAcqFrame: out.adapt_mode = acquiring; break;
    case kAcqDd: out.adapt_mode = kAdaptDd; break;
    case kAcqLocked: out.adapt_mode = now.settings.dd_blocks ? kAdaptDd : acquiring; break;
    default: out.adapt_mode = kAdaptCma; break;
  }

  out.frame_search = searching_state(state_) && !swap_waiting_ && swap_hold_left_ == 0 && pilot_hold_left_ == 0;
  out.cpr_joint_allowed = state_ == kAcqLocked && !joint_withdrawn_;
  out.locked = state_ == kAcqLocked;
  out.foe_restart = state_ == kAcqFoe && previous_ != kAcqFoe;
  out.seed_estimate = state_ == kAcqTiming;
  out.seed_restart = state_ == kAcqTiming && previous_ == kAcqLos;
  out.adapt_shift_seed = state_ == kAcqCma && previous_ == kAcqTiming;
  out.seed_orientation = orientation_;
  return out;
}

void AcqModel::clock(const AcqInput& in) {
  if (in.srst) {
    reset();
    return;
  }
  const AcqSettings& s = in.settings;
  const unsigned state = state_;
  unsigned next = state;
  AcqOutput pulses;
  bool guard_accepted = false;
  bool swap_start = false;
  bool pilot_hold = false;
  bool ted_restart = false;

  const bool pilot_loss = state == kAcqLocked && window_closed_ && closed_errors_ > s.pilot_error_limit;
  const bool holding = swap_waiting_ || swap_hold_left_ > 0 || pilot_hold_left_ > 0;
  bool general = true;
  const auto blocks_done = [&](uint32_t count) { return blocks_ >= count; };

  // priority: manual, loss of signal, timeout, accepted guard event, own transitions
  if (s.manual) {
    next = s.manual_state;
  } else if (in.los) {
    next = kAcqLos;
    pulses.lock_lost = state == kAcqLocked;
  } else if (timeout_of(s) != 0 && dwell_ >= timeout_of(s)) {
    next = kAcqTiming;
    pulses.adapt_reseed = true;
    pulses.timeout = true;

    // a timeout with the TED out of lock restarts the timing loop
    ted_restart = !in.ted_locked;
  } else {
    general = false;
    // events in LOS and TIMING, the clock that leaves LOS included, are ignored
    if (in.singular_event && state != kAcqLos && state != kAcqTiming) {
      if (restarts_ < s.guard_restarts) {
        guard_accepted = true;
        ++restarts_;
        next = kAcqCma;
        pulses.lock_lost = state == kAcqLocked;
      } else if (!refused_seen_) {
        refused_seen_ = true;
        pulses.guard_limit = true;
      }
    }
    general = guard_accepted;
    if (!guard_accepted) {
      switch (state) {
        case kAcqLos:
          next = kAcqTiming;
          pulses.adapt_reseed = true;
          break;
        case kAcqTiming:
          if (in.ted_locked) next = kAcqCma;
          break;
        case kAcqCma:
          if (blocks_done(s.cma_blocks)) next = kAcqFoe;
          break;
        case kAcqFoe:
          if (blocks_done(s.foe_settle_blocks)) next = in.qam16 ? kAcqRde : kAcqFrame;
          break;
        case kAcqRde:
          if (blocks_done(s.rde_blocks)) next = kAcqFrame;
          break;
        case kAcqFrame:
          // a lock reported while the search is held low is the stale one being dropped
          if (holding) {
            break;
          } else if (in.swap_detected) {
            pulses.adapt_swap_rows = true;
            swap_start = true;
          } else if (in.frame_locked) {
            next = s.dd_blocks ? kAcqDd : kAcqLocked;
          }
          break;
        case kAcqDd:
          if (!in.frame_locked) {
            if (returns_ < s.frame_returns) {
              ++returns_;
              ++returns_taken_;
              next = kAcqFrame;
            } else {
              next = kAcqTiming;
              pulses.adapt_reseed = true;
              pulses.return_limit = true;
            }
          } else if (blocks_done(dd_settle_ + s.dd_blocks)) {
            next = kAcqLocked;
          }
          break;
        case kAcqLocked:
          // a visit whose first pilot window fails is a failed attempt
          if (in.frame_locked && pilot_loss && !window_passed_) {
            next = kAcqTiming;
            pulses.adapt_reseed = true;
            pulses.lock_lost = true;
            pulses.early_loss = true;
            ++early_losses_;
          } else if (!in.frame_locked || pilot_loss) {
            next = kAcqFrame;
            pulses.lock_lost = true;
            pilot_hold = in.frame_locked;
          }
          break;
        default:
          break;
      }
    }
  }

  const bool entered = next != state || pulses.timeout || guard_accepted;
  if (!s.manual) {
    if (pulses.lock_lost) relock_pending_ = true;
    if (next == kAcqLocked && state != kAcqLocked && relock_pending_) {
      pulses.relock = true;
      relock_pending_ = false;
    }
  }

  // every reseed after a failed attempt turns the seed, loss of signal resets it
  if (next == kAcqLos) {
    orientation_ = kOrientDiagonal;
  } else if (pulses.adapt_reseed && state != kAcqLos) {
    orientation_ = (orientation_ + 1) % 3;
  }

  // a clean window closed in this visit to LOCKED
  if (state != kAcqLocked || next != kAcqLocked) {
    window_passed_ = false;
  } else if (window_closed_ && !pilot_loss) {
    window_passed_ = true;
  }

  // joint mode stays withdrawn after a guard event in LOCKED until LOCKED is entered again
  joint_withdrawn_ = state == kAcqLocked && (joint_withdrawn_ || in.singular_event);

  // a new attempt at every entry to TIMING or LOCKED
  if ((next != state || pulses.timeout) && (next == kAcqTiming || next == kAcqLocked)) {
    restarts_ = 0;
    refused_seen_ = false;
    returns_ = 0;
  }

  // pilot window of DD and LOCKED, whose comparison clock belongs to no window
  const bool in_window = state == kAcqDd || state == kAcqLocked;
  const bool comparing = window_closed_;
  const uint64_t pilots = window_pilots_ + in.pilot_count;
  const uint64_t errors = window_errors_ + in.pilot_bit_errors[0] + in.pilot_bit_errors[1];
  window_closed_ = false;
  if (next != state || !in_window || comparing) {
    window_pilots_ = 0;
    window_errors_ = 0;
  } else if (in.pilot_count != 0) {
    if (pilots >= (uint64_t{1} << s.pilot_window_log2)) {
      window_closed_ = true;
      closed_errors_ = errors;
    }
    window_pilots_ = pilots;
    window_errors_ = errors;
  }

  // Frame search holds after a row swap and after a pilot error loss. The
  // swap flag is followed only while the state's own transitions decide,
  // and every hold ends when FRAME is left.
  if (swap_start) {
    swap_hold_left_ = swap_hold_;
    swap_waiting_ = true;
  } else {
    if (swap_hold_left_ > 0) --swap_hold_left_;
    swap_waiting_ = swap_waiting_ && !general && state == kAcqFrame && in.swap_detected;
  }
  if (pilot_hold) {
    pilot_hold_left_ = kPilotHoldClocks;
  } else if (pilot_hold_left_ > 0) {
    --pilot_hold_left_;
  }
  if (state == kAcqFrame && next != kAcqFrame) {
    swap_hold_left_ = 0;
    pilot_hold_left_ = 0;
    swap_waiting_ = false;
  }

  dwell_ = entered ? 0 : (dwell_ < kDwellMax ? dwell_ + 1 : dwell_);
  blocks_ = entered ? 0 : blocks_ + (in.block ? 1u : 0u);
  previous_ = state;
  state_ = next;
  pulses_ = pulses;
  ted_restart_ = ted_restart;
}

}  // namespace mkb
