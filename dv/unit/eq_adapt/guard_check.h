#ifndef EQ_ADAPT_GUARD_CHECK_H
#define EQ_ADAPT_GUARD_CHECK_H

#include "bits.h"
#include "eq_adapt_model.h"
#include "layout.h"

namespace mkb::eq {

// DC response of a loaded bank in full precision, for checks that do not go
// through the guard's own arithmetic
struct DcMatrix {
  Cplx h[4];

  static Cplx product(const Cplx& a, const Cplx& b) {
    return Cplx{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  }

  Cplx determinant() const {
    const Cplx main = product(h[0], h[3]);
    const Cplx cross = product(h[1], h[2]);
    return Cplx{main.re - cross.re, main.im - cross.im};
  }

  int64_t x_row_energy() const {
    return h[0].re * h[0].re + h[0].im * h[0].im + h[1].re * h[1].re + h[1].im * h[1].im;
  }

  int64_t y_row_energy() const {
    return h[2].re * h[2].re + h[2].im * h[2].im + h[3].re * h[3].re + h[3].im * h[3].im;
  }
};

inline DcMatrix dc_matrix(const Packed& coef_bits) {
  DcMatrix dc{};
  for (int filter = 0; filter < 4; ++filter) {
    for (int tap = 0; tap < kNtaps; ++tap) {
      dc.h[filter].re += coef_bits.get_signed(coef_lsb(filter, tap) + kCoefW, kCoefW);
      dc.h[filter].im += coef_bits.get_signed(coef_lsb(filter, tap), kCoefW);
    }
  }
  return dc;
}

}  // namespace mkb::eq

#endif
