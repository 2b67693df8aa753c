// Inverse DFT of the model from the command line

#include <cstdint>
#include <cstdio>
#include <vector>

#include "aly_idft.h"

// Read blocks of "M" followed by M lines "re im" from the input file and
// write "E" followed by M lines "z_re z_im" for each, bit-true.
int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: idft_cli INPUT OUTPUT\n");
    return 2;
  }
  FILE* input = std::fopen(argv[1], "r");
  FILE* output = std::fopen(argv[2], "w");
  if (!input || !output) {
    std::fprintf(stderr, "cannot open %s or %s\n", argv[1], argv[2]);
    return 2;
  }
  int m = 0;
  int blocks = 0;
  while (std::fscanf(input, "%d", &m) == 1) {
    if (!aly_model::idft_size_valid(m)) {
      std::fprintf(stderr, "block %d: %d is not a DFT-spread size\n", blocks, m);
      return 1;
    }
    std::vector<int64_t> x_re(m);
    std::vector<int64_t> x_im(m);
    for (int k = 0; k < m; ++k) {
      long long re = 0;
      long long im = 0;
      if (std::fscanf(input, "%lld %lld", &re, &im) != 2) {
        std::fprintf(stderr, "block %d: short input\n", blocks);
        return 1;
      }
      x_re[k] = re;
      x_im[k] = im;
    }
    std::vector<int64_t> z_re;
    std::vector<int64_t> z_im;
    const int e = aly_model::idft_layer<int64_t>(x_re, x_im, z_re, z_im);
    std::fprintf(output, "%d\n", e);
    for (int t = 0; t < m; ++t)
      std::fprintf(output, "%lld %lld\n", (long long)z_re[t], (long long)z_im[t]);
    ++blocks;
  }
  std::fclose(input);
  std::fclose(output);
  std::printf("%d blocks transformed\n", blocks);
  return blocks > 0 ? 0 : 1;
}
