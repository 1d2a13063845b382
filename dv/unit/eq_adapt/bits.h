#ifndef EQ_ADAPT_BITS_H
#define EQ_ADAPT_BITS_H

#include <cstdint>
#include <type_traits>
#include <vector>

#include "verilated.h"

// A packed SystemVerilog value as little-endian 32-bit words, bit 0 being the
// LSB of the last declared field.
class Packed {
 public:
  explicit Packed(int width) : words_((width + 31) / 32, 0), width_(width) {}

  void set(int lsb, int width, int64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      const int pos = lsb + bit;
      const uint32_t mask = 1u << (pos % 32);
      if ((value >> bit) & 1) {
        words_[pos / 32] |= mask;
      } else {
        words_[pos / 32] &= ~mask;
      }
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int pos = lsb + bit;
      value |= static_cast<uint64_t>((words_[pos / 32] >> (pos % 32)) & 1) << bit;
    }
    return value;
  }

  int64_t get_signed(int lsb, int width) const {
    const uint64_t raw = get(lsb, width);
    const uint64_t sign = 1ull << (width - 1);
    return static_cast<int64_t>(raw ^ sign) - static_cast<int64_t>(sign);
  }

  void clear() {
    for (auto& word : words_) word = 0;
  }

  int width() const { return width_; }
  uint32_t* data() { return words_.data(); }
  const uint32_t* data() const { return words_.data(); }

 private:
  std::vector<uint32_t> words_;
  int width_;
};

template <std::size_t N>
void to_port(VlWide<N>& port, const Packed& value) {
  for (std::size_t word = 0; word < N; ++word) port[word] = value.data()[word];
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
void to_port(T& port, const Packed& value) {
  uint64_t raw = value.data()[0];
  if (value.width() > 32) raw |= static_cast<uint64_t>(value.data()[1]) << 32;
  port = static_cast<T>(raw);
}

template <std::size_t N>
void from_port(const VlWide<N>& port, Packed& value) {
  for (std::size_t word = 0; word < N; ++word) value.data()[word] = port[word];
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
void from_port(const T& port, Packed& value) {
  const uint64_t raw = static_cast<uint64_t>(port);
  value.data()[0] = static_cast<uint32_t>(raw);
  if (value.width() > 32) value.data()[1] = static_cast<uint32_t>(raw >> 32);
}

#endif
