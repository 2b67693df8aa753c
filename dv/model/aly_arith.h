// Aylsham-LSD model arithmetic

#ifndef ALY_ARITH_H
#define ALY_ARITH_H

#include <array>
#include <cmath>
#include <cstdint>
#include <type_traits>

namespace aly_model {

// The model runs on int64_t (bit-true) or double (the same equations with
// every rounding and saturation removed). A fixed-point value keeps its
// integer scaling in both, so V stands for V * 2^-f either way.
template <typename T>
constexpr bool is_bit_true = std::is_integral<T>::value;

// round half up at bit s; a negative s, which no reachable input gives,
// shifts left
template <typename T>
T rnd(T v, int s) {
  if constexpr (is_bit_true<T>) {
    if (s < 0) return v * (T(1) << (-s));
    if (s == 0) return v;
    return (v + (T(1) << (s - 1))) >> s;
  } else {
    return std::ldexp(v, -s);
  }
}

// v * 2^s for either sign of s, truncating toward minus infinity
template <typename T>
T shift_left(T v, int s) {
  if constexpr (is_bit_true<T>) {
    return s >= 0 ? v * (T(1) << s) : (v >> (-s));
  } else {
    return std::ldexp(v, s);
  }
}

// symmetric signed saturation to w bits
template <typename T>
T sat_s(T v, int w) {
  if constexpr (is_bit_true<T>) {
    const T limit = (T(1) << (w - 1)) - 1;
    return v > limit ? limit : (v < -limit ? -limit : v);
  } else {
    return v;
  }
}

// unsigned saturation to w bits
template <typename T>
T sat_u(T v, int w) {
  if constexpr (is_bit_true<T>) {
    const T limit = (T(1) << w) - 1;
    return v > limit ? limit : (v < 0 ? 0 : v);
  } else {
    return v;
  }
}

// upper and lower clamps of the bit-true path, which the double path drops
// like every other saturation
template <typename T>
T clamp_max(T v, int64_t limit) {
  if constexpr (is_bit_true<T>) {
    return v > limit ? T(limit) : v;
  } else {
    return v;
  }
}

template <typename T>
T clamp_min(T v, int64_t limit) {
  if constexpr (is_bit_true<T>) {
    return v < limit ? T(limit) : v;
  } else {
    return v;
  }
}

// leading zeros of x in an n-bit field
inline int lzc(uint64_t x, int n) {
  int count = 0;
  for (int bit = n - 1; bit >= 0; --bit) {
    if ((x >> bit) & 1u) break;
    ++count;
  }
  return count;
}

// half-up rounding of a real value, as the table formulas use it
inline int64_t round_half_up(double v) {
  return static_cast<int64_t>(std::floor(v + 0.5));
}

// table of aly_rsqrt, 96 entries
inline const std::array<uint32_t, 96>& root_table() {
  static const std::array<uint32_t, 96> table = [] {
    std::array<uint32_t, 96> t{};
    for (int i = 0; i < 96; ++i)
      t[i] = static_cast<uint32_t>(
          round_half_up(65536.0 / std::sqrt((i + 32.5) / 32.0)));
    return t;
  }();
  return table;
}

// table of aly_recip, 64 entries
inline const std::array<uint32_t, 64>& recip_table() {
  static const std::array<uint32_t, 64> table = [] {
    std::array<uint32_t, 64> t{};
    for (int i = 0; i < 64; ++i)
      t[i] = static_cast<uint32_t>(
          round_half_up(131072.0 / ((i + 64.5) / 64.0)));
    return t;
  }();
  return table;
}

// mantissa and exponent of a reciprocal or reciprocal square root
template <typename T>
struct MantExp {
  T mant;
  int exp;
};

// 1/sqrt(X) ~ Y * 2^(-16-E) for an unsigned 40-bit X
inline MantExp<int64_t> rsqrt_bits(uint64_t x) {
  if (x == 0) x = 1;
  const int z = lzc(x, 40) & ~1;
  const uint64_t u = x << z;
  const int idx = static_cast<int>(u >> 33) - 32;
  const uint64_t table_value = root_table()[idx];
  const uint64_t a = u >> 22;
  const uint64_t t = (table_value * table_value) >> 16;
  const uint64_t p = (a * t) >> 16;
  const int64_t r = int64_t(3) * 65536 - static_cast<int64_t>(p);
  int64_t y = (static_cast<int64_t>(table_value) * r) >> 17;
  if (y > 65536) y = 65536;
  return {y, 19 - z / 2};
}

// 1/X ~ Y * 2^(-17-E) for an unsigned 32-bit X
inline MantExp<int64_t> recip_bits(uint64_t x) {
  if (x == 0) x = 1;
  const int n = lzc(x, 32);
  const uint64_t u = x << n;
  const int idx = static_cast<int>(u >> 25) - 64;
  const uint64_t table_value = recip_table()[idx];
  const uint64_t a = u >> 14;
  const uint64_t p = (a * table_value) >> 17;
  const int64_t r = (int64_t(1) << 18) - static_cast<int64_t>(p);
  int64_t y = (static_cast<int64_t>(table_value) * r) >> 17;
  if (y > 131072) y = 131072;
  return {y, 31 - n};
}

// exponent as the bit-true unit gives it, for a real input
inline int rsqrt_exp_of(double x) {
  if (x < 1.0) x = 1.0;
  int binary_exp = 0;
  std::frexp(x, &binary_exp);
  const int leading = 40 - binary_exp;
  return 19 - (leading & ~1) / 2;
}

inline int recip_exp_of(double x) {
  if (x < 1.0) x = 1.0;
  int binary_exp = 0;
  std::frexp(x, &binary_exp);
  return binary_exp - 1;
}

// Keep the exponent of the bit-true unit in double precision too, so the
// scaling of every later value is the same in both paths.
template <typename T>
MantExp<T> aly_rsqrt(T x) {
  if constexpr (is_bit_true<T>) {
    return rsqrt_bits(static_cast<uint64_t>(x < 0 ? 0 : x));
  } else {
    const double value = x > 0.0 ? x : 1.0;
    const int e = rsqrt_exp_of(value);
    return {std::ldexp(1.0 / std::sqrt(value), 16 + e), e};
  }
}

template <typename T>
MantExp<T> aly_recip(T x) {
  if constexpr (is_bit_true<T>) {
    return recip_bits(static_cast<uint64_t>(x < 0 ? 0 : x));
  } else {
    const double value = x > 0.0 ? x : 1.0;
    const int e = recip_exp_of(value);
    return {std::ldexp(1.0 / value, 17 + e), e};
  }
}

// widths of the shared package formats
constexpr int kSampleWidth = 18;
constexpr int kTriWidth = 20;
constexpr int kEqWidth = 18;
constexpr int kGainWidth = 18;
constexpr int kDistWidth = 24;
constexpr int kLlrWidth = 8;

}  // namespace aly_model

#endif
