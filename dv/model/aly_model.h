// Aylsham-LSD reference model, job-level entry point

#ifndef ALY_MODEL_H
#define ALY_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

namespace aly_model {

// build parameters, as reported by the BUILD register
struct BuildConfig {
  int layers_max = 4;
  int antennas = 8;
  int engines = 2;
  int kbest_max = 16;
  int prb_limit = 273;
  bool dfts = true;
};

// registers that the arithmetic depends on
struct RegisterState {
  uint16_t noise_floor_mant = 1;
  int8_t noise_floor_exp = -30;
  uint8_t llr_clip = 127;
};

// byte-addressed view of memory as the block reads it
using MemoryRead = std::function<uint8_t(uint32_t address)>;

// reports whether the 32-byte beat holding this address had an error response
using BeatError = std::function<bool(uint32_t address)>;

struct JobResult {
  // expected LLR byte stream per codeword, in stream order
  std::array<std::vector<int8_t>, 2> llr;
  // expected completion record, words 0 to 7
  std::array<uint32_t, 8> record{};
};

// Runs one job as the block would, from its 8 descriptor words. The
// sequence number and ring slot go into the record. The record's STATUS and
// FLAGS cover INVALID and READ_ERROR; WRITE_ERROR and ABORTED depend on the
// memory port and are the harness's to add.
JobResult run_job(const BuildConfig& build, const RegisterState& registers,
                  const std::array<uint32_t, 8>& descriptor, uint32_t sequence,
                  unsigned slot, const MemoryRead& memory,
                  const BeatError& beat_error);

}  // namespace aly_model

#endif
