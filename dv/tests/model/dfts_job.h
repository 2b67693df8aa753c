// DFT-spread jobs for the model tests

#ifndef DFTS_JOB_H
#define DFTS_JOB_H

#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "job_builder.h"

namespace dfts_job {

using Complex = std::complex<double>;
using job_builder::BuiltJob;

enum class ChannelKind { TAPPED, DIAGONAL, SAME_COLUMNS };

struct Shape {
  bool dfts = true;
  int layers = 2;
  int prb = 2;
  int symbols = 1;
  int kbest_code = 1;
  int gran_code = 0;
  int mod0 = 0;
  int mod1 = 0;
  bool two_cw = false;
  bool linear = false;
  bool seed = false;
  int llr_scale = 16;
  double noise_variance = 0.01;
  ChannelKind channel = ChannelKind::TAPPED;
  // per-layer gains of the diagonal channel
  std::array<double, 4> gains{{2.0, 3.0, 4.0, 5.0}};
  // noise added to the samples; the header still gives noise_variance
  bool noiseless = false;
  bool zero_noise_header = false;
  int saturate_percent = 0;
  // power of two applied to y and H, and twice to the noise variance
  int scale_shift = 0;
};

constexpr double kPi = 3.14159265358979323846;

// QAM symbols sent in time, spread by a unitary DFT for DFT-spread jobs,
// through a four-tap channel or a diagonal one, stored in the memory format
inline BuiltJob build(const aly_model::BuildConfig& build_config, const Shape& shape,
                      std::mt19937_64& random) {
  BuiltJob job;
  const int antennas = build_config.antennas;
  const int layers = shape.layers;
  const int m = 12 * shape.prb;
  const int granularity = aly_model::gran_size(shape.gran_code);
  const int groups = m / granularity;
  const uint32_t record_bytes = 4u * antennas;
  const uint32_t re_stride = job_builder::round_up(32 + m * record_bytes);
  const uint32_t ch_bytes = job_builder::round_up(groups * layers * record_bytes);
  const uint32_t re_base = 0x00100000u;
  const uint32_t ch_base = 0x04000000u;

  job.descriptor[0] = (shape.dfts ? 1u : 0u) | (shape.linear ? 2u : 0u) |
                      (shape.seed ? 4u : 0u) | (shape.two_cw ? 8u : 0u) |
                      (uint32_t(layers) << 8) | (uint32_t(shape.kbest_code) << 12) |
                      (uint32_t(shape.gran_code) << 14) | (uint32_t(shape.mod0) << 16) |
                      (uint32_t(shape.mod1) << 18) | (uint32_t(shape.llr_scale) << 24);
  job.descriptor[1] = uint32_t(shape.prb) | (uint32_t(shape.symbols) << 12) | (0x5A5Au << 16);
  job.descriptor[2] = re_base;
  job.descriptor[3] = re_stride;
  job.descriptor[4] = ch_base;
  job.descriptor[5] = ch_bytes;
  job.descriptor[6] = 0x08000000u;
  job.descriptor[7] = 0x0C000000u;
  const aly_model::JobParams params = aly_model::parse_descriptor(job.descriptor);

  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  const int re_exp = -11;
  const int ch_exp = -12;
  const double noise_std = shape.noiseless ? 0.0 : std::sqrt(shape.noise_variance);
  for (int symbol = 0; symbol < shape.symbols; ++symbol) {
    const uint32_t re_block = re_base + symbol * re_stride;
    const uint32_t ch_block = ch_base + symbol * ch_bytes;

    // header
    const int noise_exp = static_cast<int>(std::floor(std::log2(shape.noise_variance))) - 15;
    const int noise_mant = shape.zero_noise_header
                               ? 0
                               : static_cast<int>(std::floor(
                                     std::ldexp(shape.noise_variance, -noise_exp) + 0.5));
    job.memory[re_block] = static_cast<uint8_t>(re_exp + shape.scale_shift);
    job.memory[re_block + 1] = static_cast<uint8_t>(ch_exp + shape.scale_shift);
    job_builder::write16(job, re_block + 2, noise_mant);
    job.memory[re_block + 4] = static_cast<uint8_t>(noise_exp + 2 * shape.scale_shift);

    // channel per group from four taps, or diagonal with layer l on antenna l
    std::vector<Complex> taps(4 * antennas * layers);
    for (auto& tap : taps) tap = Complex(gauss(random), gauss(random));
    std::array<Complex, 4> diagonal{};
    for (int l = 0; l < layers; ++l) diagonal[l] = std::polar(shape.gains[l], phase(random));
    std::vector<std::vector<Complex>> channel(groups, std::vector<Complex>(antennas * layers));
    static const int delays[4] = {0, 2, 7, 15};
    static const double powers[4] = {0.5, 0.25, 0.15, 0.1};
    for (int g = 0; g < groups; ++g)
      for (int l = 0; l < layers; ++l)
        for (int a = 0; a < antennas; ++a) {
          Complex h = 0;
          if (shape.channel == ChannelKind::DIAGONAL) {
            h = a == l ? diagonal[l] : Complex(0);
          } else if (shape.channel == ChannelKind::SAME_COLUMNS && l == 1) {
            h = channel[g][a * layers];
          } else {
            for (int t = 0; t < 4; ++t)
              h += std::sqrt(powers[t]) * taps[(t * antennas + a) * layers + l] *
                   std::polar(1.0, -2.0 * kPi * g * granularity * delays[t] / 2048.0);
          }
          const int in_phase = job_builder::quantize16(h.real(), ch_exp);
          const int quadrature = job_builder::quantize16(h.imag(), ch_exp);
          channel[g][a * layers + l] =
              Complex(std::ldexp(in_phase, ch_exp), std::ldexp(quadrature, ch_exp));
          const uint32_t address = ch_block + (g * layers + l) * record_bytes + 4 * a;
          job_builder::write16(job, address, in_phase);
          job_builder::write16(job, address + 2, quadrature);
        }

    // symbols in time order, bits in stream order
    std::vector<Complex> sent(m * layers);
    for (int t = 0; t < m; ++t)
      for (int l = 0; l < layers; ++l) {
        const int modulation = aly_model::layer_modulation(params, l);
        const unsigned pattern = static_cast<unsigned>(random());
        int a_re = 0;
        int a_im = 0;
        aly_model::map_symbol(modulation, pattern, a_re, a_im);
        sent[t * layers + l] = aly_model::mod_scale_real(modulation) * Complex(a_re, a_im);
        for (int b = 0; b < aly_model::mod_bits(modulation); ++b)
          job.bits[aly_model::codeword_of_layer(params, l)].push_back((pattern >> b) & 1u);
      }

    // unitary DFT over the allocation
    std::vector<Complex> frequency = sent;
    if (shape.dfts)
      for (int k = 0; k < m; ++k)
        for (int l = 0; l < layers; ++l) {
          Complex sum = 0;
          for (int t = 0; t < m; ++t)
            sum += sent[t * layers + l] *
                   std::polar(1.0, -2.0 * kPi * double((int64_t(k) * t) % m) / m);
          frequency[k * layers + l] = sum / std::sqrt(double(m));
        }

    // received records
    for (int k = 0; k < m; ++k)
      for (int a = 0; a < antennas; ++a) {
        Complex y = noise_std * Complex(gauss(random), gauss(random));
        for (int l = 0; l < layers; ++l)
          y += channel[k / granularity][a * layers + l] * frequency[k * layers + l];
        int in_phase = job_builder::quantize16(y.real(), re_exp);
        int quadrature = job_builder::quantize16(y.imag(), re_exp);
        if (static_cast<int>(random() % 100) < shape.saturate_percent) {
          in_phase = (random() & 1) ? 32767 : -32768;
          quadrature = (random() & 1) ? 32767 : -32768;
        }
        const uint32_t address = re_block + 32 + k * record_bytes + 4 * a;
        job_builder::write16(job, address, in_phase);
        job_builder::write16(job, address + 2, quadrature);
      }
  }
  return job;
}

}  // namespace dfts_job

#endif
