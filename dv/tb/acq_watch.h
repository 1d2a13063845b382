#pragma once

#include <cstdint>
#include <functional>

namespace mkb {

// acquisition control's inputs and outputs in one clock
struct AcqCycle {
  bool reset = false;  // rst_ni or srst_i
  unsigned state = 0;
  bool block = false;
  bool los = false;
  bool ted_locked = false;
  bool singular_event = false;
  bool frame_locked = false;
  bool sf_boundary = false;
  bool reseed = false;
  bool timeout = false;
  bool lock_lost = false;
  bool relock = false;
  bool guard_limit = false;
  bool return_limit = false;
  bool locked = false;
  bool manual = false;
  unsigned guard_restarts = 0;
  unsigned frame_returns = 0;
  unsigned orientation = 0;
};

// DD_SETTLE of the build (acquisition chapter, DD length)
unsigned dd_settle_of_build();

// called in every clock, also with the trace off
void on_acq_cycle(std::function<void(const AcqCycle&)> listener);

// events of the acquisition model since the start of the run, all DUT
// copies together
struct AcqTally {
  uint64_t clocks = 0;
  uint64_t state_changes = 0;
  uint64_t returns = 0;  // DD to FRAME with returns left
  uint64_t reseeds = 0;
  uint64_t timeouts = 0;
  uint64_t lock_losses = 0;
  uint64_t relocks = 0;
  uint64_t guard_limits = 0;
  uint64_t return_limits = 0;
  uint64_t early_losses = 0;  // pilot error losses in the first window of a visit to LOCKED
  uint64_t turns = 0;         // seed orientations taken after a failed attempt
  uint64_t differ = 0;  // clocks in which the design differed from the model
};

AcqTally acq_tally();

}  // namespace mkb
