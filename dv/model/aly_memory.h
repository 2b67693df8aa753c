// Aylsham-LSD model memory reads

#ifndef ALY_MEMORY_H
#define ALY_MEMORY_H

#include <cstdint>
#include <map>

#include "aly_model.h"
#include "aly_norm.h"

namespace aly_model {

// Reads bytes as the block's beats deliver them. A beat with an error
// response reads as zeros and marks the job. The error callback is taken
// as a function of the address alone, so each beat is asked once per job.
class BeatReader {
 public:
  BeatReader(const MemoryRead& memory, const BeatError& beat_error)
      : memory_(memory), beat_error_(beat_error) {}

  uint8_t byte(uint32_t address) {
    const uint32_t beat = address & ~31u;
    auto found = beat_status_.find(beat);
    if (found == beat_status_.end())
      found = beat_status_.emplace(beat, beat_error_ ? beat_error_(beat) : false).first;
    if (found->second) {
      read_error_ = true;
      return 0;
    }
    return memory_(address);
  }

  int16_t half(uint32_t address) {
    return static_cast<int16_t>(byte(address) | (byte(address + 1) << 8));
  }

  // one antenna sample: I in the lower and Q in the upper 16 bits
  void sample(uint32_t address, int& in_phase, int& quadrature) {
    in_phase = half(address);
    quadrature = half(address + 2);
  }

  SymbolHeader header(uint32_t address) {
    SymbolHeader h;
    h.re_exp = static_cast<int8_t>(byte(address));
    h.ch_exp = static_cast<int8_t>(byte(address + 1));
    h.noise_mant = static_cast<uint16_t>(half(address + 2));
    h.noise_exp = static_cast<int8_t>(byte(address + 4));
    return h;
  }

  bool read_error() const { return read_error_; }

 private:
  const MemoryRead& memory_;
  const BeatError& beat_error_;
  std::map<uint32_t, bool> beat_status_;
  bool read_error_ = false;
};

}  // namespace aly_model

#endif
