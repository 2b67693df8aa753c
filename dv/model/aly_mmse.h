// Aylsham-LSD model linear MMSE

#ifndef ALY_MMSE_H
#define ALY_MMSE_H

#include <array>

#include "aly_types.h"

namespace aly_model {

// weights, bias and gain of one channel group, natural layer order
template <typename T>
struct MmseResult {
  int layers = 1;
  int antennas = 8;
  // inverse factor V, 24 fraction bits, upper triangular
  std::array<std::array<T, 4>, 4> v_re{};
  std::array<std::array<T, 4>, 4> v_im{};
  // weights B = H V, 22 fraction bits
  std::array<std::array<T, 4>, kAntennasMax> b_re{};
  std::array<std::array<T, 4>, kAntennasMax> b_im{};
  std::array<T, 4> bias{};
  std::array<T, 4> gain{};
};

// equalized RE in natural layer order, eq_t scaling
template <typename T>
struct Equalized {
  std::array<T, 4> x_re{};
  std::array<T, 4> x_im{};
};

// G = H^H H + I, Cholesky G = R^H R, V = R^-1, W = V (H V)^H
template <typename T>
MmseResult<T> mmse_prepare(const ChannelGroup<T>& group) {
  const int antennas = group.antennas;
  const int layers = group.layers;
  const auto& h_re = group.h_re;
  const auto& h_im = group.h_im;

  // Gram matrix, 18 fraction bits
  std::array<std::array<T, 4>, 4> s_re{};
  std::array<std::array<T, 4>, 4> s_im{};
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j) {
      T sum_re(i == j ? T(int64_t(1) << 18) : T(0));
      T sum_im(0);
      for (int a = 0; a < antennas; ++a) {
        sum_re += h_re[a][i] * h_re[a][j] + h_im[a][i] * h_im[a][j];
        sum_im += h_re[a][i] * h_im[a][j] - h_im[a][i] * h_re[a][j];
      }
      s_re[i][j] = sum_re;
      s_im[i][j] = sum_im;
    }

  // Cholesky steps with the inverse factor built alongside
  MmseResult<T> result;
  result.layers = layers;
  result.antennas = antennas;
  auto& v_re = result.v_re;
  auto& v_im = result.v_im;
  std::array<std::array<T, 4>, 4> r_re{};
  std::array<std::array<T, 4>, 4> r_im{};
  std::array<std::array<T, 4>, 4> n_re{};
  std::array<std::array<T, 4>, 4> n_im{};
  for (int k = 0; k < layers; ++k) {
    const T pivot = clamp_min<T>(s_re[k][k], int64_t(1) << 18);
    const MantExp<T> root = aly_rsqrt<T>(pivot);
    const T y = root.mant;
    const int e = root.exp;

    v_re[k][k] = e <= 17 ? shift_left<T>(y, 17 - e) : rnd<T>(y, e - 17);
    v_im[k][k] = T(0);
    for (int i = 0; i < k; ++i) {
      v_re[i][k] = sat_s<T>(rnd<T>(y * n_re[i][k], e - 3), 26);
      v_im[i][k] = sat_s<T>(rnd<T>(y * n_im[i][k], e - 3), 26);
    }
    for (int j = k + 1; j < layers; ++j) {
      r_re[k][j] = sat_s<T>(rnd<T>(y * s_re[k][j], 11 + e), 25);
      r_im[k][j] = sat_s<T>(rnd<T>(y * s_im[k][j], 11 + e), 25);
    }

    // trailing matrix
    for (int i = k + 1; i < layers; ++i)
      for (int j = i; j < layers; ++j) {
        if (i == j) {
          s_re[i][i] -= rnd<T>(r_re[k][i] * r_re[k][i] + r_im[k][i] * r_im[k][i], 10);
        } else {
          s_re[i][j] -= rnd<T>(r_re[k][i] * r_re[k][j] + r_im[k][i] * r_im[k][j], 10);
          s_im[i][j] -= rnd<T>(r_re[k][i] * r_im[k][j] - r_im[k][i] * r_re[k][j], 10);
        }
      }

    // negated inverse sums
    for (int i = 0; i <= k; ++i)
      for (int j = k + 1; j < layers; ++j) {
        const T product_re = v_re[i][k] * r_re[k][j] - v_im[i][k] * r_im[k][j];
        const T product_im = v_re[i][k] * r_im[k][j] + v_im[i][k] * r_re[k][j];
        n_re[i][j] = sat_s<T>(n_re[i][j] - rnd<T>(product_re, 24), 25);
        n_im[i][j] = sat_s<T>(n_im[i][j] - rnd<T>(product_im, 24), 25);
      }
  }

  // bias and gain from the diagonal of G^-1
  for (int l = 0; l < layers; ++l) {
    T d(0);
    for (int j = l; j < layers; ++j)
      d += rnd<T>(v_re[l][j] * v_re[l][j] + v_im[l][j] * v_im[l][j], 24);
    const T one = T(int64_t(1) << 24);
    if constexpr (is_bit_true<T>)
      result.bias[l] = d >= one ? T(0) : rnd<T>(one - d, 7);
    else
      result.bias[l] = rnd<T>(one - d, 7);
    const MantExp<T> inverse = aly_recip<T>(d);
    const T gain = inverse.exp <= 15 ? shift_left<T>(inverse.mant, 15 - inverse.exp)
                                     : rnd<T>(inverse.mant, inverse.exp - 15);
    result.gain[l] = sat_u<T>(gain, kGainWidth);
  }

  // weights B = H V
  for (int a = 0; a < antennas; ++a)
    for (int j = 0; j < layers; ++j) {
      T sum_re(0);
      T sum_im(0);
      for (int k = 0; k <= j; ++k) {
        sum_re += h_re[a][k] * v_re[k][j] - h_im[a][k] * v_im[k][j];
        sum_im += h_re[a][k] * v_im[k][j] + h_im[a][k] * v_re[k][j];
      }
      result.b_re[a][j] = sat_s<T>(rnd<T>(sum_re, 11), 24);
      result.b_im[a][j] = sat_s<T>(rnd<T>(sum_im, 11), 24);
    }
  return result;
}

// x = V (B^H y)
template <typename T>
Equalized<T> mmse_equalize(const MmseResult<T>& mmse, const Received<T>& received) {
  const int layers = mmse.layers;
  std::array<T, 4> u_re{};
  std::array<T, 4> u_im{};
  for (int j = 0; j < layers; ++j) {
    T sum_re(0);
    T sum_im(0);
    for (int a = 0; a < mmse.antennas; ++a) {
      sum_re += mmse.b_re[a][j] * received.y_re[a] + mmse.b_im[a][j] * received.y_im[a];
      sum_im += mmse.b_re[a][j] * received.y_im[a] - mmse.b_im[a][j] * received.y_re[a];
    }
    u_re[j] = sat_s<T>(rnd<T>(sum_re, 17), 26);
    u_im[j] = sat_s<T>(rnd<T>(sum_im, 17), 26);
  }

  Equalized<T> result;
  for (int l = 0; l < layers; ++l) {
    T sum_re(0);
    T sum_im(0);
    for (int j = l; j < layers; ++j) {
      sum_re += mmse.v_re[l][j] * u_re[j] - mmse.v_im[l][j] * u_im[j];
      sum_im += mmse.v_re[l][j] * u_im[j] + mmse.v_im[l][j] * u_re[j];
    }
    result.x_re[l] = sat_s<T>(rnd<T>(sum_re, 24), kEqWidth);
    result.x_im[l] = sat_s<T>(rnd<T>(sum_im, 24), kEqWidth);
  }
  return result;
}

}  // namespace aly_model

#endif
