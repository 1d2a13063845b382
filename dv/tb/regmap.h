#pragma once

#include <cstdint>

#include "../model/frame.h"
#include "bench.h"

namespace mkb {

// settings the top-level tests make through the register file. Each queues
// its transfers and returns the last, or stops the bench where the register
// map does not give the field.
std::shared_ptr<ApbTransfer> program_modulation(Bench& bench, Modulation modulation);
std::shared_ptr<ApbTransfer> set_datapath_reset(Bench& bench, bool asserted);

}  // namespace mkb
