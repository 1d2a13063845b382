#pragma once

#include "apb_driver.h"

namespace mkb {

// every completed APB transfer, for the settings of the timing loop comparison
void ted_register_access(const ApbTransfer& transfer);

}  // namespace mkb
