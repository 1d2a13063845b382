#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "frame.h"
#include "rng.h"

namespace mkb {

// transmitted superframes, numbered from 0. Superframe i starts at transmitted
// symbol 4160·i. Payload bits come from a stream seeded by the superframe
// number, so any superframe can be rebuilt in any order.
class Transmitter {
 public:
  // a positive middle_run_limit caps runs of 16-QAM payload symbols on the
  // middle ring (one component 1, the other 3) between two pilots
  Transmitter(Modulation modulation, uint64_t seed, int middle_run_limit = 0);

  Modulation modulation() const { return modulation_; }

  // payload bit word (b0 in bit 0) of payload symbol j
  unsigned payload_word(int64_t superframe, int pol, int j);

  // clean symbol n of both polarizations
  std::array<cplx, kPols> symbol(int64_t n);

  // drop superframes below this number
  void forget_before(int64_t superframe);

 private:
  using Words = std::array<std::vector<uint8_t>, kPols>;

  const Words& words(int64_t superframe);

  Modulation modulation_;
  uint64_t seed_;
  int middle_run_limit_;
  std::array<KnownSymbols, kPols> known_;
  std::map<int64_t, Words> cache_;
};

}  // namespace mkb
