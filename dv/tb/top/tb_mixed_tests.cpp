// Mixed-traffic tests

#include <algorithm>
#include <map>
#include <memory>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// LLR bursts of CP-OFDM jobs issued while an older DFT-spread job still had
// LLR bytes to write
struct Overtakes {
  std::map<uint32_t, uint64_t> strobed;  // LLR bytes strobed, by seq
  int bursts = 0;
  std::map<uint32_t, uint32_t> jobs;  // overtaking job seq, by overtaken seq
};

uint32_t job_llr_bytes(const Job& job) {
  return llr_stream_bytes(job.spec, 0) + (job.spec.two_cw ? llr_stream_bytes(job.spec, 1) : 0);
}

std::shared_ptr<Overtakes> watch_overtakes(Tb& tb, Driver& driver) {
  auto seen = std::make_shared<Overtakes>();
  tb.mem.write_beat_hooks.push_back([&driver, seen](uint32_t beat, uint32_t strobe, uint64_t) {
    if (!strobe) return;
    const uint32_t first = beat + __builtin_ctz(strobe);
    const Job* job = driver.llr_owner(first);
    if (job) seen->strobed[job->seq] += __builtin_popcount(strobe);
  });
  tb.mem.write_address_hooks.push_back([&driver, seen](uint32_t address, int, uint64_t) {
    const Job* job = driver.llr_owner(address);
    if (!job || job->spec.dfts) return;
    for (const Job& older : driver.pending) {
      if (older.seq >= job->seq || older.invalid_field || !older.spec.dfts) continue;
      if (seen->strobed[older.seq] >= job_llr_bytes(older)) continue;
      ++seen->bursts;
      seen->jobs.emplace(older.seq, job->seq);
    }
  });
  return seen;
}

// Draw a DFT-spread job large enough that CP-OFDM jobs behind it can overtake it.
JobSpec long_dfts_spec(Tb& tb, const RandomJobOptions& options) {
  RandomJobOptions wide = options;
  wide.prb_max = 60;
  JobSpec spec = random_spec(tb, wide);
  while (!spec.dfts) spec = random_spec(tb, wide);
  spec.symbols = (int)tb.uniform(2, 3);
  return spec;
}

// W beats a job writes at least, its record and every symbol's LLR beats
uint64_t job_write_beats(const Job& job) {
  uint64_t beats = 1;
  if (job.invalid_field) return beats;
  for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
    const uint32_t bytes = llr_stream_bytes(job.spec, c) / job.spec.symbols;
    if (!bytes) continue;
    for (int s = 0; s < job.spec.symbols; ++s) {
      const uint32_t low = job.desc[ALY_DESC_LLR_BASE0 + c] + (uint32_t)s * bytes;
      beats += (low + bytes - 1) / 32 - low / 32 + 1;
    }
  }
  return beats;
}

// Wait until the block has written LLR beats past a count, or give up.
bool wait_for_writes(Tb& tb, uint64_t beats, uint64_t limit) {
  return tb.wait_for([&] { return tb.mem.write_beats > beats; }, limit);
}

}  // namespace

// Random traffic on fixed seeds: in the large build DFT-spread jobs with
// CP-OFDM jobs behind them, so that the two modes interleave, and in both
// builds INVALID jobs between them, modulation, K and engine count changing
// from job to job, aborts in some rounds and heavy write backpressure. Every
// LLR byte and record is checked against the model, and the write channels
// against the ordering rules of the interface.
void test_job_mixed_random(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);

  // hold the write port back
  tb.mem.w_stall_percent = (int)tb.uniform(20, 40);
  tb.mem.b_latency_min = (int)tb.uniform(5, 20);
  tb.mem.b_latency_max = tb.mem.b_latency_min + (int)tb.uniform(20, 80);
  tb.mem.aw_waits_for_w = tb.chance(30);
  tb.note(format("write port: %d%% W stalls, B latency %d to %d, AWREADY %s", tb.mem.w_stall_percent,
                 tb.mem.b_latency_min, tb.mem.b_latency_max,
                 tb.mem.aw_waits_for_w ? "waits for WVALID" : "free"));

  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  watch_write_order(tb, driver);
  auto overtakes = watch_overtakes(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  RandomJobOptions options;
  options.allow_dfts = tb.build.dfts;
  options.prb_max = 24;
  options.symbols_max = 3;

  const int rounds = 6;
  int aborts = 0;
  for (int round = 0; round < rounds; ++round) {
    // pick the engine count for the round
    const uint32_t mode = (uint32_t)tb.uniform(0, 2);
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | mode);

    // queue DFT-spread jobs with CP-OFDM and INVALID jobs behind them
    std::vector<Job> jobs;
    const int count = (int)tb.uniform(5, 10);
    for (int i = 0; i < count; ++i) {
      if (tb.chance(15)) {
        jobs.push_back(invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)],
                                   tb.chance(30)));
        continue;
      }
      JobSpec spec = random_spec(tb, options);
      if (tb.build.dfts && (i == 0 || tb.chance(20))) spec = long_dfts_spec(tb, options);
      jobs.push_back(make_job(tb, allocator, spec));
    }
    const uint32_t first = driver.next_seq;
    for (size_t i = 0; i < jobs.size(); ++i)
      tb.note(format("round %d job seq %u %s", round, first + (uint32_t)i,
                     jobs[i].invalid_field ? format("INVALID field %d", jobs[i].invalid_field).c_str()
                                           : describe(jobs[i].spec).c_str()));

    // ring them in two or three doorbells
    const uint64_t round_start = tb.mem.write_beats;
    uint64_t round_beats = 0;
    for (const Job& job : jobs) round_beats += job_write_beats(job);
    size_t next = 0;
    while (next < jobs.size()) {
      const size_t take = std::min(jobs.size() - next, (size_t)tb.uniform(1, 5));
      std::vector<Job> batch(jobs.begin() + next, jobs.begin() + next + take);
      driver.submit(batch);
      next += take;
      tb.step((int)tb.uniform(0, 400));
    }

    // abort every third round once LLRs are being written, else run dry
    if (round % 3 == 2) {
      const uint64_t beats = tb.mem.write_beats;
      const uint64_t target = beats + tb.uniform(1, 200);

      // Queue more jobs while the round cannot write past the target. The
      // beats counted are a lower bound, so the target is then always met.
      const uint64_t written = beats - round_start;
      uint64_t remaining = round_beats > written ? round_beats - written : 0;
      while (beats + remaining <= target) {
        Job job = make_job(tb, allocator, random_spec(tb, options));
        tb.note(format("round %d: %llu write beats left for a target of %llu, job seq %u %s added",
                       round, (unsigned long long)remaining,
                       (unsigned long long)(target - beats), driver.next_seq,
                       describe(job.spec).c_str()));
        driver.submit(job);
        remaining += job_write_beats(job);
      }
      const bool writing = wait_for_writes(tb, target, 400000);
      tb.check(writing,
               format("round %d: %llu write beats in 400,000 cycles, more than %llu "
                      "needed, so the abort would not meet LLRs being written",
                      round, (unsigned long long)(tb.mem.write_beats - beats),
                      (unsigned long long)(target - beats)));
      tb.step((int)tb.uniform(0, 3000));
      tb.note(format("round %d: abort with JOB_SEQ %u and %d write beats so far", round,
                     tb.axil.rd(ALY_REG_JOB_SEQ), (int)tb.mem.write_beats));
      abort_and_check(tb, driver, allocator, options);
      ++aborts;
    } else {
      driver.run_until_idle(3000000);
    }
    tb.note(format("round %d done: %d jobs checked, %d LLR bytes, %d overtaking CP-OFDM bursts",
                   round, driver.checked, driver.llr_bytes_checked, overtakes->bursts));
  }

  report(tb, driver);
  for (const auto& pair : overtakes->jobs)
    tb.note(format("CP-OFDM job seq %u wrote LLRs before DFT-spread job seq %u finished",
                   pair.second, pair.first));
  tb.note(format("%d aborts, %d CP-OFDM LLR bursts issued while an older DFT-spread job was "
                 "unfinished",
                 aborts, overtakes->bursts));

  // require the two modes to have interleaved where the build has both
  if (tb.build.dfts)
    tb.check(overtakes->bursts > 0,
             "no CP-OFDM LLR burst was issued while an older DFT-spread job still had LLRs "
             "to write, so the modes never interleaved");
}

}  // namespace tb
