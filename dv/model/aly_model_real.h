// Aylsham-LSD double-precision job model

#ifndef ALY_MODEL_REAL_H
#define ALY_MODEL_REAL_H

#include <array>
#include <cstdint>
#include <vector>

#include "aly_model.h"

namespace aly_model {

// unrounded, unsaturated LLRs of a job in stream order, per codeword
struct RealJobResult {
  std::array<std::vector<double>, 2> llr;
  bool valid = false;
};

// The same job as run_job, in double precision. An invalid descriptor gives
// an empty result with valid clear.
RealJobResult run_job_real(const BuildConfig& build, const RegisterState& registers,
                           const std::array<uint32_t, 8>& descriptor,
                           const MemoryRead& memory);

}  // namespace aly_model

#endif
