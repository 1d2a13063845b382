#include "arith.h"

#include <cmath>

namespace mkb {

int64_t cordic_angle(int64_t x, int64_t y, int in_width, int angle_width) {
  const int z_width = angle_width + 4;
  const int64_t z_mask = (int64_t{1} << z_width) - 1;
  int64_t z = 0;

  // pre-rotation into the right half plane
  if (x < 0 && y >= 0) {
    const int64_t t = x;
    x = y;
    y = -t;
    z = int64_t{1} << (z_width - 2);
  } else if (x < 0 && y < 0) {
    const int64_t t = x;
    x = -y;
    y = t;
    z = 3 * (int64_t{1} << (z_width - 2));
  }
  x *= 4;
  y *= 4;
  z += 8;

  for (int i = 0; i < angle_width; ++i) {
    const double turn = std::atan(std::ldexp(1.0, -i)) / (2.0 * M_PI);
    const auto table = static_cast<int64_t>(std::llround(std::ldexp(turn, 32)));
    const int64_t step = (table + (int64_t{1} << (31 - z_width))) >> (32 - z_width);
    const int64_t next_x = y >= 0 ? x + (y >> i) : x - (y >> i);
    const int64_t next_y = y >= 0 ? y - (x >> i) : y + (x >> i);
    z += y >= 0 ? step : -step;
    x = next_x;
    y = next_y;
  }
  (void)in_width;
  return (z & z_mask) >> 4;
}

Complex64 phasor(int64_t phase, int phase_width) {
  const double angle = 2.0 * M_PI * static_cast<double>(phase) / std::ldexp(1.0, phase_width);
  return {std::llround(1024.0 * std::cos(angle)), std::llround(1024.0 * std::sin(angle))};
}

namespace {

uint64_t isqrt(uint64_t value) {
  auto root = static_cast<uint64_t>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) --root;
  while ((root + 1) * (root + 1) <= value) ++root;
  return root;
}

}  // namespace

Rsqrt rsqrt(uint64_t x, int in_width) {
  if (x == 0) return {0, in_width / 2};
  int zeros = 0;
  while (!((x >> (in_width - 1 - zeros)) & 1)) ++zeros;
  const int k = zeros / 2;
  const uint64_t mask = in_width >= 64 ? ~0ULL : (1ULL << in_width) - 1;
  const uint64_t normalized = (x << (2 * k)) & mask;
  const auto upper = static_cast<int64_t>(normalized >> (in_width - 16));
  const auto index = static_cast<int64_t>(normalized >> (in_width - 6));
  const auto seed = static_cast<int64_t>((isqrt((uint64_t{1} << 37) / static_cast<uint64_t>(2 * index + 1)) + 1) >> 1);
  const int64_t q = rnd(seed * seed, 15);
  const int64_t p = upper * q;
  const int64_t h = rnd(3 * (int64_t{1} << 29) - p, 14);
  const int64_t product = seed * h;
  int64_t g = product < 0 ? 0 : rnd(product, 16);
  if (g > 0xffff) g = 0xffff;
  return {g, k};
}

}  // namespace mkb
