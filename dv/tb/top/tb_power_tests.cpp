// Power management, reconfiguration and abort under traffic

#include <algorithm>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

const uint32_t PM_CTRL_RESET = 0x12;
const uint32_t PM_IDLE_RESET = 16;

// PM_STATUS must show the engine count of a new mode within this many cycles
const uint64_t ENGINE_CHANGE_LIMIT = 20000;

// engines a fixed mode feeds, or -1 for the load-driven mode
int mode_engines(const Build& build, uint32_t mode) {
  if (build.engines == 1) return 1;
  if (mode == ALY_PM_ENGINES_AUTO) return -1;
  return mode == ALY_PM_ENGINES_ONE ? 1 : build.engines;
}

// poll PM_STATUS until it reports the engine count of the mode
uint32_t expect_engines(Tb& tb, uint32_t mode) {
  const int want = mode_engines(tb.build, mode);
  const uint64_t start = tb.cycle;
  for (;;) {
    const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    const int active = (int)ALY_PM_STATUS_ENGINES(pm);
    const bool right = want < 0 ? active >= 1 && active <= tb.build.engines : active == want;
    if (right) {
      ++tb.checks;
      return pm;
    }
    if (tb.cycle - start > ENGINE_CHANGE_LIMIT)
      tb.fail(format("PM_STATUS 0x%08x reports %d engines %llu cycles after ENGINE_MODE %u, "
                     "expected %s",
                     pm, active, (unsigned long long)(tb.cycle - start), mode,
                     want < 0 ? "1 to the build's engines" : format("%d", want).c_str()));
  }
}

// Write PM_CTRL and read it back, where a mode of 3 is stored as 2. With
// GATE_EN clear every gate of the build must read open.
void write_pm_ctrl(Tb& tb, uint32_t value) {
  tb.axil.wr(ALY_REG_PM_CTRL, value);
  uint32_t stored = value & (ALY_PM_GATE_EN | 3u);
  if (ALY_PM_ENGINE_MODE(stored) == 3) stored = (stored & ~3u) | ALY_PM_ENGINES_ALL;
  const uint32_t seen = tb.axil.rd(ALY_REG_PM_CTRL);
  tb.check(seen == stored,
           format("PM_CTRL reads 0x%08x after a write of 0x%08x, expected 0x%08x", seen, value,
                  stored));
  if (value & ALY_PM_GATE_EN) return;
  const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
  tb.check(ALY_PM_STATUS_GATES(pm) == present_gates(tb.build),
           format("PM_STATUS 0x%08x after GATE_EN was cleared, every gate of the build "
                  "(0x%03x) must be open",
                  pm, present_gates(tb.build)));
}

// a multi-layer K-best job at the build's largest K
JobSpec long_spec(Tb& tb, int prb_low, int prb_high) {
  RandomJobOptions options;
  JobSpec spec = random_spec(tb, options);
  spec.dfts = false;
  spec.linear = false;
  spec.paced = false;
  spec.layers = tb.build.layers;
  spec.two_cw = tb.chance(30);
  spec.kbest = tb.build.kbest_max >= 16 ? ALY_KBEST_16 : ALY_KBEST_8;
  spec.mod0 = ALY_MOD_256QAM;
  spec.prb = (int)tb.uniform(prb_low, std::min(prb_high, tb.build.prb_limit));
  spec.symbols = 2;
  return spec;
}

// drop the hooks of a driver or pacer that goes out of scope
void drop_hooks(Tb& tb) {
  tb.mem.write_resp_hooks.clear();
  tb.mem.read_beat_hooks.clear();
  tb.cycle_hooks.clear();
}

}  // namespace

uint32_t present_gates(const Build& build) {
  uint32_t present = build.engines > 1 ? 0xFF : 0xDF;
  if (build.dfts) present |= PAIR_GATES;
  return present;
}

// Read PM_STATUS with a request presented from the first edge after reset,
// so that it is answered before the PM_IDLE count of the reset value ends.
uint32_t first_pm_status(Tb& tb, uint64_t released) {
  const int idle = tb.axil.idle_max;
  tb.axil.idle_max = 0;
  const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
  tb.axil.idle_max = idle;
  const uint64_t accepted = tb.axil.read_accept_cycle() - released;
  tb.note(format("first PM_STATUS read accepted %llu cycles after rst_n rose: 0x%08x",
                 (unsigned long long)accepted, pm));
  tb.check(accepted + 4 < PM_IDLE_RESET,
           format("first PM_STATUS read accepted %llu cycles after reset, too late to see "
                  "the gates before PM_IDLE ends",
                  (unsigned long long)accepted));
  return pm;
}

void check_reset_pm_status(Tb& tb, uint32_t pm) {
  // The DFT-spread pair resets unfed, so its gates close on the first idle
  // cycle after reset and can read either way in the first access.
  const uint32_t unknown = tb.build.dfts ? PAIR_GATES : 0;
  const uint32_t fed = present_gates(tb.build) & ~unknown;
  tb.check((ALY_PM_STATUS_GATES(pm) & ~unknown) == fed,
           format("PM_STATUS 0x%08x right after reset, every gate of the build outside the "
                  "DFT-spread pair (0x%03x) must be open",
                  pm, fed));
  const uint32_t flags = ALY_PM_STATUS_QUIESCE | ALY_PM_STATUS_DFTS_ON | ALY_PM_STATUS_LOAD_HIGH;
  tb.check((int)ALY_PM_STATUS_ENGINES(pm) == tb.build.engines && !(pm & flags),
           format("PM_STATUS 0x%08x right after reset, expected %d engines and QUIESCE, "
                  "DFTS_ON and LOAD_HIGH clear",
                  pm, tb.build.engines));
}

// gate state from the first cycles after reset, closing, GATE_EN and wake
void test_pm_gates(Tb& tb) {
  Allocator allocator(0x10000000u);
  for (int round = 0; round < 3; ++round) {
    // reset, from idle in the first round and in mid-traffic after it, with
    // no write of the old traffic allowed to reach memory from then on
    tb.mem.clear_write_regions();
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 20));
    tb.release_reset();
    const uint64_t released = tb.cycle;
    check_reset_pm_status(tb, first_pm_status(tb, released));

    // the unfed DFT-spread pair closes without waiting for PM_IDLE
    if (tb.build.dfts) {
      const uint32_t pm = first_pm_status(tb, released);
      const uint32_t fed = present_gates(tb.build) & ~PAIR_GATES;
      tb.check(ALY_PM_STATUS_GATES(pm) == fed,
               format("PM_STATUS 0x%08x in the second read after reset, expected the gates "
                      "0x%03x open and the DFT-spread pair closed",
                      pm, fed));
    }
    tb.check(tb.axil.rd(ALY_REG_PM_CTRL) == PM_CTRL_RESET &&
                 tb.axil.rd(ALY_REG_PM_IDLE) == PM_IDLE_RESET,
             "PM_CTRL or PM_IDLE not at its reset value");

    // idle gates close once PM_IDLE runs out
    tb.step((int)PM_IDLE_RESET + 40);
    uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check(ALY_PM_STATUS_GATES(pm) == 0,
             format("PM_STATUS 0x%08x with no traffic since reset, every gate must be closed",
                    pm));

    // GATE_EN clear opens every gate, and setting it closes them again
    write_pm_ctrl(tb, ALY_PM_ENGINES_ALL);
    const uint32_t idle = (uint32_t)tb.uniform(0, 8);
    tb.axil.wr(ALY_REG_PM_IDLE, idle);
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    tb.step((int)std::max(idle, 1u) + 40);
    pm = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check(ALY_PM_STATUS_GATES(pm) == 0,
             format("PM_STATUS 0x%08x %u idle cycles after GATE_EN was set with PM_IDLE %u, "
                    "every gate must be closed",
                    pm, std::max(idle, 1u) + 40, idle));

    // jobs wake the gates they need and are checked against the model
    randomize_memory_timing(tb, 10);
    Driver driver(tb, random_comp_base(tb));
    watch_done_order(tb, driver);
    driver.start();
    RandomJobOptions options;
    options.prb_max = 4;
    options.symbols_max = 2;
    auto jobs = random_jobs(tb, allocator, 3, options);
    run_jobs(tb, driver, jobs, 3, 1000000);
    report(tb, driver);

    // traffic for the next round's reset
    options.prb_max = 20;
    auto busy = random_jobs(tb, allocator, 3, options);
    driver.submit(busy);
    tb.step((int)tb.uniform(50, 3000));
    tb.note(format("reset with %d read and %d write bursts outstanding",
                   tb.mem.reads_outstanding(), tb.mem.writes_outstanding()));
    drop_hooks(tb);
  }
}

// paced jobs whose credit comes in chunks after long gaps, with a short PM_IDLE
void test_job_paced_credit(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  const uint32_t idle = (uint32_t)tb.uniform(1, 4);
  tb.axil.wr(ALY_REG_PM_IDLE, idle);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  const uint32_t present = present_gates(tb.build);
  const uint64_t gap = 3000;
  const int chunks = 4;
  int probes = 0, other_closed = 0;

  for (int round = 0; round < 3; ++round) {
    RandomJobOptions options;
    options.prb_max = 6;
    options.symbols_max = 2;
    JobSpec spec = random_spec(tb, options);
    spec.paced = true;
    Job job = make_job(tb, allocator, spec);
    tb.note(format("job %s, PM_IDLE %u", describe(spec).c_str(), idle));

    // the records arrive in chunks, the first one gap after the start
    Pacer pacer(tb);
    const size_t records = job.paced_records.size();
    const uint64_t start = tb.cycle;
    std::vector<uint64_t> cycles;
    for (size_t r = 0; r < records; ++r)
      cycles.push_back(start + gap * (1 + r * chunks / records));
    pacer.add_job(job, cycles);
    pacer.install();
    driver.submit(job);

    // Probe the middle of every gap. The job is held in aly_rd then, so its
    // gate must stay open whatever PM_IDLE is.
    int next_probe = 0;
    const uint64_t end = start + gap * chunks + 200000;
    while (!driver.pending.empty()) {
      if (tb.cycle > end) tb.fail("paced job did not complete");
      if (next_probe < chunks && tb.cycle >= start + gap * next_probe + gap / 2) {
        const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
        tb.check(pm & 1,
                 format("PM_STATUS 0x%08x in credit gap %d of job %d: aly_rd's gate closed "
                        "while it holds a paced job waiting for credit",
                        pm, next_probe, round));
        if ((ALY_PM_STATUS_GATES(pm) & present) != present) ++other_closed;
        ++probes;
        ++next_probe;
        continue;
      }
      pacer.pump(driver);
    }
    tb.check(pacer.finished(), "paced job completed before all its records arrived");
    tb.mem.read_beat_hooks.clear();
    tb.cycle_hooks.clear();
  }
  tb.check(probes == 3 * chunks, format("%d of %d credit-gap probes made", probes, 3 * chunks));
  tb.note(format("%d probes in credit gaps, %d of them with another gate closed", probes,
                 other_closed));
  report(tb, driver);
}

// engine mode, GATE_EN and PM_IDLE changed at random while jobs run
void test_job_reconfig(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, (int)tb.uniform(0, 20));
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  uint32_t mode = ALY_PM_ENGINES_ALL;
  bool gate_en = true;
  write_pm_ctrl(tb, ALY_PM_GATE_EN | mode);

  std::vector<Job> jobs;
  for (int i = 0; i < 30; ++i) {
    RandomJobOptions options;
    options.prb_max = 12;
    options.symbols_max = 2;
    JobSpec spec = random_spec(tb, options);
    if (tb.chance(80)) {
      spec.layers = (int)tb.uniform(2, tb.build.layers);
      spec.linear = false;
      spec.two_cw = spec.two_cw && spec.layers >= 2;
    }
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
  }

  static const uint32_t idle_values[] = {0, 1, 2, 3, 8, 16, 200};
  int changes[4] = {0, 0, 0, 0};
  size_t next = 0;
  uint64_t next_change = tb.cycle + tb.uniform(200, 3000);
  const uint64_t end = tb.cycle + 3000000;
  while (next < jobs.size() || !driver.pending.empty()) {
    if (tb.cycle > end) tb.fail(format("%zu jobs pending", driver.pending.size()));
    if (next < jobs.size() && driver.pending.size() < 12) {
      std::vector<Job> batch;
      const size_t count = std::min(jobs.size() - next, (size_t)tb.uniform(1, 4));
      for (size_t i = 0; i < count; ++i) batch.push_back(jobs[next++]);
      driver.submit(batch);
    }

    // one change to the power settings
    if (tb.cycle >= next_change) {
      const int kind = (int)tb.uniform(0, 3);
      ++changes[kind];
      if (kind == 0 || kind == 3) {
        mode = (uint32_t)tb.uniform(0, 3);
        gate_en = tb.chance(80);
        write_pm_ctrl(tb, (gate_en ? ALY_PM_GATE_EN : 0) | mode);
        if (kind == 3) {
          // a second mode change straight after the first
          mode = (uint32_t)tb.uniform(0, 3);
          write_pm_ctrl(tb, (gate_en ? ALY_PM_GATE_EN : 0) | mode);
        }
        expect_engines(tb, mode);
      } else if (kind == 1) {
        tb.axil.wr(ALY_REG_PM_IDLE, idle_values[tb.uniform(0, 6)]);
      } else {
        gate_en = !gate_en;
        write_pm_ctrl(tb, (gate_en ? ALY_PM_GATE_EN : 0) | mode);
      }
      next_change = tb.cycle + tb.uniform(200, 3000);
    }
    if (driver.service() == 0) tb.step((int)tb.uniform(10, 300));
  }
  tb.note(format("changes: %d mode, %d PM_IDLE, %d GATE_EN, %d double mode", changes[0],
                 changes[1], changes[2], changes[3]));
  report(tb, driver);
}

// K and modulation change between back-to-back jobs while one engine drains
void test_job_mod_k_change(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 8));
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  const int k_codes = tb.build.kbest_max >= 16 ? 3 : 2;

  for (int round = 0; round < 4; ++round) {
    // a long job, then short ones whose K and modulation differ from the job before
    std::vector<Job> jobs;
    JobSpec spec = long_spec(tb, 8, 20);
    jobs.push_back(make_job(tb, allocator, spec));
    tb.note("job " + describe(spec));
    for (int i = 0; i < 5; ++i) {
      RandomJobOptions options;
      options.prb_max = 4;
      options.symbols_max = 1;
      JobSpec next = random_spec(tb, options);
      next.linear = false;
      next.layers = (int)tb.uniform(2, tb.build.layers);
      next.two_cw = next.two_cw && next.layers >= 2;
      next.kbest = (spec.kbest + (int)tb.uniform(1, k_codes - 1)) % k_codes;
      next.mod0 = (spec.mod0 + (int)tb.uniform(1, 3)) % 4;
      jobs.push_back(make_job(tb, allocator, next));
      tb.note("job " + describe(next));
      spec = next;
    }
    driver.submit(jobs);

    // Engine 1 drains the long job while engine 0 takes the short ones, then
    // engine 1 restarts on a different K and modulation.
    if (tb.build.engines > 1) {
      tb.step((int)tb.uniform(300, 3000));
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
      tb.step((int)tb.uniform(100, 3000));
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    }
    driver.run_until_idle(3000000);
  }
  report(tb, driver);
}

// abort while both engines hold vectors, sometimes during an engine change
void test_job_abort_busy(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 16));
  int during_change = 0;
  for (int round = 0; round < 4; ++round) {
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    RandomJobOptions options;
    options.prb_max = 20;
    std::vector<Job> jobs;
    for (int i = 0; i < 2; ++i) jobs.push_back(make_job(tb, allocator, long_spec(tb, 10, 30)));
    const int extra = (int)tb.uniform(0, 4);
    for (int i = 0; i < extra; ++i)
      jobs.push_back(make_job(tb, allocator, random_spec(tb, options)));
    driver.submit(jobs);

    // the first LLR beat shows that vectors have gone through the engines
    const uint64_t beats = tb.mem.write_beats;
    tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats; }, 400000),
             "no LLR beat written before the abort");
    tb.step((int)tb.uniform(0, 300));
    const bool change = tb.build.engines > 1 && tb.chance(50);
    if (change) {
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
      ++during_change;
    }
    abort_and_check(tb, driver, allocator, options);
    const uint32_t pm = expect_engines(tb, change ? ALY_PM_ENGINES_ONE : ALY_PM_ENGINES_ALL);
    tb.check(!(pm & ALY_PM_STATUS_QUIESCE),
             format("PM_STATUS 0x%08x: quiesce still reported after the abort", pm));
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);

    // a clean job after the abort
    auto clean = random_jobs(tb, allocator, 1, options);
    driver.submit(clean);
    driver.run_until_idle(2000000);
  }
  tb.note(format("%d of 4 aborts during an engine change", during_change));
  report(tb, driver);
  tb.check(driver.covered.count("ABORTED") != 0,
           "no job ended ABORTED, so no abort cut a job and the prefix checks saw nothing");
}

// reset while an engine change may be in progress, an access in the first
// cycle after it, then jobs against the model
void test_job_reset_quiesce(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  Allocator allocator(0x10000000u);
  uint32_t tail = 0, comp_rd = 0;
  for (int round = 0; round < 3; ++round) {
    randomize_memory_timing(tb, 15);
    {
      // carry on from the ring state that the last round's jobs left
      Driver busy(tb, random_comp_base(tb));
      busy.tail = tail;
      busy.comp_rd = comp_rd;
      busy.start();
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
      std::vector<Job> jobs{make_job(tb, allocator, long_spec(tb, 10, 30))};
      RandomJobOptions options;
      options.prb_max = 10;
      auto more = random_jobs(tb, allocator, 2, options);
      jobs.insert(jobs.end(), more.begin(), more.end());
      busy.submit(jobs);
      const uint64_t beats = tb.mem.write_beats;
      tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats; }, 400000),
               "no LLR beat written before the reset");
      tb.step((int)tb.uniform(0, 500));

      // change the engine count, or GATE_EN on one engine, then reset at once
      const uint32_t mode = tb.build.engines > 1 ? ALY_PM_ENGINES_ONE : ALY_PM_ENGINES_ALL;
      tb.axil.start_write(ALY_REG_PM_CTRL, (tb.build.engines > 1 ? ALY_PM_GATE_EN : 0) | mode);
      while (tb.axil.write_busy()) tb.step();
      tb.step((int)tb.uniform(0, 20));
      tb.note(format("reset with %d read and %d write bursts outstanding, PM_CTRL written",
                     tb.mem.reads_outstanding(), tb.mem.writes_outstanding()));
      drop_hooks(tb);
    }
    // From the reset on, no write of the old traffic may reach memory.
    tb.mem.clear_write_regions();
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 20));
    tb.release_reset();
    const uint64_t released = tb.cycle;

    // the first access after reset, then the rest of the reset state
    check_reset_pm_status(tb, first_pm_status(tb, released));
    tb.check(tb.axil.rd(ALY_REG_PM_CTRL) == PM_CTRL_RESET, "PM_CTRL not at its reset value");
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == 0 && tb.axil.rd(ALY_REG_RING_HEAD) == 0 &&
                 tb.axil.rd(ALY_REG_COMP_WR) == 0 &&
                 tb.axil.rd(ALY_REG_STATUS) == ALY_STATUS_RING_EMPTY,
             "ring and contexts not reset");

    Driver driver(tb, random_comp_base(tb));
    watch_done_order(tb, driver);
    driver.start();
    RandomJobOptions options;
    options.prb_max = 10;
    auto clean = random_jobs(tb, allocator, 3, options);
    driver.submit(clean);
    if (tb.build.engines > 1) {
      tb.step((int)tb.uniform(100, 2000));
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
    }
    driver.run_until_idle(2000000);
    report(tb, driver);
    tail = driver.tail;
    comp_rd = driver.comp_rd;
    drop_hooks(tb);
  }
}

// jobs of every layer count, K-best and linear, against the model
void test_job_layers(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 15);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 16));
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  std::vector<Job> jobs;
  for (int layers = 1; layers <= tb.build.layers; ++layers)
    for (int i = 0; i < 4; ++i) {
      RandomJobOptions options;
      options.prb_max = 6;
      JobSpec spec = random_spec(tb, options);
      spec.layers = layers;
      spec.two_cw = layers >= 2 && tb.chance(30);
      spec.linear = i == 3;
      jobs.push_back(make_job(tb, allocator, spec));
    }
  std::shuffle(jobs.begin(), jobs.end(), tb.rng);
  for (auto& job : jobs) tb.note("job " + describe(job.spec));
  run_jobs(tb, driver, jobs, 3, 3000000);
  for (int layers = 1; layers <= tb.build.layers; ++layers)
    tb.check(driver.covered.count(format("L%d", layers)) != 0,
             format("no %d-layer job was checked", layers));
  report(tb, driver);
}

namespace {

// LOAD_HIGH by the rule of the specification, once a load has settled
struct LoadRule {
  uint32_t low = 16, high = 64;
  bool state = false;
  void settle(uint64_t load) {
    if (load > (uint64_t)ALY_PM_THRESH_UNIT * high)
      state = true;
    else if (load < (uint64_t)ALY_PM_THRESH_UNIT * low)
      state = false;
  }
};

// Wait for a load change to settle, including the quiesce or reopen of an
// idle engine, then check LOAD_HIGH and ENGINES.
void check_load(Tb& tb, const LoadRule& rule, uint32_t mode, uint64_t load, const char* step) {
  tb.step(12);
  const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
  const bool high = pm & ALY_PM_STATUS_LOAD_HIGH;
  int engines = mode_engines(tb.build, mode);
  if (engines < 0) engines = rule.state ? 2 : 1;
  tb.check(high == rule.state,
           format("%s: PM_STATUS 0x%08x with a load of %llu engine cycles and PM_THRESH LOW %u "
                  "HIGH %u, expected LOAD_HIGH %d",
                  step, pm, (unsigned long long)load, rule.low, rule.high, rule.state));
  tb.check((int)ALY_PM_STATUS_ENGINES(pm) == engines && !(pm & ALY_PM_STATUS_QUIESCE),
           format("%s: PM_STATUS 0x%08x in ENGINE_MODE %u with LOAD_HIGH %d, expected %d "
                  "engines and no quiesce",
                  step, pm, mode, high, engines));
}

// an abort with no job in flight clears the credit, so the load is zero
void clear_credit(Tb& tb) {
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
  tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; }, 5000),
           "ABORT_DONE not set by an idle abort");
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
  tb.check(tb.axil.rd(ALY_REG_INPUT_CREDIT) == 0, "credit not cleared by the abort");
}

// One PM_STATUS read presented with no idle cycles, with the cycle on which
// the block accepted it.
struct StatusRead {
  uint64_t accepted;
  uint32_t pm;
};

StatusRead read_status_now(Tb& tb) {
  const int idle = tb.axil.idle_max;
  tb.axil.idle_max = 0;
  const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
  tb.axil.idle_max = idle;
  return StatusRead{tb.axil.read_accept_cycle(), pm};
}

// the cycle on which the block took the last register write
uint64_t write_cycle(Tb& tb) {
  return std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
}

}  // namespace

// LOAD_HIGH and the engine count of ENGINE_MODE 0 against the load rule
void test_pm_load(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start(false);
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 16));
  write_pm_ctrl(tb, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  const uint32_t thresh = tb.axil.rd(ALY_REG_PM_THRESH);
  tb.check(thresh == ALY_PM_THRESH(16, 64),
           format("PM_THRESH reads 0x%08x after reset, expected 0x%08x", thresh,
                  ALY_PM_THRESH(16, 64)));

  // The credit term, with thresholds that move around a constant load.
  // LOAD_HIGH carries over from round to round.
  LoadRule rule;
  uint64_t credit = 0;
  for (int round = 0; round < 4; ++round) {
    if (round == 0) {
      rule.low = 16;
      rule.high = 64;
    } else if (round == 1) {
      rule.low = (uint32_t)tb.uniform(2, 10);
      rule.high = rule.low + (uint32_t)tb.uniform(1, 20);
    } else if (round == 2) {
      rule.high = (uint32_t)tb.uniform(5, 15);
      rule.low = rule.high + (uint32_t)tb.uniform(2, 10);
    } else if (round == 3) {
      rule.low = 0;
      rule.high = (uint32_t)tb.uniform(1, 10);
    }
    const uint32_t mode = round == 3 ? ALY_PM_ENGINES_ONE : ALY_PM_ENGINES_AUTO;
    write_pm_ctrl(tb, ALY_PM_GATE_EN | mode);
    tb.axil.wr(ALY_REG_PM_THRESH, ALY_PM_THRESH(rule.low, rule.high));
    rule.settle(4 * credit);
    clear_credit(tb);
    credit = 0;
    rule.settle(0);
    check_load(tb, rule, mode, 0, "no credit");
    tb.note(format("round %d: LOW %u HIGH %u, ENGINE_MODE %u", round, rule.low, rule.high, mode));

    auto add_credit = [&](uint64_t target, const char* step) {
      if (target > credit) {
        tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)(target - credit));
        credit = target;
      }
      rule.settle(4 * credit);
      check_load(tb, rule, mode, 4 * credit, step);
    };
    const uint64_t unit = ALY_PM_THRESH_UNIT / 4;
    if (rule.low > 0) add_credit(unit * rule.low - 1, "just below LOW");
    add_credit(unit * std::min(rule.low, rule.high), "at the lower threshold");
    add_credit(unit * rule.high, "exactly at HIGH");
    add_credit(unit * rule.high + 1, "just above HIGH");

    // hysteresis: with the load on a whole threshold step, move the thresholds
    add_credit(unit * (rule.high + 1), "one threshold step above HIGH");
    const uint64_t load = 4 * credit;
    const uint32_t level = (uint32_t)(load / ALY_PM_THRESH_UNIT);
    auto move = [&](uint32_t low, uint32_t high, const char* step) {
      rule.low = low;
      rule.high = high;
      tb.axil.wr(ALY_REG_PM_THRESH, ALY_PM_THRESH(low, high));
      rule.settle(load);
      check_load(tb, rule, mode, load, step);
    };
    move(level, level + (uint32_t)tb.uniform(1, 5), "HIGH above the load, LOW at it");
    move(level + 1, level + 2, "LOW just above the load");
    move(level + 1, level - 1, "HIGH just below the load, LOW above it");
  }
  // the job term: descriptors in the ring do not count, started K-best jobs do
  rule.low = 4;
  rule.high = 16;
  tb.axil.wr(ALY_REG_PM_THRESH, ALY_PM_THRESH(rule.low, rule.high));
  rule.settle(4 * credit);
  clear_credit(tb);
  rule.settle(0);
  write_pm_ctrl(tb, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  for (int kind = 0; kind < 5; ++kind) {
    RandomJobOptions options;
    JobSpec spec = random_spec(tb, options);
    spec.dfts = false;
    spec.paced = false;
    spec.linear = false;
    spec.layers = tb.build.layers;
    spec.two_cw = false;
    spec.kbest = ALY_KBEST_8;
    spec.prb = std::min(60, tb.build.prb_limit);
    spec.symbols = 3;
    if (kind == 1) spec.linear = true;
    if (kind == 2) spec.layers = 1;
    if (kind == 3) spec.paced = true;
    const uint32_t mode = kind == 4 ? ALY_PM_ENGINES_ONE : ALY_PM_ENGINES_AUTO;
    write_pm_ctrl(tb, ALY_PM_GATE_EN | mode);
    Job job = make_job(tb, allocator, spec);
    if (kind == 3) {
      // the records are in memory, and the credit comes only after the check
      for (const auto& record : job.paced_records) tb.mem.write_bytes(record.first, record.second);
    }
    const bool counts = kind == 0 || kind == 4;
    const uint64_t load = counts ? 12ull * spec.prb * spec.symbols * 4 : 0;
    tb.note(format("job %s, ENGINE_MODE %u, counted load %llu", describe(spec).c_str(), mode,
                   (unsigned long long)load));
    driver.submit(job);
    rule.settle(0);
    check_load(tb, rule, mode, 0, "job in the ring with ENABLE clear");

    // the start loads the job's cost at once
    const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
    tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_RING_HEAD) != head; }, 2000),
             "job not started");
    tb.step(8);
    const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check(bool(pm & ALY_PM_STATUS_LOAD_HIGH) == counts,
             format("PM_STATUS 0x%08x just after the start of %s, expected LOAD_HIGH %d", pm,
                    describe(spec).c_str(), counts));
    if (counts && mode == ALY_PM_ENGINES_AUTO) {
      const uint32_t now = expect_engines(tb, ALY_PM_ENGINES_ALL);
      tb.check((int)ALY_PM_STATUS_ENGINES(now) == std::min(2, tb.build.engines),
               format("PM_STATUS 0x%08x: LOAD_HIGH did not add the second engine", now));
    }
    if (kind == 3) {
      tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)job.paced_records.size());
      rule.settle(4 * job.paced_records.size());
    }
    driver.run_until_idle(2000000);
    tb.axil.wr(ALY_REG_CTRL, 0);

    // nothing counts once the record is written
    rule.settle(0);
    check_load(tb, rule, mode, 0, "after the record");
  }

  // every kind's record must have reached the driver's checks
  for (const char* bin : {"K8", "linear", "L1", "paced"})
    tb.check(driver.covered.count(bin) != 0,
             format("no job of the kind %s was checked against the model", bin));
  report(tb, driver);
}

// engine quiesce and reopen, timed from the register port
void test_pm_quiesce(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 16));
  const bool two = tb.build.engines > 1;
  const uint32_t engine1 = 1u << 5;

  // Reads accepted this many cycles after the PM_CTRL write must show a
  // reopen, or the quiesce of an idle engine, finished: QUIESCE rises within
  // 2 cycles, the bound allows 2 idle cycles, QUIESCE falls the cycle after,
  // and the read takes one more.
  const uint64_t settle = 2 + 2 + 1 + 1;
  uint64_t busy_longest = 0;
  int busy_quiesces = 0, quiesce_seen = 0;
  bool last_seen_high = false;

  // Change the mode and poll PM_STATUS back to back until the change is over.
  // Returns the cycles from the write to the first read with QUIESCE low.
  auto change = [&](uint32_t gate_en, uint32_t mode, bool engine_idle, const char* label) {
    const int want = mode_engines(tb.build, mode);
    tb.axil.wr(ALY_REG_PM_CTRL, gate_en | mode);
    const uint64_t written = write_cycle(tb);
    bool seen_high = false;
    for (;;) {
      const StatusRead read = read_status_now(tb);
      const uint64_t after = read.accepted - written;
      const bool quiesce = read.pm & ALY_PM_STATUS_QUIESCE;
      seen_high |= quiesce;
      if (!two) {
        tb.check(!quiesce && ALY_PM_STATUS_ENGINES(read.pm) == 1,
                 format("%s: PM_STATUS 0x%08x on a one-engine build", label, read.pm));
        if (after > settle) return after;
        continue;
      }
      // ENGINES drops at once on a quiesce
      if (want == 1 && after >= 4)
        tb.check(ALY_PM_STATUS_ENGINES(read.pm) == 1,
                 format("%s: PM_STATUS 0x%08x %llu cycles after ENGINE_MODE 1 was written, "
                        "ENGINES must have dropped",
                        label, read.pm, (unsigned long long)after));
      if (engine_idle && after >= settle)
        tb.check(!quiesce && (int)ALY_PM_STATUS_ENGINES(read.pm) == want,
                 format("%s: PM_STATUS 0x%08x %llu cycles after ENGINE_MODE %u was written with "
                        "engine 1 idle, expected %d engines and QUIESCE low within %llu",
                        label, read.pm, (unsigned long long)after, mode, want,
                        (unsigned long long)settle));
      if (!quiesce && after >= 4 && (int)ALY_PM_STATUS_ENGINES(read.pm) == want) {
        if (want == 1 && gate_en)
          tb.check(!(read.pm & engine1),
                   format("%s: PM_STATUS 0x%08x: engine 1's gate open after its quiesce with "
                          "GATE_EN set",
                          label, read.pm));
        if (!gate_en)
          tb.check(read.pm & engine1,
                   format("%s: PM_STATUS 0x%08x: engine 1's gate closed with GATE_EN clear",
                          label, read.pm));
        if (seen_high) ++quiesce_seen;
        last_seen_high = seen_high;
        tb.note(format("%s: ENGINE_MODE %u done %llu cycles after the write%s", label, mode,
                       (unsigned long long)after, seen_high ? ", QUIESCE seen" : ""));
        return after;
      }
      if (after > ENGINE_CHANGE_LIMIT)
        tb.fail(format("%s: PM_STATUS 0x%08x %llu cycles after ENGINE_MODE %u was written", label,
                       read.pm, (unsigned long long)after, mode));
    }
  };

  // idle engine, with and without GATE_EN
  for (uint32_t gate_en : {ALY_PM_GATE_EN, 0u}) {
    tb.axil.wr(ALY_REG_PM_CTRL, gate_en | ALY_PM_ENGINES_ALL);
    tb.step(50);
    change(gate_en, ALY_PM_ENGINES_ONE, true, "idle quiesce");
    tb.step((int)tb.uniform(0, 50));
    change(gate_en, ALY_PM_ENGINES_ALL, true, "idle reopen");
  }

  // under traffic: quiesce a busy engine, reopen it while the other works
  for (int round = 0; round < 4; ++round) {
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    std::vector<Job> jobs;
    for (int i = 0; i < 2; ++i) jobs.push_back(make_job(tb, allocator, long_spec(tb, 10, 30)));
    driver.submit(jobs);
    const uint64_t beats = tb.mem.write_beats;
    tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats; }, 400000),
             "no LLR beat written before the quiesce");
    tb.step((int)tb.uniform(0, 300));
    const uint64_t took = change(ALY_PM_GATE_EN, ALY_PM_ENGINES_ONE, false, "busy quiesce");
    busy_longest = std::max(busy_longest, took);

    // The engine holds vectors, so the drain outlasts the back-to-back reads
    // and QUIESCE must be seen high at least once.
    if (two)
      tb.check(last_seen_high,
               format("busy quiesce %d: QUIESCE never read high in %llu cycles from the "
                      "PM_CTRL write to the end of the quiesce",
                      busy_quiesces, (unsigned long long)took));
    ++busy_quiesces;
    tb.step((int)tb.uniform(100, 2000));
    change(ALY_PM_GATE_EN, ALY_PM_ENGINES_ALL, true, "reopen under traffic");
    driver.run_until_idle(3000000);
  }
  printf("RESULT quiesce of a busy engine: longest %llu cycles from the PM_CTRL write to "
         "QUIESCE low over %d quiesces, QUIESCE seen high in %d changes\n",
         (unsigned long long)busy_longest, busy_quiesces, quiesce_seen);
  report(tb, driver);
}

}  // namespace tb
