// Aylsham-LSD model sorted QR

#ifndef ALY_QR_H
#define ALY_QR_H

#include <array>

#include "aly_kb.h"
#include "aly_types.h"

namespace aly_model {

constexpr int kRowsMax = kAntennasMax + 4;

// decomposition of one channel group
template <typename T>
struct QrResult {
  int layers = 1;
  int antennas = 8;
  std::array<int, 4> perm{{0, 1, 2, 3}};
  // triangle in sorted positions, y fields unused
  KbVector<T> triangle;
  // top R rows of Q per sorted position, 16 fraction bits
  std::array<std::array<T, kAntennasMax>, 4> q_re{};
  std::array<std::array<T, kAntennasMax>, 4> q_im{};
};

// Sorted modified Gram-Schmidt of [H; I]. Working entries carry 12
// fraction bits, squared norms and Gram entries 24.
template <typename T>
QrResult<T> qr_decompose(const ChannelGroup<T>& group, const std::array<int, 4>& mods) {
  const int antennas = group.antennas;
  const int layers = group.layers;
  const int rows = antennas + layers;

  // augmented columns by original layer
  std::array<std::array<T, kRowsMax>, 4> a_re{};
  std::array<std::array<T, kRowsMax>, 4> a_im{};
  for (int j = 0; j < layers; ++j) {
    for (int r = 0; r < antennas; ++r) {
      a_re[j][r] = shift_left<T>(group.h_re[r][j], 3);
      a_im[j][r] = shift_left<T>(group.h_im[r][j], 3);
    }
    a_re[j][antennas + j] = T(4096);
  }

  QrResult<T> result;
  result.layers = layers;
  result.antennas = antennas;
  result.triangle.layers = layers;
  std::array<bool, 4> remaining{};
  for (int j = 0; j < layers; ++j) remaining[j] = true;
  std::array<std::array<T, 4>, 4> row_re{};
  std::array<std::array<T, 4>, 4> row_im{};

  for (int k = 0; k < layers; ++k) {
    // pivot of smallest rounded squared norm, lowest layer on a tie
    int pivot = -1;
    T pivot_x{};
    for (int j = 0; j < layers; ++j) {
      if (!remaining[j]) continue;
      T norm(0);
      for (int r = 0; r < rows; ++r) norm += a_re[j][r] * a_re[j][r] + a_im[j][r] * a_im[j][r];
      const T x = clamp_max<T>(rnd<T>(norm, 6), (int64_t(1) << 40) - 1);
      if (pivot < 0 || x < pivot_x) {
        pivot = j;
        pivot_x = x;
      }
    }
    result.perm[k] = pivot;

    // diagonal, its reciprocal and the unit vector
    const MantExp<T> root = aly_rsqrt<T>(pivot_x);
    const T y = root.mant;
    const int e = root.exp;
    result.triangle.r_diag[k] = clamp_min<T>(
        clamp_max<T>(rnd<T>(pivot_x * y, 16 + e), (int64_t(1) << 19) - 1), int64_t(1) << 9);
    result.triangle.r_diag_inv[k] =
        clamp_max<T>(rnd<T>(y * T(1024), e), int64_t(1) << 17);
    std::array<T, kRowsMax> q_re{};
    std::array<T, kRowsMax> q_im{};
    for (int r = 0; r < rows; ++r) {
      q_re[r] = sat_s<T>(rnd<T>(a_re[pivot][r] * y, e + 3), 18);
      q_im[r] = sat_s<T>(rnd<T>(a_im[pivot][r] * y, e + 3), 18);
    }

    // projections onto the unit vector, from the Gram entry of the pair
    std::array<T, 4> proj_re{};
    std::array<T, 4> proj_im{};
    for (int j = 0; j < layers; ++j) {
      if (!remaining[j] || j == pivot) continue;
      const int u = std::min(pivot, j);
      const int v = std::max(pivot, j);
      T gram_re(0);
      T gram_im(0);
      for (int r = 0; r < rows; ++r) {
        gram_re += a_re[u][r] * a_re[v][r] + a_im[u][r] * a_im[v][r];
        gram_im += a_re[u][r] * a_im[v][r] - a_im[u][r] * a_re[v][r];
      }
      const T g_re = rnd<T>(gram_re, 12);
      const T g_im = j < pivot ? -rnd<T>(gram_im, 12) : rnd<T>(gram_im, 12);
      proj_re[j] = sat_s<T>(rnd<T>(g_re * y, 7 + e), 24);
      proj_im[j] = sat_s<T>(rnd<T>(g_im * y, 7 + e), 24);
      row_re[k][j] = sat_s<T>(rnd<T>(proj_re[j], 3), kTriWidth);
      row_im[k][j] = sat_s<T>(rnd<T>(proj_im[j], 3), kTriWidth);
    }

    // remove the projections from the remaining columns
    for (int j = 0; j < layers; ++j) {
      if (!remaining[j] || j == pivot) continue;
      for (int r = 0; r < rows; ++r) {
        const T product_re = proj_re[j] * q_re[r] - proj_im[j] * q_im[r];
        const T product_im = proj_re[j] * q_im[r] + proj_im[j] * q_re[r];
        a_re[j][r] = sat_s<T>(a_re[j][r] - rnd<T>(product_re, 16), 24);
        a_im[j][r] = sat_s<T>(a_im[j][r] - rnd<T>(product_im, 16), 24);
      }
    }

    remaining[pivot] = false;
    for (int r = 0; r < antennas; ++r) {
      result.q_re[k][r] = q_re[r];
      result.q_im[k][r] = q_im[r];
    }
  }

  // rows of R in sorted column order
  for (int i = 0; i < layers; ++i) {
    result.triangle.mod_sorted[i] = mods[result.perm[i]];
    for (int c = i + 1; c < layers; ++c) {
      result.triangle.r_re[i][c] = row_re[i][result.perm[c]];
      result.triangle.r_im[i][c] = row_im[i][result.perm[c]];
    }
  }
  return result;
}

// rotated RE Q1^H y with the group's triangle
template <typename T>
KbVector<T> qr_rotate(const QrResult<T>& qr, const Received<T>& received) {
  KbVector<T> vector = qr.triangle;
  for (int k = 0; k < qr.layers; ++k) {
    T sum_re(0);
    T sum_im(0);
    for (int a = 0; a < qr.antennas; ++a) {
      sum_re += qr.q_re[k][a] * received.y_re[a] + qr.q_im[k][a] * received.y_im[a];
      sum_im += qr.q_re[k][a] * received.y_im[a] - qr.q_im[k][a] * received.y_re[a];
    }
    vector.y_re[k] = sat_s<T>(rnd<T>(sum_re, 16), kTriWidth);
    vector.y_im[k] = sat_s<T>(rnd<T>(sum_im, 16), kTriWidth);
  }
  return vector;
}

}  // namespace aly_model

#endif
