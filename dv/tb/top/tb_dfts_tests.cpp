// DFT-spread top-level tests

#include <algorithm>
#include <cmath>
#include <complex>
#include <deque>
#include <iterator>
#include <memory>
#include <set>
#include <string>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

using cplx = std::complex<double>;

const uint64_t NR_SYMBOL_CYCLES = 11893;
const uint64_t LTE_SYMBOL_CYCLES = 2 * NR_SYMBOL_CYCLES;
const uint64_t DFTS_LATENCY_BUDGET = 20000;
const int LTE_PRB = 100;
const int NR_PRB = 270;
const double PI = 3.14159265358979323846;

// PRB counts of the 53 DFT-spread sizes
std::vector<int> dfts_prbs() {
  std::vector<int> prbs;
  for (int prb = 1; prb <= 270; ++prb)
    if (dfts_size_ok(12 * prb)) prbs.push_back(prb);
  return prbs;
}

// Reset, then stop at the first check unless the build has the DFT-spread path.
void start_dfts_test(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  const uint32_t build = tb.axil.rd(ALY_REG_BUILD);
  tb.check(tb.build.dfts && (build & ALY_BUILD_DFTS) != 0,
           format("DFT-spread is not built: BUILD reads 0x%08x (DFTS_EN %d), "
                  "so every DFT-spread job would be INVALID",
                  build, (build & ALY_BUILD_DFTS) ? 1 : 0));
}

// ---------------------------------------------------------------- stimulus

enum class ChannelKind { TAPPED, FLAT, SAME_COLUMNS };

struct Content {
  ChannelKind channel = ChannelKind::TAPPED;
  double snr_db = 15.0;
  bool zero_noise = false;
  int saturate_percent = 0;
  // power of two applied to y and H, and its square to the noise variance
  int scale_shift = 0;
  // seed of the content, so that a job can be written again at another scale
  uint64_t seed = 1;
};

int16_t quantize(double value, int exponent) {
  const double scaled = std::ldexp(value, -exponent);
  return (int16_t)std::max(-32768.0, std::min(32767.0, std::round(scaled)));
}

void put16(std::vector<uint8_t>& bytes, size_t offset, int16_t value) {
  bytes[offset] = (uint8_t)value;
  bytes[offset + 1] = (uint8_t)((uint16_t)value >> 8);
}

cplx qam_point(std::mt19937_64& rng, int mod) {
  static const double scale[4] = {std::sqrt(0.5), std::sqrt(0.1), std::sqrt(1.0 / 42),
                                  std::sqrt(1.0 / 170)};
  const int per_dim = 1 << (bits_per_symbol(mod) / 2);
  const int re = 2 * (int)(rng() % per_dim) - (per_dim - 1);
  const int im = 2 * (int)(rng() % per_dim) - (per_dim - 1);
  return scale[mod & 3] * cplx(re, im);
}

// Builds a job's descriptor and memory image. A DFT-spread job sends QAM
// symbols in time and spreads them with a unitary DFT over the allocation,
// so the detector's inverse transform gives them back.
Job write_job(Tb& tb, Allocator& allocator, const JobSpec& spec, const Content& content) {
  const Build& b = tb.build;
  std::mt19937_64 rng(content.seed);
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  Job job;
  job.spec = spec;
  job.desc = encode(spec);
  const int antennas = b.antennas;
  const int layers = std::max(1, std::min(spec.layers, 4));
  const int m = subcarriers(spec);
  const int g = gran_size(spec.gran);
  const int groups = m / g;
  const uint32_t record = 4 * antennas;

  // place buffers
  const uint32_t re_block = 32 + m * record;
  const uint32_t re_stride = ((re_block + 31) & ~31u) + 32 * (uint32_t)tb.uniform(0, 2);
  const uint32_t ch_block = groups * layers * record;
  const uint32_t ch_rounded = (ch_block + 31) & ~31u;
  const uint32_t ch_stride = spec.channel_reuse ? 0 : ch_rounded + 32 * (uint32_t)tb.uniform(0, 2);
  const uint32_t re_base = allocator.take(re_stride * spec.symbols, tb);
  const uint32_t ch_base =
      allocator.take(spec.channel_reuse ? ch_rounded : ch_stride * spec.symbols, tb);
  job.desc[ALY_DESC_RE_BASE] = re_base;
  job.desc[ALY_DESC_RE_STRIDE] = re_stride;
  job.desc[ALY_DESC_CH_BASE] = ch_base;
  job.desc[ALY_DESC_CH_STRIDE] = ch_stride;
  job.re_bytes_per_symbol = re_block;
  for (int c = 0; c < 2; ++c) {
    const uint32_t bytes = llr_stream_bytes(spec, c);
    if (c == 1 && !spec.two_cw) {
      job.desc[ALY_DESC_LLR_BASE1] = 32 * (uint32_t)tb.uniform(0, 1000);
      continue;
    }
    const uint32_t base = allocator.take(bytes + 64, tb);
    job.desc[ALY_DESC_LLR_BASE0 + c] = base;
    tb.mem.fill(base, ((bytes + 31) & ~31u) + 32, 0xA5);
    tb.mem.allow_writes(base, bytes, true);
  }

  // spreading matrix e^(-j 2 pi n / M) / sqrt(M)
  std::vector<cplx> spread;
  if (spec.dfts) {
    spread.resize(m);
    for (int n = 0; n < m; ++n)
      spread[n] = std::polar(1.0 / std::sqrt((double)m), -2.0 * PI * n / m);
  }

  const int re_exp = -11;
  const int ch_exp = -12;
  const double noise = layers * std::pow(10.0, -content.snr_db / 10.0);
  std::vector<cplx> channel(groups * layers * antennas);
  std::vector<uint8_t> chan_bytes(ch_rounded, 0);
  std::vector<uint8_t> re_bytes(re_block, 0);
  for (int s = 0; s < spec.symbols; ++s) {
    // channel from four taps at each group's first subcarrier
    if (!spec.channel_reuse || s == 0) {
      static const int delays[4] = {0, 3, 9, 20};
      static const double powers[4] = {0.5, 0.25, 0.15, 0.1};
      std::vector<cplx> taps(4 * layers * antennas);
      for (auto& tap : taps) tap = cplx(normal(rng), normal(rng));
      for (int gi = 0; gi < groups; ++gi)
        for (int l = 0; l < layers; ++l)
          for (int a = 0; a < antennas; ++a) {
            cplx h = 0;
            for (int t = 0; t < 4; ++t) {
              const double phase = content.channel == ChannelKind::FLAT
                                       ? 0.0
                                       : -2.0 * PI * gi * g * delays[t] / 2048.0;
              h += std::sqrt(powers[t]) * taps[(t * layers + l) * antennas + a] *
                   std::polar(1.0, phase);
            }
            if (content.channel == ChannelKind::SAME_COLUMNS && l == 1)
              h = channel[(gi * layers + 0) * antennas + a];
            channel[(gi * layers + l) * antennas + a] = h;
            const size_t at = gi * layers * record + l * record + 4 * a;
            put16(chan_bytes, at, quantize(h.real(), ch_exp));
            put16(chan_bytes, at + 2, quantize(h.imag(), ch_exp));
          }
      tb.mem.write_bytes(ch_base + s * ch_stride, chan_bytes);
    }

    // header, with the scale in the exponents only
    int noise_exp = (int)std::floor(std::log2(noise)) - 15;
    int noise_mant = (int)std::min(65535.0, std::round(std::ldexp(noise, -noise_exp)));
    if (content.zero_noise) noise_mant = 0;
    for (int i = 0; i < 32; ++i) re_bytes[i] = (uint8_t)(rng() & 0xFF);
    re_bytes[ALY_HDR_RE_EXP] = (uint8_t)(int8_t)(re_exp + content.scale_shift);
    re_bytes[ALY_HDR_CH_EXP] = (uint8_t)(int8_t)(ch_exp + content.scale_shift);
    put16(re_bytes, ALY_HDR_NOISE_MANT, (int16_t)(uint16_t)noise_mant);
    re_bytes[ALY_HDR_NOISE_EXP] = (uint8_t)(int8_t)(noise_exp + 2 * content.scale_shift);

    // symbols in time, spread over the allocation for DFT-spread
    std::vector<cplx> sent(m * layers);
    for (int t = 0; t < m; ++t)
      for (int l = 0; l < layers; ++l) sent[t * layers + l] = qam_point(rng, layer_modulation(spec, l));
    std::vector<cplx> freq = sent;
    if (spec.dfts)
      for (int k = 0; k < m; ++k)
        for (int l = 0; l < layers; ++l) {
          cplx sum = 0;
          for (int t = 0; t < m; ++t) sum += sent[t * layers + l] * spread[(int64_t)k * t % m];
          freq[k * layers + l] = sum;
        }

    // received records
    const double noise_std = content.zero_noise ? 0.0 : std::sqrt(noise);
    for (int k = 0; k < m; ++k) {
      const int gi = k / g;
      for (int a = 0; a < antennas; ++a) {
        cplx y = noise_std * cplx(normal(rng), normal(rng));
        for (int l = 0; l < layers; ++l)
          y += channel[(gi * layers + l) * antennas + a] * freq[k * layers + l];
        int16_t yi = quantize(y.real(), re_exp);
        int16_t yq = quantize(y.imag(), re_exp);
        if ((int)(rng() % 100) < content.saturate_percent) {
          yi = (rng() & 1) ? 32767 : -32768;
          yq = (rng() & 1) ? 32767 : -32768;
        }
        put16(re_bytes, 32 + k * record + 4 * a, yi);
        put16(re_bytes, 32 + k * record + 4 * a + 2, yq);
      }
    }

    const uint32_t block = re_base + s * re_stride;
    if (!spec.paced) {
      tb.mem.write_bytes(block, re_bytes);
    } else {
      // write the header now and poison the records until their air time
      tb.mem.write_bytes(block, std::vector<uint8_t>(re_bytes.begin(), re_bytes.begin() + 32));
      tb.mem.fill(block + 32, m * record, 0xC3);
      for (int k = 0; k < m; ++k)
        job.paced_records.emplace_back(
            block + 32 + k * record,
            std::vector<uint8_t>(re_bytes.begin() + 32 + k * record,
                                 re_bytes.begin() + 32 + (k + 1) * record));
    }
  }
  job.invalid_field = expected_field(b, job.desc);
  return job;
}

JobSpec dfts_spec(Tb& tb, int layers, int prb) {
  JobSpec spec;
  spec.dfts = true;
  spec.layers = layers;
  spec.prb = prb;
  spec.kbest = (int)tb.uniform(0, 2);
  spec.gran = (int)tb.uniform(0, 3);
  spec.mod0 = (int)tb.uniform(0, 3);
  spec.mod1 = spec.mod0;
  spec.seed = tb.chance(50);
  spec.scale = (int)tb.uniform(4, 0x20);
  spec.symbols = 1;
  spec.tag = (uint16_t)tb.uniform(0, 0xFFFF);
  return spec;
}

Content random_content(Tb& tb) {
  Content content;
  content.snr_db = (double)tb.uniform(3, 25);
  content.seed = tb.rng();
  return content;
}

// Counts the RE record beats read from one symbol of a job.
struct SymbolReads {
  uint32_t first = 0, end = 0;
  uint64_t beats = 0;
};

std::shared_ptr<SymbolReads> watch_symbol(Tb& tb, const Job& job, int symbol) {
  auto reads = std::make_shared<SymbolReads>();
  reads->first = job.desc[ALY_DESC_RE_BASE] + symbol * job.desc[ALY_DESC_RE_STRIDE] + 32;
  reads->end = reads->first + subcarriers(job.spec) * tb.build.record_bytes();
  tb.mem.read_beat_hooks.push_back([reads](uint32_t beat, uint64_t) {
    if (beat >= reads->first && beat < reads->end) ++reads->beats;
  });
  return reads;
}

}  // namespace

// ---------------------------------------------------------------- tests

// LTE-A 4 x 1,200 with two codewords at different modulations
void test_dfts_lte_two_codewords(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);
  static const int pairs[3][2] = {{1, 2}, {2, 3}, {3, 0}};
  std::vector<Job> jobs;
  for (int i = 0; i < 3; ++i) {
    JobSpec spec = dfts_spec(tb, 4, LTE_PRB);
    spec.two_cw = true;
    spec.mod0 = pairs[i][0];
    spec.mod1 = pairs[i][1];
    spec.kbest = i;
    spec.seed = i != 1;
    spec.symbols = 2;
    jobs.push_back(write_job(tb, allocator, spec, random_content(tb)));
  }
  run_jobs(tb, driver, jobs, 3, 1500000);
  report(tb, driver);
}

// NR 1 x 3,240 at 256-QAM, through the linear demapper
void test_dfts_nr_256qam(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  std::vector<Job> jobs;
  for (int i = 0; i < 2; ++i) {
    JobSpec spec = dfts_spec(tb, 1, NR_PRB);
    spec.mod0 = ALY_MOD_256QAM;
    spec.linear = i == 1;
    spec.symbols = 2;
    Content content = random_content(tb);
    content.snr_db = (double)tb.uniform(18, 32);
    jobs.push_back(write_job(tb, allocator, spec, content));
  }
  run_jobs(tb, driver, jobs, 2, 1500000);
  report(tb, driver);
}

// Random jobs over a third of the 53 sizes per seed, so seeds 1 to 3 cover
// them all, with every modulation, K, layer count and seed setting.
void test_dfts_sizes(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, (int)tb.uniform(0, 20));
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | (uint32_t)tb.uniform(0, 2));
  Allocator allocator(0x10000000u);
  const std::vector<int> prbs = dfts_prbs();
  tb.check(prbs.size() == 53, format("%zu DFT-spread sizes, expected 53", prbs.size()));
  const int part = (int)((tb.options.seed + 2) % 3);
  std::vector<Job> jobs;
  int n = 0;
  for (size_t i = part; i < prbs.size(); i += 3, ++n) {
    const int m = 12 * prbs[i];
    const int layers_max = std::min(tb.build.layers, 4800 / m);
    JobSpec spec = dfts_spec(tb, 1 + n % layers_max, prbs[i]);
    spec.mod0 = n % 4;
    spec.mod1 = (n / 4) % 4;
    spec.kbest = (n / 2) % 3;
    spec.seed = n % 2 == 1;
    spec.linear = n % 7 == 3;
    spec.two_cw = spec.layers >= 2 && n % 5 == 2;
    spec.channel_reuse = tb.chance(20);
    spec.symbols = m <= 600 ? (int)tb.uniform(1, 2) : 1;
    jobs.push_back(write_job(tb, allocator, spec, random_content(tb)));
  }

  // check that the seed's jobs cover every layer count, modulation, K and seed setting
  std::set<std::string> bins;
  for (const Job& job : jobs) {
    const JobSpec& spec = job.spec;
    bins.insert(format("%d layers", spec.layers));
    bins.insert(format("modulation %d", spec.mod0));
    if (spec.two_cw) bins.insert(format("modulation %d", spec.mod1));
    if (spec.layers > 1 && !spec.linear) {
      bins.insert(format("K = %d", 4 << spec.kbest));
      bins.insert(spec.seed ? "seed on" : "seed off");
    }
  }
  for (const char* bin : {"1 layers", "2 layers", "3 layers", "4 layers", "modulation 0",
                          "modulation 1", "modulation 2", "modulation 3", "K = 4", "K = 8",
                          "K = 16", "seed on", "seed off"})
    tb.check(bins.count(bin) != 0, format("no job of this seed has %s", bin));
  tb.note(format("%zu jobs over sizes %d to %d PRB", jobs.size(), jobs.front().spec.prb,
                 jobs.back().spec.prb));
  run_jobs(tb, driver, jobs, 4, 1900000);
  report(tb, driver);
}

// one-PRB jobs beside the largest allocations, in one doorbell
void test_dfts_prb_extremes(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);
  const int shapes[6][2] = {{4, 1}, {1, NR_PRB}, {1, 1}, {4, LTE_PRB}, {2, 1}, {3, 1}};
  std::vector<Job> jobs;
  for (const auto& shape : shapes) {
    JobSpec spec = dfts_spec(tb, shape[0], shape[1]);
    spec.symbols = shape[1] == 1 ? 3 : 1;
    jobs.push_back(write_job(tb, allocator, spec, random_content(tb)));
    tb.note("job " + describe(spec));
  }
  driver.submit(jobs);
  driver.run_until_idle(1500000);
  report(tb, driver);
}

// identical columns, a list whose entries share bits, zero noise with
// saturated samples
void test_dfts_corners(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  driver.registers.llr_clip = 77;
  tb.axil.wr(ALY_REG_LLR_CLIP, 77);
  std::vector<Job> jobs;

  // two identical channel columns
  for (int layers : {2, 4}) {
    JobSpec spec = dfts_spec(tb, layers, 25);
    spec.linear = false;
    spec.seed = true;
    Content content = random_content(tb);
    content.channel = ChannelKind::SAME_COLUMNS;
    jobs.push_back(write_job(tb, allocator, spec, content));
  }

  // a flat channel at 40 dB with K = 4, where the list agrees on most bits
  JobSpec shared = dfts_spec(tb, 4, 25);
  shared.kbest = ALY_KBEST_4;
  shared.mod0 = shared.mod1 = ALY_MOD_256QAM;
  shared.linear = false;
  shared.scale = 0x10;
  Content flat = random_content(tb);
  flat.channel = ChannelKind::FLAT;
  flat.snr_db = 40.0;
  jobs.push_back(write_job(tb, allocator, shared, flat));

  // the stimulus must reach the clip: count it in the model's expected stream
  const Job& clip_job = jobs.back();
  const auto expected = aly_model::run_job(
      model_build(tb.build), driver.registers, clip_job.desc, 0, 0,
      [&tb](uint32_t address) { return tb.mem.byte(address); },
      [](uint32_t) { return false; });
  size_t clipped = 0;
  for (int8_t value : expected.llr[0]) clipped += value == 77 || value == -77;
  tb.note(format("%zu of %zu expected LLRs of the flat-channel job are clipped", clipped,
                 expected.llr[0].size()));
  tb.check(ALY_REC_STATUS(expected.record[0]) == ALY_STATUS_OK && !expected.llr[0].empty() &&
               clipped * 4 >= expected.llr[0].size(),
           "fewer than a quarter of the LLRs of the flat-channel job clip, so the "
           "shared-bit case is not reached");

  // zero noise variance and saturated inputs, K-best and linear
  for (int layers : {3, 1}) {
    JobSpec spec = dfts_spec(tb, layers, 10);
    Content content = random_content(tb);
    content.zero_noise = true;
    content.saturate_percent = 30;
    jobs.push_back(write_job(tb, allocator, spec, content));
  }
  run_jobs(tb, driver, jobs, 2, 1500000);
  report(tb, driver);
}

// The same content at several powers of two gives the same LLR bytes, in
// both modes.
void test_dfts_scaling(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);

  // a floor far below every scaled noise variance
  driver.registers.noise_floor_mant = 1;
  driver.registers.noise_floor_exp = -120;
  tb.axil.wr(ALY_REG_NOISE_FLOOR, ALY_NOISE_FLOOR(1, -120));
  static const int shifts[4] = {0, -3, 2, 5};
  std::vector<Job> jobs;
  for (int mode = 0; mode < 2; ++mode)
    for (int layers : {1, 4}) {
      JobSpec spec = dfts_spec(tb, layers, mode ? 25 : 4);
      spec.dfts = mode == 1;
      spec.seed = true;
      spec.linear = false;
      Content content = random_content(tb);
      content.snr_db = 12.0;
      for (int shift : shifts) {
        content.scale_shift = shift;
        jobs.push_back(write_job(tb, allocator, spec, content));
      }
    }
  run_jobs(tb, driver, jobs, 4, 1500000);

  // compare every scaled job's streams with its unscaled twin
  for (size_t i = 0; i < jobs.size(); ++i) {
    const Job& reference = jobs[i - i % 4];
    const Job& job = jobs[i];
    for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
      const uint32_t bytes = llr_stream_bytes(job.spec, c);
      uint32_t differ = 0;
      for (uint32_t b = 0; b < bytes; ++b)
        differ += tb.mem.byte(job.desc[ALY_DESC_LLR_BASE0 + c] + b) !=
                  tb.mem.byte(reference.desc[ALY_DESC_LLR_BASE0 + c] + b);
      tb.check(differ == 0, format("%s scaled by 2^%d: %u of %u LLR bytes differ from the "
                                   "unscaled job",
                                   describe(job.spec).c_str(), shifts[i % 4], differ, bytes));
    }
  }
  tb.note(format("%zu jobs at %d scales agree", jobs.size(), 4));
  report(tb, driver);
}

// Abort while a DFT-spread symbol is part read, then check later jobs.
void test_dfts_abort(Tb& tb) {
  start_dfts_test(tb);
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  for (int round = 0; round < 3; ++round) {
    std::vector<Job> jobs;
    JobSpec first = dfts_spec(tb, round == 1 ? 1 : 4, round == 1 ? NR_PRB : 50);
    first.symbols = 2;
    jobs.push_back(write_job(tb, allocator, first, random_content(tb)));
    const int behind = (int)tb.uniform(1, 3);
    for (int i = 0; i < behind; ++i) {
      JobSpec spec = dfts_spec(tb, (int)tb.uniform(1, 4), 10);
      spec.dfts = tb.chance(60);
      jobs.push_back(write_job(tb, allocator, spec, random_content(tb)));
    }
    for (auto& job : jobs) tb.note("job " + describe(job.spec));

    // abort once a random share of one symbol's records has been read
    const int symbol = (int)tb.uniform(0, 1);
    const int m = subcarriers(first);
    const uint64_t threshold = tb.uniform(m / 10, m * 9 / 10);
    auto reads = watch_symbol(tb, jobs[0], symbol);
    driver.submit(jobs);
    const bool reached = tb.wait_for([&] { return reads->beats >= threshold; }, 600000);
    tb.check(reached, format("symbol %d of the first job never had %llu records read", symbol,
                             (unsigned long long)threshold));
    tb.mem.read_beat_hooks.pop_back();
    tb.note(format("abort after %llu of %d records of symbol %d",
                   (unsigned long long)reads->beats, m, symbol));
    driver.abort_mode = true;
    const uint32_t tail_at_abort = driver.tail;
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
    const bool done = tb.wait_for(
        [&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; }, 400000);
    tb.check(done, "ABORT_DONE not set");
    const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
    tb.check((status & (ALY_STATUS_ABORTING | ALY_STATUS_BUSY)) == 0,
             format("STATUS 0x%08x after ABORT_DONE", status));
    tb.check(tb.axil.rd(ALY_REG_RING_HEAD) == tail_at_abort, "queued jobs not dropped");

    // started jobs complete, dropped ones wrote nothing
    const uint32_t started = tb.axil.rd(ALY_REG_JOB_SEQ);
    std::deque<Job> kept;
    for (auto& job : driver.pending) {
      if (job.seq < started) {
        kept.push_back(job);
        continue;
      }
      for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c)
        for (uint32_t i = 0; i < llr_stream_bytes(job.spec, c); ++i)
          tb.check(tb.mem.write_count(job.desc[ALY_DESC_LLR_BASE0 + c] + i) == 0,
                   format("dropped job seq %u wrote LLR byte %u", job.seq, i));
    }
    driver.pending = kept;
    driver.next_seq = started;
    driver.run_until_idle(100000);
    driver.abort_mode = false;
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);

    // jobs after the abort match the model
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
    std::vector<Job> clean;
    clean.push_back(write_job(tb, allocator, dfts_spec(tb, (int)tb.uniform(1, 4), 25),
                              random_content(tb)));
    JobSpec cp = dfts_spec(tb, (int)tb.uniform(2, 4), 3);
    cp.dfts = false;
    clean.push_back(write_job(tb, allocator, cp, random_content(tb)));
    run_jobs(tb, driver, clean, 2, 1000000);
  }
  report(tb, driver);
  tb.check(driver.covered.count("ABORTED") != 0,
           "no job ended ABORTED, so no abort cut a job and the prefix checks saw nothing");
}

// Reset while a DFT-spread symbol is part read, then check new jobs.
void test_dfts_reset_traffic(Tb& tb) {
  start_dfts_test(tb);
  Allocator allocator(0x10000000u);
  uint32_t tail = 0, comp_rd = 0;
  for (int round = 0; round < 2; ++round) {
    randomize_memory_timing(tb, 15);

    // carry on from the ring state that the last round's jobs left
    Driver busy(tb, random_comp_base(tb));
    busy.tail = tail;
    busy.comp_rd = comp_rd;
    busy.start();
    std::vector<Job> jobs;
    JobSpec first = dfts_spec(tb, round == 0 ? 4 : 1, round == 0 ? LTE_PRB : NR_PRB);
    jobs.push_back(write_job(tb, allocator, first, random_content(tb)));
    jobs.push_back(write_job(tb, allocator, dfts_spec(tb, 2, 20), random_content(tb)));
    const uint64_t threshold = tb.uniform(subcarriers(first) / 10, subcarriers(first) * 9 / 10);
    auto reads = watch_symbol(tb, jobs[0], 0);
    busy.submit(jobs);
    tb.check(tb.wait_for([&] { return reads->beats >= threshold; }, 600000),
             "the first job's records were never read");

    // reset with bursts in flight; memory keeps its contents
    tb.note(format("reset after %llu records, %d read and %d write bursts outstanding",
                   (unsigned long long)reads->beats, tb.mem.reads_outstanding(),
                   tb.mem.writes_outstanding()));
    // From the reset on, no write of the old traffic may reach memory.
    tb.mem.clear_write_regions();
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 20));
    tb.release_reset();
    tb.step(3);
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 0 && tb.axil.rd(ALY_REG_RING_HEAD) == 0 &&
                 tb.axil.rd(ALY_REG_COMP_WR) == 0 &&
                 tb.axil.rd(ALY_REG_STATUS) == ALY_STATUS_RING_EMPTY,
             "ring and contexts not reset");

    tb.mem.write_resp_hooks.clear();
    tb.mem.read_beat_hooks.clear();
    Driver driver(tb, random_comp_base(tb));
    driver.start();
    std::vector<Job> clean;
    clean.push_back(write_job(tb, allocator, dfts_spec(tb, 4, 25), random_content(tb)));
    clean.push_back(write_job(tb, allocator, dfts_spec(tb, 1, 45), random_content(tb)));
    JobSpec cp = dfts_spec(tb, 3, 4);
    cp.dfts = false;
    clean.push_back(write_job(tb, allocator, cp, random_content(tb)));
    run_jobs(tb, driver, clean, 3, 1000000);
    report(tb, driver);
    tail = driver.tail;
    comp_rd = driver.comp_rd;
    tb.mem.write_resp_hooks.clear();
  }
}

namespace {

// cycle of the B response that covers a byte, once it has been written
struct LastByteWatch {
  std::vector<uint32_t> address;
  std::vector<uint64_t> cycle;
};

std::shared_ptr<LastByteWatch> watch_bytes(Tb& tb, const std::vector<uint32_t>& addresses) {
  auto watch = std::make_shared<LastByteWatch>();
  watch->address = addresses;
  watch->cycle.assign(addresses.size(), 0);
  tb.mem.write_resp_hooks.push_back([&tb, watch](uint32_t base, int beats, int, uint64_t now) {
    for (size_t i = 0; i < watch->address.size(); ++i) {
      const uint32_t at = watch->address[i];
      if (watch->cycle[i] || at < base || at >= base + 32u * beats) continue;
      if (tb.mem.write_count(at)) watch->cycle[i] = now;
    }
  });
  return watch;
}

// arrival cycles of a symbol's records spread evenly over its air time
void air_schedule(std::vector<uint64_t>& cycles, uint64_t symbol_start, uint64_t symbol_cycles,
                  int records) {
  for (int k = 0; k < records; ++k)
    cycles.push_back(symbol_start + (uint64_t)(k + 1) * symbol_cycles / records);
}

}  // namespace

namespace {

// Records of one-symbol jobs written at their air time, with credit given in
// ring order for the records that have arrived. Credit is taken in job order,
// so this is the only crediting in which the reader never requests a record
// that is still on air.
class RingPacer {
 public:
  explicit RingPacer(Tb& tb) : tb_(tb) {}

  // Add jobs in ring order. The jobs must outlive the pacer. A job's records
  // are credited in pieces of the given size, the last piece holding the rest.
  void add_job(const Job& job, const std::vector<uint64_t>& cycles, size_t piece = 1) {
    const size_t first = records_.size();
    for (size_t i = 0; i < job.paced_records.size(); ++i) {
      const auto& record = job.paced_records[i];
      beats_[record.first & ~31u].push_back(records_.size());
      records_.push_back(Record{cycles[i], record.first, &record.second, false});
    }
    for (size_t end = first + piece; end < records_.size(); end += piece) piece_ends_.push_back(end);
    piece_ends_.push_back(records_.size());
  }

  void install() {
    order_.resize(records_.size());
    for (size_t i = 0; i < order_.size(); ++i) order_[i] = i;
    std::stable_sort(order_.begin(), order_.end(),
                     [this](size_t a, size_t b) { return records_[a].cycle < records_[b].cycle; });
    tb_.cycle_hooks.push_back([this] {
      while (next_ < order_.size() && records_[order_[next_]].cycle <= tb_.cycle) {
        Record& record = records_[order_[next_++]];
        tb_.mem.write_bytes(record.address, *record.bytes);
        record.arrived = true;
      }
    });
    tb_.mem.read_beat_hooks.push_back([this](uint32_t beat, uint64_t) {
      auto found = beats_.find(beat);
      if (found == beats_.end()) return;
      for (size_t index : found->second)
        tb_.check(records_[index].arrived && index < credited_,
                  format("RE beat 0x%08x read before its record %zu was %s", beat, index,
                         records_[index].arrived ? "credited" : "on air"));
    });
  }

  // credit arrived records, or consume records, or wait
  void pump(Driver& driver) {
    size_t due = 0;
    while (credited_ + due < records_.size() && records_[credited_ + due].arrived) ++due;

    // hold back the records of a piece that is still on air
    auto whole = std::upper_bound(piece_ends_.begin(), piece_ends_.end(), credited_ + due);
    due = whole == piece_ends_.begin() ? 0 : std::max(*std::prev(whole), credited_) - credited_;
    if (due) {
      credited_ += due;
      tb_.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)due);
    } else if (driver.service() == 0) {
      tb_.step((int)tb_.uniform(1, 8));
    }
  }

 private:
  struct Record {
    uint64_t cycle;
    uint32_t address;
    const std::vector<uint8_t>* bytes;
    bool arrived;
  };
  Tb& tb_;
  std::vector<Record> records_;
  std::vector<size_t> order_;
  std::map<uint32_t, std::vector<size_t>> beats_;
  std::vector<size_t> piece_ends_;
  size_t next_ = 0;
  size_t credited_ = 0;
};

const uint64_t CP_LATENCY_BUDGET = 3000;

}  // namespace

// Target 2 in mixed traffic: a full-band NR CP-OFDM carrier (4 x 3,276,
// 256-QAM) beside a DFT-spread carrier, LTE-A 4 x 1,200 at 64-QAM (seed bit
// 1 clear) or NR 1 x 3,240 at 256-QAM (seed bit 1 set), always at G = 12,
// both engines at K = 8. An odd seed runs the CP-OFDM carrier at G = 12,
// an even seed at G = 2. Seeds 0 to 3 put both carriers on air together
// for six NR symbol periods, the DFT-spread one half an NR symbol later.
// Seeds 4 to 7 send one DFT-spread symbol and then four CP-OFDM symbols, so
// the DFT-spread job's input is complete when the CP-OFDM symbols arrive.
// Every symbol is one paced job and the ring holds the jobs in the order in
// which their last RE arrives. Every CP-OFDM symbol must have its last LLR
// acknowledged within 3,000 cycles of its last RE's arrival, and every
// DFT-spread symbol within 20,000.
void test_dfts_mixed_traffic(Tb& tb) {
  start_dfts_test(tb);
  tb.check(tb.build.layers == 4 && tb.build.engines == 2 && tb.build.kbest_max == 16,
           "the targets are stated for the large build only");
  const bool nr = tb.options.seed & 2;
  const bool wide = tb.options.seed & 1;
  const bool overlap = tb.options.seed < 4;
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  Driver driver(tb, 0x08000000u);
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);

  // place the symbols of both carriers, relative to the start of the run
  struct Symbol {
    bool dfts;
    int index;
    uint64_t begin, end;
  };
  const int periods = overlap ? 6 : 4;
  const uint64_t dfts_cycles = nr ? NR_SYMBOL_CYCLES : LTE_SYMBOL_CYCLES;
  const uint64_t phase = overlap ? NR_SYMBOL_CYCLES / 2 : 0;
  const uint64_t cp_start = overlap ? 0 : dfts_cycles;
  std::vector<Symbol> symbols;
  for (int k = 0; k < periods; ++k)
    symbols.push_back(Symbol{false, k, cp_start + k * NR_SYMBOL_CYCLES,
                             cp_start + (k + 1) * NR_SYMBOL_CYCLES});
  const int dfts_symbols = overlap ? (int)(periods * NR_SYMBOL_CYCLES / dfts_cycles) : 1;
  for (int k = 0; k < dfts_symbols; ++k)
    symbols.push_back(Symbol{true, k, phase + k * dfts_cycles, phase + (k + 1) * dfts_cycles});
  std::stable_sort(symbols.begin(), symbols.end(),
                   [](const Symbol& a, const Symbol& b) { return a.end < b.end; });

  // write one job per symbol, in ring order
  std::vector<Job> jobs;
  jobs.reserve(symbols.size());
  for (const Symbol& symbol : symbols) {
    Content content = random_content(tb);
    JobSpec spec;
    if (symbol.dfts) {
      spec = dfts_spec(tb, nr ? 1 : 4, nr ? NR_PRB : LTE_PRB);
      spec.mod0 = spec.mod1 = nr ? ALY_MOD_256QAM : ALY_MOD_64QAM;
      spec.gran = ALY_GRAN_12;
      spec.seed = true;
      content.snr_db = nr ? 28.0 : 20.0;
    } else {
      spec.layers = 4;
      spec.gran = wide ? ALY_GRAN_12 : ALY_GRAN_2;
      spec.mod0 = spec.mod1 = ALY_MOD_256QAM;
      spec.prb = 273;
      content.snr_db = 25.0;
    }
    spec.kbest = ALY_KBEST_8;
    spec.symbols = 1;
    spec.paced = true;
    spec.tag = (uint16_t)((symbol.dfts ? 0xD000 : 0xC000) | symbol.index);
    jobs.push_back(write_job(tb, allocator, spec, content));
  }
  auto first_of = [&](bool dfts) {
    return std::find_if(jobs.begin(), jobs.end(), [&](const Job& job) { return job.spec.dfts == dfts; });
  };
  tb.note(format("%zu jobs, %s: CP-OFDM %s; DFT-spread %s", jobs.size(),
                 overlap ? "carriers on air together" : "CP-OFDM symbols after a DFT-spread symbol",
                 describe(first_of(false)->spec).c_str(), describe(first_of(true)->spec).c_str()));

  // schedule every record's air arrival
  driver.submit(jobs);
  const uint64_t start = tb.cycle + 200;
  RingPacer pacer(tb);
  std::vector<uint32_t> last;
  std::vector<uint64_t> arrival;
  for (size_t i = 0; i < jobs.size(); ++i) {
    std::vector<uint64_t> cycles;
    air_schedule(cycles, start + symbols[i].begin, symbols[i].end - symbols[i].begin,
                 subcarriers(jobs[i].spec));
    pacer.add_job(jobs[i], cycles);
    arrival.push_back(cycles.back());
    last.push_back(jobs[i].desc[ALY_DESC_LLR_BASE0] + llr_stream_bytes(jobs[i].spec, 0) - 1);
  }
  pacer.install();
  auto watch = watch_bytes(tb, last);

  // run until every record is checked, reporting each symbol as it ends
  const uint64_t end = start + symbols.back().end + 300000;
  size_t reported = 0;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail(format("mixed traffic did not complete, %zu jobs pending",
                                       driver.pending.size()));
    pacer.pump(driver);
    while (reported < jobs.size() && watch->cycle[reported]) {
      tb.note(format("%s symbol %d: last LLR acknowledged %lld cycles after its last RE",
                     symbols[reported].dfts ? "DFT-spread" : "CP-OFDM", symbols[reported].index,
                     (long long)watch->cycle[reported] - (long long)arrival[reported]));
      ++reported;
    }
  }

  // compare each symbol's latency with the bound of its mode
  uint64_t worst[2] = {0, 0};
  int worst_symbol[2] = {-1, -1};
  for (size_t i = 0; i < jobs.size(); ++i) {
    tb.check(watch->cycle[i] != 0, format("no B response seen for the last LLR of job %zu", i));
    const int mode = symbols[i].dfts ? 1 : 0;
    const uint64_t latency = watch->cycle[i] - arrival[i];
    if (latency >= worst[mode]) {
      worst[mode] = latency;
      worst_symbol[mode] = symbols[i].index;
    }
  }
  const bool cp_met = worst[0] <= CP_LATENCY_BUDGET;
  const bool dfts_met = worst[1] <= DFTS_LATENCY_BUDGET;
  printf("RESULT target 2, mixed traffic, %s, CP-OFDM 4 x 3,276 G = %d, %s G = %d, "
         "%d%% wait states: CP-OFDM worst %llu (symbol %d) against %llu (%s); DFT-spread worst "
         "%llu (symbol %d) against %llu (%s)\n",
         overlap ? "carriers together" : "after a DFT-spread symbol", wide ? 12 : 2,
         nr ? "NR 1 x 3,240" : "LTE-A 4 x 1,200", gran_size(first_of(true)->spec.gran),
         tb.mem.wait_percent, (unsigned long long)worst[0], worst_symbol[0],
         (unsigned long long)CP_LATENCY_BUDGET, cp_met ? "met" : "MISSED",
         (unsigned long long)worst[1], worst_symbol[1], (unsigned long long)DFTS_LATENCY_BUDGET,
         dfts_met ? "met" : "MISSED");
  fflush(stdout);
  report(tb, driver);
  ++tb.checks;
  if (!cp_met || !dfts_met)
    tb.fail(format("target 2 missed in mixed traffic: CP-OFDM worst %llu against %llu, "
                   "DFT-spread worst %llu against %llu",
                   (unsigned long long)worst[0], (unsigned long long)CP_LATENCY_BUDGET,
                   (unsigned long long)worst[1], (unsigned long long)DFTS_LATENCY_BUDGET));
}

// Target 2 for CP-OFDM symbols that follow an NR DFT-spread symbol at
// G = 2, with the memory timing of a base station: 10% wait states, read
// latency 4 to 12 cycles, B latency 2 to 8, ENGINE_MODE 2. One DFT-spread job
// (1 x 3,240, 64-QAM) and then three CP-OFDM jobs (4 x 3,276, 64-QAM), each
// one paced symbol at K = 8, are queued before the first record arrives.
// Each symbol's records arrive evenly over one NR symbol period and are
// credited in pieces of 32. Every CP-OFDM symbol must have its last LLR
// acknowledged within 3,000 cycles of its last RE's arrival, and the
// DFT-spread symbol within 20,000. Run it with +pattern= to vary the memory
// timing while the jobs stay those of the seed.
void test_dfts_nr_then_cp_target2(Tb& tb) {
  start_dfts_test(tb);
  tb.check(tb.build.layers == 4 && tb.build.engines == 2 && tb.build.kbest_max == 16,
           "the targets are stated for the large build only");
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 4;
  tb.mem.read_latency_max = 12;
  tb.mem.b_latency_min = 2;
  tb.mem.b_latency_max = 8;
  Driver driver(tb, 0x08000000u);
  driver.start();

  // set ENGINE_MODE 2 and keep GATE_EN as it is
  const uint32_t pm_ctrl = tb.axil.rd(ALY_REG_PM_CTRL);
  tb.axil.wr(ALY_REG_PM_CTRL, (pm_ctrl & ~3u) | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);

  // write the DFT-spread job and the three CP-OFDM jobs
  const int cp_symbols = 3;
  std::vector<Job> jobs;
  for (int i = 0; i <= cp_symbols; ++i) {
    JobSpec spec;
    spec.dfts = i == 0;
    spec.layers = spec.dfts ? 1 : 4;
    spec.prb = spec.dfts ? NR_PRB : 273;
    spec.mod0 = spec.mod1 = ALY_MOD_64QAM;
    spec.kbest = ALY_KBEST_8;
    spec.gran = ALY_GRAN_2;
    spec.symbols = 1;
    spec.paced = true;
    spec.tag = (uint16_t)(spec.dfts ? 0xD000 : 0xC000 | (i - 1));
    Content content = random_content(tb);
    content.snr_db = 20.0;
    jobs.push_back(write_job(tb, allocator, spec, content));
  }
  tb.note(format("DFT-spread %s, then %d x CP-OFDM %s", describe(jobs[0].spec).c_str(),
                 cp_symbols, describe(jobs[1].spec).c_str()));

  // queue every job, then schedule one symbol period per job
  driver.submit(jobs);
  const uint64_t start = tb.cycle + 200;
  RingPacer pacer(tb);
  std::vector<uint32_t> last;
  std::vector<uint64_t> arrival;
  for (size_t i = 0; i < jobs.size(); ++i) {
    std::vector<uint64_t> cycles;
    air_schedule(cycles, start + i * NR_SYMBOL_CYCLES, NR_SYMBOL_CYCLES,
                 subcarriers(jobs[i].spec));
    pacer.add_job(jobs[i], cycles, 32);
    arrival.push_back(cycles.back());
    last.push_back(jobs[i].desc[ALY_DESC_LLR_BASE0] + llr_stream_bytes(jobs[i].spec, 0) - 1);
  }
  pacer.install();
  auto watch = watch_bytes(tb, last);

  // run until every record is checked, reporting each symbol as it ends
  const uint64_t end = start + jobs.size() * NR_SYMBOL_CYCLES + 300000;
  size_t reported = 0;
  while (!driver.pending.empty()) {
    if (tb.cycle > end)
      tb.fail(format("the jobs did not complete, %zu pending", driver.pending.size()));
    pacer.pump(driver);
    while (reported < jobs.size() && watch->cycle[reported]) {
      tb.note(format("%s: last LLR acknowledged %lld cycles after its last RE",
                     reported ? format("CP-OFDM symbol %zu", reported - 1).c_str() : "DFT-spread",
                     (long long)watch->cycle[reported] - (long long)arrival[reported]));
      ++reported;
    }
  }
  tb.check(driver.checked == (int)jobs.size(),
           format("%d of %zu records checked against the model", driver.checked, jobs.size()));

  // compare each symbol's latency with the bound of its mode
  std::vector<uint64_t> latency;
  for (size_t i = 0; i < jobs.size(); ++i) {
    tb.check(watch->cycle[i] != 0, format("no B response seen for the last LLR of job %zu", i));
    latency.push_back(watch->cycle[i] - arrival[i]);
  }
  const auto worst = std::max_element(latency.begin() + 1, latency.end());
  const int worst_symbol = (int)(worst - latency.begin()) - 1;
  const bool cp_met = *worst <= CP_LATENCY_BUDGET;
  const bool dfts_met = latency[0] <= DFTS_LATENCY_BUDGET;
  std::string cp_list;
  for (size_t i = 1; i < latency.size(); ++i)
    cp_list += format("%s%llu", i > 1 ? " " : "", (unsigned long long)latency[i]);
  const std::string pattern =
      tb.options.pattern >= 0 ? format("pattern %lld", (long long)tb.options.pattern)
                              : std::string("seed's own pattern");
  printf("RESULT target 2, NR 1 x 3,240 DFT-spread then CP-OFDM 4 x 3,276, 64-QAM, G = 2, "
         "%d%% wait states, %s: DFT-spread %llu against %llu (%s); CP-OFDM %s, worst %llu "
         "(symbol %d) against %llu (%s)\n",
         tb.mem.wait_percent, pattern.c_str(), (unsigned long long)latency[0],
         (unsigned long long)DFTS_LATENCY_BUDGET, dfts_met ? "met" : "MISSED", cp_list.c_str(),
         (unsigned long long)*worst, worst_symbol, (unsigned long long)CP_LATENCY_BUDGET,
         cp_met ? "met" : "MISSED");
  fflush(stdout);
  report(tb, driver);
  ++tb.checks;
  if (!cp_met || !dfts_met)
    tb.fail(format("target 2 missed after a DFT-spread symbol: CP-OFDM worst %llu against "
                   "%llu, DFT-spread %llu against %llu",
                   (unsigned long long)*worst, (unsigned long long)CP_LATENCY_BUDGET,
                   (unsigned long long)latency[0], (unsigned long long)DFTS_LATENCY_BUDGET));
}

// Target 2 in DFT-spread mode: one paced subframe (LTE-A 4 x 1,200, even
// seed) or slot (NR 1 x 3,240, odd seed) at air rate, both engines at K = 8.
// Every symbol's last LLR must be acknowledged within 20,000 cycles of the
// air arrival of its last RE.
void test_dfts_perf_target2(Tb& tb) {
  start_dfts_test(tb);
  tb.check(tb.build.layers == 4 && tb.build.engines == 2 && tb.build.kbest_max == 16,
           "the targets are stated for the large build only");
  const bool nr = tb.options.seed % 2;
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  Driver driver(tb, 0x08000000u);
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);
  Pacer pacer(tb);
  pacer.staging_depth = 128;
  pacer.install();

  JobSpec spec = dfts_spec(tb, nr ? 1 : 4, nr ? NR_PRB : LTE_PRB);
  spec.kbest = ALY_KBEST_8;
  spec.mod0 = spec.mod1 = nr ? ALY_MOD_256QAM : ALY_MOD_64QAM;
  spec.seed = true;
  spec.gran = ALY_GRAN_12;
  spec.symbols = 12;
  spec.paced = true;
  spec.tag = 0x7A62;
  Content content = random_content(tb);
  content.snr_db = nr ? 28.0 : 20.0;
  std::vector<Job> jobs{write_job(tb, allocator, spec, content)};
  const Job& job = jobs[0];
  tb.note("job " + describe(spec));

  // air arrival of every record; DMRS symbols carry no data
  const uint64_t symbol_cycles = nr ? NR_SYMBOL_CYCLES : LTE_SYMBOL_CYCLES;
  const int dmrs[2] = {nr ? 2 : 3, nr ? 11 : 10};
  const int m = subcarriers(spec);
  const uint32_t symbol_bytes = llr_stream_bytes(spec, 0) / spec.symbols;
  const uint64_t start = tb.cycle + 200;
  std::vector<uint64_t> cycles, arrival;
  std::vector<uint32_t> last;
  int data_symbol = 0;
  for (int symbol = 0; symbol < 14 && data_symbol < spec.symbols; ++symbol) {
    if (symbol == dmrs[0] || symbol == dmrs[1]) continue;
    air_schedule(cycles, start + symbol * symbol_cycles, symbol_cycles, m);
    arrival.push_back(cycles.back());
    last.push_back(job.desc[ALY_DESC_LLR_BASE0] + (data_symbol + 1) * symbol_bytes - 1);
    ++data_symbol;
  }
  pacer.add_job(job, cycles);
  auto watch = watch_bytes(tb, last);

  driver.submit(jobs);
  const uint64_t end = start + 14 * symbol_cycles + 200000;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail("the paced DFT-spread job did not complete");
    pacer.pump(driver);
  }

  // latency per symbol against the bound
  uint64_t worst = 0, total = 0;
  int worst_symbol = 0;
  for (size_t i = 0; i < last.size(); ++i) {
    tb.check(watch->cycle[i] != 0, format("no B response seen for the last LLR of symbol %zu", i));
    const uint64_t latency = watch->cycle[i] - arrival[i];
    if (latency > worst) {
      worst = latency;
      worst_symbol = (int)i;
    }
    total += latency;
  }
  printf("RESULT target 2, DFT-spread, %s, %d%% wait states: worst %llu (symbol %d), mean %llu "
         "cycles against %llu (%s); largest RE staging lag %llu beats\n",
         nr ? "NR 1 x 3,240 256-QAM" : "LTE-A 4 x 1,200 64-QAM", tb.mem.wait_percent,
         (unsigned long long)worst, worst_symbol, (unsigned long long)(total / last.size()),
         (unsigned long long)DFTS_LATENCY_BUDGET, worst <= DFTS_LATENCY_BUDGET ? "met" : "MISSED",
         (unsigned long long)pacer.max_lag);
  report(tb, driver);
  tb.check(worst <= DFTS_LATENCY_BUDGET,
           format("target 2 missed: symbol %d took %llu cycles from its last RE to its last "
                  "LLR, against %llu",
                  worst_symbol, (unsigned long long)worst,
                  (unsigned long long)DFTS_LATENCY_BUDGET));
}

namespace {

// PM_STATUS gate bits of engines 0 and 1
const uint32_t ENGINE_GATES = 0x30;

// small DFT-spread sizes in PRB
const int SMALL_PRBS[] = {1, 2, 3, 4, 5, 6, 8, 9, 10};

// a CP-OFDM K-best job long enough to keep both engines busy
JobSpec long_cp_spec(Tb& tb) {
  JobSpec spec = dfts_spec(tb, 4, (int)tb.uniform(20, 40));
  spec.dfts = false;
  spec.linear = false;
  spec.kbest = ALY_KBEST_16;
  spec.symbols = 2;
  return spec;
}

// Poll PM_STATUS until the DFT-spread pair is off and its gates closed, and
// the engine count and quiesce flag are settled.
void expect_pair_off(Tb& tb, int engines, const char* when) {
  uint32_t pm = 0;
  const bool settled = tb.wait_for(
      [&] {
        pm = tb.axil.rd(ALY_REG_PM_STATUS);
        return !(pm & (ALY_PM_STATUS_DFTS_ON | ALY_PM_STATUS_QUIESCE)) &&
               (ALY_PM_STATUS_GATES(pm) & PAIR_GATES) == 0 &&
               (int)ALY_PM_STATUS_ENGINES(pm) == engines;
      },
      5000);
  tb.check(settled, format("PM_STATUS 0x%08x %s: expected DFTS_ON and QUIESCE clear, the "
                           "DFT-spread pair's gates closed and %d engines",
                           pm, when, engines));
}

}  // namespace

// Abort while both engines hold vectors and DFT-spread and CP-OFDM jobs are
// in flight, sometimes just after an engine quiesce was requested.
void test_dfts_abort_busy(Tb& tb) {
  start_dfts_test(tb);
  tb.check(tb.build.engines == 2, "the large build is needed");
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);

  // a PM_IDLE of 1 makes an open engine gate mean recent work
  tb.axil.wr(ALY_REG_PM_IDLE, 1);
  const uint32_t busy_gates = ENGINE_GATES | PAIR_GATES;
  int during_change = 0;
  for (int round = 0; round < 4; ++round) {
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);

    // queue a long job of each mode, in either order, and short jobs behind them
    JobSpec spread = dfts_spec(tb, 4, round % 2 ? LTE_PRB : 50);
    spread.kbest = ALY_KBEST_16;
    spread.linear = false;
    spread.symbols = 2;
    std::vector<Job> jobs;
    jobs.push_back(write_job(tb, allocator, spread, random_content(tb)));
    jobs.push_back(write_job(tb, allocator, long_cp_spec(tb), random_content(tb)));
    if (round >= 2) std::swap(jobs[0], jobs[1]);
    const int extra = (int)tb.uniform(0, 3);
    for (int i = 0; i < extra; ++i) {
      JobSpec spec = dfts_spec(tb, (int)tb.uniform(1, 4), 10);
      spec.dfts = tb.chance(50);
      jobs.push_back(write_job(tb, allocator, spec, random_content(tb)));
    }
    for (const Job& job : jobs) tb.note("job " + describe(job.spec));
    driver.submit(jobs);

    // wait for both long jobs to start and both engines and the pair to work
    const uint32_t second = jobs[1].seq;
    uint32_t pm = 0;
    const bool busy = tb.wait_for(
        [&] {
          pm = tb.axil.rd(ALY_REG_PM_STATUS);
          return (pm & ALY_PM_STATUS_DFTS_ON) &&
                 (ALY_PM_STATUS_GATES(pm) & busy_gates) == busy_gates &&
                 tb.axil.rd(ALY_REG_JOB_SEQ) > second;
        },
        100000);
    tb.check(busy, format("PM_STATUS 0x%08x: both engines and the DFT-spread pair never worked "
                          "while both long jobs were started",
                          pm));
    tb.step((int)tb.uniform(0, 200));

    // abort, half the time right after asking for one engine
    const bool change = tb.chance(50);
    if (change) {
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
      ++during_change;
    }
    tb.note(format("abort with PM_STATUS 0x%08x%s", pm, change ? ", one engine requested" : ""));
    RandomJobOptions options;
    options.allow_dfts = true;
    options.prb_max = 10;
    abort_and_check(tb, driver, allocator, options);
    expect_pair_off(tb, change ? 1 : 2, "after the abort and the kept jobs");

    // check a clean job of each mode
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    std::vector<Job> clean;
    clean.push_back(
        write_job(tb, allocator, dfts_spec(tb, (int)tb.uniform(1, 4), 25), random_content(tb)));
    JobSpec cp = dfts_spec(tb, (int)tb.uniform(2, 4), 4);
    cp.dfts = false;
    clean.push_back(write_job(tb, allocator, cp, random_content(tb)));
    run_jobs(tb, driver, clean, 2, 1000000);
  }
  tb.note(format("%d of 4 aborts just after an engine quiesce was requested", during_change));
  report(tb, driver);
  tb.check(driver.covered.count("ABORTED") != 0,
           "no job ended ABORTED, so no abort cut a job and the prefix checks saw nothing");
}

// Reset around the DFT-spread pair's quiesce at the end of a DFT-spread job,
// with CP-OFDM work still in flight and PM_STATUS read from the first edge
// after reset. The first round measures when DFTS_ON falls after the job's
// record is acknowledged, and later rounds reset around that point.
void test_dfts_reset_quiesce(Tb& tb) {
  start_dfts_test(tb);
  Allocator allocator(0x10000000u);
  uint32_t tail = 0, comp_rd = 0;
  int64_t drop_offset = -1;
  const int rounds = 5;
  for (int round = 0; round < rounds; ++round) {
    randomize_memory_timing(tb, 10);
    {
      // carry on from the ring state that the last round's jobs left
      Driver busy(tb, random_comp_base(tb));
      busy.tail = tail;
      busy.comp_rd = comp_rd;
      busy.start();
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);

      // Keep idle gates open for long, so that the pair's gates are still
      // open when its quiesce starts and the quiesce has to close them.
      tb.axil.wr(ALY_REG_PM_IDLE, 5000);

      // queue a short DFT-spread job ahead of a long CP-OFDM job
      JobSpec spread = dfts_spec(tb, (int)tb.uniform(1, 4),
                                 SMALL_PRBS[tb.uniform(0, sizeof SMALL_PRBS / sizeof(int) - 1)]);
      std::vector<Job> jobs;
      jobs.push_back(write_job(tb, allocator, spread, random_content(tb)));
      jobs.push_back(write_job(tb, allocator, long_cp_spec(tb), random_content(tb)));
      for (const Job& job : jobs) tb.note("job " + describe(job.spec));
      busy.submit(jobs);

      // note the B response of the DFT-spread job's record
      const uint32_t record = busy.comp_base + 32 * jobs[0].slot;
      auto acknowledged = std::make_shared<uint64_t>(0);
      tb.mem.write_resp_hooks.push_back(
          [record, acknowledged](uint32_t address, int, int, uint64_t cycle) {
            if (address == record && !*acknowledged) *acknowledged = cycle;
          });
      tb.check(tb.wait_for([&] { return *acknowledged != 0; }, 400000),
               "the DFT-spread job's record was never written");

      if (round == 0) {
        // read PM_STATUS back to back after the record
        const int idle = tb.axil.idle_max;
        tb.axil.idle_max = 0;
        std::string trace;
        for (int i = 0; i < 12; ++i) {
          const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
          const int64_t at = (int64_t)tb.axil.read_accept_cycle() - (int64_t)*acknowledged;
          trace += format(" %lld:0x%06x", (long long)at, pm);
          if (drop_offset < 0 && !(pm & ALY_PM_STATUS_DFTS_ON)) drop_offset = at;
        }
        tb.axil.idle_max = idle;
        tb.note("PM_STATUS after the record's B response (cycle:value):" + trace);
        tb.check(drop_offset >= 0, "DFTS_ON still set 12 reads after the last DFT-spread "
                                   "record was acknowledged");
        tb.step((int)tb.uniform(0, 100));
      } else {
        // reset from a few cycles before to a few after the measured fall
        const int64_t offset =
            std::max<int64_t>(0, drop_offset - 4 + 2 * (round - 1) + (int64_t)tb.uniform(0, 1));
        while ((int64_t)(tb.cycle - *acknowledged) < offset) tb.step();
        tb.note(format("reset %lld cycles after the record's B response, %d read and %d write "
                       "bursts outstanding",
                       (long long)(tb.cycle - *acknowledged), tb.mem.reads_outstanding(),
                       tb.mem.writes_outstanding()));
      }
      tb.mem.write_resp_hooks.clear();
      tb.mem.read_beat_hooks.clear();
      tb.cycle_hooks.clear();
    }
    // From the reset on, no write of the old traffic may reach memory.
    tb.mem.clear_write_regions();
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 20));
    tb.release_reset();
    const uint64_t released = tb.cycle;

    // read PM_STATUS first after reset, then the rest of the reset state
    check_reset_pm_status(tb, first_pm_status(tb, released));
    const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check(!(ALY_PM_STATUS_GATES(pm) & PAIR_GATES) && !(pm & ALY_PM_STATUS_DFTS_ON),
             format("PM_STATUS 0x%08x after reset with no job: the DFT-spread pair must be "
                    "off with its gates closed",
                    pm));
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 0 && tb.axil.rd(ALY_REG_RING_HEAD) == 0 &&
                 tb.axil.rd(ALY_REG_COMP_WR) == 0 &&
                 tb.axil.rd(ALY_REG_STATUS) == ALY_STATUS_RING_EMPTY,
             "ring and contexts not reset");

    Driver driver(tb, random_comp_base(tb));
    watch_done_order(tb, driver);
    driver.start();
    std::vector<Job> clean;
    clean.push_back(
        write_job(tb, allocator, dfts_spec(tb, (int)tb.uniform(1, 4), 25), random_content(tb)));
    JobSpec cp = dfts_spec(tb, (int)tb.uniform(2, 4), 6);
    cp.dfts = false;
    clean.push_back(write_job(tb, allocator, cp, random_content(tb)));
    clean.push_back(
        write_job(tb, allocator, dfts_spec(tb, (int)tb.uniform(1, 4), 6), random_content(tb)));
    run_jobs(tb, driver, clean, 3, 1000000);
    expect_pair_off(tb, 2, "after the clean jobs");
    report(tb, driver);
    tail = driver.tail;
    comp_rd = driver.comp_rd;
    tb.mem.write_resp_hooks.clear();
    tb.mem.read_beat_hooks.clear();
    tb.cycle_hooks.clear();
  }
}

}  // namespace tb
