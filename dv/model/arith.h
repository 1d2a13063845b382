#pragma once

#include <cstdint>

namespace mkb {

// (x + 2^(n-1)) >>> n, half up
inline int64_t rnd(int64_t x, int n) { return n <= 0 ? x : (x + (int64_t{1} << (n - 1))) >> n; }

inline int64_t sat(int64_t x, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return x > high ? high : (x < low ? low : x);
}

struct Complex64 {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Complex64& other) const { return re == other.re && im == other.im; }
  bool operator!=(const Complex64& other) const { return !(*this == other); }
};

// a·b and a·b*, exact
inline Complex64 multiply(Complex64 a, Complex64 b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }
inline Complex64 multiply_conj(Complex64 a, Complex64 b) {
  return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
}

// vectoring CORDIC, angle in 2^-angle_width turn
int64_t cordic_angle(int64_t x, int64_t y, int in_width, int angle_width);

// phasor table entry at 1.0 = 1024
Complex64 phasor(int64_t phase, int phase_width);

// 1/sqrt(x) ~ g·2^(k - in_width/2 - 14)
struct Rsqrt {
  int64_t g;
  int k;
};
Rsqrt rsqrt(uint64_t x, int in_width);

}  // namespace mkb
