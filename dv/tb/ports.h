#pragma once

#include <cstdint>

#include "verilated.h"

namespace mkb {

// bit fields of Verilator ports, narrow (up to 64 bits) or wide
inline uint64_t field_mask(int width) { return width >= 64 ? ~0ULL : (1ULL << width) - 1; }

inline uint64_t get_field(uint64_t port, int lsb, int width) { return (port >> lsb) & field_mask(width); }

inline void set_field(uint64_t& port, int lsb, int width, uint64_t value) {
  const uint64_t mask = field_mask(width) << lsb;
  port = (port & ~mask) | ((value << lsb) & mask);
}

inline uint64_t get_field(uint32_t port, int lsb, int width) { return (port >> lsb) & field_mask(width); }

template <std::size_t N>
uint64_t get_field(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <std::size_t N>
void set_field(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      port[bit / 32] |= mask;
    else
      port[bit / 32] &= ~mask;
  }
}

template <std::size_t N>
bool equal(const VlWide<N>& a, const VlWide<N>& b) {
  for (std::size_t i = 0; i < N; ++i)
    if (a[i] != b[i]) return false;
  return true;
}

inline bool equal(uint64_t a, uint64_t b) { return a == b; }

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ULL << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace mkb

namespace mkb {

inline void clear(uint64_t& port) { port = 0; }

template <std::size_t N>
void clear(VlWide<N>& port) {
  for (std::size_t i = 0; i < N; ++i) port[i] = 0;
}

}  // namespace mkb
