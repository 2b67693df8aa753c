// Aylsham-LSD model input normalization

#ifndef ALY_NORM_H
#define ALY_NORM_H

#include <cmath>
#include <cstdint>

#include "aly_arith.h"

namespace aly_model {

struct SymbolHeader {
  int re_exp = 0;
  int ch_exp = 0;
  unsigned noise_mant = 0;
  int noise_exp = 0;
};

// per-symbol scale: a sample with exponent x becomes v * mant * 2^(x + offset)
template <typename T>
struct SymbolScale {
  T mant{};
  int offset = 0;
  int re_shift = 0;
  int ch_shift = 0;
};

// Keep the larger of the noise variance and the floor, the noise on equal
// values. A zero noise mantissa always loses and a zero floor mantissa
// counts as one.
template <typename T>
SymbolScale<T> symbol_scale(const SymbolHeader& header,
                            unsigned floor_mant, int floor_exp) {
  unsigned mant = floor_mant == 0 ? 1u : floor_mant;
  int exp = floor_exp;
  if (header.noise_mant != 0 &&
      std::ldexp(static_cast<double>(header.noise_mant), header.noise_exp) >=
          std::ldexp(static_cast<double>(mant), exp)) {
    mant = header.noise_mant;
    exp = header.noise_exp;
  }

  // split off an odd exponent into the rsqrt input
  const int parity = exp & 1;
  const int even_exp = exp - parity;
  const T x = static_cast<T>(static_cast<int64_t>(mant) << parity);
  const MantExp<T> root = aly_rsqrt<T>(x);

  SymbolScale<T> scale;
  scale.mant = root.mant;
  scale.offset = -even_exp / 2 - root.exp - 7;
  scale.re_shift = header.re_exp + scale.offset;
  scale.ch_shift = header.ch_exp + scale.offset;
  return scale;
}

// one 16-bit component to sample_t, 18 bits with 9 fraction
template <typename T>
T normalize_component(int value, const T& mant, int shift) {
  if constexpr (is_bit_true<T>) {
    const int64_t product = static_cast<int64_t>(value) * mant;
    if (shift >= 0) {
      if (product == 0) return 0;
      if (shift > 30) return sat_s<int64_t>(product > 0 ? (int64_t(1) << 40)
                                                        : -(int64_t(1) << 40),
                                            kSampleWidth);
      return sat_s<int64_t>(product * (int64_t(1) << shift), kSampleWidth);
    }
    if (-shift > 40) return 0;
    return sat_s<int64_t>(rnd<int64_t>(product, -shift), kSampleWidth);
  } else {
    return std::ldexp(static_cast<double>(value) * mant, shift);
  }
}

}  // namespace aly_model

#endif
