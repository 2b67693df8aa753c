// Aylsham-LSD model stream values

#ifndef ALY_TYPES_H
#define ALY_TYPES_H

#include <array>
#include <cstdint>

#include "aly_arith.h"

namespace aly_model {

constexpr int kAntennasMax = 8;

// noise-normalized channel of one group, sample_t scaling
template <typename T>
struct ChannelGroup {
  int antennas = 8;
  int layers = 1;
  std::array<std::array<T, 4>, kAntennasMax> h_re{};
  std::array<std::array<T, 4>, kAntennasMax> h_im{};
};

// noise-normalized RE, sample_t scaling
template <typename T>
struct Received {
  std::array<T, kAntennasMax> y_re{};
  std::array<T, kAntennasMax> y_im{};
};

}  // namespace aly_model

#endif
