// Aylsham-LSD model detection of one RE

#ifndef ALY_DETECT_H
#define ALY_DETECT_H

#include <array>

#include "aly_kb.h"
#include "aly_kbest.h"
#include "aly_lin.h"
#include "aly_llr.h"
#include "aly_mmse.h"
#include "aly_qr.h"

namespace aly_model {

struct DetectSettings {
  int layers = 1;
  bool linear = false;
  bool seed = false;
  int k = 8;
  int llr_scale = 16;
  int llr_clip = 127;
  // modulation of every natural layer
  std::array<int, 4> mods{};
};

// results of one channel group
template <typename T>
struct GroupState {
  QrResult<T> qr;
  MmseResult<T> mmse;
};

template <typename T>
GroupState<T> prepare_group(const DetectSettings& settings, const ChannelGroup<T>& group) {
  GroupState<T> state;
  if (!settings.linear) state.qr = qr_decompose<T>(group, settings.mods);
  if (settings.linear || settings.seed) state.mmse = mmse_prepare<T>(group);
  return state;
}

// everything that the checks look at for one RE
template <typename T>
struct Detection {
  LayerValues<T> llr{};
  ListLayout layout;
  KbestResult<T> list;
  bool seeded = false;
  Path seed{};
  std::array<std::array<int, 2>, 4> linear_decision{};
};

// Detect one RE or time sample. The linear estimate is needed only by
// linear jobs and seeded K-best jobs; it may then not be null.
template <typename T>
Detection<T> detect_estimated(const DetectSettings& settings, const GroupState<T>& state,
                              const Received<T>& received, const Equalized<T>* equalized) {
  Detection<T> result;

  // linear demapper
  if (settings.linear) {
    result.llr = lin_llrs<T>(state.mmse, *equalized, settings.mods, settings.llr_scale);
    result.linear_decision = lin_seed<T>(state.mmse, *equalized, settings.mods);
    return result;
  }

  // seed in tree order
  const Path* seed = nullptr;
  if (settings.seed) {
    result.linear_decision = lin_seed<T>(state.mmse, *equalized, settings.mods);
    for (int i = 0; i < settings.layers; ++i) {
      const int level = level_of_position(settings.layers, i);
      result.seed[level] = result.linear_decision[state.qr.perm[i]][0];
      result.seed[level + 1] = result.linear_decision[state.qr.perm[i]][1];
    }
    result.seeded = true;
    seed = &result.seed;
  }

  const KbVector<T> vector = qr_rotate<T>(state.qr, received);
  result.list = kbest_search<T>(KbLevels<T>(vector), settings.k, seed);
  result.layout.layers = settings.layers;
  result.layout.perm = state.qr.perm;
  result.layout.mod_sorted = vector.mod_sorted;
  result.llr = list_llrs<T>(result.layout, result.list.entry, settings.llr_scale,
                            settings.llr_clip);
  return result;
}

// CP-OFDM: the estimate is the group's equalizer applied to the RE
template <typename T>
Detection<T> detect(const DetectSettings& settings, const GroupState<T>& state,
                    const Received<T>& received) {
  if (!settings.linear && !settings.seed)
    return detect_estimated<T>(settings, state, received, nullptr);
  const Equalized<T> equalized = mmse_equalize<T>(state.mmse, received);
  return detect_estimated<T>(settings, state, received, &equalized);
}

}  // namespace aly_model

#endif
