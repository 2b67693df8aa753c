// Inverse DFT of the model against the exact transform

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "aly_idft.h"
#include "checks.h"

using namespace aly_model;
using Complex = std::complex<long double>;

constexpr int64_t kFullScale = (int64_t(1) << 17) - 1;
const double kBound = std::ldexp(1.0, -9);

struct Layer {
  std::vector<int64_t> re;
  std::vector<int64_t> im;
};

// direct sum of x_k e^(+j 2 pi k t / M) in long double
static std::vector<Complex> exact_idft(const Layer& x) {
  const int m = int(x.re.size());
  const long double pi = 3.141592653589793238462643383279502884L;
  std::vector<Complex> turn(m);
  for (int q = 0; q < m; ++q)
    turn[q] = Complex(std::cos(2.0L * pi * q / m), std::sin(2.0L * pi * q / m));
  std::vector<Complex> result(m);
  for (int t = 0; t < m; ++t) {
    Complex sum(0.0L, 0.0L);
    for (int k = 0; k < m; ++k)
      sum += Complex(x.re[k], x.im[k]) * turn[(int64_t(k) * t) % m];
    result[t] = sum;
  }
  return result;
}

// ||z 2^(E-14) - Z|| / ||Z|| with Z in eq_t integer units
template <typename T>
static double relative_error(const std::vector<T>& z_re, const std::vector<T>& z_im, int exponent,
                             const std::vector<Complex>& exact) {
  long double error = 0.0L;
  long double norm = 0.0L;
  for (size_t t = 0; t < exact.size(); ++t) {
    const Complex seen(std::ldexp((long double)z_re[t], exponent),
                       std::ldexp((long double)z_im[t], exponent));
    error += std::norm(seen - exact[t]);
    norm += std::norm(exact[t]);
  }
  return norm > 0.0L ? double(std::sqrt(error / norm)) : double(std::sqrt(error));
}

enum class Kind { kUniform, kGauss, kSaturated, kQam };

static Layer random_layer(std::mt19937_64& random, int m, Kind kind) {
  Layer x;
  x.re.resize(m);
  x.im.resize(m);
  std::uniform_int_distribution<int64_t> uniform(-kFullScale, kFullScale);
  std::normal_distribution<double> gauss(0.0, kFullScale / 4.0);
  std::uniform_int_distribution<int> level(0, 15);
  for (int k = 0; k < m; ++k) {
    switch (kind) {
      case Kind::kUniform:
        x.re[k] = uniform(random);
        x.im[k] = uniform(random);
        break;
      case Kind::kGauss:
        x.re[k] = std::clamp<int64_t>(std::llround(gauss(random)), -kFullScale, kFullScale);
        x.im[k] = std::clamp<int64_t>(std::llround(gauss(random)), -kFullScale, kFullScale);
        break;
      case Kind::kSaturated:
        x.re[k] = random() % 2 ? kFullScale : -kFullScale;
        x.im[k] = random() % 2 ? kFullScale : -kFullScale;
        break;
      case Kind::kQam:
        x.re[k] = (2 * level(random) - 15) * 1260;
        x.im[k] = (2 * level(random) - 15) * 1260;
        break;
    }
  }
  return x;
}

static std::vector<double> as_double(const std::vector<int64_t>& v) {
  return std::vector<double>(v.begin(), v.end());
}

static void check_plans() {
  const std::vector<int>& sizes = idft_sizes();
  check(sizes.size() == size_t(kIdftSizes), "53 sizes from 12 to 3,240");
  check(sizes.front() == 12 && sizes.back() == 3240, "smallest size 12, largest 3,240");
  check(idft_plan(1200).radices == std::vector<int>({4, 4, 3, 5, 5}), "radix plan of 1,200");
  check(idft_plan(3240).radices == std::vector<int>({4, 2, 3, 3, 3, 3, 5}),
        "radix plan of 3,240");
  check(idft_plan(12).radices == std::vector<int>({4, 3}), "radix plan of 12");
  check(idft_plan(24).radices == std::vector<int>({4, 2, 3}), "radix plan of 24");
  bool products = true;
  bool permutations = true;
  bool identity_start = true;
  for (int m : sizes) {
    const IdftPlan plan = idft_plan(m);
    int product = 1;
    for (int r : plan.radices) product *= r;
    products = products && product == m;
    std::vector<int> position = idft_positions(plan);
    identity_start = identity_start && position[0] == 0;
    std::sort(position.begin(), position.end());
    for (int t = 0; t < m; ++t) permutations = permutations && position[t] == t;
  }
  check(products, "radices multiply to M for every size");
  check(permutations, "output positions are a permutation for every size");
  check(identity_start, "sample 0 sits at position 0");
  check(!idft_size_valid(3252) && !idft_size_valid(84) && !idft_size_valid(18) &&
            idft_size_valid(3000),
        "sizes with a factor 7, above 3,240 or not a PRB multiple are rejected");
}

static void check_tables() {
  // kernel constants as listed in the numerical specification
  const int64_t listed[4][5][2] = {
      {{32768, 0}, {-32768, 0}},
      {{32768, 0}, {-16384, 28378}, {-16384, -28378}},
      {{32768, 0}, {0, 32768}, {-32768, 0}, {0, -32768}},
      {{32768, 0}, {10126, 31164}, {-26510, 19261}, {-26510, -19261}, {10126, -31164}}};
  const int radices[4] = {2, 3, 4, 5};
  bool kernel = true;
  for (int i = 0; i < 4; ++i)
    for (int q = 0; q < radices[i]; ++q) {
      int64_t re = 0;
      int64_t im = 0;
      idft_kernel<int64_t>(radices[i], q, re, im);
      kernel = kernel && re == listed[i][q][0] && im == listed[i][q][1];
    }
  check(kernel, "kernel constants match the listed table");

  // quarter wave: endpoints, monotonic, no value near a rounding tie
  const auto& qw = idft_quarter_wave();
  bool rising = true;
  double closest_tie = 1.0;
  for (int i = 0; i <= kIdftQuarter; ++i) {
    if (i > 0) rising = rising && qw[i] >= qw[i - 1];
    const double value = 32768.0 * std::sin(2.0 * M_PI * i / 4096.0);
    closest_tie = std::min(closest_tie, std::fabs(value - std::floor(value) - 0.5));
  }
  check(qw[0] == 0 && qw[kIdftQuarter] == 32768 && qw[512] == 23170, "QW endpoints and midpoint");
  check(rising, "QW rises monotonically");
  check(closest_tie > 1e-6, "no QW entry is within 1e-6 of a rounding tie");

  // steps and twiddles of every size
  bool steps = true;
  bool zero = true;
  double worst = 0.0;
  for (int m : idft_sizes()) {
    const int64_t step = idft_step(m);
    steps = steps && std::fabs(double(step) - std::ldexp(1.0, 32) / m) <= 0.5;
    int64_t re = 0;
    int64_t im = 0;
    idft_twiddle<int64_t>(0, m, re, im);
    zero = zero && re == 32768 && im == 0;
    for (int q = 0; q < m; ++q) {
      idft_twiddle<int64_t>(q, m, re, im);
      const std::complex<double> exact = std::polar(32768.0, 2.0 * M_PI * q / m);
      worst = std::max(worst, std::abs(std::complex<double>(double(re), double(im)) - exact));
    }
  }
  check(steps, "STEP_M within half a unit of 2^32 / M");
  check(zero, "W(0) is exactly 2^15 for every size");
  std::printf("largest twiddle error %.3f units of 2^-15\n", worst);
  check(worst <= 32768.0 * M_PI / 4096.0 + 1.0,
        "every twiddle within half a turn step plus one unit of its exact value");
}

// bit-true and double against the exact transform over every size
static void check_accuracy(std::mt19937_64& random) {
  const Kind kinds[4] = {Kind::kUniform, Kind::kGauss, Kind::kSaturated, Kind::kQam};
  const char* names[4] = {"uniform", "gauss", "saturated", "qam"};
  double worst_all = 0.0;
  double worst_double = 0.0;
  bool bounded = true;
  bool exact_double = true;
  bool no_saturation = true;
  bool fits = true;
  for (int m : idft_sizes()) {
    double worst = 0.0;
    double worst_vs_double = 0.0;
    const char* worst_kind = "";
    for (int kind = 0; kind < 4; ++kind) {
      const Layer x = random_layer(random, m, kinds[kind]);
      const std::vector<Complex> exact = exact_idft(x);
      std::vector<int64_t> z_re;
      std::vector<int64_t> z_im;
      IdftStats stats;
      const int e = idft_layer<int64_t>(x.re, x.im, z_re, z_im, &stats);
      std::vector<double> d_re;
      std::vector<double> d_im;
      const int e_double = idft_layer<double>(as_double(x.re), as_double(x.im), d_re, d_im);
      const double error = relative_error(z_re, z_im, e, exact);
      const double error_double = relative_error(d_re, d_im, e_double, exact);
      std::vector<Complex> from_double(m);
      for (int t = 0; t < m; ++t)
        from_double[t] = Complex(std::ldexp((long double)d_re[t], e_double),
                                 std::ldexp((long double)d_im[t], e_double));
      const double error_vs_double = relative_error(z_re, z_im, e, from_double);
      if (error > worst) {
        worst = error;
        worst_kind = names[kind];
      }
      worst_vs_double = std::max(worst_vs_double, error_vs_double);
      worst_double = std::max(worst_double, error_double);
      bounded = bounded && error <= kBound && error_vs_double <= kBound;
      exact_double = exact_double && error_double < 1e-12;
      no_saturation = no_saturation && stats.saturated == 0 && stats.u_peak < 131072.0;
      fits = fits && e >= 0 && e < (1 << kIdftExpWidth);
      for (int t = 0; t < m; ++t)
        fits = fits && std::llabs(z_re[t]) <= kFullScale && std::llabs(z_im[t]) <= kFullScale;
    }
    worst_all = std::max(worst_all, worst);
    std::printf("size %4d passes %d: worst error 2^%.2f (%s), against double 2^%.2f\n", m,
                idft_passes(m), std::log2(worst), worst_kind, std::log2(worst_vs_double));
  }
  std::printf("worst error over all sizes 2^%.2f, double model 2^%.2f\n", std::log2(worst_all),
              std::log2(worst_double));
  check(bounded, "bit-true within 2^-9 of the exact transform and of double for every size");
  check(exact_double, "double model within 1e-12 of the exact transform for every size");
  check(no_saturation, "no u_m reaches 2^17 and the output saturation never acts");
  check(fits, "mantissas fit 18 bits and exponents fit 5 bits");
}

// impulse at k = 0, a constant input and quarter-rate tones have exact results
static void check_exact() {
  bool impulse = true;
  bool constant = true;
  bool quarter = true;
  const int64_t a_re = 65536;
  const int64_t a_im = -32768;
  for (int m : idft_sizes()) {
    Layer x;
    x.re.assign(m, 0);
    x.im.assign(m, 0);
    x.re[0] = a_re;
    x.im[0] = a_im;
    std::vector<int64_t> z_re;
    std::vector<int64_t> z_im;
    int e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
    for (int t = 0; t < m; ++t)
      impulse = impulse && (z_re[t] << e) == a_re && (z_im[t] << e) == a_im;

    x.re.assign(m, a_re);
    x.im.assign(m, a_im);
    e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
    constant = constant && (z_re[0] << e) == a_re * m && (z_im[0] << e) == a_im * m;
    for (int t = 1; t < m; ++t) constant = constant && z_re[t] == 0 && z_im[t] == 0;

    // rotate A by j^q per sample for a tone at q M / 4
    for (int q = 1; q < 4; ++q) {
      x.re.assign(m, 0);
      x.im.assign(m, 0);
      x.re[q * m / 4] = a_re;
      x.im[q * m / 4] = a_im;
      e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
      for (int t = 0; t < m; ++t) {
        int64_t want_re = a_re;
        int64_t want_im = a_im;
        for (int turn = 0; turn < (q * t) % 4; ++turn) {
          const int64_t re = -want_im;
          want_im = want_re;
          want_re = re;
        }
        quarter = quarter && (z_re[t] << e) == want_re && (z_im[t] << e) == want_im;
      }
    }
  }
  check(impulse, "impulse at subcarrier 0 gives its value at every sample exactly");
  check(constant, "constant input gives M times its value at sample 0 and zero elsewhere exactly");
  check(quarter, "tones at M/4, M/2 and 3M/4 give A j^(qt) exactly, because pass 1 is radix 4");
}

// a single subcarrier is a tone in time
static void check_tone(std::mt19937_64& random) {
  bool bounded = true;
  double worst = 0.0;
  for (int m : idft_sizes()) {
    const int k0 = int(random() % m);
    Layer x;
    x.re.assign(m, 0);
    x.im.assign(m, 0);
    x.re[k0] = kFullScale;
    x.im[k0] = -kFullScale / 3;
    std::vector<int64_t> z_re;
    std::vector<int64_t> z_im;
    const int e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
    const double error = relative_error(z_re, z_im, e, exact_idft(x));
    worst = std::max(worst, error);
    bounded = bounded && error <= kBound;
  }
  std::printf("single tone: worst error 2^%.2f\n", std::log2(worst));
  check(bounded, "single subcarrier within 2^-9 of the tone for every size");
}

static void check_exponent(std::mt19937_64& random) {
  bool zero = true;
  bool small = true;
  bool doubling = true;
  int doubling_cases = 0;
  bool per_layer = true;
  double worst_weak = 0.0;
  for (int m : idft_sizes()) {
    // zero input
    Layer x;
    x.re.assign(m, 0);
    x.im.assign(m, 0);
    std::vector<int64_t> z_re;
    std::vector<int64_t> z_im;
    int e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
    zero = zero && e == 0;
    for (int t = 0; t < m; ++t) zero = zero && z_re[t] == 0 && z_im[t] == 0;

    // inputs of +-1 never need a shift
    for (int k = 0; k < m; ++k) {
      x.re[k] = random() % 2 ? 1 : -1;
      x.im[k] = random() % 2 ? 1 : -1;
    }
    e = idft_layer<int64_t>(x.re, x.im, z_re, z_im);
    small = small && e == 0;

    // doubling an input whose first pass shifts gives the same mantissas
    Layer strong = random_layer(random, m, Kind::kGauss);
    for (int k = 0; k < m; ++k) {
      strong.re[k] /= 2;
      strong.im[k] /= 2;
    }
    IdftStats stats;
    e = idft_layer<int64_t>(strong.re, strong.im, z_re, z_im, &stats);
    if (stats.shifts[0] >= 1) {
      ++doubling_cases;
      Layer twice = strong;
      for (int k = 0; k < m; ++k) {
        twice.re[k] *= 2;
        twice.im[k] *= 2;
      }
      std::vector<int64_t> w_re;
      std::vector<int64_t> w_im;
      const int e_twice = idft_layer<int64_t>(twice.re, twice.im, w_re, w_im);
      doubling = doubling && e_twice == e + 1 && w_re == z_re && w_im == z_im;
    }

    // a layer 24 dB weaker shifts less and keeps the accuracy bound
    Layer weak = strong;
    for (int k = 0; k < m; ++k) {
      weak.re[k] /= 16;
      weak.im[k] /= 16;
    }
    std::vector<int64_t> v_re;
    std::vector<int64_t> v_im;
    const int e_weak = idft_layer<int64_t>(weak.re, weak.im, v_re, v_im);
    const double weak_error = relative_error(v_re, v_im, e_weak, exact_idft(weak));
    worst_weak = std::max(worst_weak, weak_error);
    per_layer = per_layer && e_weak < e && weak_error <= kBound;
  }
  check(zero, "zero input gives exponent 0 and zero mantissas");
  check(small, "inputs of +-1 give exponent 0");
  check(doubling_cases > 40 && doubling,
        "doubling a shifted input adds one to E and keeps every mantissa");
  std::printf("layer 24 dB below half scale: worst error 2^%.2f\n", std::log2(worst_weak));
  check(per_layer, "a layer 24 dB weaker has a smaller exponent and stays within 2^-9");
}

int main() {
  std::mt19937_64 random(20261220);
  check_plans();
  check_tables();
  check_exact();
  check_tone(random);
  check_exponent(random);
  check_accuracy(random);
  return summary();
}
