#pragma once

#include <array>
#include <cstdint>

namespace mkb {

enum AcqState : unsigned {
  kAcqLos = 0,
  kAcqTiming = 1,
  kAcqCma = 2,
  kAcqFoe = 3,
  kAcqRde = 4,
  kAcqFrame = 5,
  kAcqDd = 6,
  kAcqLocked = 7,
};

enum AdaptMode : unsigned { kAdaptCma = 0, kAdaptRde = 1, kAdaptDd = 2 };

enum SeedOrientation : unsigned { kOrientDiagonal = 0, kOrientReal = 1, kOrientComplex = 2 };

const char* acq_state_name(unsigned state);

// acq_cfg_t as presented at the unit
struct AcqSettings {
  bool manual = false;
  unsigned manual_state = 0;
  uint32_t timeout_timing = 0;
  uint32_t timeout_cma = 0;
  uint32_t timeout_foe = 0;
  uint32_t timeout_rde = 0;
  uint32_t timeout_frame = 0;
  uint32_t timeout_dd = 0;
  uint32_t cma_blocks = 0;
  uint32_t foe_settle_blocks = 0;
  uint32_t rde_blocks = 0;
  uint32_t dd_blocks = 0;
  uint32_t pilot_error_limit = 0;
  unsigned pilot_window_log2 = 0;
  unsigned guard_restarts = 0;
  unsigned frame_returns = 0;
};

// one clock at the unit's inputs
struct AcqInput {
  bool srst = false;
  AcqSettings settings;
  bool qam16 = false;
  bool block = false;
  bool los = false;
  bool ted_locked = false;
  bool singular_event = false;
  bool frame_locked = false;
  bool swap_detected = false;
  unsigned pilot_count = 0;
  std::array<unsigned, 2> pilot_bit_errors{};
};

// acq_cmd_t and acq_status_t in one clock
struct AcqOutput {
  unsigned state = kAcqLos;
  bool ted_enable = false;
  bool dc_freeze = true;
  bool iq_freeze = true;
  bool agc_freeze = true;
  bool ingress_restart = true;
  bool adapt_freeze = true;
  unsigned adapt_mode = kAdaptCma;
  bool adapt_reseed = false;
  bool adapt_swap_rows = false;
  bool foe_freeze = true;
  bool frame_search = false;
  bool cpr_joint_allowed = false;
  bool locked = false;
  bool foe_restart = false;
  bool seed_estimate = false;
  bool seed_restart = false;
  bool adapt_shift_seed = false;
  unsigned seed_orientation = kOrientDiagonal;
  bool lock_lost = false;
  bool relock = false;
  bool timeout = false;
  bool guard_limit = false;
  bool return_limit = false;
  bool early_loss = false;
};

// Clock-exact model of acquisition control, written from the acquisition
// chapter. Every decision is taken from the state register and the inputs
// of a clock and shows in the state, the commands and the status pulses of
// the next clock.
class AcqModel {
 public:
  // swap_hold and dd_settle are the SWAP_HOLD and DD_SETTLE of the build
  // (acquisition chapter, Swap and relock and DD length)
  AcqModel(unsigned swap_hold, unsigned dd_settle);

  void reset();

  // values in the current clock, whose settings and modulation select the
  // adaptation mode of the state register
  AcqOutput output(const AcqInput& now) const;

  // inputs presented in the current clock, then the edge that ends it
  void clock(const AcqInput& input);

  unsigned guard_count() const { return restarts_; }
  unsigned return_count() const { return returns_; }
  uint64_t returns_taken() const { return returns_taken_; }
  uint64_t early_losses() const { return early_losses_; }
  unsigned orientation() const { return orientation_; }

 private:
  uint32_t timeout_of(const AcqSettings& settings) const;
  uint32_t blocks_of(const AcqSettings& settings, bool qam16) const;

  unsigned swap_hold_;
  unsigned dd_settle_;
  unsigned state_ = kAcqLos;
  bool ted_restart_ = false;
  unsigned previous_ = kAcqLos;
  AcqOutput pulses_;
  uint32_t dwell_ = 0;
  uint32_t blocks_ = 0;
  unsigned restarts_ = 0;
  bool refused_seen_ = false;
  unsigned returns_ = 0;
  bool relock_pending_ = false;
  unsigned swap_hold_left_ = 0;
  bool swap_waiting_ = false;
  unsigned pilot_hold_left_ = 0;
  uint64_t window_pilots_ = 0;
  uint64_t window_errors_ = 0;
  bool window_closed_ = false;
  uint64_t closed_errors_ = 0;
  bool joint_withdrawn_ = false;
  uint64_t returns_taken_ = 0;
  bool window_passed_ = false;
  unsigned orientation_ = kOrientDiagonal;
  uint64_t early_losses_ = 0;
};

}  // namespace mkb
