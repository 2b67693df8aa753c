// aly_qr testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vtb_qr_top.h"
#include "aly_qr.h"
#include "tb_unit.h"

#ifndef TB_NUM_LAYERS
#define TB_NUM_LAYERS 4
#define TB_NUM_ANTENNAS 8
#endif

namespace {

// build parameters, and the lane counts of the packed items
constexpr int kLayers = TB_NUM_LAYERS;
constexpr int kBuildAntennas = TB_NUM_ANTENNAS;
constexpr int kAntennas = 8;
constexpr int kLayersMax = 4;
constexpr int kContexts = 8;
constexpr int kOffDiag = 6;
constexpr int kStatusOk = 0;
constexpr int kStatusAborted = 4;
constexpr int32_t kFullScale = (1 << 17) - 1;
constexpr int kIdleLimit = 20000;
constexpr int kDrainLimit = 40;

int32_t saturate18(double value) {
  const double rounded = std::floor(value + 0.5);
  return int32_t(std::max(-double(kFullScale), std::min(double(kFullScale), rounded)));
}

int off_index(int row, int col) { return row * (2 * kLayersMax - row - 1) / 2 + col - row - 1; }

int gran_size(int gran) {
  static const int sizes[4] = {2, 4, 6, 12};
  return sizes[gran];
}

// PRB counts of the 53 DFT-spread allocation sizes, 2^a 3^b 5^c up to 270
const std::vector<int>& dfts_prbs() {
  static const std::vector<int> prbs = {
      1,   2,   3,   4,   5,   6,   8,   9,   10,  12,  15,  16,  18,  20,  24,  25,  27, 30,
      32,  36,  40,  45,  48,  50,  54,  60,  64,  72,  75,  80,  81,  90,  96,  100, 108, 120,
      125, 128, 135, 144, 150, 160, 162, 180, 192, 200, 216, 225, 240, 243, 250, 256, 270};
  return prbs;
}

enum class Channel { kRandom, kIdentical, kSaturated };

struct JobSpec {
  int layers = 4;
  int gran = 0;
  bool linear = false;
  // DFT-spread: one group per symbol for all M = subcarriers samples
  bool dfts = false;
  int symbols = 1;
  int subcarriers = 12;
  Channel channel = Channel::kRandom;
  double snr_db = 20.0;
  // aborted jobs stop both streams early
  bool aborted = false;
  int groups_sent = 0;
  int partial_columns = 0;
  int res_sent = 0;
};

struct Header {
  bool marker = false;
  int status = kStatusOk;
  int ctx = 0;
  int symbol = 0;
  bool first = false;
  bool last = false;
};

struct ChanItem {
  int job = 0;
  Header hdr;
  int group = 0;
  // group within the job, -1 for the marker
  int group_index = -1;
  int layer = 0;
  bool layer_last = false;
  std::array<int32_t, kAntennas> h_re{};
  std::array<int32_t, kAntennas> h_im{};
};

struct ReItem {
  int job = 0;
  Header hdr;
  int subcarrier = 0;
  std::array<int32_t, kAntennas> y_re{};
  std::array<int32_t, kAntennas> y_im{};
  // index into groups_, or -1 for a zero payload
  int group = -1;
  // first RE of a group cut short by an abort, or a later RE of its job
  bool dropped = false;
  // group within the job, -1 for the marker, and whether the RE ends it
  int group_index = -1;
  bool group_last = false;
  bool needs_qr = false;
};

struct Group {
  int job = 0;
  int layers = 0;
  aly_model::ChannelGroup<int64_t> channel;
  aly_model::QrResult<int64_t> qr;
  // received samples and the rot output, per RE taken
  std::vector<std::array<int32_t, 2 * kAntennas>> seen_in;
  std::vector<std::array<int32_t, 2 * kLayersMax>> seen_y;
  bool seen = false;
  std::array<int, kLayersMax> perm{};
  std::array<int32_t, kLayersMax> r_diag{};
  std::array<int32_t, kLayersMax> r_diag_inv{};
  std::array<int32_t, kOffDiag> r_off_re{};
  std::array<int32_t, kOffDiag> r_off_im{};
};

// one output item as seen at the port
struct RotItem {
  Header hdr;
  int field = 0;
  int subcarrier = 0;
  std::array<int, kLayersMax> perm{};
  std::array<int32_t, kLayersMax> y_re{};
  std::array<int32_t, kLayersMax> y_im{};
  std::array<int32_t, kLayersMax> r_diag{};
  std::array<int32_t, kLayersMax> r_diag_inv{};
  std::array<int32_t, kOffDiag> r_off_re{};
  std::array<int32_t, kOffDiag> r_off_im{};

  bool operator==(const RotItem& other) const {
    return hdr.marker == other.hdr.marker && hdr.status == other.hdr.status &&
           hdr.ctx == other.hdr.ctx && hdr.symbol == other.hdr.symbol &&
           hdr.first == other.hdr.first && hdr.last == other.hdr.last &&
           field == other.field && subcarrier == other.subcarrier && perm == other.perm &&
           y_re == other.y_re && y_im == other.y_im && r_diag == other.r_diag &&
           r_diag_inv == other.r_diag_inv && r_off_re == other.r_off_re &&
           r_off_im == other.r_off_im;
  }
};

struct Pacing {
  double chan_gap = 0.3;
  double re_gap = 0.3;
  double stall = 0.3;
};

// PM_IDLE of the clock gate and how often the streams pause
struct GatePlan {
  int idle_limit = 1;
  double job_pause = 0.0;
  double group_pause = 0.0;
};

// Both streams stop before these item indices until the unit has drained
// and the pause is over. A forced pause closes the gate on the first idle
// cycle and reopens it before feeding resumes, as aly_pm does for a unit
// that is not fed. A pause within a group leaves its first columns in the
// unit, which must then keep busy high.
struct Pause {
  size_t chan = 0;
  size_t re = 0;
  bool forced = false;
  bool within_group = false;
  int quiet = 0;
};

enum class PausePhase { kFeed, kDrain, kQuiet, kReopen };

class QrBench {
 public:
  QrBench(int argc, char** argv) : unit_(argc, argv) {}

  int run() {
    unit_.set_budget(3000000);
    const int result = unit_.run({
        {"qr_random", [this] { test_random(); }},
        {"qr_identical", [this] { test_identical(); }},
        {"qr_saturated", [this] { test_saturated(); }},
        {"qr_linear", [this] { test_linear(); }},
        {"qr_layers", [this] { test_layers(); }},
        {"qr_abort", [this] { test_abort(); }},
        {"qr_dfts", [this] { test_dfts(); }},
        {"qr_dfts_abort", [this] { test_dfts_abort(); }},
        {"qr_abort_cut", [this] { test_abort_cut(); }},
        {"qr_throughput", [this] { test_throughput(); }},
        {"qr_reset", [this] { test_reset(); }},
        {"qr_gate", [this] { test_gate(); }},
    });
    write_dump();
    return result;
  }

 private:
  Vtb_qr_top& top() { return unit_.top(); }

  JobSpec random_job(int layers_low, int layers_high) {
    JobSpec job;
    job.layers = int(unit_.range(std::min(layers_low, kLayers), std::min(layers_high, kLayers)));
    job.gran = int(unit_.range(0, 3));
    job.symbols = int(unit_.range(1, 2));
    job.subcarriers = 12 * int(unit_.range(1, 3));
    static const double snrs[5] = {0.0, 10.0, 20.0, 30.0, 40.0};
    job.snr_db = snrs[unit_.range(0, 4)];
    return job;
  }

  void test_random() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 14; ++i) jobs.push_back(random_job(2, 4));
    run_jobs(jobs, Pacing{0.3, 0.3, 0.3});
  }

  void test_identical() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 8; ++i) {
      JobSpec job = random_job(2, 4);
      job.channel = Channel::kIdentical;
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.2, 0.4, 0.2});
  }

  // Zero noise variance leaves every sample at full scale once it is
  // normalized by the floor, so the unit sees saturated channels and REs.
  void test_saturated() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 8; ++i) {
      JobSpec job = random_job(2, 4);
      job.channel = Channel::kSaturated;
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.3, 0.2, 0.4});
  }

  void test_linear() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 12; ++i) {
      JobSpec job = random_job(1, 4);
      if (i % 3 == 0) job.linear = true;
      if (i % 3 == 1) job.layers = 1;
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.3, 0.3, 0.3});
    int linear_res = 0;
    for (const auto& item : expected_log_)
      if (item.group < 0 && !item.hdr.marker) ++linear_res;
    unit_.check(linear_res > 0, "no pass-through RE was checked");
    unit_.note("%d pass-through REs checked", linear_res);

    // pass-through rate with both inputs always valid
    JobSpec linear;
    // An RE of a linear job waits for its group's last channel column, so
    // the timed job has no more layers than REs per group.
    linear.linear = true;
    linear.layers = 2;
    linear.symbols = 2;
    linear.subcarriers = 144;
    re_out_cycle_.clear();
    std::vector<JobSpec> single = {linear};
    run_jobs(single, Pacing{0.0, 0.0, 0.0});
    if (!unit_.check(re_out_cycle_.size() > 250, "only %zu pass-through items timed",
                     re_out_cycle_.size()))
      return;
    const double interval = double(re_out_cycle_[250] - re_out_cycle_[50]) / 200.0;
    unit_.note("RESULT pass-through: %.3f cycles per item (limit 1)", interval);
    unit_.check(interval <= 1.0 + 1e-9, "pass-through takes %.3f cycles per item", interval);
  }

  void test_layers() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 12; ++i) jobs.push_back(random_job(2, 3));
    run_jobs(jobs, Pacing{0.2, 0.2, 0.5});
  }

  void test_abort() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 12; ++i) {
      JobSpec job = random_job(2, 4);
      if (i % 2 == 1) {
        const int groups = job.symbols * job.subcarriers / gran_size(job.gran);
        job.aborted = true;
        job.groups_sent = int(unit_.range(0, groups - 1));
        job.partial_columns = int(unit_.range(0, job.layers - 1));
        job.res_sent = int(unit_.range(0, job.symbols * job.subcarriers - 1));
      }
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.3, 0.3, 0.3});
  }

  // Every other job stops its channel stream within a group while its REs
  // run on into that group and past it. K-best, linear and single-layer
  // jobs are mixed, so the unit drops the cut REs with and without QR work.
  void test_abort_cut() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 16; ++i) {
      JobSpec job = random_job(1, 4);
      if (i % 4 == 1) job.linear = true;
      if (i % 4 == 3) job.layers = 1;
      if (i % 2 == 1 || i % 4 == 0) {
        const int g = gran_size(job.gran);
        const int groups = job.symbols * job.subcarriers / g;
        const int per_symbol = job.subcarriers / g;
        job.aborted = true;
        job.groups_sent = int(unit_.range(0, groups - 1));
        job.partial_columns = job.layers > 1 ? int(unit_.range(1, job.layers - 1)) : 0;
        const int first = (job.groups_sent / per_symbol) * job.subcarriers +
                          (job.groups_sent % per_symbol) * g;
        job.res_sent = int(unit_.range(first + 1, job.symbols * job.subcarriers));
      }
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.3, 0.3, 0.3});
    int dropped = 0;
    for (const auto& item : re_items_)
      if (item.dropped) ++dropped;
    unit_.note("RESULT %d REs of cut groups dropped", dropped);
    unit_.check(dropped > 0, "no RE of a cut group was sent");
  }

  // DFT-spread job of a random allocation size; the group size field is
  // random too, because the unit must ignore it
  JobSpec dfts_job(int prb) {
    JobSpec job = random_job(2, 4);
    job.dfts = true;
    job.subcarriers = 12 * prb;
    job.symbols = prb > 100 ? 1 : int(unit_.range(1, 3));
    return job;
  }

  int random_dfts_prb() {
    const auto& prbs = dfts_prbs();
    return prbs[unit_.range(0, int64_t(prbs.size()) - 1)];
  }

  // The smallest, an odd and the largest size, random sizes, linear and
  // single-layer DFT-spread jobs and CP-OFDM jobs in between, under
  // backpressure.
  void test_dfts() {
    std::vector<JobSpec> jobs;
    const int fixed[3] = {1, 27, 270};
    for (int prb : fixed) jobs.push_back(dfts_job(prb));
    for (int i = 0; i < 9; ++i) {
      if (i % 3 == 2) {
        jobs.push_back(random_job(2, 4));
        continue;
      }
      JobSpec job = dfts_job(random_dfts_prb());
      if (i == 4) job.linear = true;
      if (i == 7) job.layers = 1;
      jobs.push_back(job);
    }
    std::string sizes;
    for (const JobSpec& job : jobs)
      sizes += (job.dfts ? " " + std::to_string(job.subcarriers) : std::string(" cp"));
    unit_.note("job sizes:%s", sizes.c_str());
    run_jobs(jobs, Pacing{0.3, 0.3, 0.4});

    // sample rate within a symbol with both inputs always valid
    JobSpec timed = dfts_job(100);
    timed.layers = kLayers;
    timed.symbols = 2;
    re_out_cycle_.clear();
    std::vector<JobSpec> single = {timed};
    run_jobs(single, Pacing{0.0, 0.0, 0.0});
    if (!unit_.check(re_out_cycle_.size() > 1100, "only %zu samples timed", re_out_cycle_.size()))
      return;
    const double interval = double(re_out_cycle_[1100] - re_out_cycle_[100]) / 1000.0;
    unit_.note("RESULT DFT-spread rot items: %.3f cycles per sample (limit 2)", interval);
    unit_.check(interval <= 2.0 + 1e-9, "DFT-spread rotation takes %.3f cycles per sample",
                interval);
  }

  // Every other DFT-spread job stops in the middle of a symbol whose group
  // has arrived, as it does behind aly_white, with later groups and columns
  // of the job left for the marker to drop.
  void test_dfts_abort() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 10; ++i) {
      JobSpec job = dfts_job(int(unit_.range(0, 3)) == 0 ? 270 : random_dfts_prb());
      if (job.subcarriers > 1200) job.symbols = 1;
      if (i % 2 == 1) {
        job.aborted = true;
        const int symbol = int(unit_.range(0, job.symbols - 1));
        job.res_sent = symbol * job.subcarriers + int(unit_.range(1, job.subcarriers - 1));
        job.groups_sent = int(unit_.range(symbol + 1, job.symbols));
        if (job.groups_sent < job.symbols)
          job.partial_columns = int(unit_.range(0, job.layers - 1));
      }
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.3, 0.3, 0.4});
  }

  // reset in mid-traffic, then new jobs on the same contexts
  void test_reset() {
    for (int round = 0; round < 3 && !unit_.stopped(); ++round) {
      std::vector<JobSpec> jobs;
      for (int i = 0; i < 6; ++i) jobs.push_back(random_job(2, 4));
      run_jobs(jobs, Pacing{0.2, 0.2, 0.3}, unit_.range(20, 600));
    }
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 6; ++i) jobs.push_back(random_job(1, 4));
    run_jobs(jobs, Pacing{0.2, 0.2, 0.3});
  }

  // Jobs of every layer count, linear and aborted ones among them, behind a
  // clock gate. The streams pause at the end of most jobs and between some
  // groups, so the gate closes both between jobs and within one.
  void test_gate() {
    std::array<int, kLayersMax + 1> layer_jobs{};
    for (int round = 0; round < 3 && !unit_.stopped(); ++round) {
      std::vector<JobSpec> jobs;
      for (int i = 0; i < 10; ++i) {
        JobSpec job = random_job(1, kLayers);
        job.layers = 1 + i % kLayers;
        if (i % 5 == 1) job.linear = true;
        if (i % 5 == 3) {
          const int groups = job.symbols * job.subcarriers / gran_size(job.gran);
          job.aborted = true;
          job.groups_sent = int(unit_.range(0, groups - 1));
          job.partial_columns = int(unit_.range(0, job.layers - 1));
          job.res_sent = int(unit_.range(0, job.symbols * job.subcarriers - 1));
        }
        ++layer_jobs[job.layers];
        jobs.push_back(job);
      }
      GatePlan plan;
      plan.idle_limit = round == 0 ? 1 : int(unit_.range(2, 16));
      plan.job_pause = 0.8;
      plan.group_pause = 0.2;
      run_jobs(jobs, Pacing{0.3, 0.3, 0.3}, -1, &plan);
    }
    for (int layers = 1; layers <= kLayers; ++layers)
      unit_.check(layer_jobs[layers] > 0, "no job of %d layers", layers);
    unit_.check(gate_closures_ > 0, "the gate never closed");
    unit_.check(gate_mid_job_closures_ > 0, "the gate never closed within a job");
  }

  // Keep both inputs valid and the output ready, then time the channel
  // columns in the middle of a long G = 2 job.
  void test_throughput() {
    JobSpec job;
    job.layers = kLayers;
    job.gran = 0;
    job.symbols = 1;
    job.subcarriers = 600;
    job.snr_db = 20.0;
    std::vector<JobSpec> jobs = {job};
    run_jobs(jobs, Pacing{0.0, 0.0, 0.0});
    const int groups = int(group_accept_cycle_.size());
    if (!unit_.check(groups >= 300, "only %d groups timed", groups)) return;
    const int first = 50;
    const int last = 250;
    const double interval =
        double(group_accept_cycle_[last] - group_accept_cycle_[first]) / (last - first);
    const double per_re =
        double(re_out_cycle_[2 * last] - re_out_cycle_[2 * first]) / (2 * (last - first));
    unit_.note("RESULT decomposition interval at G = 2: %.3f cycles (limit 6)", interval);
    unit_.note("RESULT rot items at G = 2: %.3f cycles per RE", per_re);
    unit_.check(interval <= 6.0 + 1e-9, "decomposition interval %.3f cycles exceeds 6", interval);
  }

  // build the streams of every job and the expected rot items
  void build_streams(const std::vector<JobSpec>& jobs) {
    for (int j = 0; j < int(jobs.size()); ++j) {
      const JobSpec& spec = jobs[j];
      const int ctx = j % kContexts;
      const int g = spec.dfts ? spec.subcarriers : gran_size(spec.gran);
      const bool needs_qr = !spec.linear && spec.layers != 1;
      const int groups_per_symbol = spec.subcarriers / g;
      const int total_groups = spec.symbols * groups_per_symbol;
      const int total_res = spec.symbols * spec.subcarriers;
      const int groups_sent = spec.aborted ? spec.groups_sent : total_groups;
      const int res_sent = spec.aborted ? spec.res_sent : total_res;
      std::vector<int> group_ids(total_groups, -1);
      std::vector<aly_model::ChannelGroup<int64_t>> channels(total_groups);

      // channel groups, column by column
      for (int index = 0; index < total_groups; ++index) {
        const int symbol = index / groups_per_symbol;
        const int in_symbol = index % groups_per_symbol;
        Group group;
        group.job = j;
        group.layers = spec.layers;
        group.channel.antennas = kBuildAntennas;
        group.channel.layers = spec.layers;
        make_channel(spec, group.channel);
        channels[index] = group.channel;
        const bool complete = index < groups_sent;
        const int columns =
            complete ? spec.layers : (index == groups_sent ? spec.partial_columns : 0);
        for (int layer = 0; layer < columns; ++layer) {
          ChanItem item;
          item.job = j;
          item.hdr.ctx = ctx;
          item.hdr.symbol = symbol;
          item.hdr.first = in_symbol == 0 && layer == 0;
          item.hdr.last = in_symbol == groups_per_symbol - 1 && layer == spec.layers - 1;
          item.group = in_symbol;
          item.group_index = index;
          item.layer = layer;
          item.layer_last = layer == spec.layers - 1;
          for (int a = 0; a < kBuildAntennas; ++a) {
            item.h_re[a] = int32_t(group.channel.h_re[a][layer]);
            item.h_im[a] = int32_t(group.channel.h_im[a][layer]);
          }
          for (int a = kBuildAntennas; a < kAntennas; ++a) {
            item.h_re[a] = absent_sample();
            item.h_im[a] = absent_sample();
          }
          chan_items_.push_back(item);
        }
        if (complete && needs_qr) {
          std::array<int, 4> mods{};
          group.qr = aly_model::qr_decompose<int64_t>(group.channel, mods);
          group_ids[index] = int(groups_.size());
          groups_.push_back(group);
        }
      }
      ChanItem chan_marker;
      chan_marker.job = j;
      chan_marker.hdr = {true, spec.aborted ? kStatusAborted : kStatusOk, ctx,
                         spec.symbols - 1, false, false};
      chan_items_.push_back(chan_marker);

      // REs, then the marker
      for (int index = 0; index < res_sent; ++index) {
        const int symbol = index / spec.subcarriers;
        const int subcarrier = index % spec.subcarriers;
        const int group_index = symbol * groups_per_symbol + subcarrier / g;
        ReItem item;
        item.job = j;
        item.hdr.ctx = ctx;
        item.hdr.symbol = symbol;
        item.hdr.first = subcarrier == 0;
        item.hdr.last = subcarrier == spec.subcarriers - 1;
        item.subcarrier = subcarrier;
        item.group = group_ids[group_index];
        item.group_index = group_index;
        item.group_last = spec.dfts ? subcarrier == spec.subcarriers - 1 : subcarrier % g == g - 1;
        item.needs_qr = needs_qr;
        item.dropped = spec.aborted && group_index >= groups_sent && (!spec.dfts || needs_qr);
        make_re(spec, item, channels[group_index]);
        re_items_.push_back(item);
      }
      if (spec.aborted)
        unit_.note("job %d aborted: %d of %d groups, %d more columns, %d of %d REs, %s = %d", j,
                   groups_sent, total_groups, spec.partial_columns, res_sent, total_res,
                   spec.dfts ? "M" : "G", g);
      ReItem re_marker;
      re_marker.job = j;
      re_marker.needs_qr = needs_qr;
      re_marker.hdr = chan_marker.hdr;
      re_items_.push_back(re_marker);
    }
  }

  // channel of one group in noise units, 9 fraction bits
  void make_channel(const JobSpec& spec, aly_model::ChannelGroup<int64_t>& channel) {
    const double scale = 512.0 * std::pow(10.0, spec.snr_db / 20.0) / std::sqrt(2.0);
    const int twin_a = int(unit_.range(0, spec.layers - 1));
    int twin_b = int(unit_.range(0, spec.layers - 2));
    if (twin_b >= twin_a) ++twin_b;
    for (int layer = 0; layer < spec.layers; ++layer) {
      for (int a = 0; a < kBuildAntennas; ++a) {
        if (spec.channel == Channel::kSaturated) {
          channel.h_re[a][layer] = unit_.chance(0.5) ? kFullScale : -kFullScale;
          channel.h_im[a][layer] = unit_.chance(0.5) ? kFullScale : -kFullScale;
        } else {
          channel.h_re[a][layer] = saturate18(unit_.gauss() * scale);
          channel.h_im[a][layer] = saturate18(unit_.gauss() * scale);
        }
      }
    }
    if (spec.channel == Channel::kIdentical && spec.layers > 1) {
      for (int a = 0; a < kBuildAntennas; ++a) {
        channel.h_re[a][twin_b] = channel.h_re[a][twin_a];
        channel.h_im[a][twin_b] = channel.h_im[a][twin_a];
      }
    }
  }

  // A build with fewer antennas must ignore the lanes it lacks, so they
  // carry random samples rather than the zeros that aly_rd sends.
  int32_t absent_sample() { return int32_t(unit_.range(-kFullScale, kFullScale)); }

  // received RE: random QPSK to 256-QAM points through the channel plus noise
  void make_re(const JobSpec& spec, ReItem& item, const aly_model::ChannelGroup<int64_t>& h) {
    for (int a = kBuildAntennas; a < kAntennas; ++a) {
      item.y_re[a] = absent_sample();
      item.y_im[a] = absent_sample();
    }
    if (spec.channel == Channel::kSaturated) {
      for (int a = 0; a < kBuildAntennas; ++a) {
        item.y_re[a] = unit_.chance(0.5) ? kFullScale : -kFullScale;
        item.y_im[a] = unit_.chance(0.5) ? kFullScale : -kFullScale;
      }
      return;
    }
    const int points = 2 << unit_.range(0, 3);
    const double c = std::sqrt(3.0 / (2.0 * (points * points - 1)));
    std::array<double, kLayersMax> x_re{};
    std::array<double, kLayersMax> x_im{};
    for (int l = 0; l < spec.layers; ++l) {
      x_re[l] = c * double(2 * unit_.range(0, points - 1) - (points - 1));
      x_im[l] = c * double(2 * unit_.range(0, points - 1) - (points - 1));
    }
    for (int a = 0; a < kBuildAntennas; ++a) {
      double re = 512.0 * (unit_.gauss() / std::sqrt(2.0));
      double im = 512.0 * (unit_.gauss() / std::sqrt(2.0));
      for (int l = 0; l < spec.layers; ++l) {
        re += double(h.h_re[a][l]) * x_re[l] - double(h.h_im[a][l]) * x_im[l];
        im += double(h.h_re[a][l]) * x_im[l] + double(h.h_im[a][l]) * x_re[l];
      }
      item.y_re[a] = saturate18(re);
      item.y_im[a] = saturate18(im);
    }
  }

  RotItem expected_item(const ReItem& re) {
    RotItem item;
    item.hdr = re.hdr;
    item.subcarrier = re.subcarrier;
    if (re.group < 0 || re.hdr.marker) return item;
    const Group& group = groups_[re.group];
    aly_model::Received<int64_t> received;
    for (int a = 0; a < kAntennas; ++a) {
      received.y_re[a] = re.y_re[a];
      received.y_im[a] = re.y_im[a];
    }
    const auto vector = aly_model::qr_rotate<int64_t>(group.qr, received);
    for (int k = 0; k < group.layers; ++k) {
      item.perm[k] = group.qr.perm[k];
      item.y_re[k] = int32_t(vector.y_re[k]);
      item.y_im[k] = int32_t(vector.y_im[k]);
      item.r_diag[k] = int32_t(vector.r_diag[k]);
      item.r_diag_inv[k] = int32_t(vector.r_diag_inv[k]);
      for (int c = k + 1; c < group.layers; ++c) {
        item.r_off_re[off_index(k, c)] = int32_t(vector.r_re[k][c]);
        item.r_off_im[off_index(k, c)] = int32_t(vector.r_im[k][c]);
      }
    }
    return item;
  }

  RotItem read_output() {
    RotItem item;
    item.hdr.marker = top().rot_marker;
    item.hdr.status = top().rot_status;
    item.hdr.ctx = top().rot_ctx;
    item.hdr.symbol = top().rot_symbol;
    item.hdr.first = top().rot_symbol_first;
    item.hdr.last = top().rot_symbol_last;
    item.field = top().rot_field;
    item.subcarrier = top().rot_subcarrier;
    for (int k = 0; k < kLayersMax; ++k) {
      item.perm[k] = top().rot_perm[k];
      item.y_re[k] = tb::sign_extend(top().rot_y_re[k], 20);
      item.y_im[k] = tb::sign_extend(top().rot_y_im[k], 20);
      item.r_diag[k] = tb::sign_extend(top().rot_r_diag[k], 20);
      item.r_diag_inv[k] = int32_t(top().rot_r_diag_inv[k]);
    }
    for (int i = 0; i < kOffDiag; ++i) {
      item.r_off_re[i] = tb::sign_extend(top().rot_r_off_re[i], 20);
      item.r_off_im[i] = tb::sign_extend(top().rot_r_off_im[i], 20);
    }
    return item;
  }

  static void describe(const RotItem& item, char* text, size_t size) {
    std::snprintf(text, size,
                  "hdr(m%d s%d c%d sym%d f%d l%d fld%d) sc%d perm %d%d%d%d y0 (%d,%d) y3 (%d,%d) "
                  "diag %d %d %d %d inv %d %d %d %d off01 (%d,%d) off23 (%d,%d)",
                  item.hdr.marker, item.hdr.status, item.hdr.ctx, item.hdr.symbol,
                  item.hdr.first, item.hdr.last, item.field, item.subcarrier, item.perm[0],
                  item.perm[1], item.perm[2], item.perm[3], item.y_re[0], item.y_im[0],
                  item.y_re[3], item.y_im[3], item.r_diag[0], item.r_diag[1], item.r_diag[2],
                  item.r_diag[3], item.r_diag_inv[0], item.r_diag_inv[1], item.r_diag_inv[2],
                  item.r_diag_inv[3], item.r_off_re[0], item.r_off_im[0], item.r_off_re[5],
                  item.r_off_im[5]);
  }

  void drive_chan(const ChanItem* item) {
    top().chan_valid = item != nullptr;
    const ChanItem blank;
    const ChanItem& source = item ? *item : blank;
    top().chan_marker = source.hdr.marker;
    top().chan_status = source.hdr.status;
    top().chan_ctx = source.hdr.ctx;
    top().chan_symbol = source.hdr.symbol;
    top().chan_symbol_first = source.hdr.first;
    top().chan_symbol_last = source.hdr.last;
    top().chan_group = source.group;
    top().chan_layer = source.layer;
    top().chan_layer_last = source.layer_last;
    for (int a = 0; a < kAntennas; ++a) {
      top().chan_h_re[a] = uint32_t(source.h_re[a]) & 0x3FFFF;
      top().chan_h_im[a] = uint32_t(source.h_im[a]) & 0x3FFFF;
    }
  }

  void drive_re(const ReItem* item) {
    top().re_valid = item != nullptr;
    const ReItem blank;
    const ReItem& source = item ? *item : blank;
    top().re_marker = source.hdr.marker;
    top().re_status = source.hdr.status;
    top().re_ctx = source.hdr.ctx;
    top().re_symbol = source.hdr.symbol;
    top().re_symbol_first = source.hdr.first;
    top().re_symbol_last = source.hdr.last;
    top().re_subcarrier = source.subcarrier;
    for (int a = 0; a < kAntennas; ++a) {
      top().re_y_re[a] = uint32_t(source.y_re[a]) & 0x3FFFF;
      top().re_y_im[a] = uint32_t(source.y_im[a]) & 0x3FFFF;
    }
  }

  void load_context(int ctx, const JobSpec& spec) {
    top().ctx_det_linear[ctx] = spec.linear;
    top().ctx_layers[ctx] = spec.layers;
    top().ctx_gran[ctx] = spec.gran;
    top().ctx_mode_dfts[ctx] = spec.dfts;
    top().ctx_num_prb[ctx] = spec.dfts ? spec.subcarriers / 12 : 0;
  }

  // Pause at the end of a job, and in a whole CP-OFDM job after the REs of a
  // group, possibly with the first columns of the next group sent.
  std::vector<Pause> plan_pauses(const std::vector<JobSpec>& jobs, const GatePlan& plan) {
    std::vector<Pause> pauses;
    size_t chan = 0;
    size_t re = 0;
    for (int j = 0; j < int(jobs.size()); ++j) {
      size_t chan_end = chan;
      while (chan_end < chan_items_.size() && chan_items_[chan_end].job == j) ++chan_end;
      size_t re_end = re;
      while (re_end < re_items_.size() && re_items_[re_end].job == j) ++re_end;
      const JobSpec& spec = jobs[j];
      const int groups = spec.symbols * spec.subcarriers / gran_size(spec.gran);
      if (!spec.aborted && !spec.dfts) {
        for (int group = 0; group + 1 < groups; ++group) {
          if (!unit_.chance(plan.group_pause)) continue;
          Pause cut;
          cut.chan = chan;
          while (cut.chan < chan_end && chan_items_[cut.chan].group_index >= 0 &&
                 chan_items_[cut.chan].group_index <= group)
            ++cut.chan;
          cut.re = re;
          while (cut.re < re_end && re_items_[cut.re].group_index >= 0 &&
                 re_items_[cut.re].group_index <= group)
            ++cut.re;
          if (!spec.linear && spec.layers > 1 && unit_.chance(0.5)) {
            cut.within_group = true;
            cut.chan += size_t(unit_.range(1, spec.layers - 1));
          }
          pauses.push_back(cut);
        }
      }
      if (unit_.chance(plan.job_pause)) pauses.push_back(Pause{chan_end, re_end});
      chan = chan_end;
      re = re_end;
    }
    for (Pause& cut : pauses) {
      cut.forced = !cut.within_group && unit_.chance(0.4);
      cut.quiet = int(cut.forced ? unit_.range(1, 30) : unit_.range(0, 3 * plan.idle_limit));
      if (cut.within_group) cut.quiet = int(unit_.range(plan.idle_limit, 3 * plan.idle_limit + 2));
    }
    return pauses;
  }

  // Run the jobs through the unit. A context is loaded for a job only after
  // the previous job on that tag has left the output, because the context
  // table holds a job unchanged until its completion. With a gate plan the
  // unit runs on a clock gate that the testbench keeps by the rules of
  // aly_pm, and the streams pause where the plan says.
  void run_jobs(const std::vector<JobSpec>& jobs, const Pacing& pacing, int64_t stop_after = -1,
                const GatePlan* plan = nullptr) {
    archive_groups();
    chan_items_.clear();
    re_items_.clear();
    build_streams(jobs);
    std::vector<Pause> pauses;
    if (plan) pauses = plan_pauses(jobs, *plan);
    top().gate_open = 1;
    top().rot_ready = 0;
    drive_chan(nullptr);
    drive_re(nullptr);
    for (int c = 0; c < kContexts; ++c) load_context(c, JobSpec());
    unit_.reset(int(unit_.range(2, 8)));
    unit_.check(!top().chan_ready && !top().re_ready && !top().rot_valid,
                "readies or rot_valid high right after reset");

    std::array<int, kContexts> loaded{};
    loaded.fill(-1);
    std::vector<bool> job_done(jobs.size(), false);
    size_t chan_next = 0;
    size_t re_next = 0;
    size_t out_next = 0;
    bool chan_presenting = false;
    bool re_presenting = false;
    bool was_stalled = false;
    RotItem stalled_item;
    int idle = 0;
    int jobs_done = 0;
    uint64_t start = unit_.cycle();

    // complete groups and channel markers in the unit, per job, and jobs
    // with the columns of an unfinished group in the unit
    std::vector<int> held(jobs.size(), 0);
    int held_total = 0;
    std::vector<bool> partial(jobs.size(), false);
    int partial_total = 0;
    int partial_idle = 0;
    uint64_t partial_idle_first = 0;

    // clock gate and pause state
    bool open = true;
    int gate_idle = 0;
    size_t pause = 0;
    PausePhase phase = PausePhase::kFeed;
    int phase_cycles = 0;
    int closures = 0;
    int closed_cycles = 0;
    int mid_job_closures = 0;
    int partial_closures = 0;

    while (out_next < re_items_.size() && re_items_[out_next].dropped) ++out_next;
    while (out_next < re_items_.size() && !unit_.stopped()) {
      // Reset in mid-traffic: every ready and rot_valid must be low while
      // rst_n is, and the items in flight are lost.
      if (stop_after >= 0 && int64_t(unit_.cycle() - start) >= stop_after) {
        unit_.note("reset with %zu of %zu rot items out", out_next, re_items_.size());
        top().rst_n = 0;
        for (int i = 0; i < 4; ++i) {
          unit_.eval();
          unit_.check(!top().chan_ready && !top().re_ready && !top().rot_valid,
                      "a ready or rot_valid is high during reset");
          unit_.tick();
        }
        top().rst_n = 1;
        unit_.eval();
        return;
      }

      // load contexts in job order
      for (int j = 0; j < int(jobs.size()); ++j) {
        const int ctx = j % kContexts;
        if (loaded[ctx] >= j) continue;
        if (loaded[ctx] >= 0 && !job_done[loaded[ctx]]) continue;
        if (j >= kContexts && !job_done[j - kContexts]) continue;
        load_context(ctx, jobs[j]);
        loaded[ctx] = j;
      }

      // hold both streams at the next pause until it has been served
      const bool pausing = pause < pauses.size();
      const bool feeding = !pausing || phase == PausePhase::kFeed;
      const size_t chan_limit = pausing ? pauses[pause].chan : chan_items_.size();
      const size_t re_limit = pausing ? pauses[pause].re : re_items_.size();

      // present inputs, holding each until it is taken
      if (!chan_presenting && feeding && chan_next < chan_limit &&
          loaded[chan_items_[chan_next].hdr.ctx] == chan_items_[chan_next].job &&
          !unit_.chance(pacing.chan_gap))
        chan_presenting = true;
      if (!re_presenting && feeding && re_next < re_limit &&
          loaded[re_items_[re_next].hdr.ctx] == re_items_[re_next].job &&
          !unit_.chance(pacing.re_gap))
        re_presenting = true;
      drive_chan(chan_presenting ? &chan_items_[chan_next] : nullptr);
      drive_re(re_presenting ? &re_items_[re_next] : nullptr);
      const bool ready = !unit_.chance(pacing.stall);
      top().rot_ready = ready;
      top().gate_open = open;
      unit_.eval();
      if (re_next > out_next)
        unit_.check(top().busy, "busy low with %zu REs in the unit", re_next - out_next);
      if (held_total > 0)
        unit_.check(top().busy, "busy low with %d groups or channel markers in the unit",
                    held_total);
      if (plan && partial_total > 0 && !top().busy && open) {
        if (partial_idle++ == 0) partial_idle_first = unit_.cycle();
      }

      // A closed gate gives the unit no clock edge, so nothing may move and
      // busy, which held the gate open, must stay low.
      if (!open) {
        ++closed_cycles;
        unit_.check(!top().chan_ready && !top().re_ready,
                    "rd_qr_chan_ready or rd_qr_re_ready high with the gate closed");
        unit_.check(!top().rot_valid, "qr_disp_valid high with the gate closed");
        unit_.check(!top().busy, "busy high with the gate closed");
      }

      bool moved = false;
      if (open && top().rot_valid) {
        const RotItem seen = read_output();
        if (was_stalled)
          unit_.check(seen == stalled_item, "rot item changed while stalled");
        if (ready) {
          moved = true;
          compare(seen, out_next);
          re_out_cycle_.push_back(unit_.cycle() - start);
          const ReItem& left = re_items_[out_next];
          if (left.hdr.marker) {
            held_total -= held[left.job];
            held[left.job] = 0;
            if (partial[left.job]) --partial_total;
            partial[left.job] = false;
            job_done[left.job] = true;
            ++jobs_done;
            unit_.note("job %d (ctx %d) complete, %d of %zu", left.job, left.hdr.ctx, jobs_done,
                       jobs.size());
          } else if (left.needs_qr && left.group >= 0 && left.group_last &&
                     held[left.job] > 0) {
            --held[left.job];
            --held_total;
          }
          ++out_next;
          while (out_next < re_items_.size() && re_items_[out_next].dropped) ++out_next;
          was_stalled = false;
        } else {
          was_stalled = true;
          stalled_item = seen;
        }
      } else if (open) {
        unit_.check(!was_stalled, "rot_valid dropped before the item was taken");
        was_stalled = false;
      }
      if (open && chan_presenting && top().chan_ready) {
        moved = true;
        const ChanItem& taken = chan_items_[chan_next];
        if (taken.layer_last && !taken.hdr.marker)
          group_accept_cycle_.push_back(unit_.cycle() - start);
        const JobSpec& spec = jobs[taken.job];
        if (!spec.linear && spec.layers != 1) {
          if (!taken.hdr.marker && taken.layer == 0) {
            partial[taken.job] = true;
            ++partial_total;
          }
          if (taken.hdr.marker || taken.layer_last) {
            ++held[taken.job];
            ++held_total;
          }
          if (taken.layer_last) {
            partial[taken.job] = false;
            --partial_total;
          }
        }
        ++chan_next;
        chan_presenting = false;
      }
      if (open && re_presenting && top().re_ready) {
        moved = true;
        ++re_next;
        re_presenting = false;
      }
      idle = moved ? 0 : idle + 1;
      if (idle > kIdleLimit) {
        unit_.fail("no transfer for %d cycles: chan %zu/%zu, re %zu/%zu, rot %zu/%zu",
                   kIdleLimit, chan_next, chan_items_.size(), re_next, re_items_.size(),
                   out_next, re_items_.size());
        break;
      }
      const bool wake = top().chan_valid || top().re_valid;
      const bool busy = top().busy;
      if (open && !unit_.tick()) break;

      // serve the pause
      bool reopen = false;
      bool not_fed = false;
      if (pausing) {
        const Pause& now = pauses[pause];
        ++phase_cycles;
        switch (phase) {
          case PausePhase::kFeed:
            if (chan_next == now.chan && re_next == now.re && out_next >= re_next &&
                !chan_presenting && !re_presenting) {
              phase = now.within_group ? PausePhase::kQuiet : PausePhase::kDrain;
              phase_cycles = 0;
            }
            break;
          case PausePhase::kDrain:
            not_fed = now.forced;
            if (!busy) {
              phase = PausePhase::kQuiet;
              phase_cycles = 0;
            } else if (phase_cycles > kDrainLimit) {
              unit_.fail("busy still high %d cycles after every item left, at pause %zu",
                         kDrainLimit, pause);
              phase = PausePhase::kQuiet;
              phase_cycles = 0;
            }
            break;
          case PausePhase::kQuiet:
            not_fed = now.forced;
            if (now.forced ? (!open && phase_cycles >= now.quiet) : phase_cycles >= now.quiet) {
              phase = now.forced ? PausePhase::kReopen : PausePhase::kFeed;
              phase_cycles = 0;
              if (!now.forced) ++pause;
            }
            if (now.forced && open && phase_cycles > kDrainLimit) {
              unit_.fail("the gate of an idle unit did not close at pause %zu", pause);
              phase = PausePhase::kReopen;
            }
            break;
          case PausePhase::kReopen:
            // Feed only after a cycle that saw the registered open state.
            reopen = true;
            if (open) {
              phase = PausePhase::kFeed;
              phase_cycles = 0;
              ++pause;
            }
            break;
        }
      }

      // registered open state of the gate for the next cycle
      if (!plan) continue;
      if (wake || busy || reopen) {
        gate_idle = 0;
        open = true;
      } else if (open && (not_fed || ++gate_idle >= plan->idle_limit)) {
        open = false;
        gate_idle = 0;
        ++closures;
        if (re_next > 0 && !re_items_[re_next - 1].hdr.marker) ++mid_job_closures;
        if (partial_total > 0) ++partial_closures;
      }
    }

    // The unit must go idle once everything has left.
    drive_chan(nullptr);
    drive_re(nullptr);
    top().gate_open = 1;
    for (int i = 0; i < 20 && !unit_.stopped(); ++i) {
      unit_.eval();
      unit_.check(!top().rot_valid, "rot item beyond the last RE");
      unit_.tick();
    }
    unit_.eval();
    unit_.check(!top().busy, "busy still high after every item has left");
    unit_.note("%zu rot items checked, %zu groups decomposed", out_next, groups_.size());
    if (plan) {
      unit_.check(partial_idle == 0,
                  "busy low on %d open cycles with the columns of an unfinished group in the "
                  "unit, first at cycle %llu",
                  partial_idle, (unsigned long long)partial_idle_first);
      unit_.note("RESULT PM_IDLE %d: gate closed %d times (%d within a job, %d on an unfinished "
                 "group), for %d cycles, %zu pauses",
                 plan->idle_limit, closures, mid_job_closures, partial_closures, closed_cycles,
                 pauses.size());
      gate_closures_ += closures;
      gate_mid_job_closures_ += mid_job_closures;
    }
  }

  void compare(const RotItem& seen, size_t index) {
    const ReItem& re = re_items_[index];
    const RotItem expected = expected_item(re);
    expected_log_.push_back(re);
    if (!unit_.check(seen == expected, "rot item %zu (job %d, %s %d) differs", index, re.job,
                     re.hdr.marker ? "marker" : "subcarrier", re.subcarrier)) {
      char seen_text[512];
      char expected_text[512];
      describe(seen, seen_text, sizeof seen_text);
      describe(expected, expected_text, sizeof expected_text);
      unit_.note("seen     %s", seen_text);
      unit_.note("expected %s", expected_text);
    }

    // keep what the port gave for the NumPy checks
    if (re.group >= 0 && !re.hdr.marker) {
      Group& group = groups_[re.group];
      if (!group.seen) {
        group.seen = true;
        group.perm = seen.perm;
        group.r_diag = seen.r_diag;
        group.r_diag_inv = seen.r_diag_inv;
        group.r_off_re = seen.r_off_re;
        group.r_off_im = seen.r_off_im;
      } else {
        unit_.check(group.perm == seen.perm && group.r_diag == seen.r_diag &&
                        group.r_off_re == seen.r_off_re && group.r_off_im == seen.r_off_im,
                    "triangle changed within a group at rot item %zu", index);
      }
      std::array<int32_t, 2 * kLayersMax> y{};
      for (int k = 0; k < kLayersMax; ++k) {
        y[2 * k] = seen.y_re[k];
        y[2 * k + 1] = seen.y_im[k];
      }
      group.seen_y.push_back(y);
      std::array<int32_t, 2 * kAntennas> received{};
      for (int a = 0; a < kAntennas; ++a) {
        received[2 * a] = re.y_re[a];
        received[2 * a + 1] = re.y_im[a];
      }
      group.seen_in.push_back(received);
    }
  }

  // one JSON line per decomposition, with the values the port gave
  void write_dump() {
    if (unit_.dump_path().empty()) return;
    FILE* file = std::fopen(unit_.dump_path().c_str(), "w");
    if (!file) {
      std::printf("FAIL cannot write %s\n", unit_.dump_path().c_str());
      return;
    }
    archive_groups();
    for (const Group& group : archive_) {
      std::fprintf(file, "{\"layers\": %d, \"antennas\": %d, \"h\": [", group.layers,
                   kBuildAntennas);
      for (int a = 0; a < kBuildAntennas; ++a)
        for (int l = 0; l < group.layers; ++l)
          std::fprintf(file, "%s[%lld, %lld]", (a || l) ? ", " : "",
                       (long long)group.channel.h_re[a][l], (long long)group.channel.h_im[a][l]);
      std::fprintf(file, "], \"perm\": [%d, %d, %d, %d]", group.perm[0], group.perm[1],
                   group.perm[2], group.perm[3]);
      std::fprintf(file, ", \"r_diag\": [%d, %d, %d, %d]", group.r_diag[0], group.r_diag[1],
                   group.r_diag[2], group.r_diag[3]);
      std::fprintf(file, ", \"r_diag_inv\": [%d, %d, %d, %d], \"r_off\": [", group.r_diag_inv[0],
                   group.r_diag_inv[1], group.r_diag_inv[2], group.r_diag_inv[3]);
      for (int i = 0; i < kOffDiag; ++i)
        std::fprintf(file, "%s[%d, %d]", i ? ", " : "", group.r_off_re[i], group.r_off_im[i]);
      std::fprintf(file, "], \"res\": [");
      for (size_t r = 0; r < group.seen_y.size(); ++r) {
        std::fprintf(file, "%s{\"y\": [", r ? ", " : "");
        for (int a = 0; a < kBuildAntennas; ++a)
          std::fprintf(file, "%s[%d, %d]", a ? ", " : "", group.seen_in[r][2 * a],
                       group.seen_in[r][2 * a + 1]);
        std::fprintf(file, "], \"y_rot\": [");
        for (int k = 0; k < kLayersMax; ++k)
          std::fprintf(file, "%s[%d, %d]", k ? ", " : "", group.seen_y[r][2 * k],
                       group.seen_y[r][2 * k + 1]);
        std::fprintf(file, "]}");
      }
      std::fprintf(file, "]}\n");
    }
    std::fclose(file);
  }

  // keep the decompositions that reached the port for the dump
  void archive_groups() {
    for (Group& group : groups_)
      if (group.seen) archive_.push_back(group);
    groups_.clear();
  }

  tb::Unit<Vtb_qr_top> unit_;
  std::vector<Group> archive_;
  std::vector<ChanItem> chan_items_;
  std::vector<ReItem> re_items_;
  std::vector<Group> groups_;
  std::vector<ReItem> expected_log_;
  std::vector<uint64_t> group_accept_cycle_;
  std::vector<uint64_t> re_out_cycle_;
  int gate_closures_ = 0;
  int gate_mid_job_closures_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  QrBench bench(argc, argv);
  return bench.run();
}
