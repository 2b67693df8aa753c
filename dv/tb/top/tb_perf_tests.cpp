// Throughput and latency measurements

#include <algorithm>
#include <cmath>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

const uint64_t SLOT_BUDGET = 166500;
const uint64_t SYMBOL_CYCLES = 11893;
const uint64_t CP_LATENCY_BUDGET = 3000;

// Fail a missed target after the functional checks, so a run that misses
// its figure still reports every data mismatch first.
void require_target(Tb& tb, bool met, const std::string& message) {
  ++tb.checks;
  if (!met) tb.fail(message);
}

void require_large(Tb& tb) {
  tb.check(tb.build.layers == 4 && tb.build.engines == 2 && tb.build.kbest_max == 16,
           "the targets are stated for the large build only");
}

JobSpec full_slot(int kbest, int gran) {
  JobSpec spec;
  spec.layers = 4;
  spec.kbest = kbest;
  spec.gran = gran;
  spec.mod0 = ALY_MOD_256QAM;
  spec.prb = 273;
  spec.symbols = 12;
  spec.tag = 0x7A61;
  return spec;
}

// one full slot, timed from the ENABLE write to the record's B response
void target1(Tb& tb, int kbest, uint32_t engine_mode, const char* label) {
  require_large(tb);
  tb.reset((int)tb.uniform(1, 30));
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 20;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  const int gran = (int)(tb.options.seed % 4);
  Driver driver(tb, 0x08000000u);
  driver.start(false);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | engine_mode);
  Allocator allocator(0x10000000u);
  Job job = make_job(tb, allocator, full_slot(kbest, gran), 0);
  tb.note("job " + describe(job.spec));

  uint64_t done_cycle = 0;
  tb.mem.write_resp_hooks.push_back(
      [&](uint32_t address, int, int, uint64_t cycle) {
        if (address >= driver.comp_base && address < driver.comp_base + 2048)
          done_cycle = cycle;
      });
  driver.submit(job);
  const uint64_t start = tb.cycle;
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  tb.wait_for([&] { return done_cycle != 0; }, 2000000);
  tb.check(done_cycle != 0, "full slot did not complete");
  const uint64_t cycles = done_cycle - start;
  printf("RESULT target 1, %s, G = %d, %d%% wait states: %llu cycles against "
         "%llu (%s)\n",
         label, gran_size(gran), tb.mem.wait_percent, (unsigned long long)cycles,
         (unsigned long long)SLOT_BUDGET, cycles <= SLOT_BUDGET ? "met" : "MISSED");
  driver.run_until_idle(100000);
  report_counts(tb, driver.checked, driver.llr_bytes_checked);
  require_target(tb, cycles <= SLOT_BUDGET,
                 format("target 1 missed: %llu cycles against %llu", (unsigned long long)cycles,
                        (unsigned long long)SLOT_BUDGET));
}

}  // namespace

void report_counts(Tb& tb, int jobs, int bytes) {
  tb.note(format("%d jobs checked, %d LLR bytes compared", jobs, bytes));
}

void test_perf_target1_k8(Tb& tb) { target1(tb, ALY_KBEST_8, ALY_PM_ENGINES_ONE, "K = 8, one engine"); }

void test_perf_target1_k16(Tb& tb) { target1(tb, ALY_KBEST_16, ALY_PM_ENGINES_ALL, "K = 16, two engines"); }

void test_perf_target1_k16_auto(Tb& tb) {
  target1(tb, ALY_KBEST_16, ALY_PM_ENGINES_AUTO, "K = 16, load-driven engine count");
}

namespace {

struct PacedRun {
  const char* label;
  JobSpec spec;
  uint64_t symbol_cycles;
  int dmrs[2];
  uint64_t budget;
};

// slots back to back at air rate, timed per symbol
void paced_slots(Tb& tb, const PacedRun& run) {
  require_large(tb);
  tb.reset((int)tb.uniform(1, 30));
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  Driver driver(tb, 0x08000000u);
  driver.start();
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
  Allocator allocator(0x10000000u);

  const int slots = 2;
  Pacer pacer(tb);
  pacer.staging_depth = 128;
  pacer.install();
  struct SymbolEnd {
    uint32_t address;
    uint64_t arrival;
    int slot, symbol;
  };
  std::vector<SymbolEnd> ends;
  std::vector<Job> jobs;
  const uint64_t start = tb.cycle + 200;
  for (int slot = 0; slot < slots; ++slot) {
    JobSpec spec = run.spec;
    spec.paced = true;
    spec.tag = (uint16_t)slot;
    jobs.push_back(make_job(tb, allocator, spec, 0));
  }
  tb.note(format("%d slots of %s", slots, describe(jobs[0].spec).c_str()));

  // air arrival of every RE; DMRS symbols carry no data
  for (int slot = 0; slot < slots; ++slot) {
    const Job& job = jobs[slot];
    const int m = subcarriers(job.spec);
    const uint32_t symbol_bytes = llr_stream_bytes(job.spec, 0) / job.spec.symbols;
    std::vector<uint64_t> cycles;
    int data_symbol = 0;
    for (int symbol = 0; symbol < 14 && data_symbol < job.spec.symbols; ++symbol) {
      if (symbol == run.dmrs[0] || symbol == run.dmrs[1]) continue;
      const uint64_t symbol_start = start + (uint64_t)(slot * 14 + symbol) * run.symbol_cycles;
      for (int k = 0; k < m; ++k)
        cycles.push_back(symbol_start + (uint64_t)(k + 1) * run.symbol_cycles / m);
      ends.push_back(SymbolEnd{job.desc[ALY_DESC_LLR_BASE0] + (data_symbol + 1) * symbol_bytes - 1,
                               cycles.back(), slot, data_symbol});
      ++data_symbol;
    }
    pacer.add_job(job, cycles);
  }

  // latency from the last RE's arrival to the B response of its last LLR
  std::vector<uint64_t> latency(ends.size(), 0);
  tb.mem.write_resp_hooks.push_back([&](uint32_t address, int beats, int, uint64_t cycle) {
    for (size_t i = 0; i < ends.size(); ++i) {
      if (latency[i] || ends[i].address < address ||
          ends[i].address >= address + 32u * beats)
        continue;
      if (tb.mem.write_count(ends[i].address)) latency[i] = cycle - ends[i].arrival;
    }
  });

  driver.submit(jobs);
  const uint64_t end = start + slots * 14 * run.symbol_cycles + 400000;
  while (!driver.pending.empty()) {
    if (tb.cycle > end) tb.fail("paced slots did not complete");
    pacer.pump(driver);
  }
  uint64_t worst = 0, total = 0;
  for (size_t i = 0; i < ends.size(); ++i) {
    tb.check(latency[i] != 0, format("no latency recorded for slot %d symbol %d",
                                     ends[i].slot, ends[i].symbol));
    worst = std::max(worst, latency[i]);
    total += latency[i];
  }
  printf("RESULT target 2, %s, %d%% wait states, %d slots: worst %llu, mean %llu "
         "cycles against %llu (%s); largest RE staging lag %llu beats\n",
         run.label, tb.mem.wait_percent, slots, (unsigned long long)worst,
         (unsigned long long)(total / ends.size()), (unsigned long long)run.budget,
         worst <= run.budget ? "met" : "MISSED", (unsigned long long)pacer.max_lag);
  report_counts(tb, driver.checked, driver.llr_bytes_checked);
  require_target(tb, worst <= run.budget,
                 format("target 2 missed: worst symbol %llu cycles against %llu",
                        (unsigned long long)worst, (unsigned long long)run.budget));
}

}  // namespace

// CP-OFDM at G = 2, or at G = 12 with symbols that end mid-beat
void test_perf_target2(Tb& tb) {
  const bool wide = tb.options.seed % 2;
  PacedRun run{wide ? "CP-OFDM, 3 layers 64-QAM, G = 12" : "CP-OFDM, 4 layers 256-QAM, G = 2",
               full_slot(ALY_KBEST_8, wide ? ALY_GRAN_12 : ALY_GRAN_2),
               SYMBOL_CYCLES, {2, 11}, CP_LATENCY_BUDGET};
  if (wide) {
    run.spec.layers = 3;
    run.spec.mod0 = ALY_MOD_64QAM;
  }
  paced_slots(tb, run);
}

// DFT-spread: LTE-A 4 x 1,200 or NR 1 x 3,240
void test_perf_target2_dfts(Tb& tb) {
  const bool nr = tb.options.seed % 2;
  PacedRun run{nr ? "DFT-spread, NR 1 x 3,240, 256-QAM" : "DFT-spread, LTE-A 4 x 1,200, 64-QAM",
               full_slot(ALY_KBEST_8, ALY_GRAN_12), nr ? SYMBOL_CYCLES : 2 * SYMBOL_CYCLES,
               {nr ? 2 : 3, nr ? 11 : 10}, 20000};
  run.spec.dfts = true;
  run.spec.layers = nr ? 1 : 4;
  run.spec.prb = nr ? 270 : 100;
  run.spec.mod0 = nr ? ALY_MOD_256QAM : ALY_MOD_64QAM;
  paced_slots(tb, run);
}

namespace {

const double ACTIVITY_LIMIT = 0.40;

}  // namespace

// Target 4: one-third load, four slots paced at air rate, with the enable
// activity that the bound checkers count. Seeds 0 and 1 run CP-OFDM at 91 PRB,
// seeds 2 and 3 DFT-spread at 90 PRB.
void test_perf_target4(Tb& tb) {
  require_large(tb);
  const bool spread = tb.options.seed >= 2;
  const char* mode = spread ? "DFT-spread" : "CP-OFDM";
  if (spread) tb.check(tb.build.dfts, "DFT-spread is not built");
  tb.reset((int)tb.uniform(1, 30));
  const uint64_t released = tb.cycle - 2;
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  Driver driver(tb, 0x08000000u);
  driver.start();
  tb.axil.wr(ALY_REG_PM_IDLE, 16);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  Allocator allocator(0x10000000u);

  // one paced job per slot, every record of a symbol credited at its start
  const int slots = 4;
  const int gran = tb.options.seed % 2 ? ALY_GRAN_12 : ALY_GRAN_2;
  const uint64_t slot_cycles = 14 * SYMBOL_CYCLES;
  const uint64_t start = tb.cycle + 200;
  Pacer pacer(tb);
  pacer.install();
  std::vector<Job> jobs;
  for (int slot = 0; slot < slots; ++slot) {
    JobSpec spec = full_slot(ALY_KBEST_8, gran);
    spec.dfts = spread;
    spec.prb = spread ? 90 : 91;
    spec.paced = true;
    spec.tag = (uint16_t)slot;
    jobs.push_back(make_job(tb, allocator, spec, 0));
  }
  for (int slot = 0; slot < slots; ++slot) {
    const Job& job = jobs[slot];
    const size_t per_symbol = job.paced_records.size() / job.spec.symbols;
    std::vector<uint64_t> cycles;
    for (size_t r = 0; r < job.paced_records.size(); ++r)
      cycles.push_back(start + slot * slot_cycles + (r / per_symbol) * SYMBOL_CYCLES);
    pacer.add_job(job, cycles);
  }
  tb.note(format("%d slots of %s, ENGINE_MODE 0, PM_IDLE 16", slots,
                 describe(jobs[0].spec).c_str()));
  driver.submit(jobs);

  // run to the end of the last slot
  const uint64_t end = start + slots * slot_cycles;
  while (!driver.pending.empty() || tb.cycle < end) {
    if (tb.cycle > end + 400000) tb.fail("one-third load slots did not complete");
    if (driver.pending.empty())
      tb.step((int)std::min<uint64_t>(1000, end - tb.cycle));
    else
      pacer.pump(driver);
  }
  report_counts(tb, driver.checked, driver.llr_bytes_checked);
  const uint64_t cycles = tb.cycle - released;
  tb.finish();

  // every counted unit must have reported
  auto& reports = activity_reports();
  std::string missing;
  auto fraction = [&](std::vector<std::string> units, const char* name, bool loaded,
                      double& value) {
    uint64_t enabled = 0, flops = 0;
    for (const auto& unit : units) {
      auto found = reports.find(unit);
      if (found == reports.end()) {
        missing += format("%s%s never reported its enable count (its checker has no counter, or the unit is not in this top level)", missing.empty() ? "" : "; ",
                          unit.c_str());
        printf("RESULT target 4, %s, %s: not measured, %s never reported\n", mode, name,
               unit.c_str());
        return false;
      }
      enabled += found->second.enable_bits;
      flops += found->second.flop_bits;
    }

    // A count of no flops, or no enables in a unit that took work, is a
    // broken counter and would pass any limit.
    if (flops == 0 || (loaded && enabled == 0)) {
      missing += format("%s%s reported %llu enable bits over %llu flop bits",
                        missing.empty() ? "" : "; ", name, (unsigned long long)enabled,
                        (unsigned long long)flops);
      printf("RESULT target 4, %s, %s: not measured, %llu enable bits over %llu flop bits\n",
             mode, name, (unsigned long long)enabled, (unsigned long long)flops);
      return false;
    }
    value = (double)enabled / ((double)flops * (double)cycles);
    printf("RESULT target 4, %s, %s: enables high on %.1f%% of flop cycles (%llu of %llu flop "
           "bits x %llu cycles), limit %.0f%% (%s)\n",
           mode, name, 100.0 * value, (unsigned long long)enabled, (unsigned long long)flops,
           (unsigned long long)cycles, 100.0 * ACTIVITY_LIMIT,
           value <= ACTIVITY_LIMIT ? "met" : "MISSED");
    return true;
  };
  std::string missed;
  double value = 0.0;
  std::vector<std::string> engines{"aly_kb0"};
  if (tb.build.engines > 1) engines.push_back("aly_kb1");
  if (fraction(engines, "aly_kb (both engines)", true, value) && value > ACTIVITY_LIMIT)
    missed += format(" aly_kb %.1f%%", 100.0 * value);
  if (fraction({"aly_qr"}, "aly_qr", true, value) && value > ACTIVITY_LIMIT)
    missed += format(" aly_qr %.1f%%", 100.0 * value);

  // aly_idft idles through CP-OFDM slots, so only the DFT-spread seeds load it
  if (fraction({"aly_idft"}, "aly_idft", spread, value) && value > ACTIVITY_LIMIT)
    missed += format(" aly_idft %.1f%%", 100.0 * value);
  if (!missed.empty()) tb.fail("target 4 missed:" + missed);
  if (!missing.empty()) tb.fail("target 4 not measured: " + missing);
  ++tb.checks;
}

// One paced slot at one third of the build's PRB limit, for the activity of
// the power report. It checks the data and measures no target.
void test_power_one_third(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  const uint64_t released = tb.cycle - 2;
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 10;
  tb.mem.read_latency_min = 10;
  tb.mem.read_latency_max = 40;
  Driver driver(tb, 0x08000000u);
  driver.start();
  tb.axil.wr(ALY_REG_PM_IDLE, 16);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  Allocator allocator(0x10000000u);

  // one paced job, every record of a symbol credited at the symbol's start
  JobSpec spec = full_slot(ALY_KBEST_8, tb.options.seed % 2 ? ALY_GRAN_12 : ALY_GRAN_2);
  spec.layers = tb.build.layers;
  spec.prb = tb.build.prb_limit / 3;
  spec.paced = true;
  Job job = make_job(tb, allocator, spec, 0);
  const uint64_t start = tb.cycle + 200;
  const size_t per_symbol = job.paced_records.size() / spec.symbols;
  std::vector<uint64_t> cycles;
  for (size_t r = 0; r < job.paced_records.size(); ++r)
    cycles.push_back(start + (r / per_symbol) * SYMBOL_CYCLES);
  Pacer pacer(tb);
  pacer.install();
  pacer.add_job(job, cycles);
  tb.note("one slot of " + describe(spec) + ", ENGINE_MODE 0, PM_IDLE 16");
  driver.submit(job);

  // run to the end of the slot
  const uint64_t end = start + 14 * SYMBOL_CYCLES;
  while (!driver.pending.empty() || tb.cycle < end) {
    if (tb.cycle > end + 400000) tb.fail("the one-third load slot did not complete");
    if (driver.pending.empty())
      tb.step((int)std::min<uint64_t>(1000, end - tb.cycle));
    else
      pacer.pump(driver);
  }
  report_counts(tb, driver.checked, driver.llr_bytes_checked);
  printf("RESULT power run, %llu cycles from reset release\n",
         (unsigned long long)(tb.cycle - released));
  ++tb.checks;
}

namespace {

const double RATE_TOLERANCE = 0.02;

// G from the seed: 2, 4, 6 and 12 run at that G, any other seed at
// 2, 4, 6 or 12 by seed mod 4
int rate_gran(uint64_t seed) {
  switch (seed) {
    case 2:
      return ALY_GRAN_2;
    case 4:
      return ALY_GRAN_4;
    case 6:
      return ALY_GRAN_6;
    case 12:
      return ALY_GRAN_12;
    default:
      return (int)(seed % 4);
  }
}

// One unpaced CP-OFDM symbol of 60 PRB, every layer of the build at 16-QAM,
// with no wait states, timed at the AW handshakes of its LLR bursts.
void sustained_rate(Tb& tb, bool linear) {
  const int gran = rate_gran(tb.options.seed);
  const int g = gran_size(gran);
  tb.reset((int)tb.uniform(1, 30));
  tb.mem.wait_percent = tb.options.wait_percent >= 0 ? tb.options.wait_percent : 0;
  Driver driver(tb, 0x08000000u);
  driver.start(false);
  if (!linear) tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
  Allocator allocator(0x10000000u);

  JobSpec spec;
  spec.linear = linear;
  spec.layers = tb.build.layers;
  spec.kbest = ALY_KBEST_4;
  spec.gran = gran;
  spec.mod0 = ALY_MOD_16QAM;
  spec.prb = 60;
  spec.symbols = 1;
  spec.scale = 0x10;
  spec.tag = 0x5A7E;
  Job job = make_job(tb, allocator, spec, 0);
  tb.note("job " + describe(spec) + (linear ? "" : ", ENGINE_MODE 1"));

  // Find the required cycles per RE, the slowest unit the job passes. A
  // K-best job without seed gives aly_mmse no group work.
  const double mmse = linear ? std::max(2.0, 6.0 / g) : 2.0;
  const double qr = std::max(2.0 * g + 1.0, 6.0) / g;
  const double engine = (double)(4 << spec.kbest) / 2.0;
  double required = mmse;
  const char* slowest = "aly_mmse";
  if (!linear && qr > required) {
    required = qr;
    slowest = "aly_qr";
  }
  if (!linear && engine > required) {
    required = engine;
    slowest = "K-best engine";
  }
  // +rate_scale=PERCENT scales the required figure, so a run can be made to
  // require a faster rate than the specification and shown to fail
  tb.check(tb.options.rate_percent > 0,
           format("bad +rate_scale: %d", tb.options.rate_percent));
  required *= tb.options.rate_percent / 100.0;

  // REs complete at each LLR burst's AW handshake
  const int m = subcarriers(spec);
  const uint32_t base = job.desc[ALY_DESC_LLR_BASE0];
  const uint32_t bytes = llr_stream_bytes(spec, 0);
  const uint32_t re_bytes = bytes / m;
  struct Burst {
    uint64_t cycle;
    int res_done;
  };
  std::vector<Burst> bursts;
  tb.mem.write_address_hooks.push_back([&](uint32_t address, int beats, uint64_t cycle) {
    if (address < base || address >= base + bytes) return;
    const uint32_t end = std::min(address + 32u * beats, base + bytes);
    bursts.push_back(Burst{cycle, (int)((end - base) / re_bytes)});
  });
  driver.submit(job);
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  driver.run_until_idle(200000);
  tb.check(driver.checked == 1, format("%d records checked, expected 1", driver.checked));
  report_counts(tb, driver.checked, driver.llr_bytes_checked);

  // Time the bursts between the first and last tenth of the REs. The first
  // tenth holds the pipeline fill, while the FIFOs between the units still
  // take REs faster than the slowest unit, and the last holds the drain and
  // the flush of the final burst. Both ends are burst ends, so the quantizing
  // of the writes into 16-beat bursts cancels.
  const int low = (m + 9) / 10;
  const int high = m - low;
  const Burst* first = nullptr;
  const Burst* last = nullptr;
  for (const Burst& burst : bursts) {
    if (!first && burst.res_done >= low) first = &burst;
    if (burst.res_done <= high) last = &burst;
  }
  tb.check(first && last && last->res_done - first->res_done >= m / 2,
           format("%zu LLR bursts seen, too few to span half of the %d REs", bursts.size(), m));
  const int res = last->res_done - first->res_done;
  const double measured = (double)(last->cycle - first->cycle) / res;
  const bool met = std::fabs(measured - required) <= RATE_TOLERANCE * required;
  printf("RESULT sustained rate, %s, %d layers 16-QAM, G = %d, 60 PRB, %d%% wait states: "
         "%.3f cycles per RE (%llu cycles over REs %d to %d), required %.3f (%s) within "
         "%.0f%% (%s)\n",
         linear ? "linear" : "K = 4 on one engine", spec.layers, g, tb.mem.wait_percent,
         measured, (unsigned long long)(last->cycle - first->cycle), first->res_done,
         last->res_done, required, slowest, 100.0 * RATE_TOLERANCE, met ? "met" : "MISSED");

  // A rate faster than the slowest unit's means the measurement is wrong.
  require_target(tb, met,
                 format("sustained rate %s: %.3f cycles per RE against %.3f",
                        measured > required ? "missed" : "faster than the slowest unit",
                        measured, required));
}

}  // namespace

void test_perf_rate_linear(Tb& tb) { sustained_rate(tb, true); }

void test_perf_rate_kbest(Tb& tb) { sustained_rate(tb, false); }

}  // namespace tb
