// K-best survivors, LLR signs and seed path

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "aly_kb.h"
#include "aly_kbest.h"
#include "aly_llr.h"
#include "checks.h"

using namespace aly_model;

// every child of every parent, ranked and sorted without the model's merge
static std::vector<Candidate<int64_t>> brute_force_level(
    const KbLevels<int64_t>& levels, int level,
    const std::vector<Candidate<int64_t>>& parents, int k) {
  std::vector<Candidate<int64_t>> all;
  for (int p = 0; p < static_cast<int>(parents.size()); ++p) {
    const int points = levels.points(level);
    std::vector<std::pair<int64_t, int>> residuals;
    for (int a = -(points - 1); a <= points - 1; a += 2)
      residuals.push_back({levels.residual(level, parents[p].symbols, a), a});
    for (const auto& [residual, a] : residuals) {
      int rank = 0;
      for (const auto& [other, b] : residuals)
        if (std::llabs(other) < std::llabs(residual) ||
            (std::llabs(other) == std::llabs(residual) && b < a))
          ++rank;
      Candidate<int64_t> child;
      child.valid = true;
      child.symbols = parents[p].symbols;
      child.symbols[level] = a;
      child.distance = levels.accumulate(parents[p].distance, residual);
      child.parent_rank = p;
      child.child_rank = rank;
      all.push_back(child);
    }
  }
  std::sort(all.begin(), all.end(), [](const auto& left, const auto& right) {
    return std::make_tuple(left.distance, left.parent_rank, left.child_rank) <
           std::make_tuple(right.distance, right.parent_rank, right.child_rank);
  });
  if (static_cast<int>(all.size()) > k) all.resize(k);
  return all;
}

static bool same_candidate(const Candidate<int64_t>& left,
                           const Candidate<int64_t>& right, int levels) {
  if (left.distance != right.distance || left.parent_rank != right.parent_rank ||
      left.child_rank != right.child_rank)
    return false;
  for (int level = 0; level < levels; ++level)
    if (left.symbols[level] != right.symbols[level]) return false;
  return true;
}

struct Tally {
  int cases = 0;
  int level_errors = 0;
  int sign_errors = 0;
  int seed_errors = 0;
  int clipped = 0;
};

// run one vector and apply checks 2, 3 and 4
static void check_vector(const KbVector<int64_t>& vector, int k, const Path& seed,
                         bool seeded, Tally& tally) {
  const KbLevels<int64_t> levels(vector);
  const KbestResult<int64_t> result =
      kbest_search<int64_t>(levels, k, seeded ? &seed : nullptr);
  ++tally.cases;

  // survivors at every level against exhaustive enumeration
  std::vector<Candidate<int64_t>> parents(1);
  parents[0].valid = true;
  for (int level = 0; level < levels.levels(); ++level) {
    const auto expected = brute_force_level(levels, level, parents, k);
    const auto& actual = result.levels[level];
    bool same = expected.size() == actual.size();
    for (size_t i = 0; same && i < expected.size(); ++i)
      same = same_candidate(expected[i], actual[i], level + 1);
    if (!same) {
      ++tally.level_errors;
      break;
    }
    parents = actual;
  }

  // LLR signs against the best entry
  ListLayout layout;
  layout.layers = vector.layers;
  for (int i = 0; i < vector.layers; ++i) {
    layout.perm[i] = (i + 1) % vector.layers;
    layout.mod_sorted[i] = vector.mod_sorted[i];
  }
  const auto llr = list_llrs<int64_t>(layout, result.entry, 16, 100);
  const int best = best_entry(layout, result.entry);
  for (int layer = 0; layer < vector.layers; ++layer) {
    for (int bit = 0; bit < mod_bits(layer_modulation(layout, layer)); ++bit) {
      const unsigned value = entry_bit(layout, result.entry[best].symbols, layer, bit);
      const int64_t v = llr[layer][bit];
      if ((value == 0 && v < 0) || (value == 1 && v > 0)) ++tally.sign_errors;
      if (std::llabs(v) == 100) ++tally.clipped;
    }
  }

  // seed path held in entry 16
  if (seeded) {
    bool held = result.entry[kSeedEntry].valid;
    for (int level = 0; level < levels.levels(); ++level)
      held = held && result.entry[kSeedEntry].symbols[level] == seed[level];
    if (!held) ++tally.seed_errors;
  } else if (result.entry[kSeedEntry].valid) {
    ++tally.seed_errors;
  }
}

static int64_t random_range(std::mt19937_64& random, int64_t limit) {
  return static_cast<int64_t>(random() % (2 * limit + 1)) - limit;
}

// random triangle, well or badly conditioned
static KbVector<int64_t> random_vector(std::mt19937_64& random, int layers,
                                       const std::array<int, 4>& mods,
                                       int64_t diag_limit) {
  KbVector<int64_t> vector;
  vector.layers = layers;
  vector.mod_sorted = mods;
  for (int i = 0; i < layers; ++i) {
    vector.r_diag[i] = 512 + static_cast<int64_t>(random() % diag_limit);
    vector.y_re[i] = random_range(random, 4 * diag_limit);
    vector.y_im[i] = random_range(random, 4 * diag_limit);
    for (int j = i + 1; j < layers; ++j) {
      vector.r_re[i][j] = random_range(random, diag_limit);
      vector.r_im[i][j] = random_range(random, diag_limit);
    }
  }
  return vector;
}

static Path random_seed(std::mt19937_64& random, const KbVector<int64_t>& vector) {
  Path seed{};
  for (int level = 0; level < 2 * vector.layers; ++level) {
    const int points = mod_points(vector.mod_sorted[vector.layers - 1 - level / 2]);
    seed[level] = 2 * static_cast<int>(random() % points) - (points - 1);
  }
  return seed;
}

// the engine's zigzag from the nearest point against the ranking by |e|
static void check_zigzag(std::mt19937_64& random) {
  int errors = 0;
  int cases = 0;
  for (int n = 0; n < 400000; ++n) {
    const int points = 2 << (n % 4);
    const int64_t diagonal = 1 + static_cast<int64_t>(random() % (n % 2 ? 50 : 1000000));
    int64_t b = random_range(random, diagonal * (points + 2));
    if (n % 5 == 0) b = diagonal * 2 * (static_cast<int64_t>(random() % (points + 1)) - points / 2);

    // nearest point from the midpoint comparisons
    int nearest = -(points - 1);
    for (int k = -(points / 2 - 1); k <= points / 2 - 1; ++k)
      if (b > 2 * k * diagonal) nearest += 2;

    // zigzag, then continue on one side once the other reaches the edge
    std::vector<int> zigzag = {nearest};
    int up = nearest + 2;
    int down = nearest - 2;
    bool next_up = b - diagonal * nearest > 0;
    while (static_cast<int>(zigzag.size()) < points) {
      if ((next_up && up <= points - 1) || down < -(points - 1)) {
        zigzag.push_back(up);
        up += 2;
      } else {
        zigzag.push_back(down);
        down -= 2;
      }
      next_up = !next_up;
    }

    // ranking by |e|, ties to the smaller a
    std::vector<int> ranked;
    for (int a = -(points - 1); a <= points - 1; a += 2) ranked.push_back(a);
    std::stable_sort(ranked.begin(), ranked.end(), [&](int left, int right) {
      return std::llabs(b - diagonal * left) < std::llabs(b - diagonal * right);
    });
    ++cases;
    if (zigzag != ranked) ++errors;
  }
  check(errors == 0, "zigzag from the nearest point equals the ranking by |e| (" +
                         std::to_string(cases) + " cases)");
}

int main() {
  std::mt19937_64 random(7);
  check_zigzag(random);
  const char* mod_names[4] = {"QPSK", "16-QAM", "64-QAM", "256-QAM"};

  // random vectors: every K, modulation and layer count
  for (int k : {4, 8, 16}) {
    for (int modulation = 0; modulation < 4; ++modulation) {
      Tally tally;
      for (int layers = 1; layers <= 4; ++layers) {
        const int count = modulation == 3 ? 60 : 150;
        for (int n = 0; n < count; ++n) {
          const std::array<int, 4> mods{modulation, modulation, modulation, modulation};
          const auto vector = random_vector(random, layers, mods, n % 2 ? 4096 : 40000);
          check_vector(vector, k, random_seed(random, vector), n % 3 == 0, tally);
        }
      }
      const std::string name = "K=" + std::to_string(k) + " " + mod_names[modulation];
      check(tally.level_errors == 0, name + " survivors are the K smallest at every level");
      check(tally.sign_errors == 0, name + " LLR signs follow the best entry");
      check(tally.seed_errors == 0, name + " seed path held in entry 16");
    }
  }

  // mixed modulations, as two codewords give
  for (int k : {4, 8, 16}) {
    Tally tally;
    for (int n = 0; n < 400; ++n) {
      const int layers = 2 + static_cast<int>(random() % 3);
      std::array<int, 4> mods{};
      for (int i = 0; i < 4; ++i) mods[i] = static_cast<int>(random() % 4);
      const auto vector = random_vector(random, layers, mods, 20000);
      check_vector(vector, k, random_seed(random, vector), n % 2 == 0, tally);
    }
    const std::string name = "K=" + std::to_string(k) + " mixed modulations";
    check(tally.level_errors == 0 && tally.sign_errors == 0 && tally.seed_errors == 0,
          name + " survivors, signs and seed");
  }

  // Ties: zero input on an identity-like triangle makes every child pair
  // of a level tie in |e| and many parents tie in distance.
  for (int k : {4, 8, 16}) {
    Tally tally;
    for (int modulation = 0; modulation < 4; ++modulation) {
      for (int layers = 1; layers <= 4; ++layers) {
        KbVector<int64_t> vector;
        vector.layers = layers;
        vector.mod_sorted = {modulation, modulation, modulation, modulation};
        for (int i = 0; i < layers; ++i) vector.r_diag[i] = 1 << 15;
        check_vector(vector, k, Path{}, false, tally);

        // a residual exactly between two points at every level
        for (int i = 0; i < layers; ++i) {
          vector.y_re[i] = scale_constant<int64_t>(modulation) * (modulation == 0 ? 0 : 2);
          vector.y_im[i] = scale_constant<int64_t>(modulation) * 4 * (modulation > 1);
        }
        check_vector(vector, k, Path{}, false, tally);
      }
    }
    check(tally.level_errors == 0 && tally.sign_errors == 0,
          "K=" + std::to_string(k) + " tied keys and residuals midway between points");
  }

  // every survivor sharing a bit: one dimension far stronger than the rest
  {
    Tally tally;
    for (int k : {4, 8, 16}) {
      KbVector<int64_t> vector;
      vector.layers = 2;
      vector.mod_sorted = {0, 0, 0, 0};
      vector.r_diag = {600, 200000, 0, 0};
      vector.y_re = {0, 200000, 0, 0};
      vector.y_im = {0, 200000, 0, 0};
      check_vector(vector, k, Path{}, false, tally);
    }
    check(tally.level_errors == 0 && tally.sign_errors == 0, "shared-bit lists keep the K smallest");
    check(tally.clipped >= 3, "shared bits give the clip magnitude (" +
                                  std::to_string(tally.clipped) + " clipped LLRs)");
  }

  return summary();
}
