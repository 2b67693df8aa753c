// Job-level model checks

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "aly_detect.h"
#include "aly_model.h"
#include "aly_model_real.h"
#include "checks.h"
#include "job_builder.h"

using namespace aly_model;
using job_builder::BuiltJob;
using job_builder::kNoErrors;
using job_builder::reader_of;
using job_builder::JobShape;

static unsigned record_status(const JobResult& result) { return (result.record[0] >> 16) & 7u; }
static unsigned record_field(const JobResult& result) { return (result.record[0] >> 24) & 0xFFu; }

// parameters of the small build
static BuildConfig small_build() {
  BuildConfig small;
  small.layers_max = 2;
  small.antennas = 4;
  small.engines = 1;
  small.kbest_max = 8;
  small.prb_limit = 106;
  small.dfts = false;
  return small;
}

// descriptor field codes, one failing field at a time and lowest first
static void check_validation() {
  const BuildConfig large;
  const BuildConfig small = small_build();

  const std::array<uint32_t, 8> good = {0x10010200u | (1u << 12), 0x00011000u | 4u,
                                        0x1000, 0x400, 0x8000, 0x100, 0x20000, 0x40000};
  struct Case {
    const char* name;
    BuildConfig build;
    std::array<uint32_t, 8> descriptor;
    unsigned field;
  };
  std::vector<Case> cases;
  auto with = [&](const char* name, const BuildConfig& build, int word, uint32_t set,
                  uint32_t clear, unsigned field) {
    std::array<uint32_t, 8> d = good;
    d[word] = (d[word] & ~clear) | set;
    cases.push_back({name, build, d, field});
  };
  with("valid job", large, 0, 0, 0, 0);
  with("MODE on the small build", small, 0, 1, 0, 1);
  with("LAYERS zero", large, 0, 0, 0x700, 2);
  with("LAYERS above NUM_LAYERS", small, 0, 0x300, 0x700, 2);
  with("KBEST 3", large, 0, 0x3000, 0x3000, 3);
  with("K = 16 on the small build", small, 0, 0x2000, 0x3000, 3);
  with("KBEST 3 ignored on a linear job", large, 0, 0x3002, 0x3000, 0);
  with("KBEST 3 ignored with one layer", large, 0, 0x3100, 0x3700, 0);
  with("TWO_CW with one layer", large, 0, 0x108, 0x700, 4);
  with("PRB zero", large, 1, 0, 0x1FF, 5);
  with("PRB above PRB_LIMIT", small, 1, 107, 0x1FF, 5);
  with("SYMBOLS zero", large, 1, 0, 0xF000, 6);
  with("SYMBOLS 15", large, 1, 0xF000, 0xF000, 6);
  with("RE_BASE unaligned", large, 2, 4, 0, 9);
  with("CH_STRIDE unaligned", large, 5, 16, 0, 9);
  with("LLR_BASE1 unaligned ignored with one codeword", large, 7, 8, 0, 0);
  with("reserved bit 5", large, 0, 0x20, 0, 10);
  with("reserved bit 11 of word 1", large, 1, 0x800, 0, 10);
  with("MOD1 ignored with one codeword", large, 0, 0xC0000, 0, 0);
  with("LAYERS zero and PRB zero gives LAYERS", large, 0, 0, 0x700, 2);
  cases.back().descriptor[1] &= ~0x1FFu;
  with("SYMBOLS zero and reserved bit gives SYMBOLS", large, 1, 0x200, 0xF000, 6);

  // DFT-spread sizes and load
  std::array<uint32_t, 8> dfts = good;
  dfts[0] |= 1;
  dfts[0] = (dfts[0] & ~0x700u) | 0x100u;
  dfts[1] = (dfts[1] & ~0x1FFu) | 7u;
  cases.push_back({"DFT-spread PRB 7 not 2^a 3^b 5^c", large, dfts, 7});
  dfts[1] = (dfts[1] & ~0x1FFu) | 270u;
  cases.push_back({"DFT-spread one layer at 3240", large, dfts, 0});
  dfts[1] = (dfts[1] & ~0x1FFu) | 225u;
  cases.push_back({"DFT-spread one layer at 2700", large, dfts, 0});
  dfts[1] = (dfts[1] & ~0x1FFu) | 272u;
  cases.push_back({"DFT-spread M above 3240", large, dfts, 7});
  dfts[1] = (dfts[1] & ~0x1FFu) | 100u;
  dfts[0] = (dfts[0] & ~0x700u) | 0x400u;
  cases.push_back({"DFT-spread 4 layers at 1200", large, dfts, 0});
  dfts[1] = (dfts[1] & ~0x1FFu) | 108u;
  cases.push_back({"DFT-spread 4 layers at 1296", large, dfts, 8});
  dfts[7] = 3;
  dfts[0] |= 8;
  cases.push_back({"DFT-spread load ahead of alignment", large, dfts, 8});

  int errors = 0;
  for (const Case& c : cases) {
    const unsigned field = static_cast<unsigned>(validate_descriptor(c.build, c.descriptor));
    if (field != c.field) {
      ++errors;
      std::printf("  %s: field %u, expected %u\n", c.name, field, c.field);
    }
  }
  check(errors == 0, "descriptor validation over " + std::to_string(cases.size()) + " cases");

  // invalid record
  std::array<uint32_t, 8> invalid = good;
  invalid[0] |= 0x800;
  const JobResult result = run_job(large, RegisterState{}, invalid, 77, 63,
                                   [](uint32_t) -> uint8_t { return 0; }, kNoErrors);
  check(record_status(result) == 1 && record_field(result) == 10 &&
            (result.record[0] & 0xFFFF) == 0x0001 && result.record[1] == 77 &&
            result.record[2] == 0 && result.record[3] == 0 && result.record[4] == 63 &&
            result.llr[0].empty() && result.llr[1].empty(),
        "INVALID record holds tag, status, field, sequence and slot");
}

// every LLR sign against the transmitted bit at high SNR
static void check_high_snr(std::mt19937_64& random) {
  const BuildConfig large;
  const double noise[4] = {0.02, 0.004, 0.001, 0.0002};
  const char* mod_names[4] = {"QPSK", "16-QAM", "64-QAM", "256-QAM"};
  for (int modulation = 0; modulation < 4; ++modulation) {
    for (int variant = 0; variant < 5; ++variant) {
      JobShape shape;
      shape.layers = variant == 0 ? 1 : 2 + variant % 3;
      if (modulation == 3 && shape.layers > 2) shape.layers = 2;
      shape.prb = 2;
      shape.symbols = 2;
      shape.kbest_code = variant % 3;
      shape.gran_code = variant % 4;
      shape.mod0 = modulation;
      shape.mod1 = (modulation + variant) % 4;
      if (shape.mod1 == 3 && shape.layers > 2) shape.mod1 = 2;
      shape.two_cw = variant >= 3;
      shape.seed = variant % 2 == 1;
      shape.linear = variant == 4;
      shape.shared_channel = variant == 2;
      shape.noise_variance = noise[std::max(modulation, shape.two_cw ? shape.mod1 : 0)];
      shape.tag = static_cast<unsigned>(variant * 16 + modulation);
      const BuiltJob job = job_builder::build_job(large, shape, random);

      const JobResult result = run_job(large, RegisterState{}, job.descriptor, 5, 9,
                                       reader_of(job), kNoErrors);
      int errors = 0;
      bool sizes = true;
      for (int codeword = 0; codeword < 2; ++codeword) {
        sizes = sizes && result.llr[codeword].size() == job.bits[codeword].size() &&
                result.record[2 + codeword] == job.bits[codeword].size();
        for (size_t i = 0; i < job.bits[codeword].size() && i < result.llr[codeword].size(); ++i) {
          const int llr = result.llr[codeword][i];
          if ((job.bits[codeword][i] == 0) != (llr > 0)) ++errors;
        }
      }
      char name[160];
      std::snprintf(name, sizeof name,
                    "%s layers=%d K=%d G=%d two_cw=%d seed=%d linear=%d: LLR signs match sent bits",
                    mod_names[modulation], shape.layers, 4 << shape.kbest_code,
                    gran_size(shape.gran_code), shape.two_cw, shape.seed, shape.linear);
      if (errors) std::printf("  %d wrong signs\n", errors);
      check(errors == 0 && sizes && record_status(result) == 0 &&
                (result.record[0] & 0xFFFF) == shape.tag && result.record[4] == 9,
            name);
    }
  }
}

// small build: 16-byte records, two to a beat
static void check_small_build(std::mt19937_64& random) {
  const BuildConfig small = small_build();
  int errors = 0;
  size_t total = 0;
  for (int n = 0; n < 8; ++n) {
    JobShape shape;
    shape.layers = 1 + n % 2;
    shape.prb = 1 + n % 3;
    shape.symbols = 2;
    shape.kbest_code = n % 2;
    shape.gran_code = n % 4;
    shape.mod0 = n % 3;
    shape.seed = n % 4 == 1;
    shape.noise_variance = 0.004 / (1 << (2 * shape.mod0));
    const BuiltJob job = job_builder::build_job(small, shape, random);
    const JobResult result = run_job(small, RegisterState{}, job.descriptor, 0, 0,
                                     reader_of(job), kNoErrors);
    if (result.llr[0].size() != job.bits[0].size()) ++errors;
    for (size_t i = 0; i < job.bits[0].size() && i < result.llr[0].size(); ++i)
      errors += (job.bits[0][i] == 0) != (result.llr[0][i] > 0);
    total += job.bits[0].size();
  }
  check(errors == 0, "small build: LLR signs match sent bits (" + std::to_string(total) +
                         " LLRs, " + std::to_string(errors) + " wrong)");
}

// zero noise, saturated samples and identical columns: full streams and
// no byte of -128
static void check_corners(std::mt19937_64& random) {
  const BuildConfig large;
  int errors = 0;
  for (int n = 0; n < 9; ++n) {
    JobShape shape;
    shape.layers = 2 + n % 3;
    shape.prb = 1;
    shape.symbols = 2;
    shape.mod0 = n % 4;
    shape.kbest_code = n % 3;
    shape.seed = n % 2 == 0;
    BuiltJob job = job_builder::build_job(large, shape, random);
    for (int symbol = 0; symbol < 2; ++symbol) {
      const uint32_t block = job.descriptor[2] + symbol * job.descriptor[3];
      const uint32_t channel = job.descriptor[4] + symbol * job.descriptor[5];
      if (n % 3 == 0) {
        job.memory[block + 2] = 0;
        job.memory[block + 3] = 0;
      }
      for (uint32_t offset = 0; offset < 12 * 32u; offset += 2) {
        if (n % 3 == 1) job_builder::write16(job, block + 32 + offset, offset % 4 ? 32767 : -32768);
        if (n % 3 == 2 && offset < 32) {
          const uint32_t column = channel + offset;
          job.memory[column + 32] = job.memory[column];
          job.memory[column + 33] = job.memory[column + 1];
        }
      }
    }
    const JobResult result = run_job(large, RegisterState{}, job.descriptor, 0, 0,
                                     reader_of(job), kNoErrors);
    if (result.llr[0].size() != job.bits[0].size() || record_status(result) != 0) ++errors;
    for (int8_t value : result.llr[0]) errors += value == -128;
  }
  check(errors == 0, "zero noise, saturated samples and identical columns give full streams");
}

// a beat error zeroes the beat and marks the record
static void check_read_error(std::mt19937_64& random) {
  const BuildConfig large;
  JobShape shape;
  shape.layers = 4;
  shape.prb = 1;
  shape.symbols = 2;
  shape.seed = true;
  BuiltJob job = job_builder::build_job(large, shape, random);

  const uint32_t header_beat = job.descriptor[2] + job.descriptor[3];
  const uint32_t re_beat = job.descriptor[2] + 32 + 5 * 32;
  const uint32_t channel_beat = job.descriptor[4] + 32 * 3;
  const BeatError errors = [&](uint32_t address) {
    const uint32_t beat = address & ~31u;
    return beat == header_beat || beat == re_beat || beat == channel_beat;
  };
  const JobResult with_error = run_job(large, RegisterState{}, job.descriptor, 1, 1,
                                       reader_of(job), errors);

  BuiltJob zeroed = job;
  for (uint32_t beat : {header_beat, re_beat, channel_beat})
    for (uint32_t i = 0; i < 32; ++i) zeroed.memory[beat + i] = 0;
  const JobResult clean = run_job(large, RegisterState{}, zeroed.descriptor, 1, 1,
                                  reader_of(zeroed), kNoErrors);
  const JobResult original = run_job(large, RegisterState{}, job.descriptor, 1, 1,
                                     reader_of(job), kNoErrors);

  check(record_status(with_error) == 2 && (with_error.record[4] & 0x700) == 0x100 &&
            record_status(clean) == 0 && (clean.record[4] & 0x700) == 0,
        "READ_ERROR status and flag");
  check(with_error.llr == clean.llr && with_error.record[2] == clean.record[2],
        "erroneous beats read as zeros and every LLR is still written");
  check(with_error.llr != original.llr, "zeroed beats change the LLRs");

  // an error beyond the blocks the job reads changes nothing
  const BeatError elsewhere = [&](uint32_t address) { return (address & ~31u) == 0x0FFFFFE0u; };
  const JobResult unaffected = run_job(large, RegisterState{}, job.descriptor, 1, 1,
                                       reader_of(job), elsewhere);
  check(record_status(unaffected) == 0 && unaffected.llr == original.llr,
        "errors on beats the job does not read are not seen");
}

// seeded lists hold the linear decision, computed here by slicing x / mu
// in units of C_m
static void check_seed(std::mt19937_64& random) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  int missing = 0;
  int vectors = 0;
  int wrong_signs = 0;
  for (int n = 0; n < 3000; ++n) {
    DetectSettings settings;
    settings.layers = 2 + n % 3;
    settings.seed = true;
    settings.k = 4 << (n % 3);
    for (int l = 0; l < settings.layers; ++l) settings.mods[l] = static_cast<int>(random() % 4);
    const double scale = 512.0 * (1.0 + (n % 10));
    ChannelGroup<int64_t> group;
    group.antennas = 8;
    group.layers = settings.layers;
    Received<int64_t> received;
    for (int a = 0; a < 8; ++a) {
      for (int l = 0; l < settings.layers; ++l) {
        group.h_re[a][l] = std::llround(gauss(random) * scale * 0.7);
        group.h_im[a][l] = std::llround(gauss(random) * scale * 0.7);
      }
      received.y_re[a] = std::llround(gauss(random) * scale * 1.5);
      received.y_im[a] = std::llround(gauss(random) * scale * 1.5);
    }
    const GroupState<int64_t> state = prepare_group<int64_t>(settings, group);
    const Detection<int64_t> detection = detect<int64_t>(settings, state, received);
    const Equalized<int64_t> equalized = mmse_equalize<int64_t>(state.mmse, received);

    // nearest odd point, ties to the smaller, clamped
    auto slice = [](double t, int points) {
      int a = 2 * static_cast<int>(std::ceil((t - 1.0) / 2.0 - 0.5)) + 1;
      if (std::fabs(t - (a - 2)) <= std::fabs(t - a)) a -= 2;
      return std::max(-(points - 1), std::min(points - 1, a));
    };

    bool held = false;
    for (int e = 0; e < kListMax && !held; ++e) {
      if (!detection.list.entry[e].valid) continue;
      bool same = true;
      for (int i = 0; i < settings.layers; ++i) {
        const int layer = detection.layout.perm[i];
        const int modulation = settings.mods[layer];
        const double mu = std::ldexp(double(state.mmse.bias[layer]), -17);
        const double c = mod_scale(modulation) / 65536.0;
        const int a_re = slice(std::ldexp(double(equalized.x_re[layer]), -14) / mu / c,
                               mod_points(modulation));
        const int a_im = slice(std::ldexp(double(equalized.x_im[layer]), -14) / mu / c,
                               mod_points(modulation));
        const int level = level_of_position(settings.layers, i);
        same = same && detection.list.entry[e].symbols[level] == a_re &&
               detection.list.entry[e].symbols[level + 1] == a_im;
      }
      held = same;
    }
    ++vectors;
    if (!held) ++missing;

    // every LLR has the sign of the best entry's bit
    const int best = best_entry(detection.layout, detection.list.entry);
    for (int layer = 0; layer < settings.layers; ++layer)
      for (int bit = 0; bit < mod_bits(settings.mods[layer]); ++bit) {
        const unsigned value =
            entry_bit(detection.layout, detection.list.entry[best].symbols, layer, bit);
        const int64_t llr = detection.llr[layer][bit];
        if ((value == 0 && llr < 0) || (value == 1 && llr > 0)) ++wrong_signs;
      }
  }
  check(missing == 0, "seeded lists hold the linear decision (" + std::to_string(vectors) +
                          " vectors, " + std::to_string(missing) + " missing)");
  check(wrong_signs == 0, "every LLR has the sign of the best entry's bit");
}

// On an orthogonal channel the best corrected entry is the linear
// decision, which the uncorrected augmented metric can miss. The double
// path is used, so no rounding moves a point across a decision boundary.
static void check_orthogonal(std::mt19937_64& random) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  int differ = 0;
  int augmented_differ = 0;
  for (int n = 0; n < 2000; ++n) {
    DetectSettings settings;
    settings.layers = 2 + n % 3;
    settings.seed = true;
    settings.k = 4 << (n % 3);
    for (int l = 0; l < settings.layers; ++l) settings.mods[l] = 1 + n % 3;
    ChannelGroup<double> group;
    group.antennas = 8;
    group.layers = settings.layers;
    for (int l = 0; l < settings.layers; ++l)
      for (int a = 2 * l; a < 2 * l + 2; ++a) {
        group.h_re[a][l] = gauss(random) * 300.0;
        group.h_im[a][l] = gauss(random) * 300.0;
      }
    Received<double> received;
    for (int a = 0; a < 8; ++a) {
      received.y_re[a] = gauss(random) * 600.0;
      received.y_im[a] = gauss(random) * 600.0;
    }
    const GroupState<double> state = prepare_group<double>(settings, group);
    const Detection<double> detection = detect<double>(settings, state, received);
    const int best = best_entry(detection.layout, detection.list.entry);

    // best entry by the augmented distance alone
    int augmented_best = -1;
    for (int e = 0; e < kListMax; ++e)
      if (detection.list.entry[e].valid &&
          (augmented_best < 0 ||
           detection.list.entry[e].distance < detection.list.entry[augmented_best].distance))
        augmented_best = e;

    bool same = true;
    bool augmented_same = true;
    for (int i = 0; i < settings.layers; ++i) {
      const int level = level_of_position(settings.layers, i);
      const auto& decision = detection.linear_decision[detection.layout.perm[i]];
      const auto& symbols = detection.list.entry[best].symbols;
      const auto& augmented = detection.list.entry[augmented_best].symbols;
      same = same && symbols[level] == decision[0] && symbols[level + 1] == decision[1];
      augmented_same = augmented_same && augmented[level] == decision[0] &&
                       augmented[level + 1] == decision[1];
    }
    differ += !same;
    augmented_differ += !augmented_same;
  }
  std::printf("  best entry differs on %d, uncorrected best on %d of 2000\n", differ,
              augmented_differ);
  check(differ == 0, "orthogonal channel: best entry equals the linear decision");
  check(augmented_differ > 0, "orthogonal channel: uncorrected metric would differ");
}

// bit-true against double precision on the same jobs
static void check_precisions(std::mt19937_64& random) {
  const BuildConfig large;
  int compared = 0;
  int disagree = 0;
  double difference = 0.0;
  for (int n = 0; n < 12; ++n) {
    JobShape shape;
    shape.layers = 2 + n % 3;
    shape.prb = 2;
    shape.mod0 = n % 4 == 3 ? 2 : n % 4;
    shape.kbest_code = n % 3;
    shape.seed = n % 2;
    shape.noise_variance = 0.05 / (1 << (2 * shape.mod0));
    const BuiltJob job = job_builder::build_job(large, shape, random);
    const JobResult bits = run_job(large, RegisterState{}, job.descriptor, 0, 0,
                                   reader_of(job), kNoErrors);
    const RealJobResult real = run_job_real(large, RegisterState{}, job.descriptor, reader_of(job));
    for (size_t i = 0; i < bits.llr[0].size() && i < real.llr[0].size(); ++i) {
      const double expected = std::fmax(-127.0, std::fmin(127.0, real.llr[0][i]));
      ++compared;
      difference += std::fabs(bits.llr[0][i] - expected);
      if ((bits.llr[0][i] > 0) != (expected > 0) && std::fabs(expected) > 2.0) ++disagree;
    }
  }
  std::printf("  %d LLRs, mean |bit-true - double| %.3f, %d confident sign flips\n", compared,
              difference / compared, disagree);
  check(compared > 0 && disagree == 0 && difference / compared < 1.0,
        "bit-true LLRs follow the double-precision model");
}

int main() {
  std::mt19937_64 random(3);
  check_validation();
  check_high_snr(random);
  check_small_build(random);
  check_corners(random);
  check_read_error(random);
  check_seed(random);
  check_orthogonal(random);
  check_precisions(random);
  return summary();
}
