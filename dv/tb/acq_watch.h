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
  bool locked = false;
  bool manual = false;
  unsigned guard_restarts = 0;
};

// called in every clock, also with the trace off
void on_acq_cycle(std::function<void(const AcqCycle&)> listener);

}  // namespace mkb
