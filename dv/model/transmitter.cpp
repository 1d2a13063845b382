#include "transmitter.h"

#include <algorithm>
#include <iterator>

namespace mkb {

Transmitter::Transmitter(Modulation modulation, uint64_t seed, int middle_run_limit)
    : modulation_(modulation),
      seed_(seed),
      middle_run_limit_(middle_run_limit),
      known_{known_symbols(0), known_symbols(1)} {}

Modulation Transmitter::modulation(int64_t superframe) const {
  auto after = switches_.upper_bound(superframe);
  return after == switches_.begin() ? modulation_ : std::prev(after)->second;
}

bool Transmitter::switch_modulation(int64_t superframe, Modulation modulation) {
  if (superframe <= drawn_ || (!cache_.empty() && cache_.rbegin()->first >= superframe)) return false;
  switches_.erase(switches_.lower_bound(superframe), switches_.end());
  switches_[superframe] = modulation;
  return true;
}

const Transmitter::Words& Transmitter::words(int64_t superframe) {
  auto found = cache_.find(superframe);
  if (found != cache_.end()) return found->second;

  Rng rng(seed_ ^ (static_cast<uint64_t>(superframe) * 0xd1b54a32d192ed03ULL + 0x51ed27));
  const unsigned mask = (1u << bits_per_symbol(modulation(superframe))) - 1;
  Words generated;
  for (auto& pol_words : generated) {
    pol_words.resize(kPayload);
    for (auto& word : pol_words) word = static_cast<uint8_t>(rng.next() >> 60) & mask;
  }

  // b1 and b3 select magnitude 3 of I and Q, so they must differ on the middle ring
  if (modulation_ == Modulation::qam16 && middle_ring_.period > 0) {
    for (int start = middle_ring_.first; start < kPayload; start += middle_ring_.period)
      for (int j = start; j < std::min(start + middle_ring_.length, kPayload); ++j)
        for (auto& pol_words : generated) {
          const uint8_t word = pol_words[j];
          pol_words[j] = static_cast<uint8_t>((word & 0x7) | ((~word << 2) & 0x8));
        }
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

void Transmitter::set_middle_ring_bursts(const MiddleRingBursts& bursts) {
  middle_ring_ = bursts;
  cache_.clear();
}

unsigned Transmitter::payload_word(int64_t superframe, int pol, int j) {
  return words(superframe)[pol][j];
}

std::array<cplx, kPols> Transmitter::symbol(int64_t n) {
  const int64_t superframe = n / kSuperframe;
  const int position = static_cast<int>(n % kSuperframe);
  const Modulation modulation = this->modulation(superframe);
  drawn_ = std::max(drawn_, superframe);
  std::array<cplx, kPols> out;
  for (int pol = 0; pol < kPols; ++pol) {
    switch (kind_at(position)) {
      case SymbolKind::preamble:
        out[pol] = map_known(modulation, known_[pol].preamble[position]);
        break;
      case SymbolKind::pilot:
        out[pol] = map_known(modulation, known_[pol].pilot[(position - kPreamble) / kPilotPeriod]);
        break;
      case SymbolKind::payload:
        out[pol] = map_symbol(modulation, payload_word(superframe, pol, payload_index(position)));
        break;
    }
  }
  return out;
}

void Transmitter::forget_before(int64_t superframe) {
  cache_.erase(cache_.begin(), cache_.lower_bound(superframe));
}

}  // namespace mkb
