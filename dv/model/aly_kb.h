// Aylsham-LSD model K-best level arithmetic

#ifndef ALY_KB_H
#define ALY_KB_H

#include <array>
#include <cstdint>

#include "aly_arith.h"
#include "aly_kbest.h"
#include "aly_qam.h"

namespace aly_model {

// one rotated RE with its triangle, in sorted positions
template <typename T>
struct KbVector {
  int layers = 2;
  std::array<int, 4> mod_sorted{};
  std::array<T, 4> y_re{};
  std::array<T, 4> y_im{};
  std::array<T, 4> r_diag{};
  std::array<T, 4> r_diag_inv{};
  // upper off-diagonal entries R_ij, j > i
  std::array<std::array<T, 4>, 4> r_re{};
  std::array<std::array<T, 4>, 4> r_im{};
};

// C_m with 16 fraction bits, exact in the double path
template <typename T>
T scale_constant(int modulation) {
  if constexpr (is_bit_true<T>) {
    return mod_scale(modulation);
  } else {
    return std::ldexp(mod_scale_real(modulation), 16);
  }
}

// Level arithmetic of the tree. Column j of R is scaled by C_m of its
// position, so residuals carry 12 fraction bits and distances the 6 of
// dist_t.
template <typename T>
class KbLevels {
 public:
  explicit KbLevels(const KbVector<T>& vector) : vector_(vector) {
    for (int j = 0; j < vector.layers; ++j) {
      const T c = scale_constant<T>(vector.mod_sorted[j]);
      s_diag_[j] = rnd<T>(vector.r_diag[j] * c, 13);
      for (int i = 0; i < j; ++i) {
        s_re_[i][j] = rnd<T>(vector.r_re[i][j] * c, 13);
        s_im_[i][j] = rnd<T>(vector.r_im[i][j] * c, 13);
      }
    }
  }

  int levels() const { return 2 * vector_.layers; }

  int points(int level) const {
    return mod_points(vector_.mod_sorted[position(level)]);
  }

  int position(int level) const { return vector_.layers - 1 - level / 2; }

  // e(a) = b - S_pp a, given the symbols of the levels above
  T residual(int level, const Path& symbols, int a) const {
    const int p = position(level);
    const bool imaginary = (level & 1) != 0;
    T b = T(8) * (imaginary ? vector_.y_im[p] : vector_.y_re[p]);

    // interference of the positions already chosen
    for (int j = p + 1; j < vector_.layers; ++j) {
      const int level_j = 2 * (vector_.layers - 1 - j);
      const T a_re = T(symbols[level_j]);
      const T a_im = T(symbols[level_j + 1]);
      if (imaginary)
        b -= s_re_[p][j] * a_im + s_im_[p][j] * a_re;
      else
        b -= s_re_[p][j] * a_re - s_im_[p][j] * a_im;
    }
    return b - s_diag_[p] * T(a);
  }

  // child distance min(d + delta(e), 2^24 - 1)
  T accumulate(T distance, T residual) const {
    const int64_t limit = (int64_t(1) << kDistWidth) - 1;
    T delta;
    if constexpr (is_bit_true<T>)
      delta = (residual >= (T(1) << 21) || residual <= -(T(1) << 21))
                  ? T(limit)
                  : clamp_max<T>(rnd<T>(residual * residual, 18), limit);
    else
      delta = rnd<T>(residual * residual, 18);
    return clamp_max<T>(distance + delta, limit);
  }

 private:
  KbVector<T> vector_;
  std::array<T, 4> s_diag_{};
  std::array<std::array<T, 4>, 4> s_re_{};
  std::array<std::array<T, 4>, 4> s_im_{};
};

}  // namespace aly_model

#endif
