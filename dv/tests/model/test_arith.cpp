// Model arithmetic primitives

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>

#include "aly_arith.h"
#include "aly_norm.h"
#include "checks.h"

using namespace aly_model;

// relative error of the bit-true rsqrt against the exact value
static double rsqrt_error(uint64_t x) {
  const MantExp<int64_t> result = rsqrt_bits(x);
  const double value = std::ldexp(static_cast<double>(result.mant), -16 - result.exp);
  const double exact = 1.0 / std::sqrt(static_cast<double>(x == 0 ? 1 : x));
  return std::fabs(value - exact) / exact;
}

static double recip_error(uint64_t x) {
  const MantExp<int64_t> result = recip_bits(x);
  const double value = std::ldexp(static_cast<double>(result.mant), -17 - result.exp);
  const double exact = 1.0 / static_cast<double>(x == 0 ? 1 : x);
  return std::fabs(value - exact) / exact;
}

int main() {
  std::mt19937_64 random(1);

  // rounding and saturation
  check(rnd<int64_t>(5, 1) == 3 && rnd<int64_t>(-5, 1) == -2 &&
            rnd<int64_t>(-3, 1) == -1 && rnd<int64_t>(7, 0) == 7 &&
            rnd<int64_t>(-6, 2) == -1 && rnd<int64_t>(-7, 2) == -2,
        "rnd rounds half up on both signs");
  check(sat_s<int64_t>(200, 8) == 127 && sat_s<int64_t>(-200, 8) == -127 &&
            sat_s<int64_t>(-127, 8) == -127 && sat_u<int64_t>(-4, 8) == 0 &&
            sat_u<int64_t>(300, 8) == 255,
        "sat is symmetric signed and clamps unsigned");
  check(lzc(0, 40) == 40 && lzc(1, 40) == 39 && lzc(uint64_t(1) << 39, 40) == 0 &&
            lzc(0x80000000u, 32) == 0,
        "lzc counts leading zeros in the field");
  check(rnd<double>(-5.0, 1) == -2.5 && sat_s<double>(1000.0, 8) == 1000.0,
        "double path neither rounds nor saturates");

  // tables from their formulas
  // Sums and end values were computed separately in Python.
  uint64_t root_sum = 0;
  uint64_t recip_sum = 0;
  for (uint32_t value : root_table()) root_sum += value;
  for (uint32_t value : recip_table()) recip_sum += value;
  const bool tables_ok = root_table()[0] == 65030 && root_table()[95] == 32832 &&
                         recip_table()[0] == 130056 && recip_table()[63] == 65793 &&
                         root_sum == 4194268 && recip_sum == 5814472;
  check(tables_ok, "ROOT_TABLE and RECIP_TABLE match their formulas");

  // rsqrt over every table index, both exponent parities, bucket edges
  double rsqrt_worst = 0.0;
  bool rsqrt_range = true;
  for (int idx = 0; idx < 96; ++idx) {
    for (int shift = 0; shift <= 38; ++shift) {
      const uint64_t base = uint64_t(idx + 32) << 33;
      for (uint64_t offset : {uint64_t(0), uint64_t(1) << 32, (uint64_t(1) << 33) - 1}) {
        const uint64_t x = (base + offset) >> shift;
        if (x == 0) continue;
        rsqrt_worst = std::fmax(rsqrt_worst, rsqrt_error(x));
        const int64_t y = rsqrt_bits(x).mant;
        rsqrt_range = rsqrt_range && y >= 32768 && y <= 65536;
      }
    }
  }
  for (uint64_t x = 0; x < (uint64_t(1) << 20); ++x)
    rsqrt_worst = std::fmax(rsqrt_worst, rsqrt_error(x));

  // every value of the retained 18 bits of the normalized input
  for (uint64_t a = uint64_t(1) << 16; a < (uint64_t(1) << 18); ++a)
    rsqrt_worst = std::fmax(rsqrt_worst, rsqrt_error(a << 22));
  for (int i = 0; i < 2000000; ++i) {
    const uint64_t x = random() >> (24 + random() % 40);
    rsqrt_worst = std::fmax(rsqrt_worst, rsqrt_error(x));
    const int64_t y = rsqrt_bits(x).mant;
    rsqrt_range = rsqrt_range && y >= 32768 && y <= 65536;
  }
  std::printf("rsqrt worst relative error %.3e (2^%.2f)\n", rsqrt_worst, std::log2(rsqrt_worst));
  check(rsqrt_worst < std::ldexp(1.0, -13), "rsqrt relative error below 2^-13");
  check(rsqrt_range, "rsqrt mantissa in [2^15, 2^16]");
  check(rsqrt_bits(0).mant == rsqrt_bits(1).mant && rsqrt_bits(0).exp == rsqrt_bits(1).exp,
        "rsqrt treats zero as one");

  // recip over every table index and randomly
  double recip_worst = 0.0;
  bool recip_range = true;
  for (int idx = 0; idx < 64; ++idx) {
    for (int shift = 0; shift <= 31; ++shift) {
      const uint64_t base = uint64_t(idx + 64) << 25;
      for (uint64_t offset : {uint64_t(0), uint64_t(1) << 24, (uint64_t(1) << 25) - 1}) {
        const uint64_t x = (base + offset) >> shift;
        if (x == 0) continue;
        recip_worst = std::fmax(recip_worst, recip_error(x));
        const int64_t y = recip_bits(x).mant;
        recip_range = recip_range && y >= 65535 && y <= 131072;
      }
    }
  }
  for (uint64_t x = 0; x < (uint64_t(1) << 20); ++x)
    recip_worst = std::fmax(recip_worst, recip_error(x));

  // every value of the retained 18 bits of the normalized input
  for (uint64_t a = uint64_t(1) << 17; a < (uint64_t(1) << 18); ++a)
    recip_worst = std::fmax(recip_worst, recip_error(a << 14));
  for (int i = 0; i < 2000000; ++i) {
    const uint64_t x = random() >> (32 + random() % 32);
    recip_worst = std::fmax(recip_worst, recip_error(x));
    const int64_t y = recip_bits(x).mant;
    recip_range = recip_range && y >= 65535 && y <= 131072;
  }
  std::printf("recip worst relative error %.3e (2^%.2f)\n", recip_worst, std::log2(recip_worst));
  check(recip_worst < std::ldexp(1.0, -13.85), "recip relative error below 2^-13.85");
  check(recip_range, "recip mantissa in [2^16 - 1, 2^17]");

  // double path keeps the exponent of the bit-true unit
  bool exponents_ok = true;
  for (int i = 0; i < 100000; ++i) {
    const uint64_t x = 1 + (random() >> (24 + random() % 40));
    exponents_ok = exponents_ok && aly_rsqrt<double>(double(x)).exp == rsqrt_bits(x).exp;
    const uint64_t w = 1 + (random() >> (32 + random() % 32));
    exponents_ok = exponents_ok && aly_recip<double>(double(w)).exp == recip_bits(w).exp;
  }
  check(exponents_ok, "double rsqrt and recip keep the bit-true exponent");

  // noise floor selection
  SymbolHeader header;
  header.noise_mant = 0;
  header.noise_exp = 40;
  const SymbolScale<int64_t> zero_noise = symbol_scale<int64_t>(header, 1, -30);
  header.noise_mant = 1;
  header.noise_exp = -30;
  const SymbolScale<int64_t> at_floor = symbol_scale<int64_t>(header, 1, -30);
  check(zero_noise.mant == at_floor.mant && zero_noise.offset == at_floor.offset,
        "zero noise mantissa takes the floor");
  header.noise_mant = 3;
  header.noise_exp = -40;
  const SymbolScale<int64_t> below = symbol_scale<int64_t>(header, 0, -30);
  check(below.mant == at_floor.mant && below.offset == at_floor.offset,
        "noise below the floor is clamped and zero floor mantissa is one");

  // normalized samples against v 2^x / sigma with 9 fraction bits
  double worst_sample = 0.0;
  bool saturates = true;
  for (int i = 0; i < 200000; ++i) {
    SymbolHeader h;
    h.noise_mant = random() % 65536;
    h.noise_exp = static_cast<int>(random() % 60) - 40;
    h.re_exp = static_cast<int>(random() % 40) - 30;
    h.ch_exp = h.re_exp;
    const int value = static_cast<int>(random() % 65536) - 32768;
    const SymbolScale<int64_t> bits = symbol_scale<int64_t>(h, 1, -30);
    const SymbolScale<double> real = symbol_scale<double>(h, 1, -30);
    const int64_t sample = normalize_component<int64_t>(value, bits.mant, bits.re_shift);
    const double exact = normalize_component<double>(value, real.mant, real.re_shift);
    double sigma2 = std::ldexp(double(h.noise_mant), h.noise_exp);
    if (sigma2 < std::ldexp(1.0, -30)) sigma2 = std::ldexp(1.0, -30);
    const double direct = std::ldexp(value, h.re_exp + 9) / std::sqrt(sigma2);
    if (std::fabs(exact - direct) > 1e-9 * std::fabs(direct) + 1e-12) saturates = false;
    if (std::fabs(direct) < 131000.0) {
      worst_sample = std::fmax(worst_sample, std::fabs(double(sample) - direct) -
                                                 std::fabs(direct) * std::ldexp(1.0, -13));
    } else if (std::fabs(direct) > 131072.0) {
      saturates = saturates && std::llabs(sample) == 131071;
    }
  }
  std::printf("normalization worst excess error %.3f LSB\n", worst_sample);
  check(worst_sample <= 0.5, "normalized sample within rsqrt error plus half an LSB");
  check(saturates, "double normalization is exact and large samples saturate");

  return summary();
}
