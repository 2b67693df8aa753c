// DFT-spread model checks

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "aly_dfts.h"
#include "aly_job.h"
#include "aly_model.h"
#include "aly_model_real.h"
#include "checks.h"
#include "dfts_job.h"

using namespace aly_model;
using dfts_job::ChannelKind;
using dfts_job::Shape;
using job_builder::BuiltJob;
using job_builder::kNoErrors;
using job_builder::reader_of;

static std::string shape_name(const Shape& shape) {
  char text[160];
  std::snprintf(text, sizeof text, "%s L=%d M=%d %s%s K=%d G=%d", shape.dfts ? "DFT-s" : "CP",
                shape.layers, 12 * shape.prb, shape.linear || shape.layers == 1 ? "linear" : "K-best",
                shape.seed ? " seed" : "", 4 << shape.kbest_code, gran_size(shape.gran_code));
  return text;
}

// A diagonal channel with no noise on the samples and a noise variance of
// one in the header. Every QPSK bit of layer l then has the max-log LLR
// +-2 g_l^2 (SINR g_l^2 times the squared distance 2 between the two
// points of a dimension), in both modes and for both detectors, as long as
// the list holds every single-bit flip.
static void check_known_answer(std::mt19937_64& random) {
  const BuildConfig large;
  struct Case {
    int layers;
    bool linear;
    bool seed;
    std::array<double, 4> gains;
  };
  const Case cases[] = {
      {1, false, false, {{4.0, 0, 0, 0}}},   {2, false, false, {{2.0, 5.0, 0, 0}}},
      {2, false, true, {{3.0, 4.0, 0, 0}}},  {3, false, true, {{3.0, 3.0, 3.0, 0}}},
      {4, false, false, {{4.0, 4.0, 4.0, 4.0}}}, {3, true, false, {{2.0, 3.0, 5.0, 0}}},
      {4, true, false, {{2.0, 3.0, 4.0, 5.0}}},
  };
  for (bool dfts : {true, false})
    for (const Case& c : cases)
      for (int prb : {1, 5, 25}) {
        Shape shape;
        shape.dfts = dfts;
        shape.layers = c.layers;
        shape.prb = prb;
        shape.kbest_code = 2;
        shape.gran_code = prb % 4;
        shape.linear = c.linear;
        shape.seed = c.seed;
        shape.noise_variance = 1.0;
        shape.noiseless = true;
        shape.channel = ChannelKind::DIAGONAL;
        shape.gains = c.gains;
        const BuiltJob job = dfts_job::build(large, shape, random);
        const JobResult bits =
            run_job(large, RegisterState{}, job.descriptor, 0, 0, reader_of(job), kNoErrors);
        const RealJobResult real =
            run_job_real(large, RegisterState{}, job.descriptor, reader_of(job));

        // expected value of every byte in stream order
        double worst_real = 0.0;
        int worst_bits = 0;
        const size_t count = job.bits[0].size();
        bool sizes = bits.llr[0].size() == count && real.llr[0].size() == count;
        for (size_t i = 0; sizes && i < count; ++i) {
          const int layer = static_cast<int>((i / 2) % c.layers);
          const double magnitude = 2.0 * c.gains[layer] * c.gains[layer];
          const double expected = job.bits[0][i] ? -magnitude : magnitude;
          worst_real = std::max(worst_real, std::fabs(real.llr[0][i] - expected) / magnitude);
          worst_bits = std::max(worst_bits,
                                static_cast<int>(std::lround(std::fabs(bits.llr[0][i] - expected))));
        }
        char name[200];
        std::snprintf(name, sizeof name,
                      "known answer %s: double within %.1e, bit-true within %d of +-2 g^2",
                      shape_name(shape).c_str(), worst_real, worst_bits);
        check(sizes && worst_real < 1e-2 && worst_bits <= 2, name);
      }
}

// random DFT-spread jobs through both precisions
static void check_precisions(std::mt19937_64& random) {
  const BuildConfig large;
  int compared = 0;
  int disagree = 0;
  double difference = 0.0;
  static const int prbs[] = {1, 3, 8, 15, 25, 50, 100, 270};
  for (int n = 0; n < 24; ++n) {
    Shape shape;
    shape.prb = prbs[n % 8];
    shape.layers = std::min(1 + n % 4, 4800 / (12 * shape.prb));
    shape.mod0 = shape.mod1 = n % 4 == 3 ? 2 : n % 4;
    shape.kbest_code = n % 3;
    shape.gran_code = (n / 3) % 4;
    shape.seed = n % 2 == 1;
    shape.linear = n % 5 == 4;
    shape.two_cw = shape.layers >= 2 && n % 6 == 1;
    shape.mod1 = shape.two_cw ? (shape.mod0 + 1) % 3 : shape.mod0;
    shape.symbols = shape.prb <= 8 ? 2 : 1;
    // keep the linear gain, 1 + SINR, below the saturation of gain_t at 1,024
    shape.noise_variance = 0.05 / (1 << (2 * std::max(shape.mod0, shape.mod1)));
    if (shape.linear || shape.layers == 1) shape.noise_variance = std::max(shape.noise_variance, 0.02);
    const BuiltJob job = dfts_job::build(large, shape, random);
    const JobResult bits =
        run_job(large, RegisterState{}, job.descriptor, 0, 0, reader_of(job), kNoErrors);
    const RealJobResult real = run_job_real(large, RegisterState{}, job.descriptor, reader_of(job));
    for (int codeword = 0; codeword < 2; ++codeword)
      for (size_t i = 0; i < bits.llr[codeword].size() && i < real.llr[codeword].size(); ++i) {
        const double expected = std::fmax(-127.0, std::fmin(127.0, real.llr[codeword][i]));
        ++compared;
        difference += std::fabs(bits.llr[codeword][i] - expected);
        if ((bits.llr[codeword][i] > 0) != (expected > 0) && std::fabs(expected) > 2.0) ++disagree;
      }
  }
  std::printf("  %d LLRs, mean |bit-true - double| %.3f, %d confident sign flips\n", compared,
              difference / compared, disagree);
  check(compared > 0 && disagree == 0 && difference / compared < 1.0,
        "DFT-spread bit-true LLRs follow the double-precision model");
}

// y, H and sigma scaled together by a power of two leave every LLR unchanged
static void check_scaling(std::mt19937_64& random) {
  const BuildConfig large;
  RegisterState registers;
  registers.noise_floor_mant = 1;
  registers.noise_floor_exp = -120;
  static const int shifts[] = {-4, -1, 3, 6};
  for (bool dfts : {false, true})
    for (int variant = 0; variant < 3; ++variant) {
      Shape shape;
      shape.dfts = dfts;
      shape.layers = variant == 0 ? 1 : 2 + variant;
      shape.linear = variant == 2;
      shape.seed = variant == 1;
      shape.prb = 5;
      shape.mod0 = shape.mod1 = variant;
      shape.noise_variance = 0.03;
      const uint64_t seed = random();
      std::mt19937_64 first(seed);
      const BuiltJob reference = dfts_job::build(large, shape, first);
      const JobResult bits0 =
          run_job(large, registers, reference.descriptor, 0, 0, reader_of(reference), kNoErrors);
      const RealJobResult real0 =
          run_job_real(large, registers, reference.descriptor, reader_of(reference));
      int differ = 0;
      double worst = 0.0;
      for (int shift : shifts) {
        shape.scale_shift = shift;
        std::mt19937_64 again(seed);
        const BuiltJob scaled = dfts_job::build(large, shape, again);
        const JobResult bits =
            run_job(large, registers, scaled.descriptor, 0, 0, reader_of(scaled), kNoErrors);
        const RealJobResult real =
            run_job_real(large, registers, scaled.descriptor, reader_of(scaled));
        differ += bits.llr != bits0.llr;
        for (size_t i = 0; i < real.llr[0].size() && i < real0.llr[0].size(); ++i)
          worst = std::max(worst, std::fabs(real.llr[0][i] - real0.llr[0][i]) /
                                      (1.0 + std::fabs(real0.llr[0][i])));
        differ += real.llr[0].size() != real0.llr[0].size();
      }
      char name[200];
      std::snprintf(name, sizeof name,
                    "scaling by 2^-4, 2^-1, 2^3, 2^6, %s: bit-true identical, double within %.1e",
                    shape_name(shape).c_str(), worst);
      check(differ == 0 && !bits0.llr[0].empty() && worst < 1e-9, name);
    }
}

// a beat error zeroes the beat and marks the record, as in CP-OFDM
static void check_read_error(std::mt19937_64& random) {
  const BuildConfig large;
  Shape shape;
  shape.layers = 3;
  shape.prb = 4;
  shape.symbols = 2;
  shape.seed = true;
  BuiltJob job = dfts_job::build(large, shape, random);
  const uint32_t header_beat = job.descriptor[2] + job.descriptor[3];
  const uint32_t re_beat = job.descriptor[2] + 32 + 7 * 32;
  const uint32_t channel_beat = job.descriptor[4] + 32 * 5;
  const BeatError errors = [&](uint32_t address) {
    const uint32_t beat = address & ~31u;
    return beat == header_beat || beat == re_beat || beat == channel_beat;
  };
  const JobResult with_error =
      run_job(large, RegisterState{}, job.descriptor, 1, 1, reader_of(job), errors);
  BuiltJob zeroed = job;
  for (uint32_t beat : {header_beat, re_beat, channel_beat})
    for (uint32_t i = 0; i < 32; ++i) zeroed.memory[beat + i] = 0;
  const JobResult clean =
      run_job(large, RegisterState{}, zeroed.descriptor, 1, 1, reader_of(zeroed), kNoErrors);
  const JobResult original =
      run_job(large, RegisterState{}, job.descriptor, 1, 1, reader_of(job), kNoErrors);
  check(((with_error.record[0] >> 16) & 7u) == 2 && (with_error.record[4] & 0x700) == 0x100 &&
            with_error.llr == clean.llr && with_error.llr != original.llr &&
            with_error.llr[0].size() == job.bits[0].size(),
        "DFT-spread READ_ERROR: status and flag, zeroed beats, every LLR written");
}

// ---------------------------------------------------------------- whitening

using Cmatrix = std::vector<std::vector<std::complex<double>>>;

static Cmatrix zeros(int rows, int columns) {
  return Cmatrix(rows, std::vector<std::complex<double>>(columns));
}

static Cmatrix multiply(const Cmatrix& a, const Cmatrix& b) {
  Cmatrix c = zeros(int(a.size()), int(b[0].size()));
  for (size_t i = 0; i < a.size(); ++i)
    for (size_t j = 0; j < b[0].size(); ++j)
      for (size_t k = 0; k < b.size(); ++k) c[i][j] += a[i][k] * b[k][j];
  return c;
}

static Cmatrix adjoint(const Cmatrix& a) {
  Cmatrix c = zeros(int(a[0].size()), int(a.size()));
  for (size_t i = 0; i < a.size(); ++i)
    for (size_t j = 0; j < a[0].size(); ++j) c[j][i] = std::conj(a[i][j]);
  return c;
}

// inverse by Gauss-Jordan elimination with partial pivoting
static Cmatrix inverse(Cmatrix a) {
  const int n = int(a.size());
  Cmatrix b = zeros(n, n);
  for (int i = 0; i < n; ++i) b[i][i] = 1.0;
  for (int c = 0; c < n; ++c) {
    int pivot = c;
    for (int r = c + 1; r < n; ++r)
      if (std::abs(a[r][c]) > std::abs(a[pivot][c])) pivot = r;
    std::swap(a[c], a[pivot]);
    std::swap(b[c], b[pivot]);
    const std::complex<double> scale = 1.0 / a[c][c];
    for (int j = 0; j < n; ++j) {
      a[c][j] *= scale;
      b[c][j] *= scale;
    }
    for (int r = 0; r < n; ++r) {
      if (r == c) continue;
      const std::complex<double> factor = a[r][c];
      for (int j = 0; j < n; ++j) {
        a[r][j] -= factor * a[c][j];
        b[r][j] -= factor * b[c][j];
      }
    }
  }
  return b;
}

static double relative_difference(const Cmatrix& a, const Cmatrix& b) {
  double difference = 0.0;
  double norm = 0.0;
  for (size_t i = 0; i < a.size(); ++i)
    for (size_t j = 0; j < a[0].size(); ++j) {
      difference += std::norm(a[i][j] - b[i][j]);
      norm += std::norm(b[i][j]);
    }
  return std::sqrt(difference / std::max(norm, 1e-300));
}

// The double-precision whitening against a direct computation with its own
// matrix inverse: D as the mean of the inverted Gram matrices, Hw^H Hw
// against Phi Sigma^-1 Phi, Hw^H w against Phi Sigma^-1 xs, xs against a
// direct inverse DFT of the estimates, and bias and gain against Phi_ll and
// 1/D_ll.
static void check_whitening(std::mt19937_64& random) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  double worst[5] = {0, 0, 0, 0, 0};
  for (int n = 0; n < 30; ++n) {
    DetectSettings settings;
    settings.layers = 2 + n % 3;
    settings.k = 8;
    settings.seed = true;
    for (int l = 0; l < settings.layers; ++l) settings.mods[l] = n % 4;
    const int layers = settings.layers;
    const int m = 12 * (1 + n % 5);
    DftsInput<double> input;
    input.granularity = gran_size(n % 4);
    for (int g = 0; g < m / input.granularity; ++g) {
      ChannelGroup<double> group;
      group.layers = layers;
      for (int a = 0; a < 8; ++a)
        for (int l = 0; l < layers; ++l) {
          group.h_re[a][l] = std::round(gauss(random) * 512.0 * (1 + n % 4));
          group.h_im[a][l] = std::round(gauss(random) * 512.0 * (1 + n % 4));
        }
      input.groups.push_back(group);
    }
    for (int k = 0; k < m; ++k) {
      Received<double> received;
      for (int a = 0; a < 8; ++a) {
        received.y_re[a] = std::round(gauss(random) * 2048.0);
        received.y_im[a] = std::round(gauss(random) * 2048.0);
      }
      input.received.push_back(received);
    }
    std::vector<WhiteSample<double>> samples;
    const DftsSymbol<double> symbol = dfts_detect_symbol<double>(
        settings, input,
        [&](const DftsSymbol<double>&, int, const WhiteSample<double>& sample,
            const Detection<double>&) { samples.push_back(sample); });
    const WhiteSolution<double>& solution = symbol.solution;

    // D, Phi and Sigma_w from the channel alone
    Cmatrix d = zeros(layers, layers);
    for (const auto& group : input.groups) {
      Cmatrix h = zeros(8, layers);
      for (int a = 0; a < 8; ++a)
        for (int l = 0; l < layers; ++l)
          h[a][l] = std::complex<double>(group.h_re[a][l], group.h_im[a][l]) / 512.0;
      Cmatrix gram = multiply(adjoint(h), h);
      for (int l = 0; l < layers; ++l) gram[l][l] += 1.0;
      const Cmatrix g_inverse = inverse(gram);
      for (int i = 0; i < layers; ++i)
        for (int j = 0; j < layers; ++j) d[i][j] += g_inverse[i][j] / double(input.groups.size());
    }
    Cmatrix phi = zeros(layers, layers);
    Cmatrix model_d = zeros(layers, layers);
    for (int i = 0; i < layers; ++i)
      for (int j = 0; j < layers; ++j) {
        phi[i][j] = (i == j ? 1.0 : 0.0) - d[i][j];
        model_d[i][j] = std::complex<double>(solution.d_re[i][j], solution.d_im[i][j]) / 16777216.0;
      }
    Cmatrix sigma = multiply(d, d);
    for (int i = 0; i < layers; ++i)
      for (int j = 0; j < layers; ++j)
        sigma[i][j] = d[i][j] - sigma[i][j] + (i == j ? std::ldexp(1.0, -24) : 0.0);
    const Cmatrix sigma_inverse = inverse(sigma);
    const Cmatrix expected_gram = multiply(multiply(phi, sigma_inverse), phi);
    Cmatrix hw = zeros(layers, layers);
    for (int a = 0; a < layers; ++a)
      for (int l = 0; l < layers; ++l)
        hw[a][l] = std::complex<double>(solution.channel.h_re[a][l], solution.channel.h_im[a][l]) /
                   512.0;
    worst[0] = std::max(worst[0], relative_difference(model_d, d));
    worst[1] = std::max(worst[1], relative_difference(multiply(adjoint(hw), hw), expected_gram));

    // samples: scaling, whitening, bias and gain
    for (int t = 0; t < m; ++t) {
      Cmatrix xs = zeros(layers, 1);
      Cmatrix direct = zeros(layers, 1);
      Cmatrix w = zeros(layers, 1);
      for (int l = 0; l < layers; ++l) {
        xs[l][0] = std::complex<double>(samples[t].xs_re[l], samples[t].xs_im[l]) / 65536.0;
        w[l][0] = std::complex<double>(samples[t].whitened.y_re[l], samples[t].whitened.y_im[l]) /
                  512.0;
        for (int k = 0; k < m; ++k)
          direct[l][0] += std::complex<double>(symbol.x_re[l][k], symbol.x_im[l][k]) / 16384.0 *
                          std::polar(1.0, 2.0 * dfts_job::kPi * double(k * t % m) / m);
        direct[l][0] /= std::sqrt(double(m));
      }
      worst[2] = std::max(worst[2], relative_difference(xs, direct));
      worst[3] = std::max(worst[3], relative_difference(multiply(adjoint(hw), w),
                                                        multiply(multiply(phi, sigma_inverse), xs)));
    }
    for (int l = 0; l < layers; ++l) {
      worst[4] = std::max(worst[4], std::fabs(solution.lin.bias[l] / 131072.0 - phi[l][l].real()));
      worst[4] = std::max(worst[4], std::fabs(solution.lin.gain[l] / 256.0 * d[l][l].real() - 1.0));
    }
  }
  char name[240];
  std::snprintf(name, sizeof name,
                "double-precision whitening against a direct computation: D %.1e, Hw^H Hw %.1e, "
                "scaled samples %.1e, Hw^H w %.1e, bias and gain %.1e",
                worst[0], worst[1], worst[2], worst[3], worst[4]);
  check(worst[0] < 1e-9 && worst[1] < 1e-9 && worst[2] < 1e-9 && worst[3] < 1e-9 && worst[4] < 1e-9,
        name);
}

// ---------------------------------------------------------------- seed rule

// Nearest odd point of t, ties to the smaller, clamped to the constellation:
// one step of 2 for every threshold 2k that t lies strictly above.
static int slice(double t, int points) {
  int a = -(points - 1);
  for (int k = -(points / 2 - 1); k <= points / 2 - 1; ++k)
    if (t > 2.0 * k) a += 2;
  return a;
}

// The linear decision of layer l from x (eq_t) and bias (bias_t), in units
// of C_m. The double-precision model uses the exact c_m instead of the
// rounded table value.
template <typename T>
static std::array<int, 2> linear_decision(T x_re, T x_im, T bias, int modulation) {
  const double points = double(mod_points(modulation));
  const double c = is_bit_true<T> ? double(mod_scale(modulation))
                                  : 65536.0 * std::sqrt(1.5 / (points * points - 1.0));
  const double bias_times_c = double(bias) * c;
  const double infinite = std::numeric_limits<double>::infinity();
  auto unbiased = [&](T x) -> double {
    const double scaled = std::ldexp(double(x), 19);
    if (bias_times_c == 0.0) return scaled > 0.0 ? infinite : -infinite;
    return scaled / bias_times_c;
  };
  return {slice(unbiased(x_re), mod_points(modulation)),
          slice(unbiased(x_im), mod_points(modulation))};
}

struct SeedTally {
  int vectors = 0;
  int missing = 0;
  int shared_lists = 0;
  int wrong_signs = 0;
};

// the list holds the decision, every LLR sign follows the best entry, and
// lists whose K survivors all share a bit are counted
template <typename T>
static void tally_list(const DetectSettings& settings, const Detection<T>& detection,
                       const std::array<std::array<int, 2>, 4>& decision, SeedTally& tally) {
  ++tally.vectors;
  bool held = false;
  for (int e = 0; e < kListMax && !held; ++e) {
    if (!detection.list.entry[e].valid) continue;
    bool same = true;
    for (int i = 0; i < settings.layers; ++i) {
      const int level = level_of_position(settings.layers, i);
      const auto& wanted = decision[detection.layout.perm[i]];
      same = same && detection.list.entry[e].symbols[level] == wanted[0] &&
             detection.list.entry[e].symbols[level + 1] == wanted[1];
    }
    held = same;
  }
  if (!held) ++tally.missing;

  const int best = best_entry(detection.layout, detection.list.entry);
  bool shared = false;
  for (int layer = 0; layer < settings.layers; ++layer)
    for (int bit = 0; bit < mod_bits(settings.mods[layer]); ++bit) {
      const unsigned value =
          entry_bit(detection.layout, detection.list.entry[best].symbols, layer, bit);
      const T llr = detection.llr[layer][bit];
      if ((value == 0 && llr < 0) || (value == 1 && llr > 0)) ++tally.wrong_signs;
      int ones = 0;
      int survivors = 0;
      for (int e = 0; e < settings.k; ++e) {
        if (!detection.list.entry[e].valid) continue;
        ++survivors;
        ones += entry_bit(detection.layout, detection.list.entry[e].symbols, layer, bit);
      }
      shared = shared || (survivors == settings.k && (ones == 0 || ones == survivors));
    }
  if (shared) ++tally.shared_lists;
}

enum class Corner { RANDOM, SAME_COLUMNS, SHARED_BIT, SATURATED };

static const char* corner_name(Corner corner) {
  switch (corner) {
    case Corner::RANDOM:
      return "random";
    case Corner::SAME_COLUMNS:
      return "two identical columns";
    case Corner::SHARED_BIT:
      return "survivors sharing bits";
    default:
      return "zero noise, saturated";
  }
}

// settings of one vector or symbol for a corner
static DetectSettings seed_settings(Corner corner, int n, std::mt19937_64& random) {
  DetectSettings settings;
  settings.layers = 2 + n % 3;
  settings.seed = true;
  settings.k = 4 << (n % 3);
  for (int l = 0; l < settings.layers; ++l) settings.mods[l] = static_cast<int>(random() % 4);
  if (corner == Corner::SHARED_BIT) {
    settings.k = 4;
    for (int l = 0; l < settings.layers; ++l) settings.mods[l] = 3;
  }
  return settings;
}

// one channel group in sample_t units for a corner
template <typename T>
static ChannelGroup<T> seed_channel(Corner corner, int layers, double scale,
                                    std::mt19937_64& random) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  ChannelGroup<T> group;
  group.antennas = 8;
  group.layers = layers;
  for (int a = 0; a < 8; ++a)
    for (int l = 0; l < layers; ++l) {
      double re = gauss(random) * scale * 0.7;
      double im = gauss(random) * scale * 0.7;
      if (corner == Corner::SHARED_BIT) {
        re = a == l ? 40.0 * 512.0 : re * 0.05;
        im = a == l ? 0.0 : im * 0.05;
      }
      if (corner == Corner::SATURATED) {
        re = (random() & 1) ? 131071.0 : -131071.0;
        im = (random() & 1) ? 131071.0 : -131071.0;
      }
      group.h_re[a][l] = T(std::llround(re));
      group.h_im[a][l] = T(std::llround(im));
    }
  if (corner == Corner::SAME_COLUMNS)
    for (int a = 0; a < 8; ++a) {
      group.h_re[a][1] = group.h_re[a][0];
      group.h_im[a][1] = group.h_im[a][0];
    }
  return group;
}

// received sample H x + noise in sample_t units, or full scale
template <typename T>
static Received<T> seed_received(Corner corner, const ChannelGroup<T>& group,
                                 const std::vector<std::complex<double>>& x, double noise,
                                 std::mt19937_64& random) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  Received<T> received;
  for (int a = 0; a < 8; ++a) {
    std::complex<double> y(gauss(random) * noise, gauss(random) * noise);
    for (int l = 0; l < group.layers; ++l)
      y += std::complex<double>(double(group.h_re[a][l]), double(group.h_im[a][l])) * x[l];
    if (corner == Corner::SATURATED)
      y = std::complex<double>((random() & 1) ? 131071.0 : -131071.0,
                               (random() & 1) ? 131071.0 : -131071.0);
    received.y_re[a] = T(std::llround(std::max(-131071.0, std::min(131071.0, y.real()))));
    received.y_im[a] = T(std::llround(std::max(-131071.0, std::min(131071.0, y.imag()))));
  }
  return received;
}

static std::complex<double> random_point(int modulation, std::mt19937_64& random) {
  int a_re = 0;
  int a_im = 0;
  map_symbol(modulation, static_cast<unsigned>(random()), a_re, a_im);
  return mod_scale_real(modulation) * std::complex<double>(a_re, a_im);
}

// CP-OFDM: one group per vector
template <typename T>
static SeedTally seed_rule_cp(Corner corner, int vectors, std::mt19937_64& random) {
  SeedTally tally;
  for (int n = 0; n < vectors; ++n) {
    const DetectSettings settings = seed_settings(corner, n, random);
    const double scale = 512.0 * (1.0 + (n % 10));
    const ChannelGroup<T> group = seed_channel<T>(corner, settings.layers, scale, random);
    std::vector<std::complex<double>> x(settings.layers);
    for (int l = 0; l < settings.layers; ++l) x[l] = random_point(settings.mods[l], random);
    const double noise = corner == Corner::SHARED_BIT ? 0.3 * 512.0 : scale * 1.5;
    const Received<T> received = seed_received<T>(corner, group, x, noise, random);
    const GroupState<T> state = prepare_group<T>(settings, group);
    const Detection<T> detection = detect<T>(settings, state, received);
    const Equalized<T> equalized = mmse_equalize<T>(state.mmse, received);
    std::array<std::array<int, 2>, 4> decision{};
    for (int l = 0; l < settings.layers; ++l)
      decision[l] = linear_decision<T>(equalized.x_re[l], equalized.x_im[l], state.mmse.bias[l],
                                       settings.mods[l]);
    tally_list<T>(settings, detection, decision, tally);
  }
  return tally;
}

// DFT-spread: whole symbols of spread symbols, every time sample a vector
template <typename T>
static SeedTally seed_rule_dfts(Corner corner, int symbols, std::mt19937_64& random) {
  static const int sizes[] = {12, 24, 36, 60, 96, 120};
  SeedTally tally;
  for (int n = 0; n < symbols; ++n) {
    const DetectSettings settings = seed_settings(corner, n, random);
    const int m = sizes[n % 6];
    DftsInput<T> input;
    input.granularity = gran_size(static_cast<int>(random() % 4));
    const double scale = 512.0 * (1.0 + (n % 10));
    for (int g = 0; g < m / input.granularity; ++g)
      input.groups.push_back(seed_channel<T>(corner, settings.layers, scale, random));

    // spread symbols over the allocation
    std::vector<std::vector<std::complex<double>>> sent(
        m, std::vector<std::complex<double>>(settings.layers));
    for (int t = 0; t < m; ++t)
      for (int l = 0; l < settings.layers; ++l) sent[t][l] = random_point(settings.mods[l], random);
    const double noise = corner == Corner::SHARED_BIT ? 0.3 * 512.0 : scale * 1.5;
    for (int k = 0; k < m; ++k) {
      std::vector<std::complex<double>> x(settings.layers);
      for (int t = 0; t < m; ++t)
        for (int l = 0; l < settings.layers; ++l)
          x[l] += sent[t][l] * std::polar(1.0 / std::sqrt(double(m)),
                                          -2.0 * dfts_job::kPi * double(k * t % m) / m);
      input.received.push_back(
          seed_received<T>(corner, input.groups[k / input.granularity], x, noise, random));
    }

    // the decision from the estimate and bias that aly_lin receives
    dfts_detect_symbol<T>(settings, input,
                          [&](const DftsSymbol<T>& symbol, int, const WhiteSample<T>& sample,
                              const Detection<T>& detection) {
                            std::array<std::array<int, 2>, 4> decision{};
                            for (int l = 0; l < settings.layers; ++l)
                              decision[l] = linear_decision<T>(
                                  sample.estimate.x_re[l], sample.estimate.x_im[l],
                                  symbol.solution.lin.bias[l], settings.mods[l]);
                            tally_list<T>(settings, detection, decision, tally);
                          });
  }
  return tally;
}

static void check_seed_rule(std::mt19937_64& random) {
  for (Corner corner : {Corner::RANDOM, Corner::SAME_COLUMNS, Corner::SHARED_BIT, Corner::SATURATED}) {
    const int cp_vectors = corner == Corner::RANDOM ? 3000 : 1000;
    const int dfts_symbols = corner == Corner::RANDOM ? 60 : 24;
    const SeedTally tallies[4] = {
        seed_rule_cp<int64_t>(corner, cp_vectors, random),
        seed_rule_cp<double>(corner, cp_vectors, random),
        seed_rule_dfts<int64_t>(corner, dfts_symbols, random),
        seed_rule_dfts<double>(corner, dfts_symbols, random),
    };
    const char* labels[4] = {"CP-OFDM bit-true", "CP-OFDM double", "DFT-spread bit-true",
                             "DFT-spread double"};
    for (int i = 0; i < 4; ++i) {
      const SeedTally& tally = tallies[i];
      char name[240];
      std::snprintf(name, sizeof name,
                    "seed rule, %s, %s: linear decision in every list (%d vectors, %d missing, "
                    "%d lists with a bit shared by all K survivors)",
                    labels[i], corner_name(corner), tally.vectors, tally.missing,
                    tally.shared_lists);
      const bool reached = corner != Corner::SHARED_BIT || tally.shared_lists * 2 > tally.vectors;
      check(tally.vectors > 0 && tally.missing == 0 && reached, name);
      std::snprintf(name, sizeof name, "LLR signs follow the best entry, %s, %s (%d wrong)",
                    labels[i], corner_name(corner), tally.wrong_signs);
      check(tally.wrong_signs == 0, name);
    }
  }
}

int main() {
  std::mt19937_64 random(11);
  check_known_answer(random);
  check_precisions(random);
  check_scaling(random);
  check_read_error(random);
  check_whitening(random);
  check_seed_rule(random);
  return summary();
}
