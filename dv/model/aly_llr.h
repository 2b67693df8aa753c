// Aylsham-LSD model list LLRs

#ifndef ALY_LLR_H
#define ALY_LLR_H

#include <array>
#include <cstdint>

#include "aly_kbest.h"
#include "aly_qam.h"

namespace aly_model {

constexpr int kLayersMax = 4;
constexpr int kBitsMax = 8;

using LayerLlrs = std::array<std::array<int, kBitsMax>, kLayersMax>;

template <typename T>
using LayerValues = std::array<std::array<T, kBitsMax>, kLayersMax>;

// how a list is laid out: sorted position i is natural layer perm[i]
struct ListLayout {
  int layers = 1;
  std::array<int, kLayersMax> perm{{0, 1, 2, 3}};
  std::array<int, kLayersMax> mod_sorted{};
};

// real and imaginary levels of sorted position i
inline int level_of_position(int layers, int position) {
  return 2 * (layers - 1 - position);
}

// max-log metric of one entry: distance less the symbol energy
template <typename T>
T entry_metric(const ListLayout& layout, const Candidate<T>& entry) {
  T metric = entry.distance;
  for (int position = 0; position < layout.layers; ++position) {
    const int level = level_of_position(layout.layers, position);
    const int modulation = layout.mod_sorted[position];
    metric -= symbol_energy<T>(modulation, entry.symbols[level]);
    metric -= symbol_energy<T>(modulation, entry.symbols[level + 1]);
  }
  return metric;
}

// bit b of natural layer l in an entry
inline unsigned entry_bit(const ListLayout& layout, const Path& symbols,
                          int layer, int bit) {
  for (int position = 0; position < layout.layers; ++position) {
    if (layout.perm[position] != layer) continue;
    const int level = level_of_position(layout.layers, position);
    return symbol_bit(layout.mod_sorted[position], symbols[level],
                      symbols[level + 1], bit);
  }
  return 0;
}

inline int layer_modulation(const ListLayout& layout, int layer) {
  for (int position = 0; position < layout.layers; ++position)
    if (layout.perm[position] == layer) return layout.mod_sorted[position];
  return 0;
}

// index of the valid entry with the smallest metric, ties to the lowest
template <typename T>
int best_entry(const ListLayout& layout,
               const std::array<Candidate<T>, kListMax>& entries) {
  int best = -1;
  T best_metric{};
  for (int i = 0; i < kListMax; ++i) {
    if (!entries[i].valid) continue;
    const T metric = entry_metric(layout, entries[i]);
    if (best < 0 || metric < best_metric) {
      best = i;
      best_metric = metric;
    }
  }
  return best;
}

// LLRs of every layer and bit in natural layer order. The bit-true path
// gives integers in [-127, 127]; the double path is neither rounded nor
// saturated.
template <typename T>
LayerValues<T> list_llrs(const ListLayout& layout,
                         const std::array<Candidate<T>, kListMax>& entries,
                         int llr_scale, int llr_clip) {
  LayerValues<T> llr{};
  std::array<T, kListMax> metric{};
  for (int i = 0; i < kListMax; ++i)
    if (entries[i].valid) metric[i] = entry_metric(layout, entries[i]);

  for (int layer = 0; layer < layout.layers; ++layer) {
    const int bits = mod_bits(layer_modulation(layout, layer));
    for (int bit = 0; bit < bits; ++bit) {
      bool found[2] = {false, false};
      T minimum[2] = {T(0), T(0)};
      for (int i = 0; i < kListMax; ++i) {
        if (!entries[i].valid) continue;
        const unsigned value = entry_bit(layout, entries[i].symbols, layer, bit);
        if (!found[value] || metric[i] < minimum[value]) {
          found[value] = true;
          minimum[value] = metric[i];
        }
      }

      // clip where one bit value has no entry, zero for an empty list
      if (found[0] && found[1]) {
        const T difference = sat_s<T>(minimum[1] - minimum[0], 19);
        llr[layer][bit] = sat_s<T>(rnd<T>(difference * T(llr_scale), 10), kLlrWidth);
      } else if (found[0] || found[1]) {
        llr[layer][bit] = found[0] ? T(llr_clip) : T(-llr_clip);
      }
    }
  }
  return llr;
}

}  // namespace aly_model

#endif
