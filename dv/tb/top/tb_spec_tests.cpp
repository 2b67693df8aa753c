// Register, record and port rules

#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

uint32_t round32(uint32_t value) { return (value + 31) & ~31u; }

const uint32_t READ_ONLY[] = {ALY_REG_ID,        ALY_REG_BUILD,      ALY_REG_VERSION,
                              ALY_REG_STATUS,    ALY_REG_RING_HEAD,  ALY_REG_COMP_WR,
                              ALY_REG_JOB_SEQ,   ALY_REG_ERROR_INFO, ALY_REG_PM_STATUS};

// a strobe pattern other than all four bytes
uint8_t partial_strobe(Tb& tb) { return (uint8_t)tb.uniform(0, 14); }

void expect_pins(Tb& tb, bool done, bool error, const char* when) {
  tb.step(2);
  tb.check(tb.dut->irq_done == done && tb.dut->irq_error == error,
           format("%s: irq_done %d irq_error %d, expected %d %d", when, tb.dut->irq_done,
                  tb.dut->irq_error, done, error));
}

// wait until COMP_WR reads the given count
void wait_comp_wr(Tb& tb, uint32_t count, uint64_t limit) {
  const uint64_t end = tb.cycle + limit;
  uint32_t seen = 0;
  while ((seen = tb.axil.rd(ALY_REG_COMP_WR)) != (count & 127)) {
    if (tb.cycle > end)
      tb.fail(format("COMP_WR %u, expected %u after %llu cycles", seen, count & 127,
                     (unsigned long long)limit));
    tb.step(50);
  }
}

// header, RE and channel beats of a job that answer with an error
void pick_read_errors(Tb& tb, const Job& job, std::map<uint32_t, int>& errors,
                      int symbol_max = 99) {
  const int count = (int)tb.uniform(1, 3);
  for (int i = 0; i < count; ++i) {
    const int symbol = (int)tb.uniform(0, std::min(symbol_max, job.spec.symbols - 1));
    uint32_t beat;
    if (tb.chance(50)) {
      const uint32_t block =
          job.desc[ALY_DESC_RE_BASE] + symbol * job.desc[ALY_DESC_RE_STRIDE];
      beat = block + 32 * (uint32_t)tb.uniform(0, (job.re_bytes_per_symbol - 1) / 32);
    } else {
      const uint32_t groups = subcarriers(job.spec) / gran_size(job.spec.gran);
      const uint32_t bytes = groups * job.spec.layers * tb.build.record_bytes();
      beat = job.desc[ALY_DESC_CH_BASE] + symbol * job.desc[ALY_DESC_CH_STRIDE] +
             32 * (uint32_t)tb.uniform(0, (bytes - 1) / 32);
    }
    errors[beat] = tb.chance(50) ? 2 : 3;
  }
}

}  // namespace

// Every LLR stream must be strobed in stream order, and LLR bursts of jobs
// of one mode must be issued in job order. Jobs of different modes can
// interleave, but among the writes of one codeword index the beats of one
// symbol of one job must be contiguous. Every record must land in its slot
// in job order, and a record's AW must follow the B responses of all its
// job's LLR bursts. Jobs are looked up in the driver's pending list, so the
// run must start from reset with sequence number zero.
void watch_write_order(Tb& tb, Driver& driver) {
  struct Run {
    bool open = false;
    uint32_t seq = 0, symbol = 0;
  };
  struct State {
    std::map<uint32_t, uint32_t> next_byte;  // by stream base
    std::map<uint32_t, int> outstanding;     // LLR bursts without B, by seq
    uint32_t records = 0;
    bool llr_seen[2] = {false, false};
    uint32_t llr_seq[2] = {0, 0};  // newest job with an LLR burst, by mode
    Run run[2];                    // symbol being written, by codeword index
    std::set<std::pair<uint32_t, uint32_t>> closed[2];
  };
  auto state = std::make_shared<State>();

  // the pending job whose LLR stream holds an address
  auto stream_of = [&driver](uint32_t address, uint32_t* base, uint32_t* bytes,
                             int* codeword = nullptr) -> const Job* {
    for (const Job& job : driver.pending) {
      if (job.invalid_field) continue;
      for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
        const uint32_t start = job.desc[ALY_DESC_LLR_BASE0 + c];
        const uint32_t size = llr_stream_bytes(job.spec, c);
        if (address >= start && address - start < round32(size)) {
          *base = start;
          *bytes = size;
          if (codeword) *codeword = c;
          return &job;
        }
      }
    }
    return nullptr;
  };

  tb.mem.write_address_hooks.push_back(
      [&tb, &driver, state, stream_of](uint32_t address, int beats, uint64_t) {
        uint32_t base = 0, bytes = 0;
        if (!driver.in_ring(address)) {
          const Job* job = stream_of(address, &base, &bytes);
          if (!job) return;
          const int mode = job->spec.dfts ? 1 : 0;
          tb.check(!state->llr_seen[mode] || job->seq >= state->llr_seq[mode],
                   format("LLR burst of %s job seq %u issued after one of job seq %u",
                          mode ? "DFT-spread" : "CP-OFDM", job->seq, state->llr_seq[mode]));
          state->llr_seen[mode] = true;
          state->llr_seq[mode] = job->seq;
          ++state->outstanding[job->seq];
          return;
        }
        for (int i = 0; i < beats; ++i) {
          const uint32_t seq = state->records++;
          const uint32_t slot_address = driver.comp_base + 32 * (seq & 63);
          tb.check(address + 32 * i == slot_address,
                   format("record %u written at 0x%08x, its slot is at 0x%08x", seq,
                          address + 32 * i, slot_address));
          for (const Job& job : driver.pending) {
            if (job.seq != seq || job.invalid_field) continue;
            tb.check(state->outstanding[seq] == 0,
                     format("record of job seq %u issued with %d of its LLR bursts "
                            "unanswered",
                            seq, state->outstanding[seq]));
            // an aborted job holds a prefix, which the driver checks
            const int codewords = driver.abort_mode ? 0 : job.spec.two_cw ? 2 : 1;
            for (int c = 0; c < codewords; ++c) {
              const uint32_t start = job.desc[ALY_DESC_LLR_BASE0 + c];
              const uint32_t size = llr_stream_bytes(job.spec, c);
              const uint32_t reached = state->next_byte.count(start)
                                           ? state->next_byte[start] - start
                                           : 0;
              tb.check(reached == size,
                       format("record of job seq %u issued with codeword %d strobed "
                              "to byte %u of %u",
                              seq, c, reached, size));
            }
          }
        }
      });

  tb.mem.write_beat_hooks.push_back(
      [&tb, state, stream_of](uint32_t beat, uint32_t strobe, uint64_t) {
        if (!strobe) return;
        uint32_t base = 0, bytes = 0;
        int codeword = 0;
        const Job* job = stream_of(beat, &base, &bytes, &codeword);
        if (!job) return;
        const uint32_t first = beat + __builtin_ctz(strobe);
        const uint32_t last = beat + 31 - __builtin_clz(strobe);

        // a symbol's beats may not resume once another symbol has come between
        const uint32_t symbol = (first - base) / (bytes / job->spec.symbols);
        Run& run = state->run[codeword];
        if (!run.open || run.seq != job->seq || run.symbol != symbol) {
          if (run.open) state->closed[codeword].insert({run.seq, run.symbol});
          tb.check(!state->closed[codeword].count({job->seq, symbol}),
                   format("codeword %d beat of job seq %u symbol %u written after another "
                          "job's or symbol's beats came between its beats",
                          codeword, job->seq, symbol));
          run.open = true;
          run.seq = job->seq;
          run.symbol = symbol;
        }
        uint32_t& next = state->next_byte.emplace(base, base).first->second;
        tb.check(first >= next,
                 format("job seq %u strobed LLR byte %u after byte %u of the same "
                        "stream",
                        job->seq, first - base, next - base - 1));
        next = last + 1;
      });

  tb.mem.write_resp_hooks.push_back(
      [&driver, state, stream_of](uint32_t address, int, int, uint64_t) {
        if (driver.in_ring(address)) return;
        uint32_t base = 0, bytes = 0;
        const Job* job = stream_of(address, &base, &bytes);
        if (job) --state->outstanding[job->seq];
      });
}

// Within a job, the RE records and the headers and channel blocks must each
// be read in symbol order, and a symbol's header before its channel block.
// A channel block reused through CH_STRIDE 0 must follow the first header.
void watch_read_order(Tb& tb, Driver& driver) {
  struct Progress {
    int re_symbol = -1;
    int side_symbol = -1;
    std::set<int> headers;
  };
  auto progress = std::make_shared<std::map<uint32_t, Progress>>();  // by seq
  tb.mem.read_beat_hooks.push_back([&tb, &driver, progress](uint32_t beat, uint64_t) {
    for (const Job& job : driver.pending) {
      if (job.invalid_field) continue;
      const uint32_t* d = job.desc.data();
      const uint32_t groups = subcarriers(job.spec) / gran_size(job.spec.gran);
      const uint32_t channel_bytes =
          groups * std::min(job.spec.layers, 4) * tb.build.record_bytes();
      const bool reuse = d[ALY_DESC_CH_STRIDE] == 0;
      for (int s = 0; s < job.spec.symbols; ++s) {
        const uint32_t block = d[ALY_DESC_RE_BASE] + s * d[ALY_DESC_RE_STRIDE];
        const uint32_t channel = d[ALY_DESC_CH_BASE] + s * d[ALY_DESC_CH_STRIDE];
        const bool in_block = beat >= block && beat - block < job.re_bytes_per_symbol;
        const bool in_channel = beat >= channel && beat - channel < channel_bytes;
        if (!in_block && !in_channel) continue;
        Progress& p = (*progress)[job.seq];
        if (in_block && beat != block) {
          tb.check(s >= p.re_symbol,
                   format("job seq %u read an RE beat of symbol %d after one of symbol %d",
                          job.seq, s, p.re_symbol));
          p.re_symbol = s;
        } else if (in_block) {
          tb.check(s >= p.side_symbol,
                   format("job seq %u read the header of symbol %d after a header or "
                          "channel beat of symbol %d",
                          job.seq, s, p.side_symbol));
          p.side_symbol = s;
          p.headers.insert(s);
        } else if (reuse) {
          tb.check(p.headers.count(0) != 0,
                   format("job seq %u read its reused channel block beat 0x%08x before the "
                          "header of symbol 0",
                          job.seq, beat));
        } else {
          tb.check(s >= p.side_symbol && p.headers.count(s) != 0,
                   format("job seq %u read a channel beat of symbol %d %s", job.seq, s,
                          p.headers.count(s) ? "after a header or channel beat of a later "
                                               "symbol"
                                             : "before its header"));
          p.side_symbol = s;
        }
        return;
      }
    }
  });
}

// write responses and strobes by register kind
void test_reg_write_rules(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.step(100);

  // read-only registers answer OKAY and keep their value
  for (uint32_t offset : READ_ONLY) {
    const uint32_t before = tb.axil.rd(offset);
    const int resp = tb.axil.write(offset, (uint32_t)tb.rng());
    tb.check(resp == AxilMaster::RESP_OKAY,
             format("full-strobe write of read-only 0x%03x answered %d, expected OKAY",
                    offset, resp));
    const uint32_t after = tb.axil.rd(offset);
    tb.check(before == after,
             format("read-only 0x%03x changed from 0x%08x to 0x%08x", offset, before,
                    after));
  }

  // partial strobes on read-only and unmapped offsets answer SLVERR
  for (int i = 0; i < 20; ++i) {
    const bool unmapped = tb.chance(30);
    const uint32_t offset =
        unmapped ? 0x100 + 4 * (uint32_t)tb.uniform(0, 0x1BF)
                 : READ_ONLY[tb.uniform(0, sizeof READ_ONLY / sizeof READ_ONLY[0] - 1)];
    const uint8_t strobe = partial_strobe(tb);
    const int resp = tb.axil.write(offset, (uint32_t)tb.rng(), strobe);
    tb.check(resp == AxilMaster::RESP_SLVERR,
             format("write of %s 0x%03x with strobe 0x%x answered %d, expected SLVERR",
                    unmapped ? "unmapped" : "read-only", offset, strobe, resp));
  }

  // a partial-strobe W1C clears nothing
  tb.axil.wr(ALY_REG_IRQ_ENABLE, 0x1F);
  tb.axil.wr(ALY_REG_RING_TAIL, 100);
  tb.axil.wr(ALY_REG_COMP_RD, 9);
  const uint32_t errors = ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR;
  tb.check(tb.axil.rd(ALY_REG_IRQ_STATUS) == errors, "refused writes did not set both errors");
  for (int i = 0; i < 4; ++i) {
    const uint8_t strobe = partial_strobe(tb);
    const int resp = tb.axil.write(ALY_REG_IRQ_STATUS, 0xFFFFFFFFu, strobe);
    const uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
    tb.check(resp == AxilMaster::RESP_SLVERR && status == errors,
             format("IRQ_STATUS W1C with strobe 0x%x answered %d, IRQ_STATUS now 0x%02x",
                    strobe, resp, status));
  }
  expect_pins(tb, false, true, "errors set and enabled");
  tb.axil.wr(ALY_REG_IRQ_STATUS, errors);
  expect_pins(tb, false, false, "errors cleared");

  // partial strobes on CTRL, COMP_RD and RING_TAIL start nothing and flag nothing
  for (int i = 0; i < 6; ++i) {
    const uint32_t offsets[] = {ALY_REG_CTRL, ALY_REG_COMP_RD, ALY_REG_RING_TAIL};
    const uint32_t offset = offsets[i % 3];
    const uint32_t value = offset == ALY_REG_CTRL ? ALY_CTRL_ABORT | ALY_CTRL_ENABLE
                                                  : (uint32_t)tb.uniform(65, 127);
    const uint8_t strobe = partial_strobe(tb);
    const int resp = tb.axil.write(offset, value, strobe);
    tb.check(resp == AxilMaster::RESP_SLVERR,
             format("write 0x%03x with strobe 0x%x answered %d", offset, strobe, resp));
  }
  tb.step(50);
  const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
  const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
  const uint32_t ctrl = tb.axil.rd(ALY_REG_CTRL);
  tb.check(status == ALY_STATUS_RING_EMPTY && irq == 0 && ctrl == 0,
           format("after partial-strobe writes of CTRL, COMP_RD and RING_TAIL: STATUS "
                  "0x%08x IRQ_STATUS 0x%02x CTRL 0x%08x, expected 0x%08x 0 0",
                  status, irq, ctrl, ALY_STATUS_RING_EMPTY));
  tb.check(tb.axil.rd(ALY_REG_COMP_RD) == 0 && tb.axil.rd(ALY_REG_RING_TAIL) == 0,
           "a partial-strobe write moved COMP_RD or RING_TAIL");
  expect_pins(tb, false, false, "after partial-strobe writes");
}

// COMP_RD moves forward up to COMP_WR, a write of its value is accepted
// without error, and ERROR, ERROR_INFO and both interrupts follow INVALID
// records, over more than 128 jobs so both indices wrap
void test_job_comp_rd(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.clear_done = false;
  driver.start();
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  uint32_t total = 0;
  int probes = 0;

  while (total < 150) {
    // queue INVALID jobs and wait for their records
    const int count = (int)tb.uniform(1, 30);
    std::vector<Job> jobs;
    for (int i = 0; i < count; ++i)
      jobs.push_back(invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)],
                                 tb.chance(30)));
    driver.submit(jobs);
    total += count;
    wait_comp_wr(tb, total, 50000);
    tb.note(format("%d INVALID jobs, %u in all", count, total));

    // DONE, ERROR and ERROR_INFO from the newest record
    const Job& last = driver.pending.back();
    const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
    const uint32_t info = tb.axil.rd(ALY_REG_ERROR_INFO);
    tb.check(irq == (ALY_IRQ_DONE | ALY_IRQ_ERROR),
             format("IRQ_STATUS 0x%02x after INVALID records, expected DONE and ERROR", irq));
    tb.check(ALY_ERROR_INFO_STATUS(info) == ALY_STATUS_INVALID &&
                 ALY_ERROR_INFO_FIELD(info) == last.invalid_field &&
                 ALY_ERROR_INFO_SLOT(info) == last.slot && (info & 0xFFC000F8u) == 0,
             format("ERROR_INFO 0x%08x after job seq %u (field %d slot %u)", info, last.seq,
                    last.invalid_field, last.slot));
    expect_pins(tb, true, true, "DONE and ERROR set");
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE | ALY_IRQ_ERROR);
    expect_pins(tb, false, false, "DONE and ERROR cleared");

    // probe COMP_RD with refused and unchanged values, consume in steps
    const uint32_t written = total & 127;
    while (driver.comp_rd != written) {
      const uint32_t unread = (written - driver.comp_rd) & 127;
      const uint32_t room = 127 - unread;
      uint32_t value;
      bool accept = false;
      switch (tb.uniform(0, 3)) {
        case 0: value = driver.comp_rd; accept = true; break;
        case 1: value = (driver.comp_rd - (uint32_t)tb.uniform(1, room)) & 127; break;
        case 2: value = (written + (uint32_t)tb.uniform(1, room)) & 127; break;
        default: value = 0xFFFFFFFFu; break;
      }
      if (value == 0xFFFFFFFFu) {
        driver.service((uint32_t)tb.uniform(1, unread));
      } else {
        ++probes;
        tb.axil.wr(ALY_REG_COMP_RD, value);
      }
      const uint32_t seen = tb.axil.rd(ALY_REG_COMP_RD);
      const uint32_t flags = tb.axil.rd(ALY_REG_IRQ_STATUS);
      const bool error = flags & ALY_IRQ_COMP_ERROR;
      tb.check(seen == driver.comp_rd,
               format("COMP_RD %u, expected %u (COMP_WR %u)", seen, driver.comp_rd, written));
      if (value != 0xFFFFFFFFu)
        tb.check(error == !accept,
                 format("COMP_RD write %u with COMP_RD %u and COMP_WR %u: COMP_ERROR %d, "
                        "expected %d",
                        value, driver.comp_rd, written, error, !accept));
      else
        tb.check(!error, format("consuming up to COMP_RD %u set COMP_ERROR", driver.comp_rd));
      if (error) tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_COMP_ERROR);
    }
  }
  const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  tb.check(seq == total, format("JOB_SEQ %u after %u jobs", seq, total));
  tb.note(format("%d records checked, %d COMP_RD probes", driver.checked, probes));
}

// valid descriptors at the edges of their fields, mixed with INVALID ones
// behind one doorbell
void test_job_field_corners(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  watch_write_order(tb, driver);
  watch_read_order(tb, driver);
  driver.start(false);
  Allocator allocator(0x10000000u);
  const Build& b = tb.build;
  const int kbest_top = b.kbest_max >= 16 ? 2 : 1;
  RandomJobOptions options;
  options.prb_max = 3;
  options.symbols_max = 2;
  auto base = [&] {
    JobSpec spec = random_spec(tb, options);
    spec.dfts = false;
    return spec;
  };
  std::vector<std::pair<std::string, JobSpec>> corners;

  // the largest allocation first, so later jobs queue behind it
  JobSpec spec = base();
  spec.layers = 1;
  spec.two_cw = false;
  spec.prb = b.prb_limit;
  spec.symbols = 1;
  spec.kbest = 3;
  corners.emplace_back("PRB_LIMIT, one layer, KBEST 3 ignored", spec);

  spec = base();
  spec.layers = std::min(2, b.layers);
  spec.linear = true;
  spec.kbest = tb.chance(50) ? 3 : kbest_top + 1;
  spec.two_cw = false;
  corners.emplace_back("linear with an unsupported KBEST", spec);

  spec = base();
  spec.prb = 1;
  spec.symbols = 14;
  spec.layers = b.layers;
  spec.linear = false;
  spec.kbest = (int)tb.uniform(0, kbest_top);
  corners.emplace_back("14 symbols", spec);

  spec = base();
  spec.layers = b.layers;
  spec.linear = false;
  spec.two_cw = true;
  spec.kbest = kbest_top;
  spec.mod0 = 3;
  spec.mod1 = 0;
  corners.emplace_back("all layers, two codewords, largest K", spec);

  spec = base();
  spec.scale = 0;
  corners.emplace_back("LLR_SCALE 0", spec);

  spec = base();
  spec.scale = 0xFF;
  corners.emplace_back("LLR_SCALE 0xFF", spec);

  spec = base();
  spec.two_cw = false;
  spec.gran = ALY_GRAN_12;
  spec.prb = 1;
  corners.emplace_back("one group, LLR_BASE1 unaligned with one codeword", spec);

  std::vector<Job> jobs;
  for (auto& corner : corners) {
    Job job = make_job(tb, allocator, corner.second, 0);
    if (!corner.second.two_cw) job.desc[ALY_DESC_LLR_BASE1] += 4 * (uint32_t)tb.uniform(1, 7);
    job.invalid_field = expected_field(b, job.desc);
    tb.check(job.invalid_field == 0,
             format("testbench: corner \"%s\" fails field %d", corner.first.c_str(),
                    job.invalid_field));
    tb.note(format("job %zu: %s, %s", jobs.size(), corner.first.c_str(),
                   describe(job.spec).c_str()));
    jobs.push_back(job);
  }

  // INVALID jobs right behind the largest job and between the others
  const auto codes = applicable_codes(b);
  for (int i = 0; i < 4; ++i) {
    const size_t at = i == 0 ? 1 : (size_t)tb.uniform(2, jobs.size());
    jobs.insert(jobs.begin() + at,
                invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false));
  }

  // one doorbell, then ENABLE, with STATUS watched while they run
  driver.submit(jobs);
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  bool busy_seen = false;
  const uint64_t end = tb.cycle + 3000000;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail(format("%zu jobs pending", driver.pending.size()));
    const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
    const uint32_t contexts = ALY_STATUS_CTX_BUSY(status);
    tb.check(((status & ALY_STATUS_BUSY) != 0) == (contexts != 0),
             format("STATUS 0x%08x: BUSY and the context bits disagree", status));
    busy_seen |= contexts != 0;
    if (driver.service() == 0) tb.step((int)tb.uniform(20, 400));
  }
  tb.check(busy_seen, "STATUS never showed a context in use");
  tb.step(50);
  const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
  tb.check(status == ALY_STATUS_RING_EMPTY,
           format("STATUS 0x%08x with every job done, expected 0x%08x", status,
                  ALY_STATUS_RING_EMPTY));
  report(tb, driver);
}

// read and write errors in one job, error responses to records, and the
// ERROR bit and ERROR_INFO they leave
void test_job_error_mix(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.clear_done = false;
  watch_write_order(tb, driver);
  watch_read_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 4;
  options.symbols_max = 2;

  // errors by kind: 0 none, 1 read, 2 write, 3 both
  auto read_errors = std::make_shared<std::map<uint32_t, int>>();
  auto write_ranges = std::make_shared<std::vector<std::pair<uint32_t, uint32_t>>>();
  auto record_errors = std::make_shared<std::set<uint32_t>>();
  std::vector<Job> first = random_jobs(tb, allocator, 8, options);
  for (size_t i = 0; i < first.size(); ++i) {
    Job& job = first[i];
    const int kind = i < 4 ? (int)i : (int)tb.uniform(0, 3);
    if (kind & 1) pick_read_errors(tb, job, *read_errors);
    if (kind & 2) {
      job.expect_write_error = true;
      for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c)
        write_ranges->emplace_back(job.desc[ALY_DESC_LLR_BASE0 + c],
                                   llr_stream_bytes(job.spec, c));
    }
    tb.note(format("job %zu: %s, errors %d", i, describe(job.spec).c_str(), kind));
  }
  const auto codes = applicable_codes(tb.build);
  first.insert(first.begin() + tb.uniform(0, first.size()),
               invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false));
  record_errors->insert((uint32_t)tb.uniform(0, first.size() - 1));

  tb.mem.read_resp = [read_errors](uint32_t beat) {
    auto it = read_errors->find(beat);
    return it == read_errors->end() ? 0 : it->second;
  };
  driver.beat_error = [read_errors](uint32_t beat) { return read_errors->count(beat) != 0; };
  tb.mem.write_resp = [&tb, &driver, write_ranges, record_errors](uint32_t address) {
    if (driver.in_ring(address))
      return record_errors->count((address - driver.comp_base) / 32) ? (tb.chance(50) ? 2 : 3)
                                                                      : 0;
    for (auto& range : *write_ranges)
      if (address >= range.first && address - range.first < range.second)
        return tb.chance(50) ? 2 : 3;
    return 0;
  };

  // first batch: every record acknowledged, then the status it leaves
  driver.submit(first);
  wait_comp_wr(tb, (uint32_t)first.size(), 2000000);
  uint32_t words[64][2];
  for (size_t i = 0; i < first.size(); ++i) {
    words[i][0] = tb.mem.word(driver.comp_base + 32 * i);
    words[i][1] = tb.mem.word(driver.comp_base + 32 * i + 16);
  }
  const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
  const uint32_t info = tb.axil.rd(ALY_REG_ERROR_INFO);
  driver.service();
  tb.check(driver.pending.empty(), "records of the first batch missing");
  int last_error = -1;
  for (size_t i = 0; i < first.size(); ++i)
    if (ALY_REC_STATUS(words[i][0]) != ALY_STATUS_OK) last_error = (int)i;
  tb.check(last_error >= 0, "testbench: no record of the first batch reports an error");
  const uint32_t want = ALY_REC_STATUS(words[last_error][0]) |
                        ALY_REC_FIELD(words[last_error][0]) << 8 |
                        ALY_REC_SLOT(words[last_error][1]) << 16;
  tb.check(info == want,
           format("ERROR_INFO 0x%08x, expected 0x%08x from record %d", info, want, last_error));
  tb.check(irq == (ALY_IRQ_DONE | ALY_IRQ_ERROR),
           format("IRQ_STATUS 0x%02x after records with errors, expected DONE and ERROR", irq));
  expect_pins(tb, true, true, "after the first batch");
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE | ALY_IRQ_ERROR);

  // second batch clean, one record answered with an error that is not reported
  const uint32_t seq = (uint32_t)first.size();
  std::vector<Job> second = random_jobs(tb, allocator, 3, options);
  record_errors->insert(seq + (uint32_t)tb.uniform(0, 2));
  driver.submit(second);
  wait_comp_wr(tb, seq + 3, 2000000);
  const uint32_t irq2 = tb.axil.rd(ALY_REG_IRQ_STATUS);
  const uint32_t info2 = tb.axil.rd(ALY_REG_ERROR_INFO);
  driver.service();
  tb.check(irq2 == ALY_IRQ_DONE,
           format("IRQ_STATUS 0x%02x after clean jobs, one record answered with an error; "
                  "expected DONE alone",
                  irq2));
  tb.check(info2 == want,
           format("ERROR_INFO 0x%08x after clean jobs, expected it kept at 0x%08x", info2,
                  want));
  expect_pins(tb, true, false, "after the second batch");
  report(tb, driver);
}

// a memory slave that raises AWREADY only while WVALID is high
void test_job_aw_waits_w(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  tb.mem.aw_waits_for_w = true;
  uint64_t bursts = 0;
  tb.mem.write_address_hooks.push_back([&bursts](uint32_t, int, uint64_t) { ++bursts; });
  Driver driver(tb, random_comp_base(tb));
  watch_write_order(tb, driver);
  watch_read_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 4;
  auto jobs = random_jobs(tb, allocator, 6, options);
  const auto codes = applicable_codes(tb.build);
  jobs.push_back(invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false));
  std::shuffle(jobs.begin(), jobs.end(), tb.rng);
  run_jobs(tb, driver, jobs, 3, 400000);
  tb.note(format("%llu write bursts accepted with WVALID high", (unsigned long long)bursts));
  report(tb, driver);
}

// INPUT_CREDIT writes land while paced jobs take credit; both must count
void test_job_credit_race(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 5);
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  watch_write_order(tb, driver);
  watch_read_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 4;
  options.symbols_max = 2;
  std::vector<Job> jobs;
  for (int i = 0; i < 6; ++i) {
    JobSpec spec = random_spec(tb, options);
    spec.paced = i % 3 != 2;
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }

  // records arrive every one to three cycles, each symbol after a gap
  Pacer pacer(tb);
  uint64_t at = tb.cycle + 300;
  size_t records = 0;
  for (auto& job : jobs) {
    if (!job.spec.paced) continue;
    std::vector<uint64_t> cycles;
    const size_t per_symbol = (size_t)subcarriers(job.spec);
    for (size_t i = 0; i < job.paced_records.size(); ++i) {
      if (i % per_symbol == 0) at += tb.uniform(300, 600);
      cycles.push_back(at += tb.uniform(1, 3));
    }
    pacer.add_job(job, cycles);

    // a symbol's header and channel beats wait for its first record's credit
    const uint32_t* d = job.desc.data();
    const uint32_t channel_bytes = subcarriers(job.spec) / gran_size(job.spec.gran) *
                                   job.spec.layers * tb.build.record_bytes();
    for (int s = 0; s < job.spec.symbols; ++s) {
      const uint64_t first = records + s * per_symbol;
      const uint32_t header = d[ALY_DESC_RE_BASE] + s * d[ALY_DESC_RE_STRIDE];
      const uint32_t channel = d[ALY_DESC_CH_BASE] + s * d[ALY_DESC_CH_STRIDE];
      const bool own_channel = s == 0 || d[ALY_DESC_CH_STRIDE] != 0;
      const uint32_t seq = (uint32_t)(&job - jobs.data());
      tb.mem.read_beat_hooks.push_back([&tb, &pacer, first, header, channel, channel_bytes,
                                        own_channel, seq, s](uint32_t beat, uint64_t) {
        const bool is_header = beat == header;
        const bool is_channel = own_channel && beat >= channel && beat - channel < channel_bytes;
        if (!is_header && !is_channel) return;
        tb.check(pacer.credited() > first,
                 format("job seq %u read its symbol %d %s beat 0x%08x with %llu records "
                        "credited, its first record is number %llu",
                        seq, s, is_header ? "header" : "channel", beat,
                        (unsigned long long)pacer.credited(), (unsigned long long)first + 1));
      });
    }
    records += job.paced_records.size();
  }
  pacer.install();

  // zero-valued credit writes between the real ones
  driver.submit(jobs);
  int zero_writes = 0;
  const uint64_t end = tb.cycle + 2000000;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail("paced jobs did not complete");
    pacer.pump(driver);
    if (tb.chance(60)) {
      tb.axil.wr(ALY_REG_INPUT_CREDIT, 0);
      ++zero_writes;
    }
  }
  tb.check(pacer.finished(), "jobs completed before all their REs arrived");
  uint32_t credit = tb.axil.rd(ALY_REG_INPUT_CREDIT);
  tb.check(credit == 0,
           format("INPUT_CREDIT %u after %zu paced records were credited and read, "
                  "expected 0",
                  credit, records));

  // unpaced jobs leave credit alone
  const uint32_t left = (uint32_t)tb.uniform(1, 5000);
  tb.axil.wr(ALY_REG_INPUT_CREDIT, left);
  auto unpaced = random_jobs(tb, allocator, 2, options);
  for (auto& job : unpaced) tb.check(!job.spec.paced, "testbench: unpaced job drawn paced");
  driver.submit(unpaced);
  driver.run_until_idle(500000);
  credit = tb.axil.rd(ALY_REG_INPUT_CREDIT);
  tb.check(credit == left,
           format("INPUT_CREDIT %u after unpaced jobs, expected %u", credit, left));
  tb.note(format("%d zero credit writes among %zu credited records", zero_writes, records));
  report(tb, driver);
}

// ABORT written around the completion of the last job, twice in one abort,
// and with ENABLE kept set while a job is queued during the abort
void test_job_abort_edge(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.b_latency_min = tb.mem.b_latency_max = 1;
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  auto submit_one = [&] {
    std::vector<Job> jobs{
        invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false)};
    driver.submit(jobs);
  };
  auto wait_abort_done = [&](const char* when) {
    tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; },
                         5000),
             format("%s: ABORT_DONE not set", when));
  };

  for (int round = 0; round < 12; ++round) {
    // hold the record's B response so the job stays in flight
    const int kind = round % 3;
    tb.mem.b_gate = ~0ull;
    submit_one();
    tb.check(tb.wait_for([&] { return tb.mem.response_waiting(); }, 5000),
             "INVALID job wrote no record");
    const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);

    if (kind == 0) {
      // release the record's B on a swept cycle around the ABORT write
      const int offset = (int)tb.uniform(0, 8);
      tb.mem.b_gate = tb.cycle + offset;
      tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
      wait_abort_done("ABORT beside the last completion");
      tb.note(format("round %d: record B released %d cycles after the ABORT write began",
                     round, offset));
    } else if (kind == 1) {
      // a second ABORT during the abort is ignored
      tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
      tb.check(tb.axil.rd(ALY_REG_STATUS) & ALY_STATUS_ABORTING,
               "ABORTING clear with a record response held");
      tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
      tb.mem.b_gate = tb.cycle;
      wait_abort_done("double ABORT");
      tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
      tb.step(300);
      const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
      const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
      tb.check(!(irq & ALY_IRQ_ABORT_DONE) && !(status & ALY_STATUS_ABORTING),
               format("second ABORT write during an abort started another: IRQ_STATUS "
                      "0x%02x STATUS 0x%08x",
                      irq, status));
      tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE | ALY_IRQ_ERROR);
    } else {
      // ENABLE kept set: a job queued during the abort waits, then starts
      tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT | ALY_CTRL_ENABLE);
      tb.check(tb.axil.rd(ALY_REG_STATUS) & ALY_STATUS_ABORTING,
               "ABORTING clear with a record response held");
      submit_one();
      tb.step(200);
      const uint32_t during = tb.axil.rd(ALY_REG_JOB_SEQ);
      tb.check(during == seq,
               format("JOB_SEQ moved from %u to %u while the abort was in progress", seq,
                      during));
      tb.mem.b_gate = tb.cycle;
      wait_abort_done("ABORT with ENABLE kept");
      const uint32_t ctrl = tb.axil.rd(ALY_REG_CTRL);
      tb.check(ctrl == ALY_CTRL_ENABLE, format("CTRL 0x%08x after the abort", ctrl));
    }

    // the held record is the job's own, not an ABORTED one
    driver.run_until_idle(20000);
    const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
    tb.check(status == ALY_STATUS_RING_EMPTY,
             format("STATUS 0x%08x after the abort, expected 0x%08x", status,
                    ALY_STATUS_RING_EMPTY));

    // ABORT_DONE alone drives irq_done
    if (kind != 1) {
      const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
      tb.check(irq == ALY_IRQ_ABORT_DONE,
               format("IRQ_STATUS 0x%02x after the records were consumed", irq));
      expect_pins(tb, true, false, "ABORT_DONE set");
      tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
      expect_pins(tb, false, false, "ABORT_DONE cleared");
    }
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  }
  const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  tb.check(seq == driver.next_seq, format("JOB_SEQ %u, %u jobs queued", seq, driver.next_seq));
  report(tb, driver);
}

// With every record's B response held, jobs start at most once every 8
// cycles and at most 8 are in flight
void test_job_start_rate(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start(false);
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  std::vector<Job> jobs;
  for (int i = 0; i < 12; ++i)
    jobs.push_back(invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false));
  driver.submit(jobs);
  tb.mem.b_gate = ~0ull;

  // poll RING_HEAD from the ENABLE write on
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  uint64_t last_cycle = tb.axil.write_accept_cycle();
  uint32_t last_head = 0;
  int samples = 0;
  for (int i = 0; i < 60; ++i) {
    const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
    const uint64_t now = tb.axil.read_accept_cycle();
    const uint64_t allowed = (now - last_cycle + 2) / 8 + 1;
    tb.check(head - last_head <= allowed,
             format("RING_HEAD moved from %u to %u in %llu cycles", last_head, head,
                    (unsigned long long)(now - last_cycle)));
    if (head != last_head) ++samples;
    last_head = head;
    last_cycle = now;
  }

  // held records keep 8 jobs in flight
  tb.step(500);
  const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
  const uint32_t contexts = ALY_STATUS_CTX_BUSY(status);
  tb.check(seq == 8 && (uint32_t)__builtin_popcount(contexts) == seq,
           format("%u jobs started with every record response held and 12 queued, STATUS "
                  "0x%08x, expected 8 contexts in use",
                  seq, status));
  tb.check(samples > 1, format("RING_HEAD seen moving in %d of 60 reads, so the start spacing "
                               "was not sampled",
                               samples));
  tb.note(format("%u jobs in flight with records held, RING_HEAD seen moving %d times", seq,
                 samples));

  // release the records and check them all
  tb.mem.b_gate = 0;
  driver.run_until_idle(50000);
  tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 12, "not every job started");
  report(tb, driver);
}

// Abort just after a read error or an LLR write error: an ABORTED record
// carries the write-error flag if one of its LLR bursts failed and never the
// read-error flag
void test_job_abort_errors(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 12;
  auto read_errors = std::make_shared<std::map<uint32_t, int>>();
  auto write_ranges = std::make_shared<std::vector<std::pair<uint32_t, uint32_t>>>();
  auto error_owner = std::make_shared<std::map<uint32_t, uint32_t>>();  // beat to seq
  auto write_failed = std::make_shared<std::set<uint32_t>>();          // seqs
  auto read_failed = std::make_shared<std::set<uint32_t>>();
  auto range_owner = std::make_shared<std::vector<uint32_t>>();

  tb.mem.read_resp = [read_errors](uint32_t beat) {
    auto it = read_errors->find(beat);
    return it == read_errors->end() ? 0 : it->second;
  };
  driver.beat_error = [read_errors](uint32_t beat) { return read_errors->count(beat) != 0; };
  tb.mem.write_resp = [&tb, write_ranges](uint32_t address) {
    for (auto& range : *write_ranges)
      if (address >= range.first && address - range.first < range.second)
        return tb.chance(50) ? 2 : 3;
    return 0;
  };
  tb.mem.read_beat_hooks.push_back([read_errors, error_owner, read_failed](uint32_t beat,
                                                                          uint64_t) {
    if (read_errors->count(beat)) read_failed->insert((*error_owner)[beat]);
  });
  tb.mem.write_resp_hooks.push_back(
      [write_ranges, range_owner, write_failed](uint32_t address, int, int resp, uint64_t) {
        if (!resp) return;
        for (size_t i = 0; i < write_ranges->size(); ++i) {
          const auto& range = (*write_ranges)[i];
          if (address >= range.first && address - range.first < range.second)
            write_failed->insert((*range_owner)[i]);
        }
      });

  // flags of ABORTED records
  int aborted = 0, aborted_read = 0, aborted_write = 0;
  driver.on_record = [&](const Job& job, const uint32_t record[8]) {
    if (ALY_REC_STATUS(record[0]) != ALY_STATUS_ABORTED) return;
    ++aborted;
    const bool wrote = write_failed->count(job.seq) != 0;
    aborted_read += read_failed->count(job.seq) != 0;
    aborted_write += wrote;
    tb.check(!(record[4] & ALY_REC_FLAG_READ_ERROR),
             format("ABORTED record of job seq %u has the read-error flag (word 4 0x%08x)",
                    job.seq, record[4]));
    tb.check(((record[4] & ALY_REC_FLAG_WRITE_ERROR) != 0) == wrote,
             format("ABORTED record of job seq %u: write-error flag %d, an LLR burst %s "
                    "an error response",
                    job.seq, (record[4] & ALY_REC_FLAG_WRITE_ERROR) != 0,
                    wrote ? "had" : "never had"));
  };

  for (int round = 0; round < 4; ++round) {
    // two or three multi-symbol jobs with errors of one kind early on
    const bool reads = round % 2 == 0;
    std::vector<Job> jobs;
    const int count = (int)tb.uniform(2, 3);
    for (int i = 0; i < count; ++i) {
      JobSpec spec = random_spec(tb, options);
      spec.symbols = (int)tb.uniform(3, 4);
      spec.prb = (int)tb.uniform(6, 12);
      jobs.push_back(make_job(tb, allocator, spec));
    }
    driver.submit(jobs);
    for (auto& job : jobs) {
      tb.note(format("job seq %u %s, %s errors", job.seq, describe(job.spec).c_str(),
                     reads ? "read" : "write"));
      if (reads) {
        std::map<uint32_t, int> picked;
        pick_read_errors(tb, job, picked, 0);
        for (auto& beat : picked) {
          (*read_errors)[beat.first] = beat.second;
          (*error_owner)[beat.first] = job.seq;
        }
      } else {
        job.expect_write_error = true;
        for (auto& pending : driver.pending)
          if (pending.seq == job.seq) pending.expect_write_error = true;
        for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
          write_ranges->emplace_back(job.desc[ALY_DESC_LLR_BASE0 + c],
                                     llr_stream_bytes(job.spec, c));
          range_owner->push_back(job.seq);
        }
      }
    }

    // abort once the first error has been answered
    const size_t before = reads ? read_failed->size() : write_failed->size();
    tb.check(tb.wait_for([&] { return (reads ? read_failed->size() : write_failed->size()) >
                                      before; },
                         400000),
             "no error response was given");
    tb.step((int)tb.uniform(0, 50));
    abort_and_check(tb, driver, allocator, options);
  }
  tb.note(format("%d ABORTED records, %d after a read error, %d after a write error", aborted,
                 aborted_read, aborted_write));
  tb.check(aborted_read > 0 && aborted_write > 0,
           "no ABORTED record followed a read error and another a write error");
  report(tb, driver);
}

// Ring entries overwritten as soon as RING_HEAD has passed them, while
// their jobs run
void test_job_ring_reuse(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 6;
  tb.axil.idle_max = 0;
  int overwritten = 0;
  for (int round = 0; round < 10; ++round) {
    auto jobs = random_jobs(tb, allocator, (int)tb.uniform(1, 3), options);
    const uint32_t first = driver.tail;
    driver.submit(jobs);

    // overwrite each entry once the head is past it
    for (size_t i = 0; i < jobs.size(); ++i) {
      const uint32_t entry = (first + (uint32_t)i) & 127;
      tb.check(tb.wait_for(
                   [&] {
                     return ((tb.axil.rd(ALY_REG_RING_HEAD) - entry) & 127) >= 1 &&
                            ((tb.axil.rd(ALY_REG_RING_HEAD) - entry) & 127) <= 64;
                   },
                   5000),
               format("RING_HEAD did not pass entry %u", entry));
      for (int w = 0; w < 8; ++w)
        tb.axil.wr(ALY_RING_WORD(entry & 63, w), (uint32_t)tb.rng());
      ++overwritten;
    }
    driver.run_until_idle(1000000);
  }
  tb.note(format("%d ring entries overwritten behind the head", overwritten));
  report(tb, driver);
}

// a read accepted with a write of the same register returns the value
// before the write, also where the write has a side effect
void test_reg_same_cycle_effects(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.axil.idle_max = 0;
  tb.axil.wr(ALY_REG_IRQ_ENABLE, 0);
  int same = 0;
  for (int i = 0; i < 120; ++i) {
    uint32_t offset = 0, data = 0, before = 0;
    switch (i % 4) {
      case 0:
        // W1C of both error bits
        tb.axil.wr(ALY_REG_RING_TAIL, 100);
        tb.axil.wr(ALY_REG_COMP_RD, 9);
        offset = ALY_REG_IRQ_STATUS;
        data = ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR;
        break;
      case 1:
        // INPUT_CREDIT adds
        offset = ALY_REG_INPUT_CREDIT;
        data = (uint32_t)tb.uniform(1, 1000);
        break;
      case 2:
        // RING_TAIL doorbell with ENABLE clear
        offset = ALY_REG_RING_TAIL;
        data = (tb.axil.rd(ALY_REG_RING_TAIL) + 1) & 127;
        if (data == 65) data = tb.axil.rd(ALY_REG_RING_TAIL);
        break;
      default:
        // a plain read-write register
        offset = ALY_REG_PM_IDLE;
        data = (uint32_t)tb.uniform(0, 0xFFFF);
        break;
    }
    before = tb.axil.rd(offset);
    tb.axil.start_write(offset, data);
    tb.axil.start_read(offset);
    while (tb.axil.write_busy() || tb.axil.read_busy()) tb.step();
    const uint32_t seen = tb.axil.read_data();
    const bool together = tb.axil.read_accept_cycle() == tb.axil.write_accept_cycle();
    const uint64_t taken = std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
    const uint32_t after = tb.axil.rd(offset);
    if (together || tb.axil.read_accept_cycle() <= taken) {
      same += together;
      tb.check(seen == before,
               format("read of 0x%03x accepted %s its write returned 0x%08x, expected the "
                      "old 0x%08x (0x%08x after)",
                      offset, together ? "with" : "before", seen, before, after));
    } else {
      tb.check(seen == before || seen == after,
               format("read of 0x%03x returned 0x%08x, neither 0x%08x nor 0x%08x", offset,
                      seen, before, after));
    }
  }
  tb.note(format("%d of 120 reads accepted in the cycle of their write", same));
  tb.check(same > 0, "no read met its write in one cycle");
}

// An INVALID job in flight behind a long job when the abort is taken. It
// has no input data, so it may complete normally as INVALID; if its record
// ends ABORTED instead, ERROR_INFO must still hold its field code.
void test_job_abort_invalid(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  RandomJobOptions options;
  for (int round = 0; round < 4; ++round) {
    // a long K-best job, then an INVALID one
    JobSpec spec = random_spec(tb, options);
    spec.layers = std::max(2, tb.build.layers);
    spec.linear = false;
    spec.prb = std::min(24, tb.build.prb_limit);
    spec.symbols = 3;
    std::vector<Job> jobs{make_job(tb, allocator, spec),
                          invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)],
                                      false)};
    const uint32_t first = driver.next_seq;
    driver.submit(jobs);
    const Job invalid = driver.pending.back();

    // abort once both have started and the long job writes LLRs
    const uint64_t beats = tb.mem.write_beats;
    tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats + 4; }, 400000),
             "the long job wrote no LLRs");
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == first + 2, "the INVALID job did not start");
    driver.abort_mode = true;
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
    tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; },
                         400000),
             "ABORT_DONE not set");

    // the long job's record through the driver, the INVALID one by hand
    driver.service(1);
    tb.check(tb.axil.rd(ALY_REG_COMP_WR) == ((first + 2) & 127), "no record for the INVALID job");
    const uint32_t at = driver.comp_base + 32 * ((first + 1) & 63);
    uint32_t record[8];
    for (int w = 0; w < 8; ++w) record[w] = tb.mem.word(at + 4 * w);
    const uint32_t status = ALY_REC_STATUS(record[0]);
    const uint32_t info = tb.axil.rd(ALY_REG_ERROR_INFO);
    tb.note(format("round %d: INVALID job (field %d) ended with status %u, FIELD %u, word 4 "
                   "0x%08x, ERROR_INFO 0x%08x",
                   round, invalid.invalid_field, status, ALY_REC_FIELD(record[0]), record[4],
                   info));
    tb.check(ALY_REC_TAG(record[0]) == invalid.spec.tag && record[1] == invalid.seq &&
                 ALY_REC_SLOT(record[4]) == invalid.slot &&
                 record[2] == 0 && record[3] == 0 && record[5] == 0 && record[6] == 0 &&
                 record[7] == 0,
             format("record of the INVALID job: words 0x%08x 0x%08x 0x%08x 0x%08x 0x%08x",
                    record[0], record[1], record[2], record[3], record[4]));
    // an INVALID job reads no input, so an abort leaves its status alone
    tb.check(status == ALY_STATUS_INVALID && ALY_REC_FIELD(record[0]) == invalid.invalid_field &&
                 (record[4] & 0x700u) == 0,
             format("record of the INVALID job: word 0 0x%08x word 4 0x%08x", record[0],
                    record[4]));
    tb.check(ALY_ERROR_INFO_STATUS(info) == status &&
                 ALY_ERROR_INFO_FIELD(info) == invalid.invalid_field &&
                 ALY_ERROR_INFO_SLOT(info) == invalid.slot,
             format("ERROR_INFO 0x%08x after the INVALID job (status %u, field %d, slot %u)", info,
                    status, invalid.invalid_field, invalid.slot));
    driver.pending.pop_front();
    driver.comp_rd = (driver.comp_rd + 1) & 127;
    tb.axil.wr(ALY_REG_COMP_RD, driver.comp_rd);
    driver.abort_mode = false;
    tb.axil.wr(ALY_REG_IRQ_STATUS, 0x1F);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  }
  report(tb, driver);
}

}  // namespace tb
