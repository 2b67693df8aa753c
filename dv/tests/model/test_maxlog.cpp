// Double-precision list LLRs against exhaustive max-log

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "aly_detect.h"
#include "aly_kb.h"
#include "aly_kbest.h"
#include "aly_llr.h"
#include "checks.h"

using namespace aly_model;
using Complex = std::complex<double>;
using Matrix = std::vector<std::vector<Complex>>;

struct Case {
  int antennas;
  int layers;
  std::vector<int> mods;
  Matrix h;
  std::vector<Complex> y;
  std::vector<int> perm;
};

// Gram-Schmidt of [H(:, perm); I], independent of the model's QR
static KbVector<double> rotate(const Case& c) {
  const int rows = c.antennas + c.layers;
  Matrix q(c.layers, std::vector<Complex>(rows));
  for (int i = 0; i < c.layers; ++i) {
    for (int a = 0; a < c.antennas; ++a) q[i][a] = c.h[a][c.perm[i]];
    q[i][c.antennas + c.perm[i]] = 1.0;
  }
  Matrix r(c.layers, std::vector<Complex>(c.layers));
  for (int i = 0; i < c.layers; ++i) {
    double norm = 0.0;
    for (int n = 0; n < rows; ++n) norm += std::norm(q[i][n]);
    norm = std::sqrt(norm);
    r[i][i] = norm;
    for (int n = 0; n < rows; ++n) q[i][n] /= norm;
    for (int j = i + 1; j < c.layers; ++j) {
      Complex dot = 0.0;
      for (int n = 0; n < rows; ++n) dot += std::conj(q[i][n]) * q[j][n];
      r[i][j] = dot;
      for (int n = 0; n < rows; ++n) q[j][n] -= dot * q[i][n];
    }
  }

  KbVector<double> vector;
  vector.layers = c.layers;
  for (int i = 0; i < c.layers; ++i) {
    vector.mod_sorted[i] = c.mods[c.perm[i]];
    Complex rotated = 0.0;
    for (int a = 0; a < c.antennas; ++a) rotated += std::conj(q[i][a]) * c.y[a];
    vector.y_re[i] = std::ldexp(rotated.real(), 9);
    vector.y_im[i] = std::ldexp(rotated.imag(), 9);
    vector.r_diag[i] = std::ldexp(r[i][i].real(), 9);
    for (int j = i + 1; j < c.layers; ++j) {
      vector.r_re[i][j] = std::ldexp(r[i][j].real(), 9);
      vector.r_im[i][j] = std::ldexp(r[i][j].imag(), 9);
    }
  }
  return vector;
}

// exhaustive max-log LLRs over every symbol vector, natural layer order
static std::vector<std::vector<double>> exhaustive(const Case& c, bool add_energy) {
  std::vector<int> bits(c.layers);
  int total_bits = 0;
  for (int l = 0; l < c.layers; ++l) total_bits += bits[l] = mod_bits(c.mods[l]);
  std::vector<std::vector<double>> best0(c.layers, std::vector<double>(8, 1e300));
  std::vector<std::vector<double>> best1 = best0;

  for (unsigned pattern = 0; pattern < (1u << total_bits); ++pattern) {
    std::vector<Complex> x(c.layers);
    std::vector<unsigned> symbol_bits(c.layers);
    unsigned rest = pattern;
    for (int l = 0; l < c.layers; ++l) {
      symbol_bits[l] = rest & ((1u << bits[l]) - 1);
      rest >>= bits[l];
      int a_re = 0;
      int a_im = 0;
      map_symbol(c.mods[l], symbol_bits[l], a_re, a_im);
      x[l] = mod_scale_real(c.mods[l]) * Complex(a_re, a_im);
    }
    double metric = 0.0;
    for (int a = 0; a < c.antennas; ++a) {
      Complex e = c.y[a];
      for (int l = 0; l < c.layers; ++l) e -= c.h[a][l] * x[l];
      metric += std::norm(e);
    }
    if (add_energy)
      for (int l = 0; l < c.layers; ++l) metric += std::norm(x[l]);
    for (int l = 0; l < c.layers; ++l)
      for (int b = 0; b < bits[l]; ++b) {
        auto& best = ((symbol_bits[l] >> b) & 1u) ? best1 : best0;
        best[l][b] = std::fmin(best[l][b], metric);
      }
  }

  std::vector<std::vector<double>> llr(c.layers, std::vector<double>(8, 0.0));
  for (int l = 0; l < c.layers; ++l)
    for (int b = 0; b < bits[l]; ++b) llr[l][b] = best1[l][b] - best0[l][b];
  return llr;
}

static Case random_case(std::mt19937_64& random, int antennas, int layers,
                        std::vector<int> mods, double noise) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Case c{antennas, layers, mods, Matrix(antennas, std::vector<Complex>(layers)),
         std::vector<Complex>(antennas), std::vector<int>(layers)};
  for (int l = 0; l < layers; ++l) c.perm[l] = l;
  std::shuffle(c.perm.begin(), c.perm.end(), random);
  for (auto& row : c.h)
    for (auto& value : row) value = Complex(gauss(random), gauss(random)) / noise;
  for (int a = 0; a < antennas; ++a) {
    c.y[a] = Complex(gauss(random), gauss(random));
    for (int l = 0; l < layers; ++l) {
      int a_re = 0;
      int a_im = 0;
      map_symbol(mods[l], static_cast<unsigned>(random()), a_re, a_im);
      c.y[a] += c.h[a][l] * mod_scale_real(mods[l]) * Complex(a_re, a_im);
    }
  }
  return c;
}

int main() {
  std::mt19937_64 random(11);
  struct Shape {
    int antennas;
    int layers;
    std::vector<int> mods;
    int k;
  };
  const std::vector<Shape> shapes = {
      {8, 2, {0, 0}, 16}, {4, 2, {0, 0}, 16}, {2, 2, {0, 0}, 16},
      {8, 1, {1}, 16},    {1, 1, {1}, 16},    {4, 1, {0}, 4},
  };

  for (const Shape& shape : shapes) {
    double worst = 0.0;
    double chain_worst = 0.0;
    double linear_worst = 0.0;
    int energy_visible = 0;
    for (int n = 0; n < 300; ++n) {
      const double noise = 0.2 + 2.0 * (n % 7) / 7.0;
      const Case c = random_case(random, shape.antennas, shape.layers, shape.mods, noise);
      const KbVector<double> vector = rotate(c);
      const KbLevels<double> levels(vector);
      const auto result = kbest_search<double>(levels, shape.k, nullptr);

      ListLayout layout;
      layout.layers = shape.layers;
      for (int i = 0; i < shape.layers; ++i) {
        layout.perm[i] = c.perm[i];
        layout.mod_sorted[i] = c.mods[c.perm[i]];
      }
      const auto model = list_llrs<double>(layout, result.entry, 16, 127);
      const auto reference = exhaustive(c, false);
      const auto augmented = exhaustive(c, true);
      // the model's own double chain: sorted QR, rotation, search, LLRs
      DetectSettings settings;
      settings.layers = shape.layers;
      settings.k = shape.k;
      for (int l = 0; l < shape.layers; ++l) settings.mods[l] = shape.mods[l];
      ChannelGroup<double> group;
      group.antennas = shape.antennas;
      group.layers = shape.layers;
      Received<double> received;
      for (int a = 0; a < shape.antennas; ++a) {
        for (int l = 0; l < shape.layers; ++l) {
          group.h_re[a][l] = std::ldexp(c.h[a][l].real(), 9);
          group.h_im[a][l] = std::ldexp(c.h[a][l].imag(), 9);
        }
        received.y_re[a] = std::ldexp(c.y[a].real(), 9);
        received.y_im[a] = std::ldexp(c.y[a].imag(), 9);
      }
      const Detection<double> chain =
          detect<double>(settings, prepare_group<double>(settings, group), received);

      // With one layer the linear demapper is exact max-log as well.
      DetectSettings linear = settings;
      linear.linear = true;
      const Detection<double> linear_chain =
          detect<double>(linear, prepare_group<double>(linear, group), received);

      for (int l = 0; l < shape.layers; ++l)
        for (int b = 0; b < mod_bits(shape.mods[l]); ++b) {
          worst = std::fmax(worst, std::fabs(model[l][b] - reference[l][b]) /
                                       (1.0 + std::fabs(reference[l][b])));
          chain_worst = std::fmax(chain_worst, std::fabs(chain.llr[l][b] - reference[l][b]) /
                                                   (1.0 + std::fabs(reference[l][b])));
          if (shape.layers == 1)
            linear_worst = std::fmax(linear_worst,
                                     std::fabs(linear_chain.llr[l][b] - reference[l][b]) /
                                         (1.0 + std::fabs(reference[l][b])));
          if (std::fabs(augmented[l][b] - reference[l][b]) > 1e-3) ++energy_visible;
        }
    }
    const std::string name = std::to_string(shape.antennas) + "x" +
                             std::to_string(shape.layers) + " mod " +
                             std::to_string(shape.mods[0]) + " K=" + std::to_string(shape.k);
    std::printf("%s worst relative difference %.2e, model chain %.2e\n", name.c_str(), worst,
                chain_worst);
    check(worst < 1e-9, name + " list LLRs equal exhaustive max-log");
    if (shape.layers > 1)
      check(chain_worst < 1e-9, name + " double QR, search and LLRs equal exhaustive max-log");
    else
      check(linear_worst < 1e-9, name + " double linear demapper equals exhaustive max-log");
    if (shape.mods[0] != 0)
      check(energy_visible > 0, name + " symbol energy changes the uncorrected LLRs");
  }

  return summary();
}
