// Aylsham-LSD model QAM mapping

#ifndef ALY_QAM_H
#define ALY_QAM_H

#include <array>
#include <cstdint>

#include "aly_arith.h"

namespace aly_model {

// descriptor codes 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
inline int mod_bits(int modulation) { return 2 * modulation + 2; }
inline int mod_points(int modulation) { return 2 << modulation; }

// C_m = round(2^16 c_m) as the specification lists it
inline int64_t mod_scale(int modulation) {
  static const int64_t table[4] = {46341, 20724, 10112, 5026};
  return table[modulation];
}

// c_m^2 = 3 / (2 (Mod - 1)) as numerator and denominator
inline int64_t energy_denominator(int modulation) {
  return 2 * ((int64_t(1) << mod_bits(modulation)) - 1);
}

inline double mod_scale_real(int modulation) {
  return std::sqrt(3.0 / static_cast<double>(energy_denominator(modulation)));
}

// PAM value of one dimension from its bits, first bit in bit 0
inline int pam_of_bits(int modulation, unsigned dimension_bits) {
  const int count = mod_bits(modulation) / 2;
  int value = 1 - 2 * static_cast<int>((dimension_bits >> (count - 1)) & 1u);
  for (int i = count - 2; i >= 0; --i) {
    const int sign = 1 - 2 * static_cast<int>((dimension_bits >> i) & 1u);
    value = sign * ((1 << (count - 1 - i)) - value);
  }
  return value;
}

// bits of one dimension for PAM value a, first bit in bit 0
inline unsigned bits_of_pam(int modulation, int a) {
  static const auto table = [] {
    std::array<std::array<uint8_t, 32>, 4> t{};
    for (int m = 0; m < 4; ++m)
      for (unsigned b = 0; b < (1u << (mod_bits(m) / 2)); ++b)
        t[m][pam_of_bits(m, b) + 16] = static_cast<uint8_t>(b);
    return t;
  }();
  return table[modulation][a + 16];
}

// symbol of Qm bits (bit b0 in bit 0) as a PAM pair
inline void map_symbol(int modulation, unsigned bits, int& a_re, int& a_im) {
  const int count = mod_bits(modulation) / 2;
  unsigned even = 0;
  unsigned odd = 0;
  for (int i = 0; i < count; ++i) {
    even |= ((bits >> (2 * i)) & 1u) << i;
    odd |= ((bits >> (2 * i + 1)) & 1u) << i;
  }
  a_re = pam_of_bits(modulation, even);
  a_im = pam_of_bits(modulation, odd);
}

// bit b (0 to Qm-1) of a symbol given as a PAM pair
inline unsigned symbol_bit(int modulation, int a_re, int a_im, int b) {
  const unsigned dimension = bits_of_pam(modulation, (b & 1) ? a_im : a_re);
  return (dimension >> (b / 2)) & 1u;
}

// ENERGY_m(a) = rnd(64 a^2 c_m^2) in dist_t units, half up
template <typename T>
T symbol_energy(int modulation, int a) {
  const int64_t numerator = int64_t(64) * 3 * a * a;
  const int64_t denominator = energy_denominator(modulation);
  if constexpr (is_bit_true<T>) {
    return (2 * numerator + denominator) / (2 * denominator);
  } else {
    return static_cast<double>(numerator) / static_cast<double>(denominator);
  }
}

}  // namespace aly_model

#endif
