#pragma once

#include <cstdint>

#include "../model/back_beat.h"
#include "dut.h"
#include "svdpi.h"

namespace mkb {

inline uint64_t tap_bits(const svBitVecVal* vector, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((vector[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

inline int64_t tap_signed(const svBitVecVal* vector, int lsb, int width) {
  const uint64_t value = tap_bits(vector, lsb, width);
  const uint64_t sign = 1ULL << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// meta_t, last field in the low bits
constexpr int kSfPosBits = 13;
constexpr int kNcoBits = 20;
constexpr int kQuadrantLsb = 3 * kLanes + kSfPosBits + 2;
constexpr int kNcoStepLsb = kQuadrantLsb + 4;
constexpr int kNcoPhaseLsb = kNcoStepLsb + kNcoBits;
constexpr int kTagLsb = kNcoPhaseLsb + kNcoBits;
constexpr int kModulationLsb = kTagLsb + 32 + 3;
constexpr int kMetaBits = kModulationLsb + 1;

inline BeatMeta tap_meta(const svBitVecVal* vector) {
  BeatMeta meta;
  int at = 0;
  meta.pilot = tap_bits(vector, at, kLanes);
  at += kLanes;
  meta.preamble = tap_bits(vector, at, kLanes);
  at += kLanes;
  meta.sf_start = tap_bits(vector, at, kLanes);
  at += kLanes;
  meta.sf_pos = static_cast<int>(tap_bits(vector, at, kSfPosBits));
  at += kSfPosBits;
  meta.lock_lost = tap_bits(vector, at++, 1);
  meta.framed = tap_bits(vector, at++, 1);
  meta.qam16 = tap_bits(vector, kModulationLsb, 1);
  meta.quadrant[0] = static_cast<int>(tap_bits(vector, kQuadrantLsb, 2));
  meta.quadrant[1] = static_cast<int>(tap_bits(vector, kQuadrantLsb + 2, 2));
  at = kTagLsb;
  meta.tag = static_cast<uint32_t>(tap_bits(vector, at, 32));
  at += 32;
  meta.stop = tap_bits(vector, at++, 1);
  meta.restart = tap_bits(vector, at++, 1);
  meta.valid = tap_bits(vector, at++, 1);
  return meta;
}

// sym_beat_t and decision_beat_t, [pol][lane] with im in the low half
inline SymbolBeat tap_beat(const svBitVecVal* meta, const svBitVecVal* z, const svBitVecVal* decision) {
  constexpr int kSymbolBits = 12;
  constexpr int kDecisionBits = 4;
  SymbolBeat beat;
  beat.meta = tap_meta(meta);
  for (int pol = 0; pol < 2; ++pol) {
    beat.z[pol].resize(kLanes);
    beat.decision[pol].resize(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int index = pol * kLanes + lane;
      beat.z[pol][lane] = {tap_signed(z, index * 2 * kSymbolBits + kSymbolBits, kSymbolBits),
                           tap_signed(z, index * 2 * kSymbolBits, kSymbolBits)};
      beat.decision[pol][lane] = static_cast<unsigned>(tap_bits(decision, index * kDecisionBits, kDecisionBits));
    }
  }
  return beat;
}

}  // namespace mkb
