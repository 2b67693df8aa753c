// Random jobs for the model tests

#ifndef JOB_BUILDER_H
#define JOB_BUILDER_H

#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <unordered_map>
#include <vector>

#include "aly_job.h"
#include "aly_model.h"
#include "aly_qam.h"

namespace job_builder {

using aly_model::BuildConfig;

struct JobShape {
  int layers = 2;
  int prb = 1;
  int symbols = 1;
  int kbest_code = 1;
  int gran_code = 0;
  int mod0 = 1;
  int mod1 = 1;
  bool two_cw = false;
  bool linear = false;
  bool seed = false;
  int llr_scale = 16;
  double noise_variance = 0.01;
  bool shared_channel = false;
  unsigned tag = 0x1234;
};

struct BuiltJob {
  std::array<uint32_t, 8> descriptor{};
  std::unordered_map<uint32_t, uint8_t> memory;
  // transmitted bits per codeword, in LLR stream order
  std::array<std::vector<uint8_t>, 2> bits;

  uint8_t read(uint32_t address) const {
    const auto found = memory.find(address);
    return found == memory.end() ? 0 : found->second;
  }
};

// the job's memory as the model reads it, with no read errors
inline aly_model::MemoryRead reader_of(const BuiltJob& job) {
  return [&job](uint32_t address) { return job.read(address); };
}

inline const aly_model::BeatError kNoErrors = [](uint32_t) { return false; };

inline uint32_t round_up(uint32_t value) { return (value + 31u) & ~31u; }

inline void write16(BuiltJob& job, uint32_t address, int value) {
  job.memory[address] = static_cast<uint8_t>(value & 0xFF);
  job.memory[address + 1] = static_cast<uint8_t>((value >> 8) & 0xFF);
}

inline int quantize16(double value, int exponent) {
  const double scaled = std::floor(std::ldexp(value, -exponent) + 0.5);
  return static_cast<int>(std::fmax(-32768.0, std::fmin(32767.0, scaled)));
}

// Rayleigh channel, random bits and complex Gaussian noise, stored as the
// interface specification lays them out
inline BuiltJob build_job(const BuildConfig& build, const JobShape& shape,
                          std::mt19937_64& random) {
  using Complex = std::complex<double>;
  BuiltJob job;
  const int antennas = build.antennas;
  const int subcarriers = 12 * shape.prb;
  const int granularity = aly_model::gran_size(shape.gran_code);
  const uint32_t record_bytes = 4u * antennas;
  const uint32_t re_stride = round_up(32 + subcarriers * record_bytes);
  const uint32_t ch_bytes = round_up(subcarriers / granularity * shape.layers * record_bytes);
  const uint32_t re_base = 0x00100000u;
  const uint32_t ch_base = 0x04000000u;

  job.descriptor[0] = (shape.linear ? 2u : 0u) | (shape.seed ? 4u : 0u) |
                      (shape.two_cw ? 8u : 0u) | (uint32_t(shape.layers) << 8) |
                      (uint32_t(shape.kbest_code) << 12) | (uint32_t(shape.gran_code) << 14) |
                      (uint32_t(shape.mod0) << 16) | (uint32_t(shape.mod1) << 18) |
                      (uint32_t(shape.llr_scale) << 24);
  job.descriptor[1] = uint32_t(shape.prb) | (uint32_t(shape.symbols) << 12) |
                      (uint32_t(shape.tag) << 16);
  job.descriptor[2] = re_base;
  job.descriptor[3] = re_stride;
  job.descriptor[4] = ch_base;
  job.descriptor[5] = shape.shared_channel ? 0u : ch_bytes;
  job.descriptor[6] = 0x08000000u;
  job.descriptor[7] = 0x0C000000u;

  const aly_model::JobParams params = aly_model::parse_descriptor(job.descriptor);
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  const int exponent = -12;
  const int channel_exponent = -13;
  const double noise_std = std::sqrt(shape.noise_variance);

  std::vector<std::vector<std::vector<Complex>>> channel;
  for (int symbol = 0; symbol < shape.symbols; ++symbol) {
    const uint32_t re_block = re_base + symbol * re_stride;
    const uint32_t ch_block = ch_base + (shape.shared_channel ? 0 : symbol) * ch_bytes;

    // header, noise variance as 16-bit mantissa and exponent
    const int noise_exp = static_cast<int>(std::floor(std::log2(shape.noise_variance))) - 15;
    job.memory[re_block] = static_cast<uint8_t>(exponent);
    job.memory[re_block + 1] = static_cast<uint8_t>(channel_exponent);
    write16(job, re_block + 2,
            static_cast<int>(std::floor(std::ldexp(shape.noise_variance, -noise_exp) + 0.5)));
    job.memory[re_block + 4] = static_cast<uint8_t>(noise_exp);

    // channel groups
    if (symbol == 0 || !shape.shared_channel) {
      channel.assign(subcarriers / granularity,
                     std::vector<std::vector<Complex>>(antennas, std::vector<Complex>(shape.layers)));
      for (int g = 0; g < subcarriers / granularity; ++g)
        for (int l = 0; l < shape.layers; ++l)
          for (int a = 0; a < antennas; ++a) {
            const Complex value(gauss(random), gauss(random));
            const int in_phase = quantize16(value.real(), channel_exponent);
            const int quadrature = quantize16(value.imag(), channel_exponent);
            channel[g][a][l] = Complex(std::ldexp(in_phase, channel_exponent),
                                       std::ldexp(quadrature, channel_exponent));
            const uint32_t address = ch_block + (g * shape.layers + l) * record_bytes + 4 * a;
            write16(job, address, in_phase);
            write16(job, address + 2, quadrature);
          }
    }

    // received REs
    for (int k = 0; k < subcarriers; ++k) {
      std::vector<Complex> x(shape.layers);
      for (int l = 0; l < shape.layers; ++l) {
        const int modulation = aly_model::layer_modulation(params, l);
        const unsigned pattern = static_cast<unsigned>(random());
        int a_re = 0;
        int a_im = 0;
        aly_model::map_symbol(modulation, pattern, a_re, a_im);
        x[l] = aly_model::mod_scale_real(modulation) * Complex(a_re, a_im);
        for (int b = 0; b < aly_model::mod_bits(modulation); ++b)
          job.bits[aly_model::codeword_of_layer(params, l)].push_back((pattern >> b) & 1u);
      }
      for (int a = 0; a < antennas; ++a) {
        Complex y = noise_std * Complex(gauss(random), gauss(random));
        for (int l = 0; l < shape.layers; ++l) y += channel[k / granularity][a][l] * x[l];
        const uint32_t address = re_block + 32 + k * record_bytes + 4 * a;
        write16(job, address, quantize16(y.real(), exponent));
        write16(job, address + 2, quantize16(y.imag(), exponent));
      }
    }
  }
  return job;
}

}  // namespace job_builder

#endif
