#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "frame.h"
#include "rng.h"

namespace mkb {

// 16-QAM payload bursts on the middle ring (one component of magnitude 3, the
// other 1): from payload symbol first of every superframe on, a burst of
// length payload symbols of both polarizations starts every period symbols
struct MiddleRingBursts {
  int first = 0;
  int period = 0;
  int length = 0;
};

// transmitted superframes, numbered from 0. Superframe i starts at transmitted
// symbol 4160·i. Payload bits come from a stream seeded by the superframe
// number, so any superframe can be rebuilt in any order.
class Transmitter {
 public:
  // a positive middle_run_limit caps runs of 16-QAM payload symbols on the
  // middle ring (one component 1, the other 3) between two pilots
  Transmitter(Modulation modulation, uint64_t seed, int middle_run_limit = 0);

  // modulation of superframe 0 on
  Modulation modulation() const { return modulation_; }
  Modulation modulation(int64_t superframe) const;

  // sends superframe on and every later one in a new modulation; false when
  // a symbol or payload word of superframe or a later one was already drawn
  bool switch_modulation(int64_t superframe, Modulation modulation);

  // payload bit word (b0 in bit 0) of payload symbol j
  unsigned payload_word(int64_t superframe, int pol, int j);

  // every superframe read after the call is built with the bursts
  void set_middle_ring_bursts(const MiddleRingBursts& bursts);

  // clean symbol n of both polarizations
  std::array<cplx, kPols> symbol(int64_t n);

  // drop superframes below this number
  void forget_before(int64_t superframe);

 private:
  using Words = std::array<std::vector<uint8_t>, kPols>;

  const Words& words(int64_t superframe);

  Modulation modulation_;
  std::map<int64_t, Modulation> switches_;
  int64_t drawn_ = -1;  // highest superframe drawn
  uint64_t seed_;
  int middle_run_limit_;
  std::array<KnownSymbols, kPols> known_;
  MiddleRingBursts middle_ring_;
  std::map<int64_t, Words> cache_;
};

}  // namespace mkb
