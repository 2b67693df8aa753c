// Aylsham-LSD model K-best search

#ifndef ALY_KBEST_H
#define ALY_KBEST_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

#include "aly_arith.h"

namespace aly_model {

constexpr int kLevelsMax = 8;
constexpr int kListMax = 17;
constexpr int kSeedEntry = 16;

// PAM values chosen at levels 0 to 2L-1, tree order
using Path = std::array<int, kLevelsMax>;

template <typename T>
struct Candidate {
  bool valid = false;
  T distance{};
  Path symbols{};
  int parent_rank = 0;
  int child_rank = 0;
};

template <typename T>
struct KbestResult {
  std::array<Candidate<T>, kListMax> entry{};
  // survivor list after every level, kept for the exhaustive check
  std::vector<std::vector<Candidate<T>>> levels;
};

// order of the survivor key (distance, parent rank, child rank)
template <typename T>
bool key_less(const Candidate<T>& left, const Candidate<T>& right) {
  if (left.distance != right.distance) return left.distance < right.distance;
  if (left.parent_rank != right.parent_rank)
    return left.parent_rank < right.parent_rank;
  return left.child_rank < right.child_rank;
}

// children of one parent in Schnorr-Euchner order: by |e| computed
// exactly, ties to the smaller a
template <typename T, typename Level>
std::vector<Candidate<T>> expand_parent(const Level& level_model, int level,
                                        const Candidate<T>& parent,
                                        int parent_rank) {
  const int points = level_model.points(level);
  struct Child {
    int a;
    T residual;
  };
  std::vector<Child> children;
  for (int a = -(points - 1); a <= points - 1; a += 2)
    children.push_back({a, level_model.residual(level, parent.symbols, a)});
  std::stable_sort(children.begin(), children.end(),
                   [](const Child& left, const Child& right) {
                     return std::abs(left.residual) < std::abs(right.residual);
                   });

  std::vector<Candidate<T>> result;
  for (int rank = 0; rank < points; ++rank) {
    Candidate<T> child;
    child.valid = true;
    child.symbols = parent.symbols;
    child.symbols[level] = children[rank].a;
    child.distance = level_model.accumulate(parent.distance,
                                            children[rank].residual);
    child.parent_rank = parent_rank;
    child.child_rank = rank;
    result.push_back(child);
  }
  return result;
}

// Merge the parents' ordered child lists, taking the smallest head key K
// times. Within one parent the distance never falls with child rank, so the
// head of each list is that parent's smallest remaining key.
template <typename T, typename Level>
std::vector<Candidate<T>> select_survivors(
    const Level& level_model, int level,
    const std::vector<Candidate<T>>& parents, int k) {
  std::vector<std::vector<Candidate<T>>> lists;
  for (int rank = 0; rank < static_cast<int>(parents.size()); ++rank)
    lists.push_back(expand_parent<T>(level_model, level, parents[rank], rank));

  std::vector<size_t> head(lists.size(), 0);
  std::vector<Candidate<T>> survivors;
  while (static_cast<int>(survivors.size()) < k) {
    int best = -1;
    for (int rank = 0; rank < static_cast<int>(lists.size()); ++rank) {
      if (head[rank] >= lists[rank].size()) continue;
      if (best < 0 ||
          key_less(lists[rank][head[rank]], lists[best][head[best]]))
        best = rank;
    }
    if (best < 0) break;
    survivors.push_back(lists[best][head[best]++]);
  }
  return survivors;
}

// Search the 2L levels. The seed path, when given, is carried alongside and
// never dropped.
template <typename T, typename Level>
KbestResult<T> kbest_search(const Level& level_model, int k,
                            const Path* seed) {
  KbestResult<T> result;
  const int levels = level_model.levels();

  // start from the root
  std::vector<Candidate<T>> parents(1);
  parents[0].valid = true;
  parents[0].distance = T(0);

  Candidate<T> seed_path;
  if (seed != nullptr) {
    seed_path.valid = true;
    seed_path.distance = T(0);
  }

  for (int level = 0; level < levels; ++level) {
    parents = select_survivors<T>(level_model, level, parents, k);
    result.levels.push_back(parents);

    // extend the seed path like any child
    if (seed_path.valid) {
      const int a = (*seed)[level];
      const T residual = level_model.residual(level, seed_path.symbols, a);
      seed_path.symbols[level] = a;
      seed_path.distance = level_model.accumulate(seed_path.distance, residual);
    }
  }

  for (int i = 0; i < static_cast<int>(parents.size()); ++i)
    result.entry[i] = parents[i];
  result.entry[kSeedEntry] = seed_path;
  return result;
}

}  // namespace aly_model

#endif
