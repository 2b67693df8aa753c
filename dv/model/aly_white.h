// Aylsham-LSD model DFT-spread whitening

#ifndef ALY_WHITE_H
#define ALY_WHITE_H

#include <array>
#include <cstdint>

#include "aly_mmse.h"
#include "aly_types.h"

namespace aly_model {

constexpr int kGinvFrac = 24;
constexpr int kGinvOffWidth = 26;
constexpr int kWhiteCovWidth = 26;
constexpr int kWhiteFactorWidth = 30;
constexpr int kWhiteScaledWidth = 20;

template <typename T>
using LayerMatrix = std::array<std::array<T, 4>, 4>;

// G^-1 of one channel group: diagonal and the entries above it, 24 fraction bits
template <typename T>
struct GroupInverse {
  int layers = 1;
  std::array<T, 4> diag{};
  LayerMatrix<T> off_re{};
  LayerMatrix<T> off_im{};
};

// G^-1 = V V^H from the inverse factor of aly_mmse
template <typename T>
GroupInverse<T> group_inverse(const MmseResult<T>& mmse) {
  GroupInverse<T> inverse;
  const int layers = mmse.layers;
  inverse.layers = layers;
  for (int l = 0; l < layers; ++l) {
    T d(0);
    for (int j = l; j < layers; ++j)
      d += rnd<T>(mmse.v_re[l][j] * mmse.v_re[l][j] + mmse.v_im[l][j] * mmse.v_im[l][j],
                  kGinvFrac);
    inverse.diag[l] = clamp_max<T>(d, int64_t(1) << kGinvFrac);
  }
  for (int i = 0; i < layers; ++i)
    for (int j = i + 1; j < layers; ++j) {
      T sum_re(0);
      T sum_im(0);
      for (int k = j; k < layers; ++k) {
        sum_re += rnd<T>(mmse.v_re[i][k] * mmse.v_re[j][k] + mmse.v_im[i][k] * mmse.v_im[j][k],
                         kGinvFrac);
        sum_im += rnd<T>(mmse.v_im[i][k] * mmse.v_re[j][k] - mmse.v_re[i][k] * mmse.v_im[j][k],
                         kGinvFrac);
      }
      inverse.off_re[i][j] = sat_s<T>(sum_re, kGinvOffWidth);
      inverse.off_im[i][j] = sat_s<T>(sum_im, kGinvOffWidth);
    }
  return inverse;
}

// exact sums A of the group inverses of one symbol
template <typename T>
struct WhiteSums {
  int layers = 1;
  int groups = 0;
  std::array<T, 4> diag{};
  LayerMatrix<T> off_re{};
  LayerMatrix<T> off_im{};

  void add(const GroupInverse<T>& inverse) {
    layers = inverse.layers;
    ++groups;
    for (int i = 0; i < layers; ++i) {
      diag[i] += inverse.diag[i];
      for (int j = i + 1; j < layers; ++j) {
        off_re[i][j] += inverse.off_re[i][j];
        off_im[i][j] += inverse.off_im[i][j];
      }
    }
  }
};

// everything the symbol's samples need, and the intermediates the checks read
template <typename T>
struct WhiteSolution {
  int layers = 1;
  bool whiten = false;
  // D, full Hermitian, 24 fraction bits
  LayerMatrix<T> d_re{};
  LayerMatrix<T> d_im{};
  // Phi = I - D, 24 fraction bits
  LayerMatrix<T> phi_re{};
  LayerMatrix<T> phi_im{};
  // Sigma_w before the factorization, upper part, 24 fraction bits
  LayerMatrix<T> sigma_re{};
  LayerMatrix<T> sigma_im{};
  // V = R^-1, upper triangular, 16 fraction bits
  LayerMatrix<T> v_re{};
  LayerMatrix<T> v_im{};
  // whitened channel V^H Phi as a channel group, sample_t
  ChannelGroup<T> channel;
  // bias Phi_ll and gain 1/D_ll for aly_lin
  MmseResult<T> lin;
  // 1/sqrt(M) ~ Ym 2^(-16-Em)
  T ym{};
  int em = 0;
};

// components of a complex product
template <typename T>
T product_re(T a_re, T a_im, T b_re, T b_im) {
  return a_re * b_re - a_im * b_im;
}

template <typename T>
T product_im(T a_re, T a_im, T b_re, T b_im) {
  return a_re * b_im + a_im * b_re;
}

// Mean D, Phi, Sigma_w, its Cholesky factor and inverse, the whitened
// channel, and the bias and gain of every layer. A linear job needs only
// D, bias and gain.
template <typename T>
WhiteSolution<T> white_solve(const WhiteSums<T>& sums, int subcarriers, bool whiten,
                             int antennas) {
  const int layers = sums.layers;
  const T one = T(int64_t(1) << kGinvFrac);
  WhiteSolution<T> solution;
  solution.layers = layers;
  solution.whiten = whiten;

  // mean over the groups
  const MantExp<T> count = aly_recip<T>(T(sums.groups));
  for (int i = 0; i < layers; ++i) {
    solution.d_re[i][i] =
        clamp_max<T>(rnd<T>(count.mant * sums.diag[i], 17 + count.exp), int64_t(1) << kGinvFrac);
    for (int j = i + 1; j < layers; ++j) {
      solution.d_re[i][j] = sat_s<T>(rnd<T>(count.mant * sums.off_re[i][j], 17 + count.exp),
                                     kGinvOffWidth);
      solution.d_im[i][j] = sat_s<T>(rnd<T>(count.mant * sums.off_im[i][j], 17 + count.exp),
                                     kGinvOffWidth);
      solution.d_re[j][i] = solution.d_re[i][j];
      solution.d_im[j][i] = -solution.d_im[i][j];
    }
  }
  const auto& d_re = solution.d_re;
  const auto& d_im = solution.d_im;
  for (int i = 0; i < layers; ++i)
    for (int j = 0; j < layers; ++j) {
      solution.phi_re[i][j] = (i == j ? one : T(0)) - d_re[i][j];
      solution.phi_im[i][j] = -d_im[i][j];
    }

  // bias and gain, the aly_mmse formulas with d_l = D_ll
  solution.lin.layers = layers;
  solution.lin.antennas = antennas;
  for (int l = 0; l < layers; ++l) {
    const T d = d_re[l][l];
    if constexpr (is_bit_true<T>)
      solution.lin.bias[l] = d >= one ? T(0) : rnd<T>(one - d, 7);
    else
      solution.lin.bias[l] = rnd<T>(one - d, 7);
    const MantExp<T> inverse = aly_recip<T>(d);
    const T gain = inverse.exp <= 15 ? shift_left<T>(inverse.mant, 15 - inverse.exp)
                                     : rnd<T>(inverse.mant, inverse.exp - 15);
    solution.lin.gain[l] = sat_u<T>(gain, kGainWidth);
  }

  // 1/sqrt(M) for the sample scaling
  const MantExp<T> root = aly_rsqrt<T>(T(subcarriers));
  solution.ym = root.mant;
  solution.em = root.exp;
  if (!whiten) return solution;

  // Sigma_w = D - D^2 with the loaded diagonal
  LayerMatrix<T> s_re{};
  LayerMatrix<T> s_im{};
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j) {
      T p_re(0);
      T p_im(0);
      for (int k = 0; k < layers; ++k) {
        p_re += product_re<T>(d_re[i][k], d_im[i][k], d_re[k][j], d_im[k][j]);
        p_im += product_im<T>(d_re[i][k], d_im[i][k], d_re[k][j], d_im[k][j]);
      }
      if (i == j) {
        T diagonal = d_re[i][i] - rnd<T>(p_re, kGinvFrac);
        if (diagonal < T(0)) diagonal = T(0);
        s_re[i][i] = sat_s<T>(diagonal + T(1), kWhiteCovWidth);
      } else {
        s_re[i][j] = sat_s<T>(d_re[i][j] - rnd<T>(p_re, kGinvFrac), kWhiteCovWidth);
        s_im[i][j] = sat_s<T>(d_im[i][j] - rnd<T>(p_im, kGinvFrac), kWhiteCovWidth);
      }
    }
  solution.sigma_re = s_re;
  solution.sigma_im = s_im;

  // Cholesky steps with the inverse factor built alongside
  auto& v_re = solution.v_re;
  auto& v_im = solution.v_im;
  LayerMatrix<T> r_re{};
  LayerMatrix<T> r_im{};
  LayerMatrix<T> n_re{};
  LayerMatrix<T> n_im{};
  for (int k = 0; k < layers; ++k) {
    // the pivot clamp is kept in double precision too
    const T pivot = s_re[k][k] < T(1) ? T(1) : s_re[k][k];
    const MantExp<T> pivot_root = aly_rsqrt<T>(pivot);
    const T y = pivot_root.mant;
    const int e = pivot_root.exp;

    v_re[k][k] = shift_left<T>(y, 12 - e);
    v_im[k][k] = T(0);
    for (int i = 0; i < k; ++i) {
      v_re[i][k] = sat_s<T>(rnd<T>(y * n_re[i][k], 4 + e), kWhiteFactorWidth);
      v_im[i][k] = sat_s<T>(rnd<T>(y * n_im[i][k], 4 + e), kWhiteFactorWidth);
    }
    for (int j = k + 1; j < layers; ++j) {
      r_re[k][j] = sat_s<T>(rnd<T>(y * s_re[k][j], 4 + e), kWhiteCovWidth);
      r_im[k][j] = sat_s<T>(rnd<T>(y * s_im[k][j], 4 + e), kWhiteCovWidth);
    }

    // trailing matrix, conj(R_ki) R_kj
    for (int i = k + 1; i < layers; ++i)
      for (int j = i; j < layers; ++j) {
        const T c_re = r_re[k][i] * r_re[k][j] + r_im[k][i] * r_im[k][j];
        const T c_im = r_re[k][i] * r_im[k][j] - r_im[k][i] * r_re[k][j];
        s_re[i][j] = sat_s<T>(s_re[i][j] - rnd<T>(c_re, kGinvFrac), kWhiteCovWidth);
        if (i != j) s_im[i][j] = sat_s<T>(s_im[i][j] - rnd<T>(c_im, kGinvFrac), kWhiteCovWidth);
      }

    // negated inverse sums
    for (int i = 0; i <= k; ++i)
      for (int j = k + 1; j < layers; ++j) {
        const T p_re = product_re<T>(v_re[i][k], v_im[i][k], r_re[k][j], r_im[k][j]);
        const T p_im = product_im<T>(v_re[i][k], v_im[i][k], r_re[k][j], r_im[k][j]);
        n_re[i][j] = sat_s<T>(n_re[i][j] - rnd<T>(p_re, kGinvFrac), kWhiteFactorWidth);
        n_im[i][j] = sat_s<T>(n_im[i][j] - rnd<T>(p_im, kGinvFrac), kWhiteFactorWidth);
      }
  }

  // whitened channel V^H Phi, rows beyond the layers zero
  solution.channel.antennas = antennas;
  solution.channel.layers = layers;
  for (int a = 0; a < layers; ++a)
    for (int l = 0; l < layers; ++l) {
      T sum_re(0);
      T sum_im(0);
      for (int k = 0; k <= a; ++k) {
        sum_re += product_re<T>(v_re[k][a], -v_im[k][a], solution.phi_re[k][l],
                                solution.phi_im[k][l]);
        sum_im += product_im<T>(v_re[k][a], -v_im[k][a], solution.phi_re[k][l],
                                solution.phi_im[k][l]);
      }
      solution.channel.h_re[a][l] = sat_s<T>(rnd<T>(sum_re, 31), kSampleWidth);
      solution.channel.h_im[a][l] = sat_s<T>(rnd<T>(sum_im, 31), kSampleWidth);
    }
  return solution;
}

// one time sample as aly_qr and aly_lin receive it
template <typename T>
struct WhiteSample {
  // z 2^(E - 14) / sqrt(M), 16 fraction bits
  std::array<T, 4> xs_re{};
  std::array<T, 4> xs_im{};
  // whitened sample V^H xs, sample_t
  Received<T> whitened;
  // estimate for aly_lin, eq_t
  Equalized<T> estimate;
};

// Scale sample t of every layer by 2^E_l / sqrt(M) and whiten it.
template <typename T>
WhiteSample<T> white_apply(const WhiteSolution<T>& solution, const std::array<T, 4>& z_re,
                           const std::array<T, 4>& z_im, const std::array<int, 4>& exponent) {
  WhiteSample<T> sample;
  const int layers = solution.layers;
  for (int l = 0; l < layers; ++l) {
    const int shift = 14 + solution.em - exponent[l];
    sample.xs_re[l] = sat_s<T>(rnd<T>(solution.ym * z_re[l], shift), kWhiteScaledWidth);
    sample.xs_im[l] = sat_s<T>(rnd<T>(solution.ym * z_im[l], shift), kWhiteScaledWidth);
    sample.estimate.x_re[l] = sat_s<T>(rnd<T>(sample.xs_re[l], 2), kEqWidth);
    sample.estimate.x_im[l] = sat_s<T>(rnd<T>(sample.xs_im[l], 2), kEqWidth);
  }
  if (!solution.whiten) return sample;

  for (int a = 0; a < layers; ++a) {
    T sum_re(0);
    T sum_im(0);
    for (int k = 0; k <= a; ++k) {
      sum_re += product_re<T>(solution.v_re[k][a], -solution.v_im[k][a], sample.xs_re[k],
                              sample.xs_im[k]);
      sum_im += product_im<T>(solution.v_re[k][a], -solution.v_im[k][a], sample.xs_re[k],
                              sample.xs_im[k]);
    }
    sample.whitened.y_re[a] = sat_s<T>(rnd<T>(sum_re, 23), kSampleWidth);
    sample.whitened.y_im[a] = sat_s<T>(rnd<T>(sum_im, 23), kSampleWidth);
  }
  return sample;
}

}  // namespace aly_model

#endif
