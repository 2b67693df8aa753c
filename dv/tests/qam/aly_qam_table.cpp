// QAM table of the reference model

#include <cstdio>

#include "aly_qam.h"

using namespace aly_model;

int main() {
  // print one line per modulation and bit pattern
  for (int modulation = 0; modulation < 4; ++modulation) {
    const int bits = mod_bits(modulation);
    for (unsigned pattern = 0; pattern < (1u << bits); ++pattern) {
      int a_re = 0;
      int a_im = 0;
      map_symbol(modulation, pattern, a_re, a_im);

      // rebuild the pattern from the PAM pair as the LLR rule does
      unsigned rebuilt = 0;
      for (int b = 0; b < bits; ++b)
        rebuilt |= symbol_bit(modulation, a_re, a_im, b) << b;

      std::printf("%d %u %d %d %lld %u %lld %lld\n", modulation, pattern, a_re,
                  a_im, static_cast<long long>(mod_scale(modulation)), rebuilt,
                  static_cast<long long>(symbol_energy<int64_t>(modulation, a_re)),
                  static_cast<long long>(energy_denominator(modulation)));
    }
  }
  return 0;
}
