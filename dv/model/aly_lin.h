// Aylsham-LSD model linear demapper and seed

#ifndef ALY_LIN_H
#define ALY_LIN_H

#include <array>

#include "aly_kb.h"
#include "aly_llr.h"
#include "aly_mmse.h"
#include "aly_qam.h"

namespace aly_model {

// Decision of one dimension: the point nearest to x / mu in units of C,
// from X 2^19 against 2k M C, ties to the smaller point.
template <typename T>
int lin_decision(T x, T bias_times_c, int modulation) {
  const int points = mod_points(modulation);
  int count = 0;
  for (int k = -(points / 2 - 1); k <= points / 2 - 1; ++k)
    if (shift_left<T>(x, 19) > T(2 * k) * bias_times_c) ++count;
  return -(points - 1) + 2 * count;
}

// seed of every layer, natural order, real then imaginary
template <typename T>
std::array<std::array<int, 2>, 4> lin_seed(const MmseResult<T>& mmse,
                                           const Equalized<T>& equalized,
                                           const std::array<int, 4>& mods) {
  std::array<std::array<int, 2>, 4> seed{};
  for (int l = 0; l < mmse.layers; ++l) {
    const T bias_times_c = mmse.bias[l] * scale_constant<T>(mods[l]);
    seed[l][0] = lin_decision<T>(equalized.x_re[l], bias_times_c, mods[l]);
    seed[l][1] = lin_decision<T>(equalized.x_im[l], bias_times_c, mods[l]);
  }
  return seed;
}

// max-log LLRs of every layer from the biased estimate, bias and gain
template <typename T>
LayerValues<T> lin_llrs(const MmseResult<T>& mmse, const Equalized<T>& equalized,
                        const std::array<int, 4>& mods, int llr_scale) {
  LayerValues<T> llr{};
  for (int l = 0; l < mmse.layers; ++l) {
    const int modulation = mods[l];
    const int points = mod_points(modulation);
    const T c = scale_constant<T>(modulation);
    const T bias_times_c = mmse.bias[l] * c;
    const T k_factor = rnd<T>(mmse.gain[l] * c * T(llr_scale), 16);

    for (int dimension = 0; dimension < 2; ++dimension) {
      const T x = dimension == 0 ? equalized.x_re[l] : equalized.x_im[l];
      for (int i = 0; i < mod_bits(modulation) / 2; ++i) {
        // smallest metric over the points with each value of bit i
        bool found[2] = {false, false};
        T smallest[2] = {T(0), T(0)};
        for (int a = -(points - 1); a <= points - 1; a += 2) {
          const T metric = bias_times_c * T(a * a) - shift_left<T>(x * T(a), 20);
          const unsigned value = (bits_of_pam(modulation, a) >> i) & 1u;
          if (!found[value] || metric < smallest[value]) {
            found[value] = true;
            smallest[value] = metric;
          }
        }
        const T z = rnd<T>(smallest[1] - smallest[0], 19);
        llr[l][2 * i + dimension] = sat_s<T>(rnd<T>(k_factor * z, 26), kLlrWidth);
      }
    }
  }
  return llr;
}

}  // namespace aly_model

#endif
