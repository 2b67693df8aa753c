// Aylsham-LSD model job descriptor

#ifndef ALY_JOB_H
#define ALY_JOB_H

#include <array>
#include <cstdint>

#include "aly_model.h"

namespace aly_model {

struct JobParams {
  bool mode_dfts = false;
  bool linear = false;
  bool seed = false;
  bool two_cw = false;
  bool paced = false;
  int layers = 0;
  int kbest_code = 0;
  int gran_code = 0;
  int mod0 = 0;
  int mod1 = 0;
  int llr_scale = 0;
  int prb = 0;
  int symbols = 0;
  unsigned tag = 0;
  uint32_t re_base = 0;
  uint32_t re_stride = 0;
  uint32_t ch_base = 0;
  uint32_t ch_stride = 0;
  std::array<uint32_t, 2> llr_base{};
};

constexpr uint32_t kWord0Reserved = 0x00F008E0u;
constexpr uint32_t kWord1Reserved = 0x00000E00u;

inline JobParams parse_descriptor(const std::array<uint32_t, 8>& word) {
  JobParams job;
  job.mode_dfts = (word[0] >> 0) & 1u;
  job.linear = (word[0] >> 1) & 1u;
  job.seed = (word[0] >> 2) & 1u;
  job.two_cw = (word[0] >> 3) & 1u;
  job.paced = (word[0] >> 4) & 1u;
  job.layers = (word[0] >> 8) & 7u;
  job.kbest_code = (word[0] >> 12) & 3u;
  job.gran_code = (word[0] >> 14) & 3u;
  job.mod0 = (word[0] >> 16) & 3u;
  job.mod1 = (word[0] >> 18) & 3u;
  job.llr_scale = (word[0] >> 24) & 0xFFu;
  job.prb = word[1] & 0x1FFu;
  job.symbols = (word[1] >> 12) & 0xFu;
  job.tag = (word[1] >> 16) & 0xFFFFu;
  job.re_base = word[2];
  job.re_stride = word[3];
  job.ch_base = word[4];
  job.ch_stride = word[5];
  job.llr_base = {word[6], word[7]};
  return job;
}

inline int kbest_size(int code) { return 4 << code; }

inline int gran_size(int code) {
  static const int sizes[4] = {2, 4, 6, 12};
  return sizes[code];
}

inline bool detected_by_kbest(const JobParams& job) {
  return !job.linear && job.layers > 1;
}

// 12 * 2^a * 3^b * 5^c
inline bool dfts_size_ok(int subcarriers) {
  if (subcarriers % 12 != 0) return false;
  int rest = subcarriers / 12;
  for (int factor : {2, 3, 5})
    while (rest % factor == 0) rest /= factor;
  return rest == 1;
}

// lowest failing field code, zero when the descriptor is valid
inline int validate_descriptor(const BuildConfig& build,
                               const std::array<uint32_t, 8>& word) {
  const JobParams job = parse_descriptor(word);
  const int subcarriers = 12 * job.prb;

  if (job.mode_dfts && !build.dfts) return 1;
  if (job.layers == 0 || job.layers > build.layers_max) return 2;
  if (detected_by_kbest(job) &&
      (job.kbest_code == 3 || kbest_size(job.kbest_code) > build.kbest_max))
    return 3;
  if (job.two_cw && job.layers < 2) return 4;
  if (job.prb == 0 || job.prb > build.prb_limit) return 5;
  if (job.symbols == 0 || job.symbols > 14) return 6;
  if (job.mode_dfts && (subcarriers > 3240 || !dfts_size_ok(subcarriers)))
    return 7;
  if (job.mode_dfts && job.layers * subcarriers > 4800) return 8;

  // alignment of every address in use
  uint32_t addresses = job.re_base | job.re_stride | job.ch_base |
                       job.ch_stride | job.llr_base[0];
  if (job.two_cw) addresses |= job.llr_base[1];
  if (addresses & 31u) return 9;

  if ((word[0] & kWord0Reserved) || (word[1] & kWord1Reserved)) return 10;
  return 0;
}

// codeword 0 takes the first floor(L/2) layers of a two-codeword job
inline int codeword_of_layer(const JobParams& job, int layer) {
  if (!job.two_cw) return 0;
  return layer < job.layers / 2 ? 0 : 1;
}

inline int layer_modulation(const JobParams& job, int layer) {
  return codeword_of_layer(job, layer) == 0 ? job.mod0 : job.mod1;
}

}  // namespace aly_model

#endif
