#include "regmap.h"

#include "check.h"

namespace mkb {

std::shared_ptr<ApbTransfer> program_modulation(Bench& bench, Modulation) {
  bench.stop("the register map does not yet give the modulation setting");
  return nullptr;
}

std::shared_ptr<ApbTransfer> set_datapath_reset(Bench& bench, bool) {
  bench.stop("the register map does not yet give the datapath reset bit of CTRL");
  return nullptr;
}

}  // namespace mkb
