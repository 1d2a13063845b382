#pragma once

#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <vector>

namespace mkb {

using cplx = std::complex<double>;

enum class Modulation { qpsk, qam16 };

constexpr int kPols = 2;
constexpr int kSuperframe = 4160;
constexpr int kPreamble = 64;
constexpr int kPilotPeriod = 32;
constexpr int kPilots = 128;
constexpr int kPayload = 3968;
constexpr int kPrbsBits = 384;
constexpr uint16_t kPrbsSeed[kPols] = {0x5f3e, 0x707d};

inline int bits_per_symbol(Modulation modulation) {
  return modulation == Modulation::qam16 ? 4 : 2;
}

enum class SymbolKind { preamble, pilot, payload };

inline SymbolKind kind_at(int position) {
  if (position < kPreamble) return SymbolKind::preamble;
  return (position - kPreamble) % kPilotPeriod == 0 ? SymbolKind::pilot : SymbolKind::payload;
}

// superframe position of payload symbol j
inline int payload_position(int j) {
  return kPreamble + kPilotPeriod * (j / (kPilotPeriod - 1)) + 1 + j % (kPilotPeriod - 1);
}

// payload index of a position, or -1
inline int payload_index(int position) {
  if (kind_at(position) != SymbolKind::payload) return -1;
  const int offset = position - kPreamble;
  return (offset / kPilotPeriod) * (kPilotPeriod - 1) + offset % kPilotPeriod - 1;
}

// PRBS15 x^15 + x^14 + 1, restarted every superframe
inline std::array<uint8_t, kPrbsBits> prbs_bits(uint16_t seed) {
  std::array<uint8_t, kPrbsBits> bits{};
  uint16_t state = seed & 0x7fff;
  for (auto& b : bits) {
    b = ((state >> 14) ^ (state >> 13)) & 1;
    state = static_cast<uint16_t>(((state << 1) | b) & 0x7fff);
  }
  return bits;
}

// known preamble and pilot symbols of one polarization, as sign bits (I, Q)
struct KnownSymbols {
  std::array<std::array<uint8_t, 2>, kPreamble> preamble;
  std::array<std::array<uint8_t, 2>, kPilots> pilot;
};

inline KnownSymbols known_symbols(int pol) {
  const auto bits = prbs_bits(kPrbsSeed[pol]);
  KnownSymbols known{};
  for (int n = 0; n < kPreamble; ++n) known.preamble[n] = {bits[2 * n], bits[2 * n + 1]};
  for (int k = 0; k < kPilots; ++k)
    known.pilot[k] = {bits[2 * kPreamble + 2 * k], bits[2 * kPreamble + 2 * k + 1]};
  return known;
}

// Gray mapping, bit b0 in bit 0 of the word, unit mean power
inline cplx map_symbol(Modulation modulation, unsigned bits) {
  const auto sign = [](unsigned b) { return 1.0 - 2.0 * static_cast<double>(b & 1); };
  if (modulation == Modulation::qpsk) {
    const double level = 1.0 / std::sqrt(2.0);
    return {sign(bits) * level, sign(bits >> 1) * level};
  }
  const double d = 1.0 / std::sqrt(10.0);
  const double re = sign(bits) * (1.0 + 2.0 * ((bits >> 1) & 1)) * d;
  const double im = sign(bits >> 2) * (1.0 + 2.0 * ((bits >> 3) & 1)) * d;
  return {re, im};
}

// preamble and pilot points: QPSK, on the corners in 16-QAM
inline cplx map_known(Modulation modulation, const std::array<uint8_t, 2>& signs) {
  const double level = modulation == Modulation::qam16 ? 3.0 / std::sqrt(10.0) : 1.0 / std::sqrt(2.0);
  return {(1.0 - 2.0 * signs[0]) * level, (1.0 - 2.0 * signs[1]) * level};
}

}  // namespace mkb
