#pragma once

#include <cstdint>

#include "apb_driver.h"

namespace mkb {

// every completed APB transfer, for the settings of the timing loop comparison
void ted_register_access(const ApbTransfer& transfer);

// hang-up pulses that the timing loop model took so far
uint64_t ted_hang_up_pulses();

}  // namespace mkb
