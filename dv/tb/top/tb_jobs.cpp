// Jobs, memory images and the software driver

#include "tb_jobs.h"

#include <algorithm>
#include <cmath>
#include <complex>

#include "aly_regs.h"

namespace tb {

using cplx = std::complex<double>;

// ---------------------------------------------------------------- rules

int gran_size(int code) {
  static const int sizes[4] = {2, 4, 6, 12};
  return sizes[code & 3];
}

int bits_per_symbol(int mod) { return 2 * (1 + (mod & 3)); }

int subcarriers(const JobSpec& spec) { return 12 * spec.prb; }

int codeword_layers(const JobSpec& spec, int codeword) {
  if (!spec.two_cw) return codeword == 0 ? spec.layers : 0;
  const int first = spec.layers / 2;
  return codeword == 0 ? first : spec.layers - first;
}

int layer_modulation(const JobSpec& spec, int layer) {
  if (!spec.two_cw) return spec.mod0;
  return layer < spec.layers / 2 ? spec.mod0 : spec.mod1;
}

uint32_t llr_stream_bytes(const JobSpec& spec, int codeword) {
  const int mod = codeword == 0 ? spec.mod0 : spec.mod1;
  return (uint32_t)spec.symbols * subcarriers(spec) *
         codeword_layers(spec, codeword) * bits_per_symbol(mod);
}

bool ends_mid_beat(const JobSpec& spec) {
  for (int c = 0; c < (spec.two_cw ? 2 : 1); ++c)
    if ((llr_stream_bytes(spec, c) / spec.symbols) % 32) return true;
  return false;
}

bool dfts_size_ok(int m) {
  if (m <= 0 || m > 3240 || m % 12) return false;
  int rest = m / 12;
  for (int factor : {2, 3, 5})
    while (rest % factor == 0) rest /= factor;
  return rest == 1;
}

uint8_t expected_field(const Build& build, const std::array<uint32_t, 8>& d) {
  const bool dfts = d[0] & ALY_D0_MODE_DFTS;
  const bool linear = d[0] & ALY_D0_LINEAR;
  const bool two_cw = d[0] & ALY_D0_TWO_CW;
  const int layers = (d[0] >> 8) & 7;
  const int kbest = (d[0] >> 12) & 3;
  const int prb = d[1] & 0x1FF;
  const int symbols = (d[1] >> 12) & 0xF;
  const int m = 12 * prb;
  const bool by_kbest = !linear && layers != 1;

  if (dfts && !build.dfts) return ALY_FIELD_MODE;
  if (layers == 0 || layers > build.layers) return ALY_FIELD_LAYERS;
  if (by_kbest && (kbest == 3 || (4 << kbest) > build.kbest_max))
    return ALY_FIELD_KBEST;
  if (two_cw && layers < 2) return ALY_FIELD_CODEWORDS;
  if (prb == 0 || prb > build.prb_limit) return ALY_FIELD_PRB;
  if (symbols == 0 || symbols > 14) return ALY_FIELD_SYMBOLS;
  if (dfts && !dfts_size_ok(m)) return ALY_FIELD_DFTS_SIZE;
  if (dfts && layers * m > 4800) return ALY_FIELD_DFTS_LOAD;
  bool misaligned = false;
  for (int w = 2; w <= 6; ++w) misaligned |= (d[w] & 31) != 0;
  if (two_cw) misaligned |= (d[7] & 31) != 0;
  if (misaligned) return ALY_FIELD_ALIGN;
  if ((d[0] & ALY_D0_RESERVED) || (d[1] & ALY_D1_RESERVED))
    return ALY_FIELD_RESERVED;
  return 0;
}

std::array<uint32_t, 8> encode(const JobSpec& spec) {
  std::array<uint32_t, 8> d{};
  d[0] = (spec.dfts ? ALY_D0_MODE_DFTS : 0) |
         (spec.linear ? ALY_D0_LINEAR : 0) | (spec.seed ? ALY_D0_SEED : 0) |
         (spec.two_cw ? ALY_D0_TWO_CW : 0) |
         (spec.paced ? ALY_D0_PACED : 0) | ALY_D0_LAYERS(spec.layers) |
         ALY_D0_KBEST(spec.kbest) | ALY_D0_GRAN(spec.gran) |
         ALY_D0_MOD0(spec.mod0) | ALY_D0_MOD1(spec.mod1) |
         ALY_D0_SCALE(spec.scale);
  d[1] = ALY_D1_PRB(spec.prb) | ALY_D1_SYMBOLS(spec.symbols) |
         ALY_D1_TAG(spec.tag);
  return d;
}

std::string describe(const JobSpec& s) {
  return format("%s%s L%d K%d G%d mod %d/%d%s%s%s PRB %d sym %d tag 0x%04x",
                s.dfts ? "DFT-s" : "CP", s.linear ? " linear" : "", s.layers,
                4 << s.kbest, gran_size(s.gran), s.mod0, s.mod1,
                s.seed ? " seed" : "", s.two_cw ? " 2cw" : "",
                s.paced ? " paced" : "", s.prb, s.symbols, s.tag);
}

aly_model::BuildConfig model_build(const Build& build) {
  aly_model::BuildConfig config;
  config.layers_max = build.layers;
  config.antennas = build.antennas;
  config.engines = build.engines;
  config.kbest_max = build.kbest_max;
  config.prb_limit = build.prb_limit;
  config.dfts = build.dfts;
  return config;
}

// Fields outside their range are clamped, so an INVALID descriptor still
// names bounded buffers.
std::vector<InputRange> input_ranges(const Build& build, const std::array<uint32_t, 8>& desc) {
  const int layers = std::max(1, std::min((int)(desc[0] >> 8 & 7), build.layers));
  const int prb = std::max(1, std::min((int)(desc[1] & 0x1FF), build.prb_limit));
  const int symbols = std::max(1, std::min((int)(desc[1] >> 12 & 0xF), 14));
  const uint32_t m = 12u * prb;
  const uint32_t record = (uint32_t)build.record_bytes();
  const uint32_t re_bytes = 32 + m * record;
  const uint32_t ch_bytes = m / gran_size(desc[0] >> 14 & 3) * layers * record;
  std::vector<InputRange> ranges;
  for (int s = 0; s < symbols; ++s) {
    const uint32_t re = (desc[ALY_DESC_RE_BASE] + s * desc[ALY_DESC_RE_STRIDE]) & ~31u;
    const uint32_t ch = (desc[ALY_DESC_CH_BASE] + s * desc[ALY_DESC_CH_STRIDE]) & ~31u;
    ranges.push_back(InputRange{re, re + 32, "header", s});
    ranges.push_back(InputRange{re + 32, re + ((re_bytes + 31) & ~31u), "RE records", s});
    if (s == 0 || desc[ALY_DESC_CH_STRIDE] != 0)
      ranges.push_back(InputRange{ch, ch + ((ch_bytes + 31) & ~31u), "channel block", s});
  }
  return ranges;
}

// ---------------------------------------------------------------- images

uint32_t Allocator::take(uint32_t size, Tb& tb, bool jitter) {
  // Start some buffers just below a 4 KB line so bursts must split there.
  uint32_t base = next_;
  if (jitter) {
    if (tb.chance(30))
      base = ((base + 4095) & ~4095u) + 4096 - 32 * (uint32_t)tb.uniform(1, 4);
    else
      base += 32 * (uint32_t)tb.uniform(0, 8);
  }
  next_ = (base + size + 31) & ~31u;
  return base;
}

static uint32_t round32(uint32_t value) { return (value + 31) & ~31u; }

static int16_t quantize(double value, int exponent) {
  const double scaled = std::ldexp(value, -exponent);
  return (int16_t)std::max(-32768.0, std::min(32767.0, std::round(scaled)));
}

static void put16(std::vector<uint8_t>& bytes, size_t offset, int16_t value) {
  bytes[offset] = (uint8_t)value;
  bytes[offset + 1] = (uint8_t)((uint16_t)value >> 8);
}

static cplx qam_point(Tb& tb, int mod) {
  static const double scale[4] = {std::sqrt(0.5), std::sqrt(0.1),
                                  std::sqrt(1.0 / 42), std::sqrt(1.0 / 170)};
  const int per_dim = 1 << (bits_per_symbol(mod) / 2);
  const int re = 2 * (int)tb.uniform(0, per_dim - 1) - (per_dim - 1);
  const int im = 2 * (int)tb.uniform(0, per_dim - 1) - (per_dim - 1);
  return scale[mod & 3] * cplx(re, im);
}

JobSpec random_spec(Tb& tb, const RandomJobOptions& options) {
  const Build& b = tb.build;
  JobSpec s;
  s.dfts = options.allow_dfts && b.dfts && tb.chance(20);
  s.layers = (int)tb.uniform(1, b.layers);
  s.linear = tb.chance(15);
  s.seed = tb.chance(50);
  s.two_cw = s.layers >= 2 && !s.dfts && tb.chance(30);
  s.paced = options.allow_paced && tb.chance(30);
  s.kbest = (int)tb.uniform(0, b.kbest_max >= 16 ? 2 : 1);
  s.gran = (int)tb.uniform(0, 3);
  s.mod0 = (int)tb.uniform(0, 3);
  s.mod1 = (int)tb.uniform(0, 3);
  // mostly small scales, so that few LLRs saturate and a wrong value shows
  s.scale = (int)tb.uniform(1, 0x20);
  if (tb.chance(20)) s.scale = 0x10;
  if (tb.chance(15)) s.scale = (int)tb.uniform(0x21, 0xFF);
  s.symbols = (int)tb.uniform(1, options.symbols_max);
  s.tag = (uint16_t)tb.uniform(0, 0xFFFF);
  s.channel_reuse = tb.chance(20);
  int prb_max = std::min(options.prb_max, b.prb_limit);
  s.prb = (int)tb.uniform(1, prb_max);
  if (s.dfts) {
    // pick a valid transform size within the load limit
    std::vector<int> sizes;
    for (int prb = 1; prb <= prb_max; ++prb)
      if (dfts_size_ok(12 * prb) && s.layers * 12 * prb <= 4800)
        sizes.push_back(prb);
    s.prb = sizes[tb.uniform(0, sizes.size() - 1)];
  }
  return s;
}

Job make_job(Tb& tb, Allocator& allocator, const JobSpec& spec,
             int corner_percent) {
  const Build& b = tb.build;
  Job job;
  job.spec = spec;
  job.desc = encode(spec);
  const int antennas = b.antennas;
  const int layers = std::max(1, std::min(spec.layers, 4));
  const int m = subcarriers(spec);
  const int g = gran_size(spec.gran);
  const int groups = m / g;
  const uint32_t record = 4 * antennas;

  // buffers
  const uint32_t re_block = 32 + m * record;
  const uint32_t re_stride = round32(re_block) + 32 * (uint32_t)tb.uniform(0, 2);
  const uint32_t ch_block = groups * layers * record;
  const uint32_t ch_stride =
      spec.channel_reuse ? 0 : round32(ch_block) + 32 * (uint32_t)tb.uniform(0, 2);
  const uint32_t re_base = allocator.take(re_stride * spec.symbols, tb);
  const uint32_t ch_base = allocator.take(
      spec.channel_reuse ? round32(ch_block) : ch_stride * spec.symbols, tb);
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
    tb.mem.fill(base, round32(bytes) + 32, 0xA5);
    tb.mem.allow_writes(base, bytes, true);
  }

  // corner cases
  enum { NONE, ZERO_NOISE, SAME_COLUMNS, SATURATED, HIGH_NOISE };
  int corner = NONE;
  if (tb.chance(corner_percent)) corner = (int)tb.uniform(1, 4);

  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  const int re_exp = layers >= 3 ? -11 : -12;
  const int ch_exp = -12;
  std::vector<cplx> channel(groups * layers * antennas);
  std::vector<uint8_t> chan_bytes(round32(ch_block), 0);
  std::vector<uint8_t> re_bytes(re_block, 0);

  for (int s = 0; s < spec.symbols; ++s) {
    // channel block
    if (!spec.channel_reuse || s == 0) {
      for (auto& h : channel) h = cplx(normal(tb.rng), normal(tb.rng));
      if (corner == SAME_COLUMNS && layers >= 2)
        for (int gi = 0; gi < groups; ++gi)
          for (int a = 0; a < antennas; ++a)
            channel[(gi * layers + 1) * antennas + a] =
                channel[(gi * layers + 0) * antennas + a];
      for (int gi = 0; gi < groups; ++gi)
        for (int l = 0; l < layers; ++l)
          for (int a = 0; a < antennas; ++a) {
            const cplx h = channel[(gi * layers + l) * antennas + a];
            const size_t at = gi * layers * record + l * record + 4 * a;
            put16(chan_bytes, at, quantize(h.real(), ch_exp));
            put16(chan_bytes, at + 2, quantize(h.imag(), ch_exp));
          }
      tb.mem.write_bytes(ch_base + s * ch_stride, chan_bytes);
    }

    // header
    const double snr_db = (double)tb.uniform(0, 20);
    double noise = layers * std::pow(10.0, -snr_db / 10);
    if (corner == HIGH_NOISE) noise *= 1000;
    int noise_exp = (int)std::floor(std::log2(noise)) - 15;
    int noise_mant = (int)std::min(65535.0, std::round(std::ldexp(noise, -noise_exp)));
    if (corner == ZERO_NOISE) noise_mant = 0;
    for (int i = 0; i < 32; ++i) re_bytes[i] = (uint8_t)tb.uniform(0, 255);
    re_bytes[ALY_HDR_RE_EXP] = (uint8_t)(int8_t)re_exp;
    re_bytes[ALY_HDR_CH_EXP] = (uint8_t)(int8_t)ch_exp;
    put16(re_bytes, ALY_HDR_NOISE_MANT, (int16_t)(uint16_t)noise_mant);
    re_bytes[ALY_HDR_NOISE_EXP] = (uint8_t)(int8_t)noise_exp;

    // RE records
    std::normal_distribution<double> noise_sample(0.0, std::sqrt(noise / 2));
    for (int k = 0; k < m; ++k) {
      const int gi = k / g;
      cplx x[4];
      for (int l = 0; l < layers; ++l) x[l] = qam_point(tb, layer_modulation(spec, l));
      for (int a = 0; a < antennas; ++a) {
        cplx y(noise_sample(tb.rng), noise_sample(tb.rng));
        for (int l = 0; l < layers; ++l)
          y += channel[(gi * layers + l) * antennas + a] * x[l];
        int16_t yi = quantize(y.real(), re_exp), yq = quantize(y.imag(), re_exp);
        if (corner == SATURATED && tb.chance(50)) {
          yi = tb.chance(50) ? 32767 : -32768;
          yq = tb.chance(50) ? 32767 : -32768;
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
      tb.mem.write_bytes(block, std::vector<uint8_t>(re_bytes.begin(),
                                                    re_bytes.begin() + 32));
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

// ---------------------------------------------------------------- driver

Driver::Driver(Tb& tb, uint32_t base)
    : comp_base(base), tb_(tb), previous_owner_(tb.mem.input_owner) {
  tb.mem.write_resp_hooks.push_back(
      [this](uint32_t address, int beats, int resp, uint64_t cycle) {
        (void)beats;
        (void)resp;
        (void)cycle;
        if (in_ring(address)) ++record_acks;
      });
  tb.mem.input_owner = this;
}

const Job* Driver::llr_owner(uint32_t address, bool whole_beats) const {
  for (const Job& job : pending) {
    if (job.invalid_field) continue;
    for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
      const uint32_t base = job.desc[ALY_DESC_LLR_BASE0 + c];
      const uint32_t bytes = llr_stream_bytes(job.spec, c);
      if (address >= base && address - base < (whole_beats ? (bytes + 31) & ~31u : bytes))
        return &job;
    }
  }
  return nullptr;
}

// A driver made inside the scope of another hands the check back to it.
Driver::~Driver() {
  if (tb_.mem.input_owner == this) tb_.mem.input_owner = previous_owner_;
}

void Driver::beat_written(uint32_t beat, uint32_t strobe, uint64_t cycle) {
  if (!strobe || !in_ring(beat)) return;

  // Records come in job order, so the oldest job without a record that
  // owns this slot is the one.
  const unsigned slot = (beat - comp_base) / 32;
  for (Job& job : pending) {
    if (job.record_cycle || (job.seq & 63) != slot) continue;
    job.record_cycle = cycle;
    FreedInputs::Owner owner;
    owner.seq = job.seq;
    owner.status = ALY_REC_STATUS(tb_.mem.word(beat));
    owner.record_cycle = cycle;
    for (const InputRange& range : input_ranges(tb_.build, job.desc)) {
      owner.kind = range.kind;
      owner.symbol = range.symbol;
      tb_.mem.freed.release(range.low, range.high, owner);
    }
    ++inputs_released;
    return;
  }
}

bool Driver::in_flight(uint32_t address) const {
  for (const Job& job : pending) {
    if (job.record_cycle) continue;
    for (const InputRange& range : input_ranges(tb_.build, job.desc))
      if (address >= range.low && address < range.high) return true;
  }
  return false;
}

void Driver::start(bool enable) {
  tb_.mem.fill(comp_base, ALY_RING_ENTRIES * 32, 0xEE);
  tb_.mem.allow_writes(comp_base, ALY_RING_ENTRIES * 32, false);
  tb_.axil.wr(ALY_REG_COMP_BASE, comp_base);
  tb_.axil.wr(ALY_REG_IRQ_ENABLE, ALY_IRQ_DONE | ALY_IRQ_ERROR |
                                      ALY_IRQ_ABORT_DONE | ALY_IRQ_RING_ERROR |
                                      ALY_IRQ_COMP_ERROR);
  if (enable) tb_.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
}

void Driver::submit(std::vector<Job>& jobs) {
  for (Job& job : jobs) {
    job.slot = tail & 63;
    job.seq = next_seq++;
    job.invalid_field = expected_field(tb_.build, job.desc);
    for (int w = 0; w < 8; ++w)
      tb_.axil.wr(ALY_RING_WORD(job.slot, w), job.desc[w]);
    tail = (tail + 1) & ALY_RING_PTR_MASK;
    pending.push_back(job);
  }
  tb_.axil.wr(ALY_REG_RING_TAIL, tail);
}

int Driver::service(uint32_t max_records) {
  const uint32_t written = tb_.axil.rd(ALY_REG_COMP_WR) & 127;
  const uint32_t count = (written - comp_rd) & 127;
  tb_.check(count <= 64, format("COMP_WR %u is %u records past COMP_RD %u",
                                written, count, comp_rd));
  tb_.check(record_acks >= (uint64_t)checked + count,
            format("COMP_WR reports %u unconsumed records but only %llu "
                   "record B responses have been given (%d consumed)",
                   count, (unsigned long long)record_acks, checked));
  const uint32_t take = std::min(count, max_records);
  for (uint32_t i = 0; i < take; ++i) {
    const unsigned slot = (comp_rd + i) & 63;
    uint32_t record[8];
    for (int w = 0; w < 8; ++w)
      record[w] = tb_.mem.word(comp_base + 32 * slot + 4 * w);
    tb_.check(!pending.empty(),
              format("completion record in slot %u with no job pending", slot));
    if (on_record) on_record(pending.front(), record);
    check_job(pending.front(), record);
    pending.pop_front();
    tb_.mem.fill(comp_base + 32 * slot, 32, 0xEE);
    ++checked;
  }
  if (take) {
    comp_rd = (comp_rd + take) & 127;
    tb_.axil.wr(ALY_REG_COMP_RD, comp_rd);
    if (clear_done) tb_.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE | ALY_IRQ_ERROR);
  }
  return (int)take;
}

void Driver::run_until_idle(uint64_t limit) {
  const uint64_t end = tb_.cycle + limit;
  while (!pending.empty()) {
    if (tb_.cycle > end)
      tb_.fail(format("%zu jobs still pending after %llu cycles (next seq %u)",
                      pending.size(), (unsigned long long)limit,
                      pending.front().seq));
    if (service() == 0) tb_.step((int)tb_.uniform(20, 200));
  }
}

static std::string llr_position(const JobSpec& spec, int codeword,
                                uint32_t index) {
  const int layers = codeword_layers(spec, codeword);
  const int qm = bits_per_symbol(codeword == 0 ? spec.mod0 : spec.mod1);
  const uint32_t per_re = layers * qm;
  const uint32_t per_symbol = per_re * subcarriers(spec);
  return format("codeword %d byte %u (symbol %u, subcarrier %u, layer %u, bit %u)",
                codeword, index, index / per_symbol,
                (index % per_symbol) / per_re, (index % per_re) / qm,
                index % qm);
}

void Driver::check_job(const Job& job, const uint32_t record[8]) {
  const std::string name =
      format("job seq %u slot %u [%s]", job.seq, job.slot,
             describe(job.spec).c_str());
  uint32_t expected[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  std::array<std::vector<int8_t>, 2> llr;

  if (job.invalid_field) {
    // the specification's rules give an INVALID record directly
    expected[0] = job.spec.tag | ALY_STATUS_INVALID << 16 |
                  (uint32_t)job.invalid_field << 24;
    expected[1] = job.seq;
    expected[4] = job.slot;
  } else {
    const auto result = aly_model::run_job(
        model_build(tb_.build), registers, job.desc, job.seq, job.slot,
        [this](uint32_t address) { return tb_.mem.byte(address); },
        [this](uint32_t address) {
          return beat_error ? beat_error(address & ~31u) : false;
        });
    for (int w = 0; w < 8; ++w) expected[w] = result.record[w];
    llr = result.llr;
    if (job.expect_write_error) {
      const uint32_t status = ALY_REC_STATUS(expected[0]);
      if (status == ALY_STATUS_OK || status == ALY_STATUS_READ_ERROR)
        expected[0] = (expected[0] & ~0x70000u) | ALY_STATUS_WRITE_ERROR << 16;
      expected[4] |= ALY_REC_FLAG_WRITE_ERROR;
    }
  }

  // aborted jobs hold a prefix of the normal streams
  uint32_t prefix[2] = {llr_stream_bytes(job.spec, 0),
                        llr_stream_bytes(job.spec, 1)};
  if (job.invalid_field) prefix[0] = prefix[1] = 0;
  if (abort_mode && ALY_REC_STATUS(record[0]) == ALY_STATUS_ABORTED) {
    tb_.check(ALY_REC_TAG(record[0]) == job.spec.tag && record[1] == job.seq &&
                  ALY_REC_SLOT(record[4]) == job.slot &&
                  (record[4] & ALY_REC_FLAG_ABORTED) &&
                  ALY_REC_FIELD(record[0]) == 0,
              format("%s: ABORTED record words 0x%08x 0x%08x 0x%08x", name.c_str(),
                     record[0], record[1], record[4]));

    // An aborted job never reports a read error, and a write error only
    // where the memory answered one of its LLR bursts with one.
    const uint32_t flags_allowed =
        0x3Fu | ALY_REC_FLAG_ABORTED | (job.expect_write_error ? ALY_REC_FLAG_WRITE_ERROR : 0);
    tb_.check((record[0] & 0x00F80000u) == 0 && (record[4] & ~flags_allowed) == 0 &&
                  record[5] == 0 && record[6] == 0 && record[7] == 0,
              format("%s: ABORTED record words 0x%08x, 0x%08x and 0x%08x 0x%08x 0x%08x, "
                     "expected reserved bits, the read-error flag%s and words 5 to 7 zero",
                     name.c_str(), record[0], record[4], record[5], record[6], record[7],
                     job.expect_write_error ? "" : ", the write-error flag"));
    for (int c = 0; c < 2; ++c) {
      tb_.check(record[2 + c] <= prefix[c],
                format("%s: ABORTED record counts %u bytes of codeword %d, "
                       "stream holds %u",
                       name.c_str(), record[2 + c], c, prefix[c]));
      prefix[c] = record[2 + c];
    }
  } else {
    for (int w = 0; w < 8; ++w)
      tb_.check(record[w] == expected[w],
                format("%s: record word %d expected 0x%08x seen 0x%08x",
                       name.c_str(), w, expected[w], record[w]));
  }

  // cover points of the jobs checked
  const JobSpec& spec = job.spec;
  const uint32_t status = ALY_REC_STATUS(record[0]);
  static const char* status_names[] = {"OK", "INVALID", "READ_ERROR", "WRITE_ERROR", "ABORTED"};
  covered.insert(status < 5 ? status_names[status] : "bad status");
  if (!job.invalid_field) {
    const bool linear = spec.linear || spec.layers == 1;
    covered.insert(spec.dfts ? "DFT-s" : "CP");
    covered.insert(linear ? "linear" : format("K%d", 4 << spec.kbest));
    covered.insert(format("mod%d", spec.mod0));
    if (spec.two_cw) covered.insert(format("mod%d", spec.mod1));
    covered.insert(format("G%d", gran_size(spec.gran)));
    covered.insert(format("L%d", spec.layers));
    if (spec.seed && !linear) covered.insert("seed");
    if (spec.two_cw) covered.insert(spec.mod0 != spec.mod1 ? "2cw unequal" : "2cw");
    if (spec.paced) covered.insert("paced");
    if (spec.channel_reuse) covered.insert("channel reuse");
    if (ends_mid_beat(spec)) covered.insert("mid-beat");
  } else {
    covered.insert(format("field%d", job.invalid_field));
  }

  // every LLR byte
  for (int c = 0; c < 2; ++c) {
    uint32_t full = llr_stream_bytes(job.spec, c);
    if (c == 1 && !job.spec.two_cw) continue;
    if (job.invalid_field) full = std::min(full, 4096u);
    const uint32_t base = job.desc[ALY_DESC_LLR_BASE0 + c];
    if (!job.invalid_field)
      tb_.check(llr[c].size() == full,
                format("%s: model gave %zu bytes for codeword %d, stream holds %u",
                       name.c_str(), llr[c].size(), c, full));
    std::string first;
    uint32_t wrong = 0, first_index = 0;
    int by_layer[4] = {0, 0, 0, 0}, largest = 0;
    const int per_re_layers = codeword_layers(job.spec, c);
    const int qm = bits_per_symbol(c == 0 ? job.spec.mod0 : job.spec.mod1);
    for (uint32_t i = 0; i < full; ++i) {
      const int count = tb_.mem.write_count(base + i);
      if (i < prefix[c]) {
        const uint8_t seen = tb_.mem.byte(base + i);
        const uint8_t want = (uint8_t)llr[c][i];
        ++tb_.checks;
        if (count != 1 || seen != want) {
          if (per_re_layers) ++by_layer[(i / qm) % per_re_layers & 3];
          largest = std::max(largest, std::abs((int)(int8_t)seen - (int)(int8_t)want));
          if (!wrong) first_index = i;
          if (!wrong++)
            first = format("%s expected %d seen %d (written %d times)",
                           llr_position(job.spec, c, i).c_str(), (int8_t)want,
                           (int8_t)seen, count);
          if (wrong <= 4)
            tb_.note(format("  %s expected %d seen %d", llr_position(job.spec, c, i).c_str(),
                            (int8_t)want, (int8_t)seen));
        }
        ++llr_bytes_checked;
      } else if (count != 0) {
        tb_.fail(format("%s: %s written past the stream's byte count %u",
                        name.c_str(), llr_position(job.spec, c, i).c_str(),
                        prefix[c]));
      }
    }
    if (wrong && per_re_layers) {
      // show the whole RE around the first mismatch
      const uint32_t per_re = per_re_layers * qm;
      const uint32_t start = first_index - first_index % per_re;
      std::string want_text, seen_text;
      for (uint32_t i = start; i < start + per_re && i < prefix[c]; ++i) {
        want_text += format(" %d", llr[c][i]);
        seen_text += format(" %d", (int8_t)tb_.mem.byte(base + i));
      }
      tb_.note("  RE expected" + want_text);
      tb_.note("  RE seen    " + seen_text);
    }
    if (wrong)
      tb_.defer(format("%s: %u of %u LLR bytes differ (codeword layers %d/%d/%d/%d, "
                       "largest difference %d), first %s",
                       name.c_str(), wrong, prefix[c], by_layer[0], by_layer[1],
                       by_layer[2], by_layer[3], largest, first.c_str()));
  }
}

// ---------------------------------------------------------------- pacing

void Pacer::add_job(const Job& job, const std::vector<uint64_t>& cycles) {
  for (size_t i = 0; i < job.paced_records.size(); ++i) {
    const auto& record = job.paced_records[i];
    const uint64_t index = arrivals_.size();
    arrivals_.push_back(Arrival{cycles[i], record.first, &record.second});
    const uint32_t beat = record.first & ~31u;
    beat_last_record_[beat] = index;
  }
}

void Pacer::install() {
  tb_.cycle_hooks.push_back([this] {
    while (next_ < arrivals_.size() && arrivals_[next_].cycle <= tb_.cycle) {
      const Arrival& arrival = arrivals_[next_];
      tb_.mem.write_bytes(arrival.address, *arrival.bytes);
      const uint32_t beat = arrival.address & ~31u;
      if (beat_last_record_[beat] == next_) beat_order_[beat] = beats_arrived_++;
      ++credit_due_;
      ++next_;
    }
  });
  tb_.mem.read_beat_hooks.push_back([this](uint32_t beat, uint64_t) {
    auto last = beat_last_record_.find(beat);
    if (last == beat_last_record_.end()) return;
    tb_.check(last->second < credited_,
              format("RE beat 0x%08x read before its records had credit", beat));
    auto order = beat_order_.find(beat);
    if (order == beat_order_.end()) return;
    const uint64_t lag = beats_arrived_ - 1 - order->second;
    max_lag = std::max(max_lag, lag);
    if (staging_depth)
      tb_.check(lag <= (uint64_t)staging_depth,
                format("RE beat 0x%08x accepted %llu beats after its arrival, "
                       "staging holds %d",
                       beat, (unsigned long long)lag, staging_depth));
  });
}

void Pacer::pump(Driver& driver) {
  if (credit_due_) {
    const uint32_t add = credit_due_;
    credit_due_ = 0;
    credited_ += add;
    tb_.axil.wr(ALY_REG_INPUT_CREDIT, add);
  } else if (driver.service() == 0) {
    tb_.step((int)tb_.uniform(1, 8));
  }
}

}  // namespace tb
