// aly_kb engine testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_kb_top.h"
#include "aly_kb.h"
#include "aly_kbest.h"
#include "aly_qam.h"
#include "aly_qr.h"
#include "tb_unit.h"

#ifndef TB_NUM_LAYERS
#define TB_NUM_LAYERS 4
#define TB_KBEST_MAX 16
#define TB_NUM_ANTENNAS 8
#endif

namespace {

using aly_model::Candidate;
using aly_model::KbLevels;
using aly_model::KbVector;
using aly_model::Path;

// build parameters: layers, the largest K code (0, 1, 2 for K = 4, 8, 16)
// and the antennas of the channels that the vectors come from
constexpr int kLayers = TB_NUM_LAYERS;
constexpr int kCodeMax = TB_KBEST_MAX == 16 ? 2 : 1;
constexpr int kAntennas = TB_NUM_ANTENNAS;
constexpr int kLayersMax = 4;
constexpr int kLevelsMax = 8;
constexpr int kListMax = 17;
constexpr int kSeedEntry = 16;
constexpr int kOffDiag = 6;
constexpr int kIdleLimit = 20000;
constexpr int32_t kFullScale = (1 << 17) - 1;

int off_index(int row, int col) { return row * (2 * kLayersMax - row - 1) / 2 + col - row - 1; }

int32_t saturate18(double value) {
  const double rounded = std::floor(value + 0.5);
  return int32_t(std::max(-double(kFullScale), std::min(double(kFullScale), rounded)));
}

int k_of_code(int code) { return 4 << code; }

// one vector as driven, with the model's view of it
struct Vector {
  int ctx = 0;
  int kbest = 1;
  bool seeded = false;
  Path seed{};
  KbVector<int64_t> model;
};

struct Entry {
  bool valid = false;
  int64_t distance = 0;
  Path symbols{};
};

using List = std::array<Entry, kListMax>;

struct Pacing {
  double gap = 0.3;
  double stall = 0.3;
  double gate_closed = 0.0;
};

// what the vector generator draws from
struct Draw {
  int layers_low = 2;
  int layers_high = 4;
  int k_code = -1;
  int modulation = -1;
  bool mixed = true;
  double snr_db = -1.0;
  double seed_chance = 0.5;
};

class KbBench {
 public:
  KbBench(int argc, char** argv) : unit_(argc, argv) {}

  int run() {
    unit_.set_budget(4000000);
    return unit_.run({
        {"kb_random", [this] { test_random(); }},
        {"kb_modulation", [this] { test_modulation(); }},
        {"kb_corner", [this] { test_corner(); }},
        {"kb_tie", [this] { test_tie(); }},
        {"kb_mixed", [this] { test_mixed(); }},
        {"kb_throughput", [this] { test_throughput(); }},
        {"kb_reset", [this] { test_reset(); }},
        {"kb_gated", [this] { test_gated(); }},
    });
  }

 private:
  Vtb_kb_top& top() { return unit_.top(); }

  void test_random() {
    std::vector<Vector> vectors;
    for (int i = 0; i < 240; ++i) vectors.push_back(channel_vector(Draw()));
    run_vectors(vectors, Pacing{0.3, 0.3});
  }

  // every modulation at every K of the build, all layers, all positions
  // alike, seeded and unseeded in turn
  void test_modulation() {
    std::vector<Vector> vectors;
    for (int modulation = 0; modulation < 4; ++modulation)
      for (int k_code = 0; k_code <= kCodeMax; ++k_code)
        for (int i = 0; i < 16; ++i) {
          Draw draw;
          draw.layers_low = kLayers;
          draw.k_code = k_code;
          draw.modulation = modulation;
          draw.mixed = false;
          draw.seed_chance = i % 2 == 0 ? 1.0 : 0.0;
          vectors.push_back(channel_vector(draw));
        }
    run_vectors(vectors, Pacing{0.2, 0.4});

    // count the lists of each case
    std::array<std::array<std::array<int, 2>, 3>, 4> lists{};
    for (const Vector& vector : vectors)
      ++lists[vector.model.mod_sorted[0]][vector.kbest][vector.seeded ? 1 : 0];
    for (int modulation = 0; modulation < 4; ++modulation)
      for (int k_code = 0; k_code <= kCodeMax; ++k_code) {
        unit_.note("RESULT modulation %d, K = %d: %d seeded and %d unseeded vectors",
                   modulation, k_of_code(k_code), lists[modulation][k_code][1],
                   lists[modulation][k_code][0]);
        unit_.check(lists[modulation][k_code][0] > 0 && lists[modulation][k_code][1] > 0,
                    "modulation %d, K = %d lacks a seeded or an unseeded list", modulation,
                    k_of_code(k_code));
      }
  }

  // QPSK at the largest K, high SNR where every survivor shares bits, 256-QAM
  // where one parent gives both survivors of a turn, and saturated inputs
  void test_corner() {
    std::vector<Vector> vectors;
    for (int i = 0; i < 40; ++i) {
      Draw draw;
      draw.k_code = kCodeMax;
      draw.modulation = 0;
      draw.mixed = false;
      vectors.push_back(channel_vector(draw));
    }
    for (int i = 0; i < 60; ++i) {
      Draw draw;
      draw.snr_db = 40.0;
      vectors.push_back(channel_vector(draw));
    }
    for (int i = 0; i < 60; ++i) {
      Draw draw;
      draw.snr_db = 30.0;
      draw.modulation = 3;
      draw.mixed = false;
      vectors.push_back(channel_vector(draw));
    }
    for (int i = 0; i < 30; ++i) vectors.push_back(saturated_vector());
    run_vectors(vectors, Pacing{0.3, 0.3});
    unit_.note("RESULT lists whose survivors all share a bit: %d", shared_bit_lists_);
    unit_.note("RESULT survivor pairs (2m, 2m+1) from one parent: %d", same_parent_pairs_);
    unit_.note("RESULT levels with fewer children than K: %d", short_levels_);
    unit_.check(shared_bit_lists_ > 0, "no list had every survivor sharing a bit");
    unit_.check(same_parent_pairs_ > 0, "no survivor pair came from one parent");
    unit_.check(short_levels_ > 0, "no level had fewer children than K");
  }

  // residuals exactly between two points and equal distances across parents
  void test_tie() {
    std::vector<Vector> vectors;
    for (int i = 0; i < 120; ++i) vectors.push_back(tie_vector());
    run_vectors(vectors, Pacing{0.3, 0.3});
    unit_.note("RESULT vectors with a residual exactly between two points: %d", midpoint_vectors_);
    unit_.check(midpoint_vectors_ > 0, "no residual fell exactly between two points");
  }

  // different K, layer counts and modulations back to back, without gaps,
  // and a gate that is closed on some cycles
  void test_mixed() {
    std::vector<Vector> vectors;
    Draw draw;
    draw.layers_low = 1;
    for (int i = 0; i < 240; ++i) vectors.push_back(channel_vector(draw));
    run_vectors(vectors, Pacing{unit_.chance(0.5) ? 0.0 : 0.05, 0.1, 0.1});
  }

  // reset in mid-traffic, then a clean run
  void test_reset() {
    for (int round = 0; round < 3 && !unit_.stopped(); ++round) {
      std::vector<Vector> vectors;
      for (int i = 0; i < 60; ++i) vectors.push_back(channel_vector(Draw()));
      run_vectors(vectors, Pacing{0.2, 0.3}, unit_.range(10, 300));
    }
    std::vector<Vector> vectors;
    for (int i = 0; i < 60; ++i) vectors.push_back(channel_vector(Draw()));
    run_vectors(vectors, Pacing{0.2, 0.3});
  }

  // Single vectors with long gaps behind a clock gate that the testbench
  // runs by the power manager's rule, so the gate would close while one
  // level holds the only vector if busy dropped there.
  void test_gated() {
    for (int round = 0; round < 2 && !unit_.stopped(); ++round) {
      std::vector<Vector> vectors;
      for (int i = 0; i < 40; ++i) {
        Draw draw;
        draw.layers_low = 1;
        vectors.push_back(channel_vector(draw));
      }
      run_gated(vectors, int(unit_.range(1, 4)));
    }
  }

  // Feed vectors of the most layers without gaps or backpressure and time the middle
  // of each run. The engine must take one vector every K/2 cycles.
  void test_throughput() {
    for (int k_code = 0; k_code <= kCodeMax && !unit_.stopped(); ++k_code) {
      std::vector<Vector> vectors;
      for (int i = 0; i < 400; ++i) {
        Draw draw;
        draw.layers_low = kLayers;
        draw.k_code = k_code;
        draw.seed_chance = 1.0;
        vectors.push_back(channel_vector(draw));
      }
      accept_cycle_.clear();
      list_cycle_.clear();
      run_vectors(vectors, Pacing{0.0, 0.0});
      if (!unit_.check(list_cycle_.size() >= vectors.size(), "only %zu lists timed",
                       list_cycle_.size()))
        return;
      const int first = 100;
      const int last = 350;
      const double accepted = double(accept_cycle_[last] - accept_cycle_[first]) / (last - first);
      const double interval = double(list_cycle_[last] - list_cycle_[first]) / (last - first);
      const double limit = k_of_code(k_code) / 2.0;
      unit_.note("RESULT K = %d: %.3f cycles per %d-layer list out, %.3f per vector in "
                 "(limit %.0f)",
                 k_of_code(k_code), interval, kLayers, accepted, limit);
      unit_.check(interval <= limit + 1e-9, "K = %d: %.3f cycles per vector exceeds %.0f",
                  k_of_code(k_code), interval, limit);
    }
  }

  // a rotated RE from a random channel, through the model's QR
  Vector channel_vector(const Draw& draw) {
    Vector vector;
    const int layers = int(unit_.range(std::min(draw.layers_low, kLayers),
                                       std::min(draw.layers_high, kLayers)));
    vector.kbest = draw.k_code >= 0 ? draw.k_code : int(unit_.range(0, kCodeMax));
    std::array<int, 4> mods{};
    const int common = draw.modulation >= 0 ? draw.modulation : int(unit_.range(0, 3));
    for (int l = 0; l < layers; ++l)
      mods[l] = draw.mixed && draw.modulation < 0 ? int(unit_.range(0, 3)) : common;
    static const double snrs[5] = {0.0, 10.0, 20.0, 30.0, 40.0};
    const double snr_db = draw.snr_db >= 0 ? draw.snr_db : snrs[unit_.range(0, 4)];
    const double scale = 512.0 * std::pow(10.0, snr_db / 20.0) / std::sqrt(2.0 * layers);

    aly_model::ChannelGroup<int64_t> channel;
    channel.antennas = kAntennas;
    channel.layers = layers;
    for (int a = 0; a < kAntennas; ++a)
      for (int l = 0; l < layers; ++l) {
        channel.h_re[a][l] = saturate18(unit_.gauss() * scale);
        channel.h_im[a][l] = saturate18(unit_.gauss() * scale);
      }

    // transmitted points, natural layer order
    std::array<std::array<int, 2>, 4> sent{};
    aly_model::Received<int64_t> received;
    for (int l = 0; l < layers; ++l) {
      const int points = aly_model::mod_points(mods[l]);
      sent[l][0] = int(2 * unit_.range(0, points - 1) - (points - 1));
      sent[l][1] = int(2 * unit_.range(0, points - 1) - (points - 1));
    }
    for (int a = 0; a < kAntennas; ++a) {
      double re = 512.0 * unit_.gauss() / std::sqrt(2.0);
      double im = 512.0 * unit_.gauss() / std::sqrt(2.0);
      for (int l = 0; l < layers; ++l) {
        const double c = aly_model::mod_scale_real(mods[l]);
        const double x_re = c * sent[l][0];
        const double x_im = c * sent[l][1];
        re += double(channel.h_re[a][l]) * x_re - double(channel.h_im[a][l]) * x_im;
        im += double(channel.h_re[a][l]) * x_im + double(channel.h_im[a][l]) * x_re;
      }
      received.y_re[a] = saturate18(re);
      received.y_im[a] = saturate18(im);
    }
    const auto qr = aly_model::qr_decompose<int64_t>(channel, mods);
    vector.model = aly_model::qr_rotate<int64_t>(qr, received);

    // seed: the sent point or a random one, in tree order
    if (unit_.chance(draw.seed_chance)) {
      vector.seeded = true;
      const bool random_seed = unit_.chance(0.3);
      for (int i = 0; i < layers; ++i) {
        const int level = 2 * (layers - 1 - i);
        const int points = aly_model::mod_points(vector.model.mod_sorted[i]);
        for (int part = 0; part < 2; ++part)
          vector.seed[level + part] = random_seed
                                          ? int(2 * unit_.range(0, points - 1) - (points - 1))
                                          : sent[qr.perm[i]][part];
      }
    }
    return vector;
  }

  // every input at full scale, as zero noise variance gives after the floor
  Vector saturated_vector() {
    Vector vector;
    const int layers = int(unit_.range(std::min(2, kLayers), kLayers));
    vector.kbest = int(unit_.range(0, kCodeMax));
    vector.model.layers = layers;
    for (int i = 0; i < layers; ++i) {
      vector.model.mod_sorted[i] = int(unit_.range(0, 3));
      vector.model.y_re[i] = unit_.chance(0.5) ? 524287 : -524287;
      vector.model.y_im[i] = unit_.chance(0.5) ? 524287 : -524287;
      vector.model.r_diag[i] = unit_.chance(0.5) ? 524287 : 512;
      vector.model.r_diag_inv[i] = std::min<int64_t>(131072, (int64_t(1) << 26) / vector.model.r_diag[i]);
      for (int c = i + 1; c < layers; ++c) {
        vector.model.r_re[i][c] = unit_.chance(0.5) ? 524287 : -524287;
        vector.model.r_im[i][c] = unit_.chance(0.5) ? 524287 : -524287;
      }
    }
    vector.seeded = unit_.chance(0.5);
    for (int level = 0; level < 2 * layers; ++level)
      vector.seed[level] = unit_.chance(0.5) ? 1 : -1;
    return vector;
  }

  // Rotated components that sit exactly on a midpoint 2m R_ii C_m of the
  // point grid. R_ii = 2^15 (64.0) makes R_ii C_m 2^-16 an integer number
  // of tri_t steps, and zero off-diagonals give equal distances across
  // parents.
  Vector tie_vector() {
    Vector vector;
    const int layers = int(unit_.range(std::min(2, kLayers), kLayers));
    vector.kbest = int(unit_.range(0, kCodeMax));
    vector.model.layers = layers;
    const bool interfere = unit_.chance(0.3);
    for (int i = 0; i < layers; ++i) {
      const int modulation = int(unit_.range(0, 3));
      const int points = aly_model::mod_points(modulation);
      vector.model.mod_sorted[i] = modulation;
      const int64_t diag = int64_t(1) << 15;
      vector.model.r_diag[i] = diag;
      vector.model.r_diag_inv[i] = 1024;
      const int64_t step = diag * aly_model::mod_scale(modulation) >> 16;
      const int half = points / 2 - 1;
      vector.model.y_re[i] = 2 * step * unit_.range(-half, half);
      vector.model.y_im[i] = 2 * step * unit_.range(-half, half);
      for (int c = i + 1; c < layers && interfere; ++c) {
        vector.model.r_re[i][c] = 512 * unit_.range(-4, 4);
        vector.model.r_im[i][c] = 512 * unit_.range(-4, 4);
      }
    }
    vector.seeded = unit_.chance(0.5);
    for (int level = 0; level < 2 * layers; ++level) {
      const int points = aly_model::mod_points(vector.model.mod_sorted[layers - 1 - level / 2]);
      vector.seed[level] = int(2 * unit_.range(0, points - 1) - (points - 1));
    }
    return vector;
  }

  void drive(const Vector* vector) {
    top().vector_valid = vector != nullptr;
    const Vector blank;
    const Vector& source = vector ? *vector : blank;
    const auto& model = source.model;
    top().vector_ctx = source.ctx;
    top().vector_kbest = source.kbest;
    top().vector_layers = vector ? model.layers : 0;
    for (int i = 0; i < kLayersMax; ++i) {
      const bool present = i < model.layers && vector;
      top().vector_mod[i] = present ? model.mod_sorted[i] : 0;
      top().vector_y_re[i] = present ? uint32_t(model.y_re[i]) & 0xFFFFF : 0;
      top().vector_y_im[i] = present ? uint32_t(model.y_im[i]) & 0xFFFFF : 0;
      top().vector_r_diag[i] = present ? uint32_t(model.r_diag[i]) & 0xFFFFF : 0;
      top().vector_r_diag_inv[i] = present ? uint32_t(model.r_diag_inv[i]) : 0;
    }
    for (int i = 0; i < kLayersMax; ++i)
      for (int c = i + 1; c < kLayersMax; ++c) {
        const bool present = c < model.layers && vector;
        top().vector_r_off_re[off_index(i, c)] = present ? uint32_t(model.r_re[i][c]) & 0xFFFFF : 0;
        top().vector_r_off_im[off_index(i, c)] = present ? uint32_t(model.r_im[i][c]) & 0xFFFFF : 0;
      }
    top().vector_seed_valid = source.seeded;
    for (int level = 0; level < kLevelsMax; ++level)
      top().vector_seed[level] =
          source.seeded && level < 2 * model.layers ? uint32_t(source.seed[level]) & 0x1F : 0;
  }

  List read_list() {
    List list;
    for (int e = 0; e < kListMax; ++e) {
      list[e].valid = top().list_entry_valid[e];
      list[e].distance = top().list_entry_distance[e];
      for (int level = 0; level < kLevelsMax; ++level)
        list[e].symbols[level] = tb::sign_extend(top().list_entry_sym[e * kLevelsMax + level], 5);
    }
    return list;
  }

  // Level arithmetic of the engine specification: R scaled by C_m to 12
  // fraction bits, residuals with 12 fraction bits, and the squared
  // residual rounded to the 6 fraction bits of dist_t.
  struct SpecLevels {
    explicit SpecLevels(const KbVector<int64_t>& vector) : layers(vector.layers) {
      for (int j = 0; j < layers; ++j) {
        const int64_t c = aly_model::mod_scale(vector.mod_sorted[j]);
        points[j] = aly_model::mod_points(vector.mod_sorted[j]);
        diag[j] = aly_model::rnd<int64_t>(vector.r_diag[j] * c, 13);
        for (int i = 0; i < j; ++i) {
          off_re[i][j] = aly_model::rnd<int64_t>(vector.r_re[i][j] * c, 13);
          off_im[i][j] = aly_model::rnd<int64_t>(vector.r_im[i][j] * c, 13);
        }
        y_re[j] = vector.y_re[j];
        y_im[j] = vector.y_im[j];
      }
    }

    int position(int level) const { return layers - 1 - level / 2; }

    int64_t residual(int level, const Path& symbols, int a) const {
      const int p = position(level);
      const bool imaginary = (level & 1) != 0;
      int64_t b = 8 * (imaginary ? y_im[p] : y_re[p]);
      for (int j = p + 1; j < layers; ++j) {
        const int a_re = symbols[2 * (layers - 1 - j)];
        const int a_im = symbols[2 * (layers - 1 - j) + 1];
        if (imaginary)
          b -= off_re[p][j] * a_im + off_im[p][j] * a_re;
        else
          b -= off_re[p][j] * a_re - off_im[p][j] * a_im;
      }
      return b - diag[p] * a;
    }

    static int64_t increment(int64_t e) {
      const int64_t limit = (int64_t(1) << 24) - 1;
      if (std::llabs(e) >= (int64_t(1) << 21)) return limit;
      return std::min(aly_model::rnd<int64_t>(e * e, 18), limit);
    }

    static int64_t accumulate(int64_t distance, int64_t e) {
      return std::min(distance + increment(e), (int64_t(1) << 24) - 1);
    }

    int layers;
    std::array<int, kLayersMax> points{};
    std::array<int64_t, kLayersMax> diag{};
    std::array<int64_t, kLayersMax> y_re{};
    std::array<int64_t, kLayersMax> y_im{};
    std::array<std::array<int64_t, kLayersMax>, kLayersMax> off_re{};
    std::array<std::array<int64_t, kLayersMax>, kLayersMax> off_im{};
  };

  // Survivors of every level by brute force: every child of every parent,
  // ranked within its parent by |e| with ties to the smaller point, then
  // all sorted by (distance, parent rank, child rank).
  std::vector<std::vector<Candidate<int64_t>>> enumerate(const Vector& vector,
                                                         Candidate<int64_t>& seed) {
    const SpecLevels levels(vector.model);
    const int k = k_of_code(vector.kbest);
    std::vector<std::vector<Candidate<int64_t>>> survivors;
    std::vector<Candidate<int64_t>> parents(1);
    parents[0].valid = true;
    for (int level = 0; level < 2 * levels.layers; ++level) {
      const int points = levels.points[levels.position(level)];
      std::vector<Candidate<int64_t>> children;
      for (int p = 0; p < int(parents.size()); ++p) {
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
          child.distance = SpecLevels::accumulate(parents[p].distance, residual);
          child.parent_rank = p;
          child.child_rank = rank;
          children.push_back(child);
        }
        std::vector<int64_t> magnitudes;
        for (const auto& entry : residuals) magnitudes.push_back(std::llabs(entry.first));
        std::sort(magnitudes.begin(), magnitudes.end());
        if (magnitudes.size() >= 2 && magnitudes[0] == magnitudes[1]) midpoint_seen_ = true;
      }
      std::sort(children.begin(), children.end(), [](const auto& left, const auto& right) {
        return std::make_tuple(left.distance, left.parent_rank, left.child_rank) <
               std::make_tuple(right.distance, right.parent_rank, right.child_rank);
      });
      if (int(children.size()) < k) ++short_levels_;
      if (int(children.size()) > k) children.resize(k);
      survivors.push_back(children);
      parents = children;
    }

    // seed path, its own symbols above every level
    seed = Candidate<int64_t>();
    if (vector.seeded) {
      seed.valid = true;
      seed.symbols = vector.seed;
      for (int level = 0; level < 2 * levels.layers; ++level)
        seed.distance = SpecLevels::accumulate(
            seed.distance, levels.residual(level, vector.seed, vector.seed[level]));
    }
    return survivors;
  }

  // compare one list with the model and with the enumeration
  void compare(const Vector& vector, const List& seen, int seen_ctx, size_t index) {
    const int k = k_of_code(vector.kbest);
    const int levels = 2 * vector.model.layers;
    const KbLevels<int64_t> level_model(vector.model);
    const auto model = aly_model::kbest_search<int64_t>(level_model, k,
                                                        vector.seeded ? &vector.seed : nullptr);
    midpoint_seen_ = false;
    Candidate<int64_t> brute_seed;
    const auto brute = enumerate(vector, brute_seed);
    if (midpoint_seen_) ++midpoint_vectors_;

    unit_.check(seen_ctx == vector.ctx, "list %zu: ctx %d, expected %d", index, seen_ctx,
                vector.ctx);

    // the model against the enumeration, level by level
    for (int level = 0; level < levels; ++level) {
      bool same = model.levels[level].size() == brute[level].size();
      for (size_t i = 0; same && i < brute[level].size(); ++i)
        same = model.levels[level][i].distance == brute[level][i].distance &&
               model.levels[level][i].symbols == brute[level][i].symbols;
      if (!same) {
        ++level_mismatches_;
        break;
      }
    }

    // every entry against the model
    bool model_match = true;
    for (int e = 0; e < kListMax && model_match; ++e) {
      const auto& expected = model.entry[e];
      model_match = seen[e].valid == expected.valid;
      if (model_match && expected.valid) {
        model_match = seen[e].distance == expected.distance;
        for (int level = 0; level < levels; ++level)
          model_match = model_match && seen[e].symbols[level] == expected.symbols[level];
      }
      if (!model_match && ++model_mismatches_ <= 5)
        unit_.note(
            "MISMATCH list %zu (K=%d L=%d mods %d%d%d%d seed %d) entry %d: valid %d distance "
            "%lld sym %s, model valid %d distance %lld sym %s",
            index, k, vector.model.layers, vector.model.mod_sorted[0],
            vector.model.mod_sorted[1], vector.model.mod_sorted[2], vector.model.mod_sorted[3],
            vector.seeded, e, seen[e].valid, (long long)seen[e].distance,
            path_text(seen[e].symbols, levels).c_str(), expected.valid,
            (long long)expected.distance, path_text(expected.symbols, levels).c_str());
    }

    // symbols alone, to tell arithmetic from selection differences
    bool symbols_match = true;
    for (int e = 0; e < kListMax; ++e) {
      symbols_match = symbols_match && seen[e].valid == model.entry[e].valid;
      for (int level = 0; level < levels && seen[e].valid; ++level)
        symbols_match = symbols_match && seen[e].symbols[level] == model.entry[e].symbols[level];
    }
    if (!symbols_match) ++symbol_mismatches_;

    // the survivors against the enumeration
    const auto& last = brute.back();
    bool brute_match = true;
    for (int e = 0; e < kListMax && brute_match; ++e) {
      Candidate<int64_t> expected;
      if (e < int(last.size())) expected = last[e];
      if (e == kSeedEntry) expected = brute_seed;
      brute_match = seen[e].valid == expected.valid &&
                    seen[e].distance == (expected.valid ? expected.distance : 0);
      for (int level = 0; level < kLevelsMax; ++level)
        brute_match = brute_match && seen[e].symbols[level] ==
                                         (expected.valid && level < levels ? expected.symbols[level] : 0);
      if (!brute_match && ++enumeration_mismatches_ <= 5)
        unit_.note(
            "ENUMERATION list %zu (K=%d L=%d mods %d%d%d%d seed %d) entry %d: valid %d distance "
            "%lld sym %s, expected valid %d distance %lld sym %s",
            index, k, vector.model.layers, vector.model.mod_sorted[0],
            vector.model.mod_sorted[1], vector.model.mod_sorted[2], vector.model.mod_sorted[3],
            vector.seeded, e, seen[e].valid, (long long)seen[e].distance,
            path_text(seen[e].symbols, kLevelsMax).c_str(), expected.valid,
            (long long)expected.distance, path_text(expected.symbols, kLevelsMax).c_str());
    }
    ++lists_;

    // key order of the list
    for (int e = 1; e < int(last.size()); ++e)
      if (seen[e].valid && seen[e - 1].valid)
        unit_.check(seen[e].distance >= seen[e - 1].distance,
                    "list %zu: entry %d distance below entry %d", index, e, e - 1);

    // coverage of the corner cases
    for (int level = 0; level < levels; ++level)
      for (size_t i = 0; i + 1 < brute[level].size(); i += 2)
        if (brute[level][i].parent_rank == brute[level][i + 1].parent_rank) ++same_parent_pairs_;
    if (shares_bit(vector, last)) ++shared_bit_lists_;
  }

  static std::string path_text(const Path& path, int levels) {
    std::string text;
    for (int level = 0; level < levels; ++level) text += std::to_string(path[level]) + " ";
    return text;
  }

  bool shares_bit(const Vector& vector, const std::vector<Candidate<int64_t>>& last) {
    const int layers = vector.model.layers;
    if (int(last.size()) < k_of_code(vector.kbest)) return false;
    for (int i = 0; i < layers; ++i) {
      const int modulation = vector.model.mod_sorted[i];
      const int level = 2 * (layers - 1 - i);
      for (int b = 0; b < aly_model::mod_bits(modulation); ++b) {
        bool same = true;
        const unsigned first = aly_model::symbol_bit(modulation, last[0].symbols[level],
                                                     last[0].symbols[level + 1], b);
        for (const auto& entry : last)
          same = same && aly_model::symbol_bit(modulation, entry.symbols[level],
                                               entry.symbols[level + 1], b) == first;
        if (same) return true;
      }
    }
    return false;
  }

  void run_vectors(std::vector<Vector>& vectors, const Pacing& pacing, int64_t stop_after = -1) {
    for (size_t i = 0; i < vectors.size(); ++i) vectors[i].ctx = int(unit_.range(0, 7));
    top().gate_open = 1;
    top().list_ready = 0;
    drive(nullptr);
    unit_.reset(int(unit_.range(2, 8)));

    // hold reset one more edge and look at the ports
    top().rst_n = 0;
    unit_.tick();
    unit_.check(!top().list_valid && !top().busy, "kb_coll_valid or busy high during reset");
    if (top().vector_ready) ++ready_in_reset_;
    top().rst_n = 1;
    unit_.eval();

    size_t next = 0;
    size_t out = 0;
    bool presenting = false;
    bool was_stalled = false;
    List stalled{};
    bool first_cycle = true;
    bool second_cycle = false;
    int idle = 0;
    const uint64_t start = unit_.cycle();
    while (out < vectors.size() && !unit_.stopped()) {
      // Reset in mid-traffic: the lists in flight are lost.
      if (stop_after >= 0 && int64_t(unit_.cycle() - start) >= stop_after) {
        unit_.note("reset with %zu of %zu lists out", out, vectors.size());
        top().rst_n = 0;
        for (int i = 0; i < 4; ++i) {
          unit_.tick();
          unit_.check(!top().list_valid && !top().busy, "kb_coll_valid or busy high during reset");
        }
        top().rst_n = 1;
        unit_.eval();
        model_mismatches_ = symbol_mismatches_ = enumeration_mismatches_ = lists_ = 0;
        level_mismatches_ = 0;
        return;
      }

      if (!presenting && next < vectors.size() && !unit_.chance(pacing.gap)) presenting = true;
      drive(presenting ? &vectors[next] : nullptr);
      const bool ready = !unit_.chance(pacing.stall);
      top().list_ready = ready;
      const bool gate = !unit_.chance(pacing.gate_closed);
      top().gate_open = gate;
      unit_.eval();
      if (!gate) unit_.check(!top().vector_ready, "disp_kb_ready high with gate_open low");
      if (first_cycle)
        unit_.check(!top().vector_ready, "vector accepted on the first edge after reset");
      if (second_cycle && presenting && gate)
        unit_.check(top().vector_ready, "vector not accepted on the second edge after reset");
      second_cycle = first_cycle;
      first_cycle = false;
      if (next > out)
        unit_.check(top().busy, "busy low with %zu vectors in the engine", next - out);

      bool moved = false;
      if (top().list_valid) {
        const List seen = read_list();
        if (was_stalled) {
          bool same = true;
          for (int e = 0; e < kListMax; ++e)
            same = same && seen[e].valid == stalled[e].valid &&
                   seen[e].distance == stalled[e].distance && seen[e].symbols == stalled[e].symbols;
          unit_.check(same, "list changed while stalled");
        }
        if (ready) {
          moved = true;
          compare(vectors[out], seen, top().list_ctx, out);
          list_cycle_.push_back(unit_.cycle() - start);
          ++out;
          if (out % 40 == 0) unit_.note("%zu of %zu lists checked", out, vectors.size());
          was_stalled = false;
        } else {
          was_stalled = true;
          stalled = seen;
        }
      } else {
        unit_.check(!was_stalled, "list_valid dropped before the list was taken");
        was_stalled = false;
      }
      if (presenting && top().vector_ready) {
        moved = true;
        accept_cycle_.push_back(unit_.cycle() - start);
        ++next;
        presenting = false;
      }
      idle = moved ? 0 : idle + 1;
      if (idle > kIdleLimit) {
        unit_.fail("no transfer for %d cycles: %zu of %zu vectors in, %zu lists out", kIdleLimit,
                   next, vectors.size(), out);
        break;
      }
      unit_.tick();
    }

    drive(nullptr);
    top().gate_open = 1;
    for (int i = 0; i < 20 && !unit_.stopped(); ++i) {
      unit_.eval();
      unit_.check(!top().list_valid, "list beyond the last vector");
      unit_.tick();
    }
    unit_.eval();
    unit_.check(!top().busy, "busy still high after every list has left");
    unit_.note("%zu lists checked", out);
    unit_.note("RESULT disp_kb_ready high during reset in %d resets", ready_in_reset_);
    unit_.note("RESULT %d of %d lists differ from the model (%d in their symbols), %d from the "
               "enumeration; the model's survivors differ from the enumeration's in %d lists",
               model_mismatches_, lists_, symbol_mismatches_, enumeration_mismatches_,
               level_mismatches_);
    unit_.check(level_mismatches_ == 0,
                "the model's survivors differ from the enumeration at some level in %d lists",
                level_mismatches_);
    unit_.check(model_mismatches_ == 0, "%d of %d lists differ from the model", model_mismatches_,
                lists_);
    unit_.check(enumeration_mismatches_ == 0,
                "%d of %d lists are not the K smallest of the enumeration",
                enumeration_mismatches_, lists_);
    model_mismatches_ = symbol_mismatches_ = enumeration_mismatches_ = lists_ = 0;
    level_mismatches_ = 0;
  }

  // The gate opens on the edge after a cycle with the offer or busy high and
  // closes after idle_limit cycles with both low. The engine sees a clock
  // edge only after a cycle in which the gate was open.
  void run_gated(std::vector<Vector>& vectors, int idle_limit) {
    for (size_t i = 0; i < vectors.size(); ++i) vectors[i].ctx = int(unit_.range(0, 7));
    top().gate_open = 1;
    top().list_ready = 0;
    drive(nullptr);
    unit_.reset(int(unit_.range(2, 8)));
    bool open = true;
    int idle = 0;
    int closures = 0;
    int closed_cycles = 0;
    size_t next = 0;
    size_t out = 0;
    bool presenting = false;
    uint64_t quiet = 0;
    uint64_t gap_end = 0;
    uint64_t cycle = 0;
    unit_.note("PM_IDLE %d, %zu vectors one at a time", idle_limit, vectors.size());
    while (out < vectors.size() && !unit_.stopped()) {
      // offer the next vector once the last list has left and the gap has passed
      if (!presenting && next == out && next < vectors.size() && cycle >= gap_end)
        presenting = true;
      drive(presenting ? &vectors[next] : nullptr);
      top().list_ready = !unit_.chance(0.2);
      top().gate_open = open;
      unit_.eval();
      if (!open) unit_.check(!top().vector_ready, "disp_kb_ready high with the gate closed");
      if (next > out) {
        unit_.check(top().busy, "busy low with a vector in the engine");
        unit_.check(open, "gate closed with a vector in the engine");
      }

      // transfers happen only on an edge the engine sees
      bool moved = false;
      if (open && top().list_valid && top().list_ready) {
        compare(vectors[out], read_list(), top().list_ctx, out);
        ++out;
        moved = true;
        gap_end = cycle + unit_.range(20, 200);
      }
      if (open && presenting && top().vector_ready) {
        ++next;
        presenting = false;
        moved = true;
      }
      // Take the offer as driven in this cycle, because an accepted vector
      // still wakes the gate on the edge that takes it.
      const bool wake = top().vector_valid || top().busy;
      if (open) {
        if (!unit_.tick()) break;
      } else {
        ++closed_cycles;
      }
      ++cycle;

      // the gate's registered open state for the next cycle
      if (wake) {
        idle = 0;
        open = true;
      } else if (open && ++idle >= idle_limit) {
        open = false;
        idle = 0;
        ++closures;
      }
      quiet = moved ? 0 : quiet + 1;
      if (quiet > kIdleLimit) {
        unit_.fail("no transfer for %d cycles: %zu of %zu vectors in, %zu lists out, gate %s",
                   kIdleLimit, next, vectors.size(), out, open ? "open" : "closed");
        break;
      }
    }
    unit_.note("RESULT gate closed %d times, for %d cycles, around %zu lists", closures,
               closed_cycles, out);
    unit_.check(closures >= int(vectors.size()) - 1, "the gate closed only %d times", closures);
    unit_.check(model_mismatches_ == 0, "%d of %d lists differ from the model", model_mismatches_,
                lists_);
    unit_.check(enumeration_mismatches_ == 0,
                "%d of %d lists are not the K smallest of the enumeration",
                enumeration_mismatches_, lists_);
    model_mismatches_ = symbol_mismatches_ = enumeration_mismatches_ = lists_ = 0;
    level_mismatches_ = 0;
  }

  tb::Unit<Vtb_kb_top> unit_;
  std::vector<uint64_t> accept_cycle_;
  std::vector<uint64_t> list_cycle_;
  bool midpoint_seen_ = false;
  int midpoint_vectors_ = 0;
  int shared_bit_lists_ = 0;
  int same_parent_pairs_ = 0;
  int short_levels_ = 0;
  int model_mismatches_ = 0;
  int symbol_mismatches_ = 0;
  int enumeration_mismatches_ = 0;
  int lists_ = 0;
  int level_mismatches_ = 0;
  int ready_in_reset_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  KbBench bench(argc, argv);
  return bench.run();
}
