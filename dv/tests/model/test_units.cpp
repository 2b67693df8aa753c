// QR, MMSE and linear demapper of the model against double precision

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "aly_lin.h"
#include "aly_mmse.h"
#include "aly_qr.h"
#include "checks.h"

using namespace aly_model;
using Complex = std::complex<double>;
using Matrix = std::vector<std::vector<Complex>>;

enum class Kind { kRandom, kIdentical, kSaturated, kWeak };

// a group of sample_t values and one RE
static void random_group(std::mt19937_64& random, int antennas, int layers, Kind kind,
                         ChannelGroup<int64_t>& group, Received<int64_t>& received) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  const double snr_db = static_cast<double>(random() % 41);
  const double scale = 512.0 * std::pow(10.0, snr_db / 20.0) / std::sqrt(2.0);
  const int64_t limit = (int64_t(1) << 17) - 1;
  group = ChannelGroup<int64_t>();
  group.antennas = antennas;
  group.layers = layers;
  for (int a = 0; a < antennas; ++a) {
    for (int l = 0; l < layers; ++l) {
      group.h_re[a][l] = std::clamp<int64_t>(std::llround(gauss(random) * scale), -limit, limit);
      group.h_im[a][l] = std::clamp<int64_t>(std::llround(gauss(random) * scale), -limit, limit);
      if (kind == Kind::kSaturated) {
        group.h_re[a][l] = random() % 2 ? limit : -limit;
        group.h_im[a][l] = random() % 2 ? limit : -limit;
      }
      if (kind == Kind::kWeak) {
        group.h_re[a][l] = static_cast<int64_t>(random() % 5) - 2;
        group.h_im[a][l] = static_cast<int64_t>(random() % 5) - 2;
      }
    }
    if (kind == Kind::kIdentical && layers > 1) {
      group.h_re[a][layers - 1] = group.h_re[a][0];
      group.h_im[a][layers - 1] = group.h_im[a][0];
    }
    const double y_scale = kind == Kind::kSaturated ? 1e9 : scale * std::sqrt(double(layers));
    received.y_re[a] = std::clamp<int64_t>(std::llround(gauss(random) * y_scale), -limit, limit);
    received.y_im[a] = std::clamp<int64_t>(std::llround(gauss(random) * y_scale), -limit, limit);
  }
}

static ChannelGroup<double> as_double(const ChannelGroup<int64_t>& group) {
  ChannelGroup<double> result;
  result.antennas = group.antennas;
  result.layers = group.layers;
  for (int a = 0; a < group.antennas; ++a)
    for (int l = 0; l < group.layers; ++l) {
      result.h_re[a][l] = double(group.h_re[a][l]);
      result.h_im[a][l] = double(group.h_im[a][l]);
    }
  return result;
}

static Received<double> as_double(const Received<int64_t>& received) {
  Received<double> result;
  for (int a = 0; a < kAntennasMax; ++a) {
    result.y_re[a] = double(received.y_re[a]);
    result.y_im[a] = double(received.y_im[a]);
  }
  return result;
}

// largest singular value by power iteration on A^H A
static double spectral_norm(const Matrix& a, int columns) {
  std::vector<Complex> v(columns, 1.0);
  double value = 0.0;
  for (int iteration = 0; iteration < 200; ++iteration) {
    std::vector<Complex> av(a.size(), 0.0);
    for (size_t r = 0; r < a.size(); ++r)
      for (int c = 0; c < columns; ++c) av[r] += a[r][c] * v[c];
    std::vector<Complex> next(columns, 0.0);
    for (int c = 0; c < columns; ++c)
      for (size_t r = 0; r < a.size(); ++r) next[c] += std::conj(a[r][c]) * av[r];
    double norm = 0.0;
    for (const Complex& x : next) norm += std::norm(x);
    norm = std::sqrt(norm);
    if (norm == 0.0) return 0.0;
    for (Complex& x : next) x /= norm;
    v = next;
    value = std::sqrt(norm);
  }
  return value;
}

// the bounds of the QR unit section, against a double Gram-Schmidt of the
// columns in the order the model chose
static void check_qr(std::mt19937_64& random) {
  double worst[4] = {0, 0, 0, 0};
  int order_errors = 0;
  int diagonal_errors = 0;
  int groups = 0;
  for (int n = 0; n < 4000; ++n) {
    const int antennas = n % 5 == 0 ? 4 : 8;
    const int layers = 2 + n % (antennas == 4 ? 1 : 3);
    const Kind kind = n % 10 == 3 ? Kind::kIdentical
                      : n % 10 == 7 ? Kind::kSaturated
                      : n % 10 == 9 ? Kind::kWeak
                                    : Kind::kRandom;
    ChannelGroup<int64_t> group;
    Received<int64_t> received;
    random_group(random, antennas, layers, kind, group, received);
    const std::array<int, 4> mods{};
    const QrResult<int64_t> qr = qr_decompose<int64_t>(group, mods);
    const KbVector<int64_t> rotated = qr_rotate<int64_t>(qr, received);
    ++groups;

    // A = [H; I] with columns in perm order, real units
    const int rows = antennas + layers;
    Matrix a(rows, std::vector<Complex>(layers));
    for (int c = 0; c < layers; ++c) {
      const int l = qr.perm[c];
      for (int r = 0; r < antennas; ++r)
        a[r][c] = Complex(group.h_re[r][l], group.h_im[r][l]) / 512.0;
      a[antennas + l][c] = 1.0;
    }
    const double a_norm = spectral_norm(a, layers);

    // Gram-Schmidt in double, checking the ordering rule as it goes
    Matrix q = a;
    Matrix r(layers, std::vector<Complex>(layers));
    for (int k = 0; k < layers; ++k) {
      double smallest = 1e300;
      for (int c = k; c < layers; ++c) {
        double norm = 0.0;
        for (int row = 0; row < rows; ++row) norm += std::norm(q[row][c]);
        smallest = std::min(smallest, norm);
      }
      double norm = 0.0;
      for (int row = 0; row < rows; ++row) norm += std::norm(q[row][k]);
      if (norm > (1.0 + std::ldexp(1.0, -10)) * smallest + std::ldexp(1.0, -10)) ++order_errors;
      r[k][k] = std::sqrt(norm);
      for (int row = 0; row < rows; ++row) q[row][k] /= r[k][k];
      for (int c = k + 1; c < layers; ++c) {
        Complex dot = 0.0;
        for (int row = 0; row < rows; ++row) dot += std::conj(q[row][k]) * q[row][c];
        r[k][c] = dot;
        for (int row = 0; row < rows; ++row) q[row][c] -= dot * q[row][k];
      }
    }

    // R entries, R^H R against A^H A, rotation, reciprocals
    Matrix r_hw(layers, std::vector<Complex>(layers));
    for (int i = 0; i < layers; ++i) {
      r_hw[i][i] = double(qr.triangle.r_diag[i]) / 512.0;
      if (qr.triangle.r_diag[i] < 512) ++diagonal_errors;
      for (int j = i + 1; j < layers; ++j)
        r_hw[i][j] = Complex(qr.triangle.r_re[i][j], qr.triangle.r_im[i][j]) / 512.0;
    }
    double y_norm = 0.0;
    for (int row = 0; row < antennas; ++row)
      y_norm += std::norm(Complex(received.y_re[row], received.y_im[row]) / 512.0);
    y_norm = std::sqrt(y_norm);
    for (int i = 0; i < layers; ++i) {
      for (int j = 0; j < layers; ++j) {
        worst[0] = std::max(worst[0], std::abs(r_hw[i][j] - r[i][j]) / a_norm);
        Complex hw(0.0);
        Complex exact(0.0);
        for (int k = 0; k < layers; ++k) hw += std::conj(r_hw[k][i]) * r_hw[k][j];
        for (int row = 0; row < rows; ++row) exact += std::conj(a[row][i]) * a[row][j];
        worst[1] = std::max(worst[1], std::abs(hw - exact) / (a_norm * a_norm));
      }
      Complex rotated_exact(0.0);
      for (int row = 0; row < antennas; ++row)
        rotated_exact += std::conj(q[row][i]) *
                         Complex(received.y_re[row], received.y_im[row]) / 512.0;
      const Complex rotated_hw = Complex(rotated.y_re[i], rotated.y_im[i]) / 512.0;
      if (std::fabs(rotated_exact.real()) < 1000.0 && std::fabs(rotated_exact.imag()) < 1000.0)
        worst[2] = std::max(worst[2], std::abs(rotated_hw - rotated_exact) /
                                          (a_norm * std::max(1.0, y_norm)));
      worst[3] = std::max(worst[3], std::fabs(double(qr.triangle.r_diag_inv[i]) / 131072.0 -
                                              1.0 / r[i][i].real()));
    }
  }
  std::printf("  %d groups: R %.2e, R^H R %.2e, y %.2e, 1/R %.2e\n", groups, worst[0],
              worst[1], worst[2], worst[3]);
  check(worst[0] <= std::ldexp(1.0, -7), "QR: every entry of R within 2^-7 |A|");
  check(worst[1] <= std::ldexp(1.0, -8), "QR: R^H R within 2^-8 |A|^2 of A^H A");
  check(worst[2] <= std::ldexp(1.0, -9), "QR: rotated RE within 2^-9 |A| max(1, |y|)");
  check(worst[3] <= std::ldexp(1.0, -7), "QR: r_diag_inv within 2^-7 of 1/R_kk");
  check(order_errors == 0, "QR: every pivot within the ordering tolerance");
  check(diagonal_errors == 0, "QR: r_diag at least 2^9");
}

// MMSE estimate, bias and gain against G^-1 H^H y in double
static void check_mmse(std::mt19937_64& random) {
  double worst_x = 0.0;
  double worst_bias = 0.0;
  double worst_gain = 0.0;
  int groups = 0;
  for (int n = 0; n < 4000; ++n) {
    const int antennas = n % 5 == 0 ? 4 : 8;
    const int layers = 1 + n % (antennas == 4 ? 2 : 4);
    ChannelGroup<int64_t> group;
    Received<int64_t> received;
    random_group(random, antennas, layers, n % 10 == 9 ? Kind::kWeak : Kind::kRandom, group,
                 received);
    const MmseResult<int64_t> mmse = mmse_prepare<int64_t>(group);
    const Equalized<int64_t> equalized = mmse_equalize<int64_t>(mmse, received);
    const MmseResult<double> exact = mmse_prepare<double>(as_double(group));
    const Equalized<double> exact_x = mmse_equalize<double>(exact, as_double(received));
    ++groups;

    // the double path against a direct solve of G x = H^H y
    Matrix g(layers, std::vector<Complex>(layers + 1));
    for (int i = 0; i < layers; ++i) {
      for (int j = 0; j < layers; ++j) {
        Complex sum = i == j ? 1.0 : 0.0;
        for (int a = 0; a < antennas; ++a)
          sum += std::conj(Complex(group.h_re[a][i], group.h_im[a][i]) / 512.0) *
                 Complex(group.h_re[a][j], group.h_im[a][j]) / 512.0;
        g[i][j] = sum;
      }
      Complex rhs = 0.0;
      for (int a = 0; a < antennas; ++a)
        rhs += std::conj(Complex(group.h_re[a][i], group.h_im[a][i]) / 512.0) *
               Complex(received.y_re[a], received.y_im[a]) / 512.0;
      g[i][layers] = rhs;
    }
    for (int k = 0; k < layers; ++k)
      for (int i = 0; i < layers; ++i) {
        if (i == k) continue;
        const Complex factor = g[i][k] / g[k][k];
        for (int j = 0; j <= layers; ++j) g[i][j] -= factor * g[k][j];
      }
    for (int l = 0; l < layers; ++l) {
      const Complex direct = g[l][layers] / g[l][l];
      const Complex modelled = Complex(exact_x.x_re[l], exact_x.x_im[l]) / 16384.0;
      if (std::abs(direct - modelled) > 1e-9 * (1.0 + std::abs(direct))) worst_x = 1.0;
      const Complex fixed = Complex(equalized.x_re[l], equalized.x_im[l]) / 16384.0;
      if (std::fabs(direct.real()) < 7.9 && std::fabs(direct.imag()) < 7.9)
        worst_x = std::max(worst_x, std::abs(fixed - direct) / (1.0 + std::abs(direct)));
      worst_bias = std::max(worst_bias, std::fabs(double(mmse.bias[l]) - exact.bias[l]) / 131072.0);
      if (exact.gain[l] < 65000.0)
        worst_gain = std::max(worst_gain,
                              std::fabs(double(mmse.gain[l]) - exact.gain[l]) / exact.gain[l]);
    }
  }
  std::printf("  %d groups: x %.2e, bias %.2e, gain %.2e\n", groups, worst_x, worst_bias,
              worst_gain);
  check(worst_x < 2e-3, "MMSE: equalized estimate follows G^-1 H^H y");
  check(worst_bias < 2e-3, "MMSE: bias follows 1 - [G^-1]_ll");
  check(worst_gain < 2e-3, "MMSE: gain follows 1 / [G^-1]_ll");
}

// linear demapper against its real-number meaning and the pair form
static void check_lin(std::mt19937_64& random) {
  int pair_errors = 0;
  int decision_errors = 0;
  double worst = 0.0;
  for (int n = 0; n < 200000; ++n) {
    const int modulation = n % 4;
    const int points = mod_points(modulation);
    const int64_t bias = n % 50 == 0 ? 0 : 1 + static_cast<int64_t>(random() % 131072);
    const int64_t gain = 256 + static_cast<int64_t>(random() % 100000);
    const int64_t x = static_cast<int64_t>(random() % 262143) - 131071;
    const int scale = 1 + static_cast<int>(random() % 255);
    const int64_t c = mod_scale(modulation);
    const int64_t bias_times_c = bias * c;

    // decision against the nearest point by exact rational comparison
    const int decision = lin_decision<int64_t>(x, bias_times_c, modulation);
    int nearest = -(points - 1);
    for (int a = -(points - 1); a <= points - 1; a += 2) {
      const __int128 lhs = static_cast<__int128>(x) * 524288 - static_cast<__int128>(a) * bias_times_c;
      const __int128 best = static_cast<__int128>(x) * 524288 -
                            static_cast<__int128>(nearest) * bias_times_c;
      if ((lhs < 0 ? -lhs : lhs) < (best < 0 ? -best : best)) nearest = a;
    }
    if (bias != 0 && decision != nearest) ++decision_errors;

    // step 5 against the table pair form
    for (int i = 0; i < mod_bits(modulation) / 2; ++i) {
      int64_t smallest[2] = {INT64_MAX, INT64_MAX};
      int pair[2] = {0, 0};
      for (int a = -(points - 1); a <= points - 1; a += 2) {
        const int64_t metric = bias_times_c * a * a - x * a * (int64_t(1) << 20);
        const unsigned value = (bits_of_pam(modulation, a) >> i) & 1u;
        if (metric < smallest[value]) smallest[value] = metric;
      }
      int64_t nearest_distance[2] = {INT64_MAX, INT64_MAX};
      for (int a = -(points - 1); a <= points - 1; a += 2) {
        const unsigned value = (bits_of_pam(modulation, a) >> i) & 1u;
        const int64_t distance = std::llabs(a - decision);
        if (distance < nearest_distance[value]) {
          nearest_distance[value] = distance;
          pair[value] = a;
        }
      }
      const int64_t d_pair = static_cast<int64_t>(pair[1] - pair[0]) *
                             (bias_times_c * (pair[1] + pair[0]) - x * (int64_t(1) << 20));
      if (bias != 0 && d_pair != smallest[1] - smallest[0]) ++pair_errors;
    }

    // LLRs against SINR times the metric difference times the scale
    if (bias == 0 || gain < 300) continue;
    MmseResult<int64_t> mmse;
    mmse.layers = 1;
    mmse.bias[0] = bias;
    mmse.gain[0] = gain;
    Equalized<int64_t> equalized;
    equalized.x_re[0] = x;
    equalized.x_im[0] = -x / 3;
    const std::array<int, 4> mods{modulation, 0, 0, 0};
    const LayerValues<int64_t> llr = lin_llrs<int64_t>(mmse, equalized, mods, scale);
    const double mu = bias / 131072.0;
    const double sinr = mu * gain / 256.0;
    const double cm = c / 65536.0;
    for (int b = 0; b < mod_bits(modulation); ++b) {
      const double z = (b % 2 == 0 ? x : -x / 3) / 16384.0 / mu;
      double best[2] = {1e300, 1e300};
      for (int a = -(points - 1); a <= points - 1; a += 2) {
        const unsigned value = (bits_of_pam(modulation, a) >> (b / 2)) & 1u;
        best[value] = std::min(best[value], (z - cm * a) * (z - cm * a));
      }
      const double expected = sinr * (best[1] - best[0]) * scale / 16.0;
      const double clipped = std::max(-127.0, std::min(127.0, expected));
      worst = std::max(worst, std::fabs(double(llr[0][b]) - clipped) / (1.0 + 0.01 * std::fabs(clipped)));
    }
  }
  std::printf("  worst LLR difference %.3f\n", worst);
  check(decision_errors == 0, "linear: decision is the nearest point, ties to the smaller");
  check(pair_errors == 0, "linear: step 5 equals the table pair form");
  check(worst < 1.5, "linear: LLRs follow SINR times the metric difference");
}

int main() {
  std::mt19937_64 random(19);
  check_qr(random);
  check_mmse(random);
  check_lin(random);
  return summary();
}
