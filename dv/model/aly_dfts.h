// Aylsham-LSD model DFT-spread symbol

#ifndef ALY_DFTS_H
#define ALY_DFTS_H

#include <array>
#include <vector>

#include "aly_detect.h"
#include "aly_idft.h"
#include "aly_white.h"

namespace aly_model {

// noise-normalized inputs of one symbol
template <typename T>
struct DftsInput {
  int granularity = 2;
  // one per channel group, M / G of them
  std::vector<ChannelGroup<T>> groups;
  // one per subcarrier
  std::vector<Received<T>> received;
};

// intermediate values of one symbol, kept for the checks
template <typename T>
struct DftsSymbol {
  // equalized subcarriers per layer, eq_t
  std::array<std::vector<T>, 4> x_re;
  std::array<std::vector<T>, 4> x_im;
  // inverse DFT mantissas per layer in time order, and block exponents
  std::array<std::vector<T>, 4> z_re;
  std::array<std::vector<T>, 4> z_im;
  std::array<int, 4> exponent{};
  WhiteSums<T> sums;
  WhiteSolution<T> solution;
  GroupState<T> state;
};

// Equalize every subcarrier with its group's MMSE weights, transform each
// layer back to time, whiten, and detect every time sample as a CP-OFDM RE
// of one channel group. on_sample(symbol, t, sample, detection) receives
// the results in time order.
template <typename T, typename OnSample>
DftsSymbol<T> dfts_detect_symbol(const DetectSettings& settings, const DftsInput<T>& input,
                                 OnSample on_sample) {
  DftsSymbol<T> symbol;
  const int layers = settings.layers;
  const int subcarriers = static_cast<int>(input.received.size());
  const int antennas = input.groups.front().antennas;

  // per-subcarrier MMSE and the group inverses
  for (int l = 0; l < layers; ++l) {
    symbol.x_re[l].assign(subcarriers, T(0));
    symbol.x_im[l].assign(subcarriers, T(0));
  }
  MmseResult<T> mmse;
  for (int k = 0; k < subcarriers; ++k) {
    if (k % input.granularity == 0) {
      mmse = mmse_prepare<T>(input.groups[k / input.granularity]);
      symbol.sums.add(group_inverse<T>(mmse));
    }
    const Equalized<T> equalized = mmse_equalize<T>(mmse, input.received[k]);
    for (int l = 0; l < layers; ++l) {
      symbol.x_re[l][k] = equalized.x_re[l];
      symbol.x_im[l][k] = equalized.x_im[l];
    }
  }

  // inverse DFT per layer
  for (int l = 0; l < layers; ++l)
    symbol.exponent[l] =
        idft_layer<T>(symbol.x_re[l], symbol.x_im[l], symbol.z_re[l], symbol.z_im[l]);

  // one whitening solution and one decomposition for the symbol
  const bool whiten = !settings.linear;
  symbol.solution = white_solve<T>(symbol.sums, subcarriers, whiten, antennas);
  symbol.state.mmse = symbol.solution.lin;
  if (whiten) symbol.state.qr = qr_decompose<T>(symbol.solution.channel, settings.mods);

  // every time sample
  for (int t = 0; t < subcarriers; ++t) {
    std::array<T, 4> z_re{};
    std::array<T, 4> z_im{};
    for (int l = 0; l < layers; ++l) {
      z_re[l] = symbol.z_re[l][t];
      z_im[l] = symbol.z_im[l][t];
    }
    const WhiteSample<T> sample = white_apply<T>(symbol.solution, z_re, z_im, symbol.exponent);
    const Detection<T> detection =
        detect_estimated<T>(settings, symbol.state, sample.whitened, &sample.estimate);
    on_sample(symbol, t, sample, detection);
  }
  return symbol;
}

}  // namespace aly_model

#endif
