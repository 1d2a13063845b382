#pragma once

#include <functional>

#include "../model/back_beat.h"

namespace mkb {

// every cycle at the monitor's input: its reset, the frame unit beat it
// takes with its symbols and decisions, and the update pulse of its results
void on_monitor_cycle(std::function<void(bool, const SymbolBeat&, bool)> listener);

}  // namespace mkb
