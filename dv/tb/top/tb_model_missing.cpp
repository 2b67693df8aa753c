// Reference model placeholder that fails every job check

#include <stdexcept>

#include "aly_model.h"

namespace aly_model {

// Linked only while dv/model has no run_job, so job tests fail instead of passing.
JobResult run_job(const BuildConfig&, const RegisterState&,
                  const std::array<uint32_t, 8>&, uint32_t, unsigned,
                  const MemoryRead&, const BeatError&) {
  throw std::runtime_error("reference model not built: dv/model has no sources");
}

}  // namespace aly_model
