// Job tests

#include <algorithm>
#include <map>
#include <set>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

uint32_t random_comp_base(Tb& tb) {
  return 0x08000000u + 32u * (uint32_t)tb.uniform(0, 4095);
}

void randomize_memory_timing(Tb& tb, int wait_percent) {
  tb.mem.wait_percent = wait_percent;
  tb.mem.read_latency_min = (int)tb.uniform(1, 8);
  tb.mem.read_latency_max = tb.mem.read_latency_min + (int)tb.uniform(0, 60);
  tb.mem.b_latency_min = (int)tb.uniform(1, 4);
  tb.mem.b_latency_max = tb.mem.b_latency_min + (int)tb.uniform(0, 30);
  tb.mem.w_stall_percent = (int)tb.uniform(0, 15);
}

bool abort_done(Tb& tb) { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; }

// Each rise of irq_done needs a record acknowledged since the previous rise.
void watch_done_order(Tb& tb, Driver& driver) {
  auto previous = std::make_shared<bool>(false);
  auto acks = std::make_shared<uint64_t>(0);
  tb.cycle_hooks.push_back([&tb, &driver, previous, acks] {
    const bool now = tb.dut->irq_done;
    if (now && !*previous) {
      tb.check(driver.record_acks > *acks,
               "irq_done rose with no completion record acknowledged since "
               "its last rise");
      *acks = driver.record_acks;
    }
    *previous = now;
  });
}

// submit while the ring has room and service completions
void run_jobs(Tb& tb, Driver& driver, std::vector<Job>& jobs, int batch_max,
              uint64_t limit) {
  size_t next = 0;
  const uint64_t end = tb.cycle + limit;
  while (next < jobs.size() || !driver.pending.empty()) {
    if (tb.cycle > end)
      tb.fail(format("%zu jobs pending after %llu cycles", driver.pending.size(),
                     (unsigned long long)limit));
    if (next < jobs.size() && driver.pending.size() < 48) {
      std::vector<Job> batch;
      const size_t count =
          std::min(jobs.size() - next, (size_t)tb.uniform(1, batch_max));
      for (size_t i = 0; i < count; ++i) batch.push_back(jobs[next++]);
      driver.submit(batch);
    }
    if (driver.service() == 0) tb.step((int)tb.uniform(10, 300));
  }
}

std::vector<Job> random_jobs(Tb& tb, Allocator& allocator, int count,
                             const RandomJobOptions& options) {
  std::vector<Job> jobs;
  for (int i = 0; i < count; ++i)
    jobs.push_back(make_job(tb, allocator, random_spec(tb, options),
                            options.corner_percent));
  return jobs;
}

void report(Tb& tb, Driver& driver) {
  tb.note(format("%d jobs checked, %d LLR bytes compared, %llu read beats, "
                 "%llu write beats",
                 driver.checked, driver.llr_bytes_checked,
                 (unsigned long long)tb.mem.read_beats,
                 (unsigned long long)tb.mem.write_beats));
  std::string bins;
  for (const auto& bin : driver.covered) bins += " " + bin;
  tb.note("covered:" + bins);
}

namespace {

// Applies one descriptor fault that fails the given field code.
void apply_fault(Tb& tb, Job& job, int code) {
  uint32_t* d = job.desc.data();
  const Build& b = tb.build;
  auto set_layers = [&](int layers) { d[0] = (d[0] & ~0x700u) | ALY_D0_LAYERS(layers); };
  switch (code) {
    case ALY_FIELD_MODE:
      d[0] |= ALY_D0_MODE_DFTS;
      break;
    case ALY_FIELD_LAYERS:
      set_layers(tb.chance(50) ? 0 : (int)tb.uniform(b.layers + 1, 7));
      break;
    case ALY_FIELD_KBEST:
      d[0] &= ~ALY_D0_LINEAR;
      if (((d[0] >> 8) & 7) < 2) set_layers(2);
      d[0] = (d[0] & ~(3u << 12)) |
             ALY_D0_KBEST(b.kbest_max < 16 && tb.chance(50) ? 2 : 3);
      break;
    case ALY_FIELD_CODEWORDS:
      d[0] |= ALY_D0_TWO_CW;
      set_layers(1);
      break;
    case ALY_FIELD_PRB:
      d[1] = (d[1] & ~0x1FFu) |
             (tb.chance(50) ? 0 : (uint32_t)tb.uniform(b.prb_limit + 1, 511));
      break;
    case ALY_FIELD_SYMBOLS:
      d[1] = (d[1] & ~0xF000u) | ALY_D1_SYMBOLS(tb.chance(50) ? 0 : 15);
      break;
    case ALY_FIELD_DFTS_SIZE: {
      static const int bad[] = {7, 11, 13, 14, 17, 19, 21, 22, 271};
      d[0] |= ALY_D0_MODE_DFTS;
      d[0] &= ~ALY_D0_TWO_CW;
      set_layers(1);
      d[1] = (d[1] & ~0x1FFu) | (uint32_t)bad[tb.uniform(0, 8)];
      break;
    }
    case ALY_FIELD_DFTS_LOAD:
      d[0] |= ALY_D0_MODE_DFTS;
      d[0] &= ~ALY_D0_TWO_CW;
      set_layers((int)tb.uniform(2, b.layers));
      d[1] = (d[1] & ~0x1FFu) | 225u;
      break;
    case ALY_FIELD_ALIGN: {
      const int word = (int)tb.uniform(ALY_DESC_RE_BASE,
                                       (d[0] & ALY_D0_TWO_CW) ? 7 : 6);
      // Set the low bits rather than add to them, so that a second ALIGN
      // fault on the same word cannot bring it back to a multiple of 32.
      d[word] = (d[word] & ~31u) | 4 * (uint32_t)tb.uniform(1, 7);
      break;
    }
    default: {
      static const uint32_t bits[] = {5, 6, 7, 11, 20, 21, 22, 23};
      if (tb.chance(70))
        d[0] |= 1u << bits[tb.uniform(0, 7)];
      else
        d[1] |= 1u << tb.uniform(9, 11);
      break;
    }
  }
}

}  // namespace

std::vector<int> applicable_codes(const Build& b) {
  std::vector<int> codes;
  if (!b.dfts) codes.push_back(ALY_FIELD_MODE);
  for (int c : {ALY_FIELD_LAYERS, ALY_FIELD_KBEST, ALY_FIELD_CODEWORDS,
                ALY_FIELD_PRB, ALY_FIELD_SYMBOLS})
    codes.push_back(c);
  if (b.dfts) {
    codes.push_back(ALY_FIELD_DFTS_SIZE);
    codes.push_back(ALY_FIELD_DFTS_LOAD);
  }
  codes.push_back(ALY_FIELD_ALIGN);
  codes.push_back(ALY_FIELD_RESERVED);
  return codes;
}

Job invalid_job(Tb& tb, Allocator& allocator, int code, bool second_fault) {
  RandomJobOptions options;
  Job job;
  job.spec = random_spec(tb, options);
  job.desc = encode(job.spec);
  for (int w = 2; w <= 5; ++w) job.desc[w] = 32 * (uint32_t)tb.uniform(0, 1 << 20);
  for (int c = 0; c < 2; ++c) {
    const uint32_t base = allocator.take(4096, tb);
    job.desc[ALY_DESC_LLR_BASE0 + c] = base;
    tb.mem.allow_writes(base, 4096, true);
  }
  apply_fault(tb, job, code);
  const auto codes = applicable_codes(tb.build);
  if (second_fault) apply_fault(tb, job, codes[tb.uniform(0, codes.size() - 1)]);
  job.invalid_field = expected_field(tb.build, job.desc);
  if (!job.invalid_field)
    tb.fail(format("testbench: fault %d left descriptor valid", code));
  job.spec.tag = (uint16_t)(job.desc[1] >> 16);
  job.spec.two_cw = job.desc[0] & ALY_D0_TWO_CW;
  return job;
}

// INVALID descriptors for every field code
void test_job_invalid(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 20);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);

  const auto codes = applicable_codes(tb.build);
  std::vector<Job> jobs;
  for (int round = 0; round < 9; ++round)
    for (int code : codes) jobs.push_back(invalid_job(tb, allocator, code, round >= 3 && tb.chance(40)));
  std::shuffle(jobs.begin(), jobs.end(), tb.rng);
  tb.note(format("%zu invalid jobs over %zu field codes", jobs.size(), codes.size()));

  size_t next = 0;
  while (next < jobs.size() || !driver.pending.empty()) {
    if (next < jobs.size() && driver.pending.size() < 40) {
      std::vector<Job> batch;
      const size_t count = std::min(jobs.size() - next, (size_t)tb.uniform(1, 12));
      for (size_t i = 0; i < count; ++i) batch.push_back(jobs[next++]);
      driver.submit(batch);
    }
    tb.step((int)tb.uniform(0, 200));
    const Job last = driver.pending.empty() ? Job() : driver.pending.back();
    const int consumed = driver.service();
    if (consumed && driver.pending.empty()) {
      // every record is INVALID, so ERROR_INFO holds the newest one
      const uint32_t info = tb.axil.rd(ALY_REG_ERROR_INFO);
      tb.check(ALY_ERROR_INFO_STATUS(info) == ALY_STATUS_INVALID &&
                   ALY_ERROR_INFO_FIELD(info) == last.invalid_field &&
                   ALY_ERROR_INFO_SLOT(info) == last.slot,
               format("ERROR_INFO 0x%08x after job seq %u (field %d slot %u)",
                      info, last.seq, last.invalid_field, last.slot));
    }
  }
  const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  tb.check(seq == jobs.size(), format("JOB_SEQ %u after %zu jobs", seq, jobs.size()));
  tb.note(format("%d INVALID records checked, %llu read beats",
                 driver.checked, (unsigned long long)tb.mem.read_beats));

  // the doorbell rule with head away from zero
  tb.axil.wr(ALY_REG_CTRL, 0);
  const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
  tb.check(head == driver.tail, format("RING_HEAD %u, tail %u", head, driver.tail));
  tb.axil.wr(ALY_REG_IRQ_STATUS, 0x1F);
  tb.axil.wr(ALY_REG_RING_TAIL, (head + 65) & 127);
  tb.check(tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_RING_ERROR,
           "RING_TAIL write past the free space not refused");
  tb.axil.wr(ALY_REG_RING_TAIL, (head + 64) & 127);
  tb.check(tb.axil.rd(ALY_REG_RING_TAIL) == ((head + 64) & 127),
           "RING_TAIL write filling the ring refused");
  const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
  tb.check(status & ALY_STATUS_RING_FULL, format("STATUS 0x%08x with a full ring", status));
}

// a DONE set by a record in the cycle software clears it stays set
void test_job_w1c_race(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.b_latency_min = tb.mem.b_latency_max = 1;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  tb.axil.wr(ALY_REG_IRQ_ENABLE, ALY_IRQ_DONE);
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  tb.axil.idle_max = 0;

  uint64_t record_cycle = 0;
  tb.mem.write_resp_hooks.push_back([&](uint32_t address, int, int, uint64_t cycle) {
    if (address >= driver.comp_base && address < driver.comp_base + 2048) record_cycle = cycle;
  });
  auto hold_record = [&] {
    tb.mem.b_gate = ~0ull;
    auto jobs = std::vector<Job>{invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false)};
    driver.submit(jobs);
    tb.check(tb.wait_for([&] { return tb.mem.response_waiting(); }, 5000),
             "INVALID job wrote no record");
  };
  // record the cycle of every edge of irq_done
  auto rise = std::make_shared<uint64_t>(0);
  auto fall = std::make_shared<uint64_t>(0);
  auto level = std::make_shared<bool>(tb.dut->irq_done);
  tb.cycle_hooks.push_back([&tb, rise, fall, level] {
    if (tb.dut->irq_done != *level) *(tb.dut->irq_done ? rise : fall) = tb.cycle;
    *level = tb.dut->irq_done;
  });

  // calibrate the set path from the record's B response
  hold_record();
  tb.mem.b_gate = tb.cycle;
  tb.step(100);
  tb.check(record_cycle != 0 && *rise > record_cycle, "record B did not raise irq_done");
  const int64_t set_latency = (int64_t)*rise - (int64_t)record_cycle;

  // calibrate the clear path from the W1C write
  const uint64_t present = tb.cycle;
  tb.axil.start_write(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE);
  while (tb.axil.write_busy()) tb.step();
  tb.step(100);
  const uint64_t accepted = std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
  tb.check(*fall > accepted, "W1C of DONE did not lower irq_done");
  const int64_t clear_latency = (int64_t)*fall - (int64_t)accepted;
  const int64_t accept_delay = (int64_t)(accepted - present);
  driver.service();
  tb.note(format("DONE sets %lld cycles after a record B, clears %lld after a W1C",
                 (long long)set_latency, (long long)clear_latency));

  // sweep the record's B response around the W1C
  int same = 0;
  for (int i = 0; i < 40; ++i) {
    const int64_t offset = (int64_t)tb.uniform(0, 6) - 3;
    hold_record();
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE);
    tb.step(10);
    record_cycle = 0;
    const uint64_t start = tb.cycle;
    tb.mem.b_gate = start + accept_delay + clear_latency - set_latency + offset;
    tb.axil.start_write(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE);
    while (tb.axil.write_busy() || record_cycle == 0) tb.step();
    tb.step(20);
    const uint64_t w1c = std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
    const int64_t skew = ((int64_t)record_cycle + set_latency) - ((int64_t)w1c + clear_latency);
    const bool done = tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_DONE;
    if (skew == 0) ++same;
    tb.check(done == (skew >= 0),
             format("record B at %llu, W1C at %llu (skew %lld): DONE %s",
                    (unsigned long long)record_cycle, (unsigned long long)w1c,
                    (long long)skew, done ? "set" : "clear"));
    driver.service();
  }
  tb.note(format("%d of 40 records set DONE in the cycle of the W1C", same));
  tb.check(same > 0, "no record met a W1C in one cycle");
}

// software lags the completion ring (63 unconsumed, 8 queued)
void test_job_comp_lag(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  auto make = [&](int count) {
    std::vector<Job> jobs;
    for (int i = 0; i < count; ++i)
      jobs.push_back(invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false));
    return jobs;
  };

  // 63 records left unconsumed
  auto first = make(63);
  driver.submit(first);
  const bool written = tb.wait_for(
      [&] { return tb.axil.rd(ALY_REG_COMP_WR) == 63; }, 20000);
  tb.check(written, "63 INVALID jobs did not complete");

  // exactly one of 8 queued jobs may start
  auto second = make(8);
  driver.submit(second);
  tb.step(3000);
  uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
  uint32_t comp_wr = tb.axil.rd(ALY_REG_COMP_WR);
  tb.check(seq == 64 && head == 64 && comp_wr == 64,
           format("with 63 records unconsumed: JOB_SEQ %u RING_HEAD %u COMP_WR %u, "
                  "expected 64 each",
                  seq, head, comp_wr));

  // COMP_RD writes past COMP_WR are refused
  for (uint32_t value : {65u, 100u, 127u}) {
    tb.axil.wr(ALY_REG_COMP_RD, value);
    const uint32_t seen = tb.axil.rd(ALY_REG_COMP_RD);
    const uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
    tb.check(seen == 0 && (status & ALY_IRQ_COMP_ERROR),
             format("COMP_RD write %u with COMP_WR 64: COMP_RD %u, IRQ_STATUS 0x%02x",
                    value, seen, status));
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_COMP_ERROR);
  }

  // consuming three lets three more start
  driver.service(3);
  tb.step(3000);
  seq = tb.axil.rd(ALY_REG_JOB_SEQ);
  comp_wr = tb.axil.rd(ALY_REG_COMP_WR);
  tb.check(seq == 67 && comp_wr == 67,
           format("after consuming 3: JOB_SEQ %u COMP_WR %u, expected 67", seq, comp_wr));
  driver.run_until_idle(50000);
  tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 71, "not every queued job ran");
  tb.note(format("%d records checked through the lagging ring", driver.checked));
}

// random jobs against the model
void test_job_random(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, (int)tb.uniform(0, 30));
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | (uint32_t)tb.uniform(0, 2));

  for (int round = 0; round < 3; ++round) {
    // register values the arithmetic uses change only between jobs
    if (tb.chance(50)) {
      driver.registers.llr_clip = (uint8_t)tb.uniform(1, 127);
      tb.axil.wr(ALY_REG_LLR_CLIP, driver.registers.llr_clip);
    }
    if (tb.chance(30)) {
      driver.registers.noise_floor_mant = (uint16_t)tb.uniform(0, 0xFFFF);
      driver.registers.noise_floor_exp = (int8_t)tb.uniform(0, 40) - 40;
      tb.axil.wr(ALY_REG_NOISE_FLOOR,
                 ALY_NOISE_FLOOR(driver.registers.noise_floor_mant,
                                 driver.registers.noise_floor_exp));
    }
    RandomJobOptions options;
    options.prb_max = tb.chance(20) ? 40 : 6;
    auto jobs = random_jobs(tb, allocator, 4, options);

    // at least one job per round whose symbols end mid-beat
    JobSpec spec = random_spec(tb, options);
    while (!ends_mid_beat(spec) || spec.symbols < 2) spec = random_spec(tb, options);
    jobs.push_back(make_job(tb, allocator, spec));
    for (auto& job : jobs) tb.note("job " + describe(job.spec));
    run_jobs(tb, driver, jobs, 4, 3000000);
  }
  report(tb, driver);
}

// Linear and seeded jobs at fine LLR scales and moderate SNR, so that few
// LLRs saturate and a one-LSB change in the MMSE weights or SINR moves some
// of them across a rounding step.
void test_job_linear_fine(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  std::vector<Job> jobs;
  for (int i = 0; i < 9; ++i) {
    RandomJobOptions options;
    JobSpec spec = random_spec(tb, options);
    spec.layers = (int)tb.uniform(1, tb.build.layers);
    spec.linear = i % 3 != 2;
    spec.seed = i % 3 == 2;
    if (spec.seed && spec.layers < 2) spec.layers = 2;
    spec.two_cw = false;
    spec.scale = (int)tb.uniform(0x40, 0xFF);
    spec.prb = (int)tb.uniform(20, std::min(40, tb.build.prb_limit));
    spec.symbols = 3;
    jobs.push_back(make_job(tb, allocator, spec, 0));
    tb.note("job " + describe(spec));
  }
  run_jobs(tb, driver, jobs, 3, 3000000);
  report(tb, driver);
}

// two codewords with unequal modulations
void test_job_two_codewords(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 20);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  std::vector<Job> jobs;
  for (int i = 0; i < 10; ++i) {
    RandomJobOptions options;
    JobSpec spec = random_spec(tb, options);
    spec.layers = (int)tb.uniform(2, tb.build.layers);
    spec.two_cw = true;
    spec.dfts = false;
    spec.mod1 = (spec.mod0 + (int)tb.uniform(1, 3)) & 3;
    spec.linear = tb.chance(15);
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }
  run_jobs(tb, driver, jobs, 3, 3000000);
  report(tb, driver);
}

// K and modulation change between back-to-back jobs on every engine
void test_job_back_to_back(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);
  std::vector<Job> jobs;
  for (int i = 0; i < 16; ++i) {
    RandomJobOptions options;
    options.prb_max = i % 4 == 0 ? 20 : 3;
    JobSpec spec = random_spec(tb, options);
    spec.layers = (int)tb.uniform(2, tb.build.layers);
    spec.linear = false;
    spec.kbest = i % (tb.build.kbest_max >= 16 ? 3 : 2);
    spec.mod0 = (i / 2) % 4;
    spec.mod1 = (i / 2 + 1) % 4;
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }
  // one doorbell for all, so no job waits for the one before to drain
  driver.submit(jobs);
  driver.run_until_idle(3000000);
  report(tb, driver);
}

// every job a corner case: zero noise, identical columns, saturation, high noise
void test_job_corners(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.corner_percent = 100;
  auto jobs = random_jobs(tb, allocator, 12, options);
  run_jobs(tb, driver, jobs, 4, 3000000);
  report(tb, driver);
}

// DFT-spread jobs, one PRB beside large allocations
void test_job_dfts(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.check(tb.build.dfts, "job_dfts runs only on a build with DFTS_EN");
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  std::vector<Job> jobs;
  for (int i = 0; i < 6; ++i) {
    RandomJobOptions options;
    options.allow_dfts = true;
    options.prb_max = i == 2 ? 270 : 25;
    JobSpec spec = random_spec(tb, options);
    while (!spec.dfts) spec = random_spec(tb, options);
    if (i == 1) spec.prb = 1;
    if (i == 2) {
      spec.layers = 1;
      spec.prb = 270;
    }
    spec.symbols = std::min(spec.symbols, 2);
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }
  run_jobs(tb, driver, jobs, 3, 4000000);
  report(tb, driver);
}

// read errors on chosen beats: READ_ERROR with every LLR written
void test_job_read_error(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  auto jobs = random_jobs(tb, allocator, 8, options);
  auto errors = std::make_shared<std::map<uint32_t, int>>();
  for (auto& job : jobs) {
    if (tb.chance(30)) continue;
    const int count = (int)tb.uniform(1, 3);
    for (int i = 0; i < count; ++i) {
      const int symbol = (int)tb.uniform(0, job.spec.symbols - 1);
      uint32_t beat;
      if (tb.chance(50)) {
        const uint32_t block = job.desc[ALY_DESC_RE_BASE] + symbol * job.desc[ALY_DESC_RE_STRIDE];
        beat = block + 32 * (uint32_t)tb.uniform(0, (job.re_bytes_per_symbol - 1) / 32);
      } else {
        const uint32_t groups = subcarriers(job.spec) / gran_size(job.spec.gran);
        const uint32_t bytes = groups * job.spec.layers * tb.build.record_bytes();
        beat = job.desc[ALY_DESC_CH_BASE] + symbol * job.desc[ALY_DESC_CH_STRIDE] +
               32 * (uint32_t)tb.uniform(0, (bytes - 1) / 32);
      }
      (*errors)[beat] = tb.chance(50) ? 2 : 3;
    }
    tb.note("job " + describe(job.spec) + " with read errors");
  }
  tb.mem.read_resp = [errors](uint32_t beat) {
    auto it = errors->find(beat);
    return it == errors->end() ? 0 : it->second;
  };
  driver.beat_error = [errors](uint32_t beat) { return errors->count(beat) != 0; };
  run_jobs(tb, driver, jobs, 3, 3000000);
  report(tb, driver);
  tb.check(!errors->empty() && driver.covered.count("READ_ERROR"),
           format("no READ_ERROR record among %d jobs with %zu error beats", driver.checked,
                  errors->size()));
}

// write errors: WRITE_ERROR on the jobs whose LLR bursts fail
void test_job_write_error(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  auto jobs = random_jobs(tb, allocator, 8, options);
  auto ranges = std::make_shared<std::vector<std::pair<uint32_t, uint32_t>>>();
  for (auto& job : jobs) {
    if (!tb.chance(40)) continue;
    job.expect_write_error = true;
    for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c)
      ranges->emplace_back(job.desc[ALY_DESC_LLR_BASE0 + c], llr_stream_bytes(job.spec, c));
  }
  tb.mem.write_resp = [ranges, &tb](uint32_t address) {
    for (auto& range : *ranges)
      if (address >= range.first && address - range.first < range.second)
        return tb.chance(50) ? 2 : 3;
    return 0;
  };
  run_jobs(tb, driver, jobs, 3, 3000000);
  report(tb, driver);
  tb.check(!ranges->empty() && driver.covered.count("WRITE_ERROR"),
           format("no WRITE_ERROR record among %d jobs with %zu failing streams", driver.checked,
                  ranges->size()));
}

// Abort whatever is in flight with ENABLE clear, check the abort's outcome,
// then run the kept jobs and one queued during the abort to completion.
void abort_and_check(Tb& tb, Driver& driver, Allocator& allocator,
                     const RandomJobOptions& options) {
  driver.abort_mode = true;
  const uint32_t tail_at_abort = driver.tail;
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
  const bool late = tb.chance(50);
  if (late) {
    auto late_jobs = random_jobs(tb, allocator, 1, options);
    driver.submit(late_jobs);
  }
  const bool done = tb.wait_for(
      [&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; }, 400000);
  tb.check(done, "ABORT_DONE not set");
  const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
  tb.check((status & (ALY_STATUS_ABORTING | ALY_STATUS_BUSY)) == 0,
           format("STATUS 0x%08x after ABORT_DONE", status));
  tb.check(tb.axil.rd(ALY_REG_INPUT_CREDIT) == 0, "credit not cleared by the abort");
  const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
  tb.check(head == tail_at_abort,
           format("RING_HEAD %u after the abort, the tail was %u", head, tail_at_abort));
  tb.check(tb.axil.rd(ALY_REG_RING_TAIL) == driver.tail,
           "a RING_TAIL write made during the abort was lost");

  // jobs past JOB_SEQ were dropped and wrote nothing
  Job late_job;
  if (late) {
    late_job = driver.pending.back();
    driver.pending.pop_back();
  }
  const uint32_t started = tb.axil.rd(ALY_REG_JOB_SEQ);
  std::deque<Job> kept;
  for (auto& job : driver.pending) {
    if (job.seq < started) {
      kept.push_back(job);
      continue;
    }
    for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
      const uint32_t base = job.desc[ALY_DESC_LLR_BASE0 + c];
      for (uint32_t i = 0; i < llr_stream_bytes(job.spec, c); ++i)
        tb.check(tb.mem.write_count(base + i) == 0,
                 format("dropped job seq %u wrote LLR byte %u", job.seq, i));
    }
  }
  tb.note(format("abort: %zu of %zu jobs started%s", kept.size(), driver.pending.size(),
                 late ? ", one queued during the abort" : ""));
  driver.pending = kept;
  driver.next_seq = started;
  driver.run_until_idle(100000);
  driver.abort_mode = false;
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);

  // the job queued during the abort runs once ENABLE is set again
  if (late) {
    late_job.seq = driver.next_seq++;
    driver.pending.push_back(late_job);
  }
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  driver.run_until_idle(2000000);
}

// abort at random points, then a clean job
static void abort_rounds(Tb& tb, bool dfts) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  for (int round = 0; round < 4; ++round) {
    RandomJobOptions options;
    options.allow_dfts = dfts;
    options.prb_max = 20;
    std::vector<Job> jobs;
    const int count = (int)tb.uniform(2, 8);
    for (int i = 0; i < count; ++i) {
      JobSpec spec = random_spec(tb, options);
      while (dfts && i == 0 && !spec.dfts) spec = random_spec(tb, options);
      jobs.push_back(make_job(tb, allocator, spec));
    }
    driver.submit(jobs);
    for (const Job& job : jobs) tb.note(format("job seq %u %s", job.seq, describe(job.spec).c_str()));
    tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)tb.uniform(0, 100));
    tb.step((int)tb.uniform(0, round == 0 ? 100 : 4000));
    tb.note("abort");
    abort_and_check(tb, driver, allocator, options);

    // a clean job after the abort
    auto clean = random_jobs(tb, allocator, 1, options);
    driver.submit(clean);
    driver.run_until_idle(2000000);
  }
  report(tb, driver);
  tb.check(driver.covered.count("ABORTED") != 0,
           "no job ended ABORTED, so no abort cut a job and the prefix checks saw nothing");
}

void test_job_abort(Tb& tb) { abort_rounds(tb, false); }

void test_job_abort_dfts(Tb& tb) {
  tb.check(tb.build.dfts, "job_abort_dfts runs only on a build with DFTS_EN");
  abort_rounds(tb, true);
}

// reset under traffic, then a clean job
void test_job_reset_traffic(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  Allocator allocator(0x10000000u);
  for (int round = 0; round < 3; ++round) {
    randomize_memory_timing(tb, 20);
    Driver busy(tb, random_comp_base(tb));
    busy.start();
    RandomJobOptions options;
    options.prb_max = 20;
    auto jobs = random_jobs(tb, allocator, (int)tb.uniform(2, 6), options);
    busy.submit(jobs);
    tb.step((int)tb.uniform(50, 15000));

    // reset with bursts in flight; memory keeps its contents
    tb.note(format("reset with %d read and %d write bursts outstanding",
                   tb.mem.reads_outstanding(), tb.mem.writes_outstanding()));
    // From the reset on, no write of the old traffic may reach memory.
    tb.mem.clear_write_regions();
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 20));
    tb.release_reset();
    tb.step(1);
    const int idle = tb.axil.idle_max;
    tb.axil.idle_max = 0;
    tb.check(tb.axil.rd(ALY_REG_ID) == ALY_ID_VALUE, "first read after reset");
    tb.axil.idle_max = idle;
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 0 && tb.axil.rd(ALY_REG_RING_HEAD) == 0 &&
                 tb.axil.rd(ALY_REG_COMP_WR) == 0 && tb.axil.rd(ALY_REG_STATUS) == ALY_STATUS_RING_EMPTY,
             "ring and contexts not reset");

    tb.mem.write_resp_hooks.clear();
    tb.cycle_hooks.clear();
    Driver driver(tb, random_comp_base(tb));
    driver.start();
    auto clean = random_jobs(tb, allocator, 2, options);
    driver.submit(clean);
    driver.run_until_idle(2000000);
    tb.mem.write_resp_hooks.clear();
  }
}

// paced jobs through INPUT_CREDIT with REs written at air time
void test_job_paced(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 10;
  std::vector<Job> jobs;
  for (int i = 0; i < 6; ++i) {
    JobSpec spec = random_spec(tb, options);
    spec.paced = i == 0 || tb.chance(60);
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }

  // air schedule of every paced record, in job order
  Pacer pacer(tb);
  uint64_t at = tb.cycle + 500;
  for (auto& job : jobs) {
    if (!job.spec.paced) continue;
    std::vector<uint64_t> cycles;
    for (size_t i = 0; i < job.paced_records.size(); ++i)
      cycles.push_back(at += tb.uniform(1, 6));
    pacer.add_job(job, cycles);
  }
  pacer.install();

  driver.submit(jobs);
  const uint64_t end = tb.cycle + 3000000;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail("paced jobs did not complete");
    pacer.pump(driver);
  }
  tb.check(pacer.finished(), "jobs completed before all their REs arrived");
  report(tb, driver);
}

// light load with clock gates closing between jobs
void test_job_light_load(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  const uint32_t idle = (uint32_t)tb.uniform(1, 8);
  tb.axil.wr(ALY_REG_PM_IDLE, idle);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  RandomJobOptions options;
  options.prb_max = 2;
  options.symbols_max = 2;
  for (int i = 0; i < 12; ++i) {
    auto jobs = random_jobs(tb, allocator, 1, options);
    driver.submit(jobs);
    driver.run_until_idle(500000);
    const uint64_t idle_from = tb.cycle;
    tb.step((int)tb.uniform(20, 400));
    const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    uint32_t present = tb.build.engines > 1 ? 0xFF : 0xDF;
    if (tb.build.dfts) present |= 0x300;
    tb.check((ALY_PM_STATUS_GATES(pm) & ~present) == 0,
             format("PM_STATUS 0x%08x reports a gate of an absent unit", pm));

    // every gate closes once the record is consumed and PM_IDLE has run out
    tb.check(ALY_PM_STATUS_GATES(pm) == 0,
             format("PM_STATUS 0x%08x read %llu cycles after job %d was consumed with PM_IDLE "
                    "%u, every gate must be closed",
                    pm, (unsigned long long)(tb.axil.read_accept_cycle() - idle_from), i, idle));
  }
  report(tb, driver);
}

}  // namespace tb
