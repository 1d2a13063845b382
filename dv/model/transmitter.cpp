#include "transmitter.h"

namespace mkb {

Transmitter::Transmitter(Modulation modulation, uint64_t seed, int middle_run_limit)
    : modulation_(modulation),
      seed_(seed),
      middle_run_limit_(middle_run_limit),
      known_{known_symbols(0), known_symbols(1)} {}

const Transmitter::Words& Transmitter::words(int64_t superframe) {
  auto found = cache_.find(superframe);
  if (found != cache_.end()) return found->second;

  Rng rng(seed_ ^ (static_cast<uint64_t>(superframe) * 0xd1b54a32d192ed03ULL + 0x51ed27));
  const unsigned mask = (1u << bits_per_symbol(modulation_)) - 1;
  Words generated;
  for (auto& pol_words : generated) {
    pol_words.resize(kPayload);
    for (auto& word : pol_words) word = static_cast<uint8_t>(rng.next() >> 60) & mask;
  }

  // a symbol that would make the run too long moves to the ring of its
  // in-phase level, so only the quadrature magnitude bit changes
  if (modulation_ == Modulation::qam16 && middle_run_limit_ > 0)
    for (auto& pol_words : generated) {
      int run = 0;
      for (int j = 0; j < kPayload; ++j) {
        if (j % (kPilotPeriod - 1) == 0) run = 0;
        uint8_t& word = pol_words[j];
        const bool middle = ((word >> 1) & 1) != ((word >> 3) & 1);
        run = middle ? run + 1 : 0;
        if (run > middle_run_limit_) {
          word = static_cast<uint8_t>((word & 0x7) | ((word << 2) & 0x8));
          run = 0;
        }
      }
    }
  return cache_.emplace(superframe, std::move(generated)).first->second;
}

unsigned Transmitter::payload_word(int64_t superframe, int pol, int j) {
  return words(superframe)[pol][j];
}

std::array<cplx, kPols> Transmitter::symbol(int64_t n) {
  const int64_t superframe = n / kSuperframe;
  const int position = static_cast<int>(n % kSuperframe);
  std::array<cplx, kPols> out;
  for (int pol = 0; pol < kPols; ++pol) {
    switch (kind_at(position)) {
      case SymbolKind::preamble:
        out[pol] = map_known(modulation_, known_[pol].preamble[position]);
        break;
      case SymbolKind::pilot:
        out[pol] = map_known(modulation_, known_[pol].pilot[(position - kPreamble) / kPilotPeriod]);
        break;
      case SymbolKind::payload:
        out[pol] = map_symbol(modulation_, payload_word(superframe, pol, payload_index(position)));
        break;
    }
  }
  return out;
}

void Transmitter::forget_before(int64_t superframe) {
  cache_.erase(cache_.begin(), cache_.lower_bound(superframe));
}

}  // namespace mkb
