// aly_idft testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "Vtb_idft_top.h"
#include "aly_idft.h"
#include "tb_unit.h"

namespace {

constexpr int kLayersMax = 4;
constexpr int kContexts = 8;
constexpr int kSymbolsMax = 14;
constexpr int kStatusOk = 0;
constexpr int kStatusInvalid = 1;
constexpr int kStatusReadError = 2;
constexpr int kStatusAborted = 4;
constexpr int64_t kFullScale = (int64_t(1) << 17) - 1;
constexpr int kIdleLimit = 200000;
const double kBound = std::ldexp(1.0, -9);

// largest layer count of a size within the load limit
int layers_limit(int m) { return std::min(kLayersMax, aly_model::kIdftLoadMax / m); }

enum class Data { kUniform, kGauss, kQam, kSaturated, kImpulse, kTone, kZero };

const char* data_name(Data kind) {
  switch (kind) {
    case Data::kUniform:
      return "uniform";
    case Data::kGauss:
      return "gauss";
    case Data::kQam:
      return "qam";
    case Data::kSaturated:
      return "saturated";
    case Data::kImpulse:
      return "impulse";
    case Data::kTone:
      return "tone";
    default:
      return "zero";
  }
}

enum class Gate { kOpen, kRandom, kBetween };

struct Pacing {
  double gap = 0.0;
  double stall = 0.0;
  Gate gate = Gate::kOpen;
};

struct JobSpec {
  int prb = 1;
  int layers = 1;
  int symbols = 1;
  int first_symbol = 0;
  std::vector<Data> kinds = {Data::kUniform};
  int status = kStatusOk;
  int field = 0;
  // An aborted job stops after cut_symbol whole symbols and cut_items
  // items of the next; cut_items equal to M ends on a whole symbol.
  bool aborted = false;
  int cut_symbol = 0;
  int cut_items = 0;
  // hold the marker until the job's last whole symbol drains
  bool wait_drain = false;
  // or until the whole symbol before that has at most this many items to go
  int marker_tail = -1;
};

struct Header {
  bool marker = false;
  int status = kStatusOk;
  int field = 0;
  int ctx = 0;
  int symbol = 0;
  bool first = false;
  bool last = false;

  bool operator==(const Header& other) const {
    return marker == other.marker && status == other.status && field == other.field &&
           ctx == other.ctx && symbol == other.symbol && first == other.first &&
           last == other.last;
  }
};

struct Symbol {
  int job = 0;
  int ctx = 0;
  int index = 0;
  int m = 12;
  int layers = 1;
  int sent = 0;
  Header hdr;
  std::array<Data, kLayersMax> kind{};
  std::array<std::vector<int64_t>, kLayersMax> x_re;
  std::array<std::vector<int64_t>, kLayersMax> x_im;
  std::array<std::vector<int64_t>, kLayersMax> z_re;
  std::array<std::vector<int64_t>, kLayersMax> z_im;
  std::array<int, kLayersMax> exponent{};
  bool modelled = false;
  bool aborted_job = false;
  // what the port gave
  std::array<std::vector<int64_t>, kLayersMax> seen_re;
  std::array<std::vector<int64_t>, kLayersMax> seen_im;
  std::array<int, kLayersMax> seen_exponent{};
  // progress at the ports
  int received = 0;
  bool started = false;
  bool dropped = false;
  bool finished = false;
  int out_next = 0;
  uint64_t first_in = 0;
  uint64_t last_in = 0;
  uint64_t last_out = 0;
};

// one input item, or one entry of the expected output order
struct InItem {
  int job = 0;
  Header hdr;
  int symbol = -1;
  int subcarrier = 0;
  int entry = 0;
  int wait_symbol = -1;
  int wait_tail = -1;
};

struct Entry {
  int job = 0;
  bool marker = false;
  int symbol = -1;
  Header hdr;
  bool accepted = false;
  uint64_t accept_cycle = 0;
  bool done = false;
};

struct TimeItem {
  Header hdr;
  int sample = 0;
  std::array<int32_t, kLayersMax> z_re{};
  std::array<int32_t, kLayersMax> z_im{};
  std::array<int, kLayersMax> exponent{};

  bool operator==(const TimeItem& other) const {
    return hdr == other.hdr && sample == other.sample && z_re == other.z_re &&
           z_im == other.z_im && exponent == other.exponent;
  }
};

struct RunOptions {
  bool reset_first = true;
  // reset this many cycles after the given symbol's last item is accepted
  int reset_symbol = -1;  // index among the run's symbols
  int reset_delay = 0;
  // count the delay from the symbol's first output instead
  bool reset_draining = false;
};

class IdftBench {
 public:
  IdftBench(int argc, char** argv) : unit_(argc, argv) {}

  int run() {
    unit_.set_budget(40000000);
    return unit_.run({
        {"idft_sizes", [this] { test_sizes(); }},
        {"idft_corners", [this] { test_corners(); }},
        {"idft_mixed", [this] { test_mixed(); }},
        {"idft_abort", [this] { test_abort(); }},
        {"idft_gate", [this] { test_gate(); }},
        {"idft_reset", [this] { test_reset(); }},
        {"idft_cycles", [this] { test_cycles(); }},
    });
  }

 private:
  Vtb_idft_top& top() { return unit_.top(); }

  std::vector<Data> random_data() { return {Data::kUniform, Data::kGauss, Data::kQam}; }

  JobSpec random_job(int m) {
    JobSpec job;
    job.prb = m / 12;
    job.layers = int(unit_.range(1, layers_limit(m)));
    job.symbols = int(unit_.range(1, 2));
    job.first_symbol = int(unit_.range(0, kSymbolsMax - job.symbols));
    job.kinds = random_data();
    return job;
  }

  int random_size() {
    const auto& sizes = aly_model::idft_sizes();
    return sizes[unit_.range(0, int64_t(sizes.size()) - 1)];
  }

  // every size once, in random order, random layers and data
  void test_sizes() {
    std::vector<int> sizes = aly_model::idft_sizes();
    std::shuffle(sizes.begin(), sizes.end(), unit_.random());
    std::vector<JobSpec> jobs;
    for (int m : sizes) jobs.push_back(random_job(m));
    run_jobs(jobs, Pacing{0.2, 0.2, Gate::kOpen});
    check_coverage(aly_model::idft_sizes().size());
    report_errors();
  }

  // full-scale, saturated, impulse, tone and zero layers at the layer limit
  void test_corners() {
    const std::vector<int> sizes = {12, 24, 36, 60, 96, 180, 300, 540, 1200, 1536, 2400, 3240};
    const std::vector<std::vector<Data>> sets = {
        {Data::kSaturated},
        {Data::kUniform, Data::kSaturated},
        {Data::kImpulse, Data::kTone, Data::kSaturated, Data::kZero},
        {Data::kTone, Data::kImpulse},
    };
    std::vector<JobSpec> jobs;
    for (int m : sizes) {
      for (const auto& kinds : sets) {
        JobSpec job;
        job.prb = m / 12;
        job.layers = layers_limit(m);
        job.symbols = 1;
        job.first_symbol = int(unit_.range(0, kSymbolsMax - 1));
        job.kinds = kinds;
        jobs.push_back(job);
      }
    }
    run_jobs(jobs, Pacing{0.1, 0.3, Gate::kOpen});
    int impulses = 0;
    int tones = 0;
    int zeros = 0;
    int saturated = 0;
    for (const Symbol& symbol : current_)
      for (int l = 0; l < symbol.layers && symbol.finished; ++l) {
        impulses += symbol.kind[l] == Data::kImpulse;
        tones += symbol.kind[l] == Data::kTone;
        zeros += symbol.kind[l] == Data::kZero;
        saturated += symbol.kind[l] == Data::kSaturated;
      }
    unit_.note("checked %d impulse, %d tone, %d zero and %d saturated layers", impulses, tones,
               zeros, saturated);
    unit_.check(impulses > 0 && tones > 0 && zeros > 0 && saturated > 0,
                "a corner kind was never checked");
    report_errors();
  }

  // 1 PRB beside 270 PRB in both orders with no gaps, then random sizes
  void test_mixed() {
    std::vector<JobSpec> jobs;
    for (int order = 0; order < 2; ++order) {
      for (int i = 0; i < 2; ++i) {
        const bool small = (i == 0) == (order == 0);
        JobSpec job = random_job(small ? 12 : 3240);
        job.layers = small ? int(unit_.range(1, 4)) : 1;
        job.symbols = 2;
        job.first_symbol = 3;
        jobs.push_back(job);
      }
    }
    run_jobs(jobs, Pacing{0.0, 0.0, Gate::kOpen});
    unit_.check(symbols_finished() == 8, "%d of 8 mixed-size symbols finished",
                symbols_finished());
    jobs.clear();
    for (int i = 0; i < 16; ++i) {
      JobSpec job = random_job(random_size());
      job.symbols = int(unit_.range(1, 3));
      job.first_symbol = int(unit_.range(0, kSymbolsMax - job.symbols));
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.05, 0.1, Gate::kOpen});
    report_errors();
  }

  // ABORTED markers mid-fill and after whole symbols, between normal jobs
  void test_abort() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 24; ++i) {
      const int m = i % 4 == 0 ? 3240 : random_size();
      JobSpec job = random_job(m);
      job.symbols = int(unit_.range(1, 3));
      job.first_symbol = int(unit_.range(0, kSymbolsMax - job.symbols));
      if (i % 2 == 1) {
        job.aborted = true;
        job.cut_symbol = int(unit_.range(0, job.symbols - 1));
        const int kind = int(unit_.range(0, 3));
        if (kind == 0) job.cut_items = 0;
        if (kind == 1) job.cut_items = int(unit_.range(1, m - 1));
        if (kind >= 2) job.cut_items = m;
        if (i % 6 == 5) {
          job.wait_drain = true;
          if (job.cut_symbol == 0) job.cut_items = m;
        }
      } else if (i % 8 == 2) {
        job.status = kStatusReadError;
      } else if (i % 8 == 6) {
        job.status = kStatusInvalid;
        job.field = int(unit_.range(1, 10));
        job.symbols = 0;
      }
      jobs.push_back(job);
    }
    const Pacing pacing{unit_.chance(0.5) ? 0.0 : 0.2, 0.2, Gate::kOpen};
    run_jobs(jobs, pacing);
    int dropped = 0;
    int drained = 0;
    for (const Symbol& symbol : current_) {
      dropped += symbol.dropped;
      drained += symbol.finished && symbol.aborted_job;
    }

    // Abort while the drain moves from one symbol to the next. Heavy
    // backpressure lets the second symbol finish its transform first.
    jobs.clear();
    for (int i = 0; i < 16; ++i) {
      JobSpec job = random_job(aly_model::idft_sizes()[unit_.range(0, 15)]);
      job.symbols = 2;
      job.first_symbol = int(unit_.range(0, kSymbolsMax - 2));
      job.aborted = true;
      job.cut_symbol = 1;
      job.cut_items = 12 * job.prb;
      job.marker_tail = int(unit_.range(0, 8));
      jobs.push_back(job);
    }
    run_jobs(jobs, Pacing{0.0, 0.8, Gate::kOpen});
    int second_dropped = 0;
    for (const Symbol& symbol : current_) second_dropped += symbol.dropped;
    unit_.note("%d symbols dropped, %d of aborted jobs drained", dropped, drained);
    unit_.note("%d second symbols dropped at the hand-over, %d drained", second_dropped,
               16 - second_dropped);
    unit_.check(dropped > 0, "no symbol was dropped by an abort");
    unit_.check(drained > 0, "no symbol that was draining at an abort drained");
    report_errors();
  }

  // gate_open low at random and between symbols
  void test_gate() {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 12; ++i) jobs.push_back(random_job(random_size()));
    run_jobs(jobs, Pacing{0.2, 0.2, Gate::kBetween});
    jobs.clear();
    for (int i = 0; i < 12; ++i) jobs.push_back(random_job(random_size()));
    run_jobs(jobs, Pacing{0.1, 0.2, Gate::kRandom});
    unit_.check(gate_closed_cycles_ > 0, "gate_open was never low");
    unit_.note("gate_open low on %llu cycles", (unsigned long long)gate_closed_cycles_);
    report_errors();
  }

  // reset while a symbol is in the transform, then new symbols
  void test_reset() {
    for (int round = 0; round < 3 && !unit_.stopped(); ++round) {
      std::vector<JobSpec> jobs;
      for (int i = 0; i < 4; ++i) {
        JobSpec job = random_job(i == 1 ? 3240 : random_size());
        job.symbols = 2;
        job.first_symbol = 0;
        jobs.push_back(job);
      }
      RunOptions options;
      options.reset_first = round == 0;
      options.reset_symbol = int(unit_.range(1, 4));
      options.reset_draining = round == 1;
      options.reset_delay = int(unit_.range(1, round == 1 ? 12 : 40));
      run_jobs(jobs, Pacing{0.1, 0.2, Gate::kOpen}, options);
    }
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 6; ++i) jobs.push_back(random_job(random_size()));
    RunOptions options;
    options.reset_first = false;
    run_jobs(jobs, Pacing{0.2, 0.2, Gate::kOpen}, options);
    unit_.check(symbols_finished() > 0, "no symbol finished after the resets");
  }

  // Time one symbol alone and ten back to back at every size, at the
  // largest layer count, with no gaps and no backpressure. The interval is
  // taken over the last six, once the banks are in their steady state.
  void test_cycles() {
    size_t timed = 0;
    int exact = 0;
    for (int m : aly_model::idft_sizes()) {
      if (unit_.stopped()) break;
      JobSpec job;
      job.prb = m / 12;
      job.layers = layers_limit(m);
      job.kinds = random_data();
      job.symbols = 1;
      std::vector<JobSpec> one = {job};
      run_jobs(one, Pacing{0.0, 0.0, Gate::kOpen});
      if (current_.empty() || !current_[0].finished) break;
      const double latency = double(current_[0].last_out - current_[0].first_in);
      const double tail = double(current_[0].last_out - current_[0].last_in);

      job.symbols = 10;
      std::vector<JobSpec> train = {job};
      RunOptions options;
      options.reset_first = false;
      run_jobs(train, Pacing{0.0, 0.0, Gate::kOpen}, options);
      if (current_.size() != 10 || !current_[9].finished) break;
      const double interval = double(current_[9].last_out - current_[3].last_out) / 6.0;
      const double fill = double(current_[9].last_in - current_[3].last_in) / 6.0;
      const int passes = aly_model::idft_passes(m);
      unit_.note("RESULT size %4d layers %d passes %d: %.0f cycles first input to last output, "
                 "%.0f last input to last output, %.1f per symbol back to back (input side "
                 "%.1f, %.0f at 4 points per cycle per pass)",
                 m, job.layers, passes, latency, tail, interval, fill,
                 double(passes * job.layers * m) / 4.0);
      ++timed;

      // compare with the stated counts; slower fails, faster is reported
      const Stated stated = stated_cycles(m, job.layers);
      unit_.check(interval <= stated.interval + 1e-9,
                  "size %d: interval %.1f above the stated %.1f", m, interval, stated.interval);
      unit_.check(tail <= stated.tail, "size %d: last input to last output %.0f above the stated %.0f",
                  m, tail, stated.tail);
      unit_.check(latency <= stated.tail + m - 1,
                  "size %d: first input to last output %.0f above the stated %.0f", m, latency,
                  stated.tail + m - 1);
      if (interval == stated.interval && tail == stated.tail)
        ++exact;
      else
        unit_.note("size %d: faster than stated (interval %.1f, tail %.0f)", m, stated.interval,
                   stated.tail);
    }
    unit_.check(timed == aly_model::idft_sizes().size(), "only %zu of 53 sizes timed", timed);
    unit_.note("RESULT %d sizes exactly at the stated counts", exact);
  }

  // Cycle counts as units/aly_idft.rst states them: the issue time C, the
  // transform T as C plus the pass overhead, the last sample M + 4 cycles
  // after the last write, and a bank cycle of fill, transform and drain
  // (M + 3) shared by two banks. The document gives 58 cycles for the
  // transform of 12 at 4 layers, where segments wait for their layer.
  struct Stated {
    double transform = 0.0;
    double tail = 0.0;
    double interval = 0.0;
  };

  static Stated stated_cycles(int m, int layers) {
    const aly_model::IdftPlan plan = aly_model::idft_plan(m);
    double issue = 0.0;
    double overhead = 0.0;
    bool radix_two = false;
    for (int r : plan.radices) {
      issue += double(layers * r * ((m + 4 * r - 1) / (4 * r)));
      overhead += double(r + 13);
      radix_two = radix_two || r == 2;
    }
    Stated stated;
    if (layers == 1)
      stated.transform = issue + overhead + 3.0;
    else if (m == 12 && layers == 4)
      stated.transform = 58.0;
    else
      stated.transform = issue + double(plan.passes() * layers + plan.radices.back() + 15) +
                         (radix_two ? 1.0 : 0.0);
    stated.tail = stated.transform + m + 4;
    stated.interval = std::max(stated.transform, (2.0 * m + stated.transform + 3.0) / 2.0);
    return stated;
  }

  // build the input items, expected entries and model results of every job
  void build_streams(const std::vector<JobSpec>& jobs) {
    for (int j = 0; j < int(jobs.size()); ++j) {
      const JobSpec& spec = jobs[j];
      const int ctx = j % kContexts;
      const int m = 12 * spec.prb;
      const int whole = spec.aborted ? spec.cut_symbol : spec.symbols;
      for (int s = 0; s <= whole && s < spec.symbols; ++s) {
        int items = m;
        if (s == whole) {
          if (!spec.aborted || spec.cut_items == 0) break;
          items = spec.cut_items;
        }
        Symbol symbol;
        symbol.job = j;
        symbol.ctx = ctx;
        symbol.index = spec.first_symbol + s;
        symbol.m = m;
        symbol.layers = spec.layers;
        symbol.sent = items;
        symbol.aborted_job = spec.aborted;
        symbol.hdr.ctx = ctx;
        symbol.hdr.symbol = symbol.index;
        for (int l = 0; l < spec.layers; ++l) {
          symbol.kind[l] = spec.kinds[unit_.range(0, int64_t(spec.kinds.size()) - 1)];
          make_layer(symbol.kind[l], m, symbol.x_re[l], symbol.x_im[l]);
        }
        const int index = int(current_.size());
        current_.push_back(symbol);
        Entry entry;
        entry.job = j;
        entry.symbol = index;
        entry.hdr = symbol.hdr;
        entries_.push_back(entry);
        for (int k = 0; k < items; ++k) {
          InItem item;
          item.job = j;
          item.hdr = symbol.hdr;
          item.hdr.first = k == 0;
          item.hdr.last = k == m - 1;
          item.symbol = index;
          item.subcarrier = k;
          item.entry = int(entries_.size()) - 1;
          in_items_.push_back(item);
        }
      }
      Entry marker;
      marker.job = j;
      marker.marker = true;
      marker.hdr.marker = true;
      marker.hdr.status = spec.aborted ? kStatusAborted : spec.status;
      marker.hdr.field = spec.field;
      marker.hdr.ctx = ctx;
      marker.hdr.symbol = std::max(0, spec.first_symbol + spec.symbols - 1);
      entries_.push_back(marker);
      InItem item;
      item.job = j;
      item.hdr = marker.hdr;
      item.entry = int(entries_.size()) - 1;
      if (spec.wait_drain || spec.marker_tail >= 0) {
        int skip = spec.marker_tail >= 0 ? 1 : 0;
        for (int e = item.entry - 1; e >= 0 && entries_[e].job == j; --e)
          if (current_[entries_[e].symbol].sent == m && skip-- == 0) {
            item.wait_symbol = entries_[e].symbol;
            item.wait_tail = spec.marker_tail;
            break;
          }
      }
      in_items_.push_back(item);
    }
  }

  void make_layer(Data kind, int m, std::vector<int64_t>& re, std::vector<int64_t>& im) {
    re.assign(m, 0);
    im.assign(m, 0);
    const int64_t k0 = unit_.range(0, m - 1);
    for (int k = 0; k < m; ++k) {
      switch (kind) {
        case Data::kUniform:
          re[k] = unit_.range(-kFullScale, kFullScale);
          im[k] = unit_.range(-kFullScale, kFullScale);
          break;
        case Data::kGauss:
          re[k] = std::clamp<int64_t>(std::llround(unit_.gauss() * kFullScale / 4.0), -kFullScale,
                                      kFullScale);
          im[k] = std::clamp<int64_t>(std::llround(unit_.gauss() * kFullScale / 4.0), -kFullScale,
                                      kFullScale);
          break;
        case Data::kQam:
          re[k] = (2 * unit_.range(0, 15) - 15) * 1260;
          im[k] = (2 * unit_.range(0, 15) - 15) * 1260;
          break;
        case Data::kSaturated:
          re[k] = unit_.chance(0.5) ? kFullScale : -kFullScale;
          im[k] = unit_.chance(0.5) ? kFullScale : -kFullScale;
          break;
        case Data::kImpulse:
          if (k == 0) {
            re[k] = 65536;
            im[k] = -32768;
          }
          break;
        case Data::kTone:
          if (k == k0) {
            re[k] = kFullScale;
            im[k] = -kFullScale / 3;
          }
          break;
        case Data::kZero:
          break;
      }
    }
  }

  void model_symbol(Symbol& symbol) {
    if (symbol.modelled) return;
    for (int l = 0; l < symbol.layers; ++l)
      symbol.exponent[l] = aly_model::idft_layer<int64_t>(symbol.x_re[l], symbol.x_im[l],
                                                          symbol.z_re[l], symbol.z_im[l]);
    symbol.modelled = true;
  }

  TimeItem expected_item(Symbol& symbol, int t) {
    model_symbol(symbol);
    TimeItem item;
    item.hdr = symbol.hdr;
    item.hdr.first = t == 0;
    item.hdr.last = t == symbol.m - 1;
    item.sample = t;
    for (int l = 0; l < symbol.layers; ++l) {
      item.z_re[l] = int32_t(symbol.z_re[l][t]);
      item.z_im[l] = int32_t(symbol.z_im[l][t]);
      item.exponent[l] = symbol.exponent[l];
    }
    return item;
  }

  TimeItem read_output() {
    TimeItem item;
    item.hdr.marker = top().time_marker;
    item.hdr.status = top().time_status;
    item.hdr.field = top().time_field;
    item.hdr.ctx = top().time_ctx;
    item.hdr.symbol = top().time_symbol;
    item.hdr.first = top().time_symbol_first;
    item.hdr.last = top().time_symbol_last;
    item.sample = top().time_sample;
    for (int l = 0; l < kLayersMax; ++l) {
      item.z_re[l] = tb::sign_extend(top().time_z_re[l], 18);
      item.z_im[l] = tb::sign_extend(top().time_z_im[l], 18);
      item.exponent[l] = top().time_exponent[l];
    }
    return item;
  }

  static void describe(const TimeItem& item, char* text, size_t size) {
    std::snprintf(text, size,
                  "hdr(m%d s%d f%d c%d sym%d first%d last%d) t%d z (%d,%d) (%d,%d) (%d,%d) "
                  "(%d,%d) e %d %d %d %d",
                  item.hdr.marker, item.hdr.status, item.hdr.field, item.hdr.ctx, item.hdr.symbol,
                  item.hdr.first, item.hdr.last, item.sample, item.z_re[0], item.z_im[0],
                  item.z_re[1], item.z_im[1], item.z_re[2], item.z_im[2], item.z_re[3],
                  item.z_im[3], item.exponent[0], item.exponent[1], item.exponent[2],
                  item.exponent[3]);
  }

  // Draw the fields the unit must not use. They change with every new item
  // and on idle cycles, and hold while an item waits.
  void draw_unused() {
    for (int l = 0; l < kLayersMax; ++l) {
      unused_bias_[l] = uint32_t(unit_.range(0, 0x3FFFF));
      unused_gain_[l] = uint32_t(unit_.range(0, 0x3FFFF));
      unused_re_[l] = unit_.range(-kFullScale, kFullScale);
      unused_im_[l] = unit_.range(-kFullScale, kFullScale);
    }
  }

  void drive_input(const InItem* item) {
    top().eq_valid = item != nullptr;
    const InItem blank;
    const InItem& source = item ? *item : blank;
    top().eq_marker = source.hdr.marker;
    top().eq_status = source.hdr.status;
    top().eq_field = source.hdr.field;
    top().eq_ctx = source.hdr.ctx;
    top().eq_symbol = source.hdr.symbol;
    top().eq_symbol_first = source.hdr.first;
    top().eq_symbol_last = source.hdr.last;
    top().eq_subcarrier = source.subcarrier;
    for (int l = 0; l < kLayersMax; ++l) {
      int64_t re = 0;
      int64_t im = 0;
      if (item && !source.hdr.marker) {
        const Symbol& symbol = current_[source.symbol];
        if (l < symbol.layers) {
          re = symbol.x_re[l][source.subcarrier];
          im = symbol.x_im[l][source.subcarrier];
        } else {
          re = unused_re_[l];
          im = unused_im_[l];
        }
      }
      top().eq_x_re[l] = uint32_t(re) & 0x3FFFF;
      top().eq_x_im[l] = uint32_t(im) & 0x3FFFF;
      top().eq_bias[l] = unused_bias_[l];
      top().eq_gain[l] = unused_gain_[l];
    }
  }

  void load_context(int ctx, int layers, int prb) {
    top().ctx_layers[ctx] = layers;
    top().ctx_num_prb[ctx] = prb;
  }

  int symbols_finished() const {
    int count = 0;
    for (const Symbol& symbol : current_) count += symbol.finished;
    return count;
  }

  // Run the jobs through the unit. A context is loaded for a job only after
  // the previous job on that tag has left the output.
  void run_jobs(const std::vector<JobSpec>& jobs, const Pacing& pacing,
                const RunOptions& options = RunOptions()) {
    for (Symbol& symbol : current_) {
      for (int l = 0; l < kLayersMax; ++l) {
        symbol.x_re[l].clear();
        symbol.x_im[l].clear();
        symbol.z_re[l].clear();
        symbol.z_im[l].clear();
        symbol.seen_re[l].clear();
        symbol.seen_im[l].clear();
      }
      archive_.push_back(symbol);
    }
    current_.clear();
    entries_.clear();
    in_items_.clear();
    build_streams(jobs);
    top().gate_open = 1;
    top().time_ready = 0;
    drive_input(nullptr);
    if (options.reset_first) {
      for (int c = 0; c < kContexts; ++c) load_context(c, 1, 1);
      unit_.reset(int(unit_.range(2, 8)));
      unit_.eval();
      unit_.check(!top().time_valid, "idft_white_valid high right after reset");
    }

    std::array<int, kContexts> loaded{};
    loaded.fill(-1);
    std::vector<bool> job_done(jobs.size(), false);
    size_t in_next = 0;
    size_t head = 0;
    bool presenting = false;
    bool was_stalled = false;
    TimeItem stalled_item;
    int accepted_markers = 0;
    int output_markers = 0;
    int idle = 0;
    int gate_hold = 0;
    int64_t reset_at = -1;
    const uint64_t start = unit_.cycle();

    while (head < entries_.size() && !unit_.stopped()) {
      // reset in mid-transform; readies and valid must stay low meanwhile
      if (reset_at >= 0 && int64_t(unit_.cycle()) >= reset_at) {
        const Symbol& target = current_[size_t(options.reset_symbol)];
        unit_.note("reset with symbol %d %s and %zu of %zu entries out", options.reset_symbol,
                   target.started ? "draining" : "not yet draining", head, entries_.size());
        top().rst_n = 0;
        for (int i = 0; i < 4; ++i) {
          unit_.eval();
          unit_.check(!top().eq_ready && !top().time_valid, "ready or valid high during reset");
          unit_.tick();
        }
        top().rst_n = 1;
        drive_input(nullptr);
        top().time_ready = 1;
        unit_.eval();
        unit_.check(!top().time_valid, "valid high on the first cycle after reset");
        for (int i = 0; i < 64; ++i) {
          unit_.tick();
          unit_.eval();
          unit_.check(!top().time_valid, "an item from before the reset came out");
        }
        unit_.check(!top().busy, "busy high 64 cycles after a reset with no input");
        return;
      }

      // load contexts in job order
      for (int j = 0; j < int(jobs.size()); ++j) {
        const int ctx = j % kContexts;
        if (loaded[ctx] >= j) continue;
        if (loaded[ctx] >= 0 && !job_done[loaded[ctx]]) continue;
        if (j >= kContexts && !job_done[j - kContexts]) continue;
        load_context(ctx, jobs[j].layers, jobs[j].prb);
        loaded[ctx] = j;
      }

      // gate
      bool gate = true;
      if (pacing.gate == Gate::kRandom) gate = !unit_.chance(0.1);
      if (pacing.gate == Gate::kBetween && gate_hold > 0) {
        gate = false;
        --gate_hold;
      }
      top().gate_open = gate;
      if (!gate) ++gate_closed_cycles_;

      // present input, holding each item until it is taken
      if (!presenting) draw_unused();
      if (!presenting && in_next < in_items_.size() &&
          loaded[in_items_[in_next].hdr.ctx] == in_items_[in_next].job &&
          marker_may_go(in_items_[in_next]) &&
          !unit_.chance(pacing.gap))
        presenting = true;
      drive_input(presenting ? &in_items_[in_next] : nullptr);
      const bool ready = !unit_.chance(pacing.stall);
      top().time_ready = ready;
      unit_.eval();

      if (!gate) unit_.check(!top().eq_ready, "mmse_idft_ready high with gate_open low");
      if (accepted_markers > output_markers || holds_symbol(head))
        unit_.check(top().busy, "busy low while the unit holds items");

      if (options.reset_draining && reset_at < 0 && options.reset_symbol >= 0 &&
          current_[size_t(options.reset_symbol)].started)
        reset_at = int64_t(unit_.cycle()) + options.reset_delay;

      // output: compare with the head of the expected order
      bool moved = false;
      if (top().time_valid) {
        const TimeItem seen = read_output();
        if (was_stalled) unit_.check(seen == stalled_item, "time item changed while stalled");
        head = skip_dropped(head);
        if (head >= entries_.size()) {
          char text[512];
          describe(seen, text, sizeof text);
          unit_.fail("time item beyond the last expected entry: %s", text);
          break;
        }
        Entry& entry = entries_[head];
        TimeItem expected;
        if (entry.marker) {
          expected.hdr = entry.hdr;
        } else {
          Symbol& symbol = current_[entry.symbol];
          symbol.started = true;
          expected = expected_item(symbol, symbol.out_next);
        }
        if (!entry.accepted) {
          unit_.fail("item out before its input entry %zu was accepted", head);
          break;
        }
        if (!unit_.check(entry.marker ? seen.hdr == expected.hdr : seen == expected,
                         "time item differs at entry %zu (job %d, %s)", head, entry.job,
                         entry.marker ? "marker" : "symbol")) {
          report_mismatch(entry, seen, expected);
          break;
        }
        if (ready) {
          moved = true;
          was_stalled = false;
          if (entry.marker) {
            ++output_markers;
            entry.done = true;
            job_done[entry.job] = true;
            ++head;
          } else {
            Symbol& symbol = current_[entry.symbol];
            keep_output(symbol, seen);
            if (++symbol.out_next == symbol.m) {
              symbol.finished = true;
              symbol.last_out = unit_.cycle();
              entry.done = true;
              check_accuracy(symbol);
              ++head;
            }
          }
        } else {
          was_stalled = true;
          stalled_item = seen;
        }
      } else {
        unit_.check(!was_stalled, "idft_white_valid dropped before the item was taken");
        was_stalled = false;
      }

      // input
      if (presenting && top().eq_ready) {
        moved = true;
        const InItem& item = in_items_[in_next];
        Entry& entry = entries_[item.entry];
        entry.accepted = true;
        entry.accept_cycle = unit_.cycle();
        if (item.hdr.marker) {
          ++accepted_markers;
          apply_marker(item.entry);
        } else {
          Symbol& symbol = current_[item.symbol];
          ++symbol.received;
          if (item.subcarrier == 0) symbol.first_in = unit_.cycle();
          symbol.last_in = unit_.cycle();
          if (item.hdr.last) {
            if (pacing.gate == Gate::kBetween) gate_hold = int(unit_.range(1, 30));
            if (item.symbol == options.reset_symbol && !options.reset_draining)
              reset_at = int64_t(unit_.cycle()) + options.reset_delay;
          }
        }
        ++in_next;
        presenting = false;
      }

      idle = moved ? 0 : idle + 1;
      if (idle > kIdleLimit) {
        unit_.fail("no transfer for %d cycles: input %zu/%zu, output entry %zu/%zu", kIdleLimit,
                   in_next, in_items_.size(), head, entries_.size());
        break;
      }
      unit_.tick();
    }

    // the unit must go idle once everything has left
    drive_input(nullptr);
    top().gate_open = 1;
    for (int i = 0; i < 40 && !unit_.stopped(); ++i) {
      unit_.eval();
      unit_.check(!top().time_valid, "time item beyond the last entry");
      unit_.tick();
    }
    unit_.eval();
    unit_.check(!top().busy, "busy still high after every item has left");
    unit_.note("%d of %zu symbols out, %d markers, in %llu cycles", symbols_finished(),
               current_.size(), output_markers, (unsigned long long)(unit_.cycle() - start));
  }

  // Symbols of an ABORTED marker's context that have not started to drain
  // are dropped, and any other marker drops only an incomplete symbol.
  // A symbol counts as draining once its t = 0 item is presented.
  void apply_marker(int marker_entry) {
    const Entry& marker = entries_[marker_entry];
    int first = marker_entry;
    while (first > 0 && entries_[first - 1].job == marker.job && !entries_[first - 1].marker)
      --first;
    for (int e = first; e < marker_entry; ++e) {
      Symbol& symbol = current_[entries_[e].symbol];
      const bool incomplete = symbol.sent < symbol.m;
      if (incomplete || (marker.hdr.status == kStatusAborted && !symbol.started))
        symbol.dropped = true;
    }
  }

  bool marker_may_go(const InItem& item) const {
    if (item.wait_symbol < 0) return true;
    const Symbol& symbol = current_[item.wait_symbol];
    if (item.wait_tail < 0) return symbol.started;
    return symbol.finished || symbol.out_next >= symbol.m - item.wait_tail;
  }

  size_t skip_dropped(size_t head) {
    while (head < entries_.size() && !entries_[head].marker &&
           current_[entries_[head].symbol].dropped)
      ++head;
    return head;
  }

  // a symbol from the head on has items in the unit
  bool holds_symbol(size_t head) const {
    for (size_t e = head; e < entries_.size(); ++e) {
      const Entry& entry = entries_[e];
      if (entry.marker) continue;
      const Symbol& symbol = current_[entry.symbol];
      if (symbol.received > 0 && !symbol.dropped && !symbol.finished) return true;
    }
    return false;
  }

  void report_mismatch(const Entry& entry, const TimeItem& seen, const TimeItem& expected) {
    char seen_text[512];
    char expected_text[512];
    describe(seen, seen_text, sizeof seen_text);
    describe(expected, expected_text, sizeof expected_text);
    if (!entry.marker) {
      const Symbol& symbol = current_[entry.symbol];
      unit_.note("symbol: size %d, layers %d, ctx %d, index %d, sample %d, data %s %s %s %s",
                 symbol.m, symbol.layers, symbol.ctx, symbol.index, symbol.out_next,
                 data_name(symbol.kind[0]), data_name(symbol.kind[1]), data_name(symbol.kind[2]),
                 data_name(symbol.kind[3]));
    } else {
      unit_.note("marker accepted at cycle %llu", (unsigned long long)entry.accept_cycle);
      for (const Symbol& symbol : current_)
        if (symbol.dropped && symbol.ctx == seen.hdr.ctx && symbol.index == seen.hdr.symbol)
          unit_.note("the seen item matches dropped symbol: size %d, layers %d, ctx %d, index %d, "
                     "%d of %d items sent, its first item taken at cycle %llu, last at %llu",
                     symbol.m, symbol.layers, symbol.ctx, symbol.index, symbol.sent, symbol.m,
                     (unsigned long long)symbol.first_in, (unsigned long long)symbol.last_in);
      for (const Entry& other : entries_)
        if (!other.marker && other.job == entry.job && current_[other.symbol].finished)
          unit_.note("symbol %d of the job left at cycle %llu", current_[other.symbol].index,
                     (unsigned long long)current_[other.symbol].last_out);
    }
    unit_.note("seen     %s", seen_text);
    unit_.note("expected %s", expected_text);
  }

  // mantissas and exponents of one taken item
  void keep_output(Symbol& symbol, const TimeItem& seen) {
    for (int l = 0; l < symbol.layers; ++l) {
      if (seen.sample == 0) {
        symbol.seen_re[l].assign(symbol.m, 0);
        symbol.seen_im[l].assign(symbol.m, 0);
        symbol.seen_exponent[l] = seen.exponent[l];
      }
      symbol.seen_re[l][symbol.out_next] = seen.z_re[l];
      symbol.seen_im[l][symbol.out_next] = seen.z_im[l];
    }
  }

  // scaled output the port gave against the exact transform of the input
  void check_accuracy(const Symbol& symbol) {
    const int m = symbol.m;
    std::vector<std::complex<double>> turn(m);
    for (int q = 0; q < m; ++q) turn[q] = std::polar(1.0, 2.0 * aly_model::kIdftPi * q / m);
    for (int l = 0; l < symbol.layers; ++l) {
      if (symbol.kind[l] == Data::kZero) continue;
      double error = 0.0;
      double norm = 0.0;
      for (int t = 0; t < m; ++t) {
        std::complex<double> exact(0.0, 0.0);
        for (int k = 0; k < m; ++k)
          if (symbol.x_re[l][k] != 0 || symbol.x_im[l][k] != 0)
            exact += std::complex<double>(double(symbol.x_re[l][k]), double(symbol.x_im[l][k])) *
                     turn[(int64_t(k) * t) % m];
        const int exponent = symbol.seen_exponent[l];
        const std::complex<double> seen(std::ldexp(double(symbol.seen_re[l][t]), exponent),
                                        std::ldexp(double(symbol.seen_im[l][t]), exponent));
        error += std::norm(seen - exact);
        norm += std::norm(exact);
      }
      const double relative = std::sqrt(error / norm);
      double& worst = worst_error_[m];
      worst = std::max(worst, relative);
      unit_.check(relative <= kBound, "size %d layer %d (%s): error 2^%.2f above 2^-9", m, l,
                  data_name(symbol.kind[l]), std::log2(relative));
    }
  }

  void check_coverage(size_t sizes) {
    std::map<int, int> seen;
    for (const Symbol& symbol : current_)
      if (symbol.finished) seen[symbol.m]++;
    unit_.check(seen.size() == sizes, "%zu of %zu sizes came out", seen.size(), sizes);
  }

  void report_errors() {
    for (const auto& entry : worst_error_)
      unit_.note("RESULT size %4d: worst error 2^%.2f", entry.first, std::log2(entry.second));
  }

  tb::Unit<Vtb_idft_top> unit_;
  std::vector<Symbol> current_;
  std::vector<Symbol> archive_;
  std::vector<Entry> entries_;
  std::vector<InItem> in_items_;
  std::map<int, double> worst_error_;
  std::array<uint32_t, kLayersMax> unused_bias_{};
  std::array<uint32_t, kLayersMax> unused_gain_{};
  std::array<int64_t, kLayersMax> unused_re_{};
  std::array<int64_t, kLayersMax> unused_im_{};
  uint64_t gate_closed_cycles_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  IdftBench bench(argc, argv);
  return bench.run();
}
