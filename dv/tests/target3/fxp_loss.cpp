// Fixed-point against double-precision bit errors

#include <array>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "aly_model.h"
#include "aly_model_real.h"

namespace {

struct JobFile {
  std::array<uint32_t, 8> descriptor{};
  aly_model::RegisterState registers;
  uint32_t re_base = 0;
  uint32_t ch_base = 0;
  std::vector<uint8_t> re_bytes;
  std::vector<uint8_t> ch_bytes;
  std::vector<uint8_t> bits;

  uint8_t read(uint32_t address) const {
    if (address >= re_base && address - re_base < re_bytes.size())
      return re_bytes[address - re_base];
    if (address >= ch_base && address - ch_base < ch_bytes.size())
      return ch_bytes[address - ch_base];
    return 0;
  }
};

uint32_t read_word(std::ifstream& in) {
  uint8_t bytes[4];
  in.read(reinterpret_cast<char*>(bytes), 4);
  if (!in) throw std::runtime_error("truncated job file");
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) | (uint32_t(bytes[2]) << 16) |
         (uint32_t(bytes[3]) << 24);
}

std::vector<uint8_t> read_bytes(std::ifstream& in, uint32_t count) {
  std::vector<uint8_t> bytes(count);
  in.read(reinterpret_cast<char*>(bytes.data()), count);
  if (!in) throw std::runtime_error("truncated job file");
  return bytes;
}

// Layout, all words little-endian: "ALY3", 8 descriptor words, floor
// mantissa, floor exponent, LLR_CLIP, RE base and size, channel base and
// size, bit count, then the RE bytes, channel bytes and one byte per bit.
JobFile load(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) throw std::runtime_error("cannot open " + path);
  JobFile job;
  if (read_word(in) != 0x33594C41u) throw std::runtime_error("bad magic in " + path);
  for (auto& word : job.descriptor) word = read_word(in);
  job.registers.noise_floor_mant = static_cast<uint16_t>(read_word(in));
  job.registers.noise_floor_exp = static_cast<int8_t>(static_cast<int32_t>(read_word(in)));
  job.registers.llr_clip = static_cast<uint8_t>(read_word(in));
  job.re_base = read_word(in);
  const uint32_t re_size = read_word(in);
  job.ch_base = read_word(in);
  const uint32_t ch_size = read_word(in);
  const uint32_t bit_count = read_word(in);
  job.re_bytes = read_bytes(in, re_size);
  job.ch_bytes = read_bytes(in, ch_size);
  job.bits = read_bytes(in, bit_count);
  return job;
}

// Zero LLRs count as half an error, because either sign is a valid decision.
struct Count {
  long bits = 0;
  long errors_twice = 0;
  long zeros = 0;

  void add(uint8_t sent, double llr) {
    ++bits;
    if (llr == 0.0) {
      ++errors_twice;
      ++zeros;
    } else if ((llr < 0.0) != (sent != 0)) {
      errors_twice += 2;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s JOB_FILE...\n", argv[0]);
    return 2;
  }
  aly_model::BuildConfig build;

  for (int i = 1; i < argc; ++i) {
    try {
      const JobFile job = load(argv[i]);
      const aly_model::MemoryRead memory = [&job](uint32_t address) { return job.read(address); };
      const aly_model::BeatError no_errors = [](uint32_t) { return false; };

      // run both precisions on the same memory image
      const aly_model::JobResult fixed =
          aly_model::run_job(build, job.registers, job.descriptor, 0, 0, memory, no_errors);
      const aly_model::RealJobResult real =
          aly_model::run_job_real(build, job.registers, job.descriptor, memory);

      // check the record and stream lengths
      const uint32_t status = (fixed.record[0] >> 16) & 7u;
      if (status != 0 || !real.valid) throw std::runtime_error("job not run, status " + std::to_string(status));
      if (fixed.llr[0].size() != job.bits.size() || real.llr[0].size() != job.bits.size())
        throw std::runtime_error("LLR count differs from bit count");

      // count hard-decision errors
      Count fixed_count;
      Count real_count;
      for (size_t b = 0; b < job.bits.size(); ++b) {
        fixed_count.add(job.bits[b], fixed.llr[0][b]);
        real_count.add(job.bits[b], real.llr[0][b]);
      }
      std::printf("%s bits %ld fixed %ld double %ld zeros %ld %ld\n", argv[i], fixed_count.bits,
                  fixed_count.errors_twice, real_count.errors_twice, fixed_count.zeros,
                  real_count.zeros);
      std::fflush(stdout);
    } catch (const std::exception& error) {
      std::printf("%s FAIL %s\n", argv[i], error.what());
      return 1;
    }
  }
  return 0;
}
