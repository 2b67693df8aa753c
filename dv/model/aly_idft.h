// Aylsham-LSD model inverse DFT

#ifndef ALY_IDFT_H
#define ALY_IDFT_H

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <stdexcept>
#include <vector>

#include "aly_arith.h"

namespace aly_model {

constexpr int kIdftSizeMax = 3240;
constexpr int kIdftLoadMax = 4800;
constexpr int kIdftSizes = 53;
constexpr int kIdftWidth = 18;
constexpr int kIdftExpWidth = 5;
constexpr int kIdftConstFrac = 15;
constexpr int kIdftTurnBits = 12;
constexpr int kIdftQuarter = 1 << (kIdftTurnBits - 2);
constexpr int kIdftStepBits = 32;
constexpr int kIdftPeakBits = 17;
constexpr double kIdftPi = 3.14159265358979323846;

// radices of one size in pass order
struct IdftPlan {
  int size = 0;
  std::vector<int> radices;

  int passes() const { return int(radices.size()); }
};

// exponents of 2, 3 and 5 in m, or false if m has another factor
inline bool idft_factor(int m, int& twos, int& threes, int& fives) {
  twos = threes = fives = 0;
  if (m <= 0) return false;
  while (m % 2 == 0) {
    m /= 2;
    ++twos;
  }
  while (m % 3 == 0) {
    m /= 3;
    ++threes;
  }
  while (m % 5 == 0) {
    m /= 5;
    ++fives;
  }
  return m == 1;
}

// M = 12 * NUM_PRB with NUM_PRB = 2^a 3^b 5^c, at most 3,240
inline bool idft_size_valid(int m) {
  int twos = 0;
  int threes = 0;
  int fives = 0;
  if (m > kIdftSizeMax || m % 12 != 0) return false;
  return idft_factor(m, twos, threes, fives);
}

// every valid size, smallest first
inline const std::vector<int>& idft_sizes() {
  static const std::vector<int> sizes = [] {
    std::vector<int> list;
    for (int m = 12; m <= kIdftSizeMax; m += 12)
      if (idft_size_valid(m)) list.push_back(m);
    return list;
  }();
  return sizes;
}

// radix 4 passes, one radix 2 pass if alpha is odd, radix 3, then radix 5
inline IdftPlan idft_plan(int m) {
  if (!idft_size_valid(m)) throw std::invalid_argument("not a DFT-spread size");
  int twos = 0;
  int threes = 0;
  int fives = 0;
  idft_factor(m, twos, threes, fives);
  IdftPlan plan;
  plan.size = m;
  for (int i = 0; i < twos / 2; ++i) plan.radices.push_back(4);
  if (twos % 2) plan.radices.push_back(2);
  for (int i = 0; i < threes; ++i) plan.radices.push_back(3);
  for (int i = 0; i < fives; ++i) plan.radices.push_back(5);
  return plan;
}

inline int idft_passes(int m) { return idft_plan(m).passes(); }

// STEP_M = round(2^32 / M), half up, in integers
inline int64_t idft_step(int m) {
  const int64_t num = (int64_t(1) << (kIdftStepBits + 1)) + m;
  return num / (2 * int64_t(m));
}

// QW[i] = round(2^15 sin(2 pi i / 4096)), half up, i = 0 ... 1024
inline const std::array<int64_t, kIdftQuarter + 1>& idft_quarter_wave() {
  static const std::array<int64_t, kIdftQuarter + 1> table = [] {
    std::array<int64_t, kIdftQuarter + 1> t{};
    const long double pi = 3.141592653589793238462643383279502884L;
    for (int i = 0; i <= kIdftQuarter; ++i) {
      const long double value =
          32768.0L * std::sin(2.0L * pi * i / (4.0L * kIdftQuarter));
      t[i] = static_cast<int64_t>(std::floor(value + 0.5L));
    }
    return t;
  }();
  return table;
}

// Omega_r(q) of the radix kernels; exact cosine and sine in double
template <typename T>
void idft_kernel(int r, int q, T& re, T& im) {
  const double angle = 2.0 * kIdftPi * double(q) / double(r);
  const double c = 32768.0 * std::cos(angle);
  const double s = 32768.0 * std::sin(angle);
  if constexpr (is_bit_true<T>) {
    re = T(round_half_up(c));
    im = T(round_half_up(s));
  } else {
    re = c;
    im = s;
  }
}

// turn index of W(q): rnd_20(q * STEP_M) mod 4096
inline int idft_turn(int q, int m) {
  const int64_t product = int64_t(q) * idft_step(m);
  return int(rnd<int64_t>(product, kIdftStepBits - kIdftTurnBits) & ((1 << kIdftTurnBits) - 1));
}

// W(q) ~ 2^15 e^(+j 2 pi q / M), from the quarter-wave table; exact in double
template <typename T>
void idft_twiddle(int q, int m, T& re, T& im) {
  if constexpr (is_bit_true<T>) {
    const auto& qw = idft_quarter_wave();
    const int a = idft_turn(q, m);
    const int h = a / kIdftQuarter;
    const int i = a % kIdftQuarter;
    const T c = T(qw[kIdftQuarter - i]);
    const T s = T(qw[i]);
    switch (h) {
      case 0:
        re = c;
        im = s;
        break;
      case 1:
        re = -s;
        im = c;
        break;
      case 2:
        re = -c;
        im = -s;
        break;
      default:
        re = s;
        im = -c;
        break;
    }
  } else {
    const double angle = 2.0 * kIdftPi * double(q) / double(m);
    re = 32768.0 * std::cos(angle);
    im = 32768.0 * std::sin(angle);
  }
}

// array position rho(t) of output sample t after the last pass
inline std::vector<int> idft_positions(const IdftPlan& plan) {
  std::vector<int> spans;
  int block = plan.size;
  for (int r : plan.radices) {
    block /= r;
    spans.push_back(block);
  }
  std::vector<int> position(plan.size);
  for (int t = 0; t < plan.size; ++t) {
    int rest = t;
    int rho = 0;
    for (int p = 0; p < plan.passes(); ++p) {
      rho += (rest % plan.radices[p]) * spans[p];
      rest /= plan.radices[p];
    }
    position[t] = rho;
  }
  return position;
}

// bit length of the integer part of a non-negative peak
template <typename T>
int idft_bit_length(T peak) {
  if constexpr (is_bit_true<T>) {
    int length = 0;
    for (uint64_t v = uint64_t(peak); v; v >>= 1) ++length;
    return length;
  } else {
    if (peak < 1.0) return 0;
    int exponent = 0;
    std::frexp(peak, &exponent);
    return exponent;
  }
}

// what the passes did, for the self-checks
struct IdftStats {
  std::vector<int> shifts;
  int saturated = 0;
  double u_peak = 0.0;
};

// Inverse DFT of one layer of M samples in eq_t scaling (14 fraction bits).
// z receives the M mantissas in natural order and the return value is the
// block exponent E, so that Z_t = z_t * 2^(E - 14). With T = int64_t every
// rounding, saturation and table of the specification is applied. With
// T = double the same passes and shifts run with every rounding and
// saturation removed, and the kernel constants and twiddles are the exact
// cosines and sines.
template <typename T>
int idft_layer(const std::vector<T>& x_re, const std::vector<T>& x_im, std::vector<T>& z_re,
               std::vector<T>& z_im, IdftStats* stats = nullptr) {
  const int m = int(x_re.size());
  const IdftPlan plan = idft_plan(m);
  if (int(x_im.size()) != m) throw std::invalid_argument("x_re and x_im differ in length");
  std::vector<T> a_re = x_re;
  std::vector<T> a_im = x_im;
  if (stats) *stats = IdftStats();
  int exponent = 0;
  int block = m;

  for (int p = 0; p < plan.passes(); ++p) {
    const int r = plan.radices[p];
    const int span = block / r;
    const int stride = m / block;

    // pass shift from the peak
    T peak(0);
    for (int k = 0; k < m; ++k) {
      const T mag_re = a_re[k] < 0 ? -a_re[k] : a_re[k];
      const T mag_im = a_im[k] < 0 ? -a_im[k] : a_im[k];
      if (mag_re > peak) peak = mag_re;
      if (mag_im > peak) peak = mag_im;
    }
    const int headroom = kIdftPeakBits - idft_bit_length<T>(peak);
    const int growth = r == 2 ? 2 : 3;
    const int shift = growth > headroom ? growth - headroom : 0;
    if (stats) stats->shifts.push_back(shift);

    // kernel constants of this radix
    std::array<T, 5> omega_re{};
    std::array<T, 5> omega_im{};
    for (int q = 0; q < r; ++q) idft_kernel<T>(r, q, omega_re[q], omega_im[q]);

    // butterflies
    for (int b = 0; b < m / block; ++b) {
      for (int j = 0; j < span; ++j) {
        const int base = b * block + j;
        std::array<T, 5> in_re{};
        std::array<T, 5> in_im{};
        for (int n = 0; n < r; ++n) {
          in_re[n] = a_re[base + n * span];
          in_im[n] = a_im[base + n * span];
        }
        for (int k = 0; k < r; ++k) {
          T y_re(0);
          T y_im(0);
          for (int n = 0; n < r; ++n) {
            const int q = (n * k) % r;
            y_re += in_re[n] * omega_re[q] - in_im[n] * omega_im[q];
            y_im += in_re[n] * omega_im[q] + in_im[n] * omega_re[q];
          }
          const T u_re = rnd<T>(y_re, kIdftConstFrac + shift);
          const T u_im = rnd<T>(y_im, kIdftConstFrac + shift);
          T w_re;
          T w_im;
          idft_twiddle<T>(j * k * stride, m, w_re, w_im);
          const T v_re = rnd<T>(u_re * w_re - u_im * w_im, kIdftConstFrac);
          const T v_im = rnd<T>(u_re * w_im + u_im * w_re, kIdftConstFrac);
          a_re[base + k * span] = sat_s<T>(v_re, kIdftWidth);
          a_im[base + k * span] = sat_s<T>(v_im, kIdftWidth);
          if (stats) {
            if (a_re[base + k * span] != v_re || a_im[base + k * span] != v_im)
              ++stats->saturated;
            stats->u_peak = std::max({stats->u_peak, std::fabs(double(u_re)),
                                      std::fabs(double(u_im))});
          }
        }
      }
    }
    exponent += shift;
    block = span;
  }

  // natural order
  const std::vector<int> position = idft_positions(plan);
  z_re.assign(m, T(0));
  z_im.assign(m, T(0));
  for (int t = 0; t < m; ++t) {
    z_re[t] = a_re[position[t]];
    z_im[t] = a_im[position[t]];
  }
  return exponent;
}

}  // namespace aly_model

#endif
