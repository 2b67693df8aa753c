// Abort outcomes, INVALID jobs, ring wrap and queued engine changes

#include <algorithm>
#include <map>
#include <memory>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// every byte of the first symbols of a job's streams strobed once
bool symbols_written(Tb& tb, const Job& job, int symbols) {
  for (int c = 0; c < (job.spec.two_cw ? 2 : 1); ++c) {
    const uint32_t base = job.desc[ALY_DESC_LLR_BASE0 + c];
    const uint32_t bytes = llr_stream_bytes(job.spec, c) / job.spec.symbols * symbols;
    for (uint32_t i = 0; i < bytes; ++i)
      if (tb.mem.write_count(base + i) != 1) return false;
  }
  return true;
}

// a small unpaced job of the given mode
JobSpec short_spec(Tb& tb, int prb_max, int symbols_max, bool dfts = false) {
  RandomJobOptions options;
  options.allow_dfts = dfts;
  options.prb_max = prb_max;
  options.symbols_max = symbols_max;
  JobSpec spec = random_spec(tb, options);
  while (dfts && !spec.dfts) spec = random_spec(tb, options);
  spec.dfts = dfts;
  spec.paced = false;
  return spec;
}

}  // namespace

// An abort must let a job whose input has all been passed on complete
// normally, and end every other valid job in flight ABORTED, after its
// outstanding reads. The first job of each round has written every LLR
// byte, with its B responses held, so its input has certainly been passed
// on. The others cannot have all their input: a paced job credited up to a
// symbol end with an unpaced job queued behind it, or an unpaced job whose
// read data the memory holds back.
void test_rule_abort_outcome(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  const int latency_min = tb.mem.read_latency_min, latency_max = tb.mem.read_latency_max;
  Driver driver(tb, random_comp_base(tb));
  driver.clear_done = false;
  driver.start();
  Allocator allocator(0x10000000u);

  // expected status and byte counts per sequence number
  struct Outcome {
    uint32_t status;
    int64_t bytes[2];  // -1 leaves the count to the prefix check
  };
  std::map<uint32_t, Outcome> outcomes;
  int finished_ok = 0, cut = 0;
  driver.on_record = [&](const Job& job, const uint32_t record[8]) {
    auto it = outcomes.find(job.seq);
    if (it == outcomes.end()) return;
    const Outcome& want = it->second;
    const uint32_t status = ALY_REC_STATUS(record[0]);
    tb.check(status == want.status,
             format("job seq %u [%s]: record status %u, expected %u (%s)", job.seq,
                    describe(job.spec).c_str(), status, want.status,
                    want.status == ALY_STATUS_OK ? "every LLR byte was written before the abort"
                                                 : "its input was not complete at the abort"));
    for (int c = 0; c < 2; ++c)
      tb.check(want.bytes[c] < 0 || record[2 + c] == (uint32_t)want.bytes[c],
               format("job seq %u: ABORTED record counts %u bytes of codeword %d, %lld were "
                      "written before the abort and no more input was readable",
                      job.seq, record[2 + c], c, (long long)want.bytes[c]));
    if (status == ALY_STATUS_OK) ++finished_ok;
    if (status == ALY_STATUS_ABORTED) ++cut;
  };

  // reads outstanding when a held job's record AW is presented
  int early_record_aw = 0;
  uint32_t held_record = 0;
  bool aw_seen = false;
  tb.cycle_hooks.push_back([&] {
    const bool record_aw = tb.dut->m_axi_awvalid && held_record != 0 &&
                           tb.dut->m_axi_awaddr == held_record;
    if (record_aw && !aw_seen && tb.mem.reads_outstanding() > 0) ++early_record_aw;
    aw_seen = record_aw;
  });
  uint64_t reads_accepted = 0;
  tb.mem.read_address_hooks.push_back([&](uint32_t, int, uint64_t) { ++reads_accepted; });

  int held_reads = 0, done_with_reads = 0, started_with_reads = 0, early_completions = 0;
  uint64_t reads_after_abort = 0;
  for (int round = 0; round < 6; ++round) {
    const bool paced_round = round % 2 == 0;

    // DFT-spread jobs in the large build: the first job in rounds 2 and 3,
    // the jobs that are cut in rounds 2 to 5
    const bool cut_dfts = tb.build.dfts && round >= 2;
    const bool first_dfts = cut_dfts && round < 4;

    // a finished job, every LLR byte written and its B responses held
    tb.mem.b_gate = ~0ull;
    std::vector<Job> first{make_job(tb, allocator, short_spec(tb, 2, 1, first_dfts))};
    driver.submit(first);
    const Job finished = driver.pending.back();
    outcomes[finished.seq] = Outcome{ALY_STATUS_OK, {-1, -1}};
    tb.check(tb.wait_for([&] { return symbols_written(tb, finished, 1); }, 400000),
             format("job seq %u did not write its LLRs", finished.seq));
    tb.note(format("round %d: job seq %u [%s] has written every LLR byte", round, finished.seq,
                   describe(finished.spec).c_str()));

    if (paced_round) {
      // a paced job credited up to a symbol end, an unpaced job behind it
      JobSpec spec = short_spec(tb, 1, 3, cut_dfts);
      spec.paced = true;
      spec.symbols = (int)tb.uniform(2, 3);
      JobSpec behind = short_spec(tb, 2, 2, cut_dfts);
      std::vector<Job> jobs{make_job(tb, allocator, spec), make_job(tb, allocator, behind)};
      for (const auto& record : jobs[0].paced_records)
        tb.mem.write_bytes(record.first, record.second);
      driver.submit(jobs);
      const Job paced = driver.pending[driver.pending.size() - 2];
      const Job after = driver.pending.back();
      const int credited = (int)tb.uniform(0, spec.symbols - 1);
      const int m = subcarriers(spec);
      if (credited) tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)(credited * m));
      tb.check(tb.wait_for([&] { return symbols_written(tb, paced, credited); }, 400000),
               format("paced job seq %u did not write its %d credited symbols", paced.seq,
                      credited));
      tb.step((int)tb.uniform(200, 1000));
      tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == after.seq + 1, "the jobs did not all start");
      Outcome cut_paced{ALY_STATUS_ABORTED, {0, 0}};
      for (int c = 0; c < 2; ++c)
        cut_paced.bytes[c] = llr_stream_bytes(spec, c) / spec.symbols * credited;
      outcomes[paced.seq] = cut_paced;
      outcomes[after.seq] = Outcome{ALY_STATUS_ABORTED, {0, 0}};
      tb.note(format("round %d: paced job seq %u [%s] credited for %d symbols, job seq %u "
                     "[%s] behind it",
                     round, paced.seq, describe(spec).c_str(), credited, after.seq,
                     describe(behind).c_str()));
    } else {
      // an unpaced job whose read data is held back
      tb.mem.read_latency_min = tb.mem.read_latency_max = (int)tb.uniform(2000, 4000);
      const uint64_t reads_before = reads_accepted;
      std::vector<Job> jobs{make_job(tb, allocator, short_spec(tb, 4, 2, cut_dfts))};
      driver.submit(jobs);
      const Job held = driver.pending.back();
      held_record = driver.comp_base + 32 * (held.seq & 63);
      tb.check(tb.wait_for([&] { return reads_accepted > reads_before; }, 5000),
               format("job seq %u issued no read", held.seq));
      tb.step((int)tb.uniform(0, 300));
      outcomes[held.seq] = Outcome{ALY_STATUS_ABORTED, {-1, -1}};
      tb.note(format("round %d: job seq %u [%s] with %d read bursts outstanding", round,
                     held.seq, describe(held.spec).c_str(), tb.mem.reads_outstanding()));
    }

    // abort, then release the responses
    driver.abort_mode = true;
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT | ALY_CTRL_ENABLE);
    const uint64_t reads_at_abort = reads_accepted;
    if (!paced_round && tb.mem.reads_outstanding() > 0) ++held_reads;
    tb.mem.b_gate = tb.cycle + tb.uniform(0, 200);
    tb.mem.read_latency_min = latency_min;
    tb.mem.read_latency_max = latency_max;

    // COMP_WR must not count the held job's record before its reads end
    if (!paced_round) {
      const uint32_t counted = driver.next_seq & 127;
      int polls = 0;
      while (tb.mem.reads_outstanding() > 0) {
        const uint32_t comp_wr = tb.axil.rd(ALY_REG_COMP_WR) & 127;
        const int outstanding = tb.mem.reads_outstanding();
        ++polls;
        ++tb.checks;
        if (comp_wr == counted && outstanding > 0) {
          ++early_completions;
          tb.defer(format("COMP_WR %u counts the ABORTED record of job seq %u with %d of its "
                          "read bursts outstanding",
                          comp_wr, driver.next_seq - 1, outstanding));
          break;
        }
      }
      tb.check(polls > 0, "the held reads ended before COMP_WR was read");
    }
    tb.check(tb.wait_for([&] { return abort_done(tb); }, 400000), "ABORT_DONE not set");
    const uint64_t reads_at_done = reads_accepted;
    reads_after_abort += reads_at_done - reads_at_abort;
    if (tb.mem.reads_outstanding() > 0) {
      ++done_with_reads;
      tb.defer(format("ABORT_DONE read as set with %d read bursts outstanding",
                      tb.mem.reads_outstanding()));
    }

    // every record acknowledged, then DONE, ERROR and ERROR_INFO
    const uint32_t records = driver.next_seq;
    tb.check(tb.wait_for([&] { return (tb.axil.rd(ALY_REG_COMP_WR) & 127) == (records & 127); },
                         20000),
             format("COMP_WR did not reach %u after the abort", records & 127));
    const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
    const uint32_t info = tb.axil.rd(ALY_REG_ERROR_INFO);
    const Job youngest = driver.pending.back();
    const uint32_t want_info = ALY_STATUS_ABORTED | youngest.slot << 16;
    tb.check(irq == (ALY_IRQ_DONE | ALY_IRQ_ERROR | ALY_IRQ_ABORT_DONE),
             format("IRQ_STATUS 0x%02x after the abort's records, expected DONE, ERROR and "
                    "ABORT_DONE",
                    irq));
    tb.check(info == want_info,
             format("ERROR_INFO 0x%08x after the abort, expected 0x%08x (ABORTED, slot %u of "
                    "job seq %u)",
                    info, want_info, youngest.slot, youngest.seq));
    tb.check(tb.dut->irq_done && tb.dut->irq_error,
             format("irq_done %d irq_error %d with DONE, ERROR and ABORT_DONE set and enabled",
                    tb.dut->irq_done, tb.dut->irq_error));
    driver.run_until_idle(20000);
    tb.check(reads_accepted == reads_at_done,
             format("%llu read bursts accepted after ABORT_DONE with no job in flight",
                    (unsigned long long)(reads_accepted - reads_at_done)));
    tb.axil.wr(ALY_REG_IRQ_STATUS, 0x1F);
    driver.abort_mode = false;
    held_record = 0;

    // a job started at once must not take the data of the aborted reads
    if (tb.mem.reads_outstanding() > 0) {
      ++started_with_reads;
      tb.note(format("round %d: a new job queued with %d read bursts of the aborted job "
                     "outstanding",
                     round, tb.mem.reads_outstanding()));
    }
    std::vector<Job> next{make_job(tb, allocator, short_spec(tb, 4, 2))};
    driver.submit(next);
    driver.run_until_idle(400000);
    tb.axil.wr(ALY_REG_IRQ_STATUS, 0x1F);
  }
  tb.mem.b_gate = 0;

  tb.note(format("%d finished jobs completed OK, %d jobs ABORTED, %d aborts taken with read "
                 "bursts outstanding, with them %d ABORTED record AWs and %d records counted "
                 "by COMP_WR before the last read beat, ABORT_DONE set %d times and a new job "
                 "queued %d times with reads outstanding, %llu read bursts accepted between "
                 "an ABORT write and ABORT_DONE",
                 finished_ok, cut, held_reads, early_record_aw, early_completions,
                 done_with_reads, started_with_reads, (unsigned long long)reads_after_abort));
  tb.check(finished_ok == 6 && cut == 9, "not every round gave its records");
  tb.check(held_reads > 0, "no abort was taken with read bursts outstanding");
  report(tb, driver);
}

// An INVALID job reads no input and writes no LLR. Its buffers lie in a
// window that no valid job uses, among valid jobs of which some are paced
// and credited late, so that reads can run ahead into later jobs.
void test_rule_invalid_no_reads(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  const uint32_t window = 0x60000000u, window_size = 0x10000000u;
  uint64_t bursts = 0;
  tb.mem.read_address_hooks.push_back([&](uint32_t address, int beats, uint64_t) {
    ++bursts;
    const uint32_t end = address + 32u * (uint32_t)beats;
    tb.check(end <= window || address >= window + window_size,
             format("read burst at 0x%08x of %d beats in the buffers of an INVALID job",
                    address, beats));
  });

  // INVALID descriptors with every address in the window
  const auto codes = applicable_codes(tb.build);
  uint32_t next_buffer = window;
  auto window_job = [&] {
    Job job = invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], tb.chance(30));
    for (int w : {ALY_DESC_RE_BASE, ALY_DESC_CH_BASE, ALY_DESC_LLR_BASE0, ALY_DESC_LLR_BASE1}) {
      job.desc[w] = next_buffer + (job.desc[w] & 31);
      next_buffer += 0x100000u;
    }
    for (int w : {ALY_DESC_RE_STRIDE, ALY_DESC_CH_STRIDE})
      job.desc[w] = 32 * (uint32_t)tb.uniform(0, 1024) + (job.desc[w] & 31);
    job.invalid_field = expected_field(tb.build, job.desc);
    tb.check(job.invalid_field != 0, "testbench: window descriptor became valid");
    return job;
  };

  RandomJobOptions options;
  options.allow_dfts = true;
  options.allow_paced = true;
  options.prb_max = 6;
  options.symbols_max = 2;
  int invalid = 0, paced = 0;
  uint64_t credit_due = 0;
  for (int round = 0; round < 6; ++round) {
    std::vector<Job> jobs;
    const int count = (int)tb.uniform(4, 9);
    for (int i = 0; i < count; ++i) {
      if (i == 0 || tb.chance(40)) {
        jobs.push_back(window_job());
        ++invalid;
        continue;
      }
      Job job = make_job(tb, allocator, random_spec(tb, options));
      for (const auto& record : job.paced_records) tb.mem.write_bytes(record.first, record.second);
      credit_due += job.paced_records.size();
      paced += job.spec.paced;
      jobs.push_back(job);
    }
    std::shuffle(jobs.begin(), jobs.end(), tb.rng);
    for (const Job& job : jobs)
      tb.note(format("round %d: %s", round,
                     job.invalid_field ? format("INVALID field %d", job.invalid_field).c_str()
                                       : describe(job.spec).c_str()));
    driver.submit(jobs);

    // credit in small steps while the records are serviced
    const uint64_t end = tb.cycle + 2000000;
    while (!driver.pending.empty()) {
      if (tb.cycle > end) tb.fail(format("%zu jobs pending", driver.pending.size()));
      if (credit_due && tb.chance(30)) {
        const uint32_t give = (uint32_t)std::min<uint64_t>(credit_due, tb.uniform(1, 100));
        tb.axil.wr(ALY_REG_INPUT_CREDIT, give);
        credit_due -= give;
      }
      if (driver.service() == 0) tb.step((int)tb.uniform(20, 400));
    }
  }
  tb.note(format("%d INVALID jobs among %d jobs, %d of them paced, %llu read bursts, none in "
                 "the INVALID buffers",
                 invalid, driver.checked, paced, (unsigned long long)bursts));
  tb.check(invalid >= 6 && paced > 0, "the rounds gave no INVALID or no paced job");
  report(tb, driver);
}

// RING_TAIL acceptance, RING_ERROR and RING_EMPTY and RING_FULL with the head
// at many places, past 64 and past the wrap at 128, then exactly the jobs
// between head and tail run
void test_rule_ring_tail_wrap(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  driver.start(false);
  Allocator allocator(0x10000000u);
  const auto codes = applicable_codes(tb.build);
  auto any_invalid = [&] {
    return invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false);
  };

  // Keep running stages past 300 jobs until a tail write has filled the
  // ring, because an even stage draws one with a chance of only about 65%.
  const int fill_limit = 16;
  int refused = 0, accepted = 0, full = 0, stages = 0, fills = 0;
  uint32_t jobs_run = 0;
  while (jobs_run < 300 || (full == 0 && fills < fill_limit)) {
    // move the head with INVALID jobs
    const uint32_t step = stages == 0 ? 0 : (uint32_t)tb.uniform(1, 80);
    if (step) {
      tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
      for (uint32_t done = 0; done < step;) {
        const uint32_t count = std::min<uint32_t>(step - done, 40);
        std::vector<Job> jobs;
        for (uint32_t i = 0; i < count; ++i) jobs.push_back(any_invalid());
        driver.submit(jobs);
        driver.run_until_idle(200000);
        done += count;
      }
      tb.axil.wr(ALY_REG_CTRL, 0);
      jobs_run += step;
    }
    ++stages;
    fills += stages % 2 == 0;
    const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
    tb.check(head == driver.tail && tb.axil.rd(ALY_REG_RING_TAIL) == driver.tail,
             format("RING_HEAD %u, tail %u after %u jobs", head, driver.tail, jobs_run));

    // an INVALID descriptor in every entry
    std::vector<Job> entries(64);
    for (unsigned e = 0; e < 64; ++e) {
      entries[e] = any_invalid();
      for (int w = 0; w < 8; ++w) tb.axil.wr(ALY_RING_WORD(e, w), entries[e].desc[w]);
    }

    // tail writes swept with the head fixed, in even stages filling the
    // ring at the end, in odd stages leaving it part full
    uint32_t tail = head;
    const int writes = stages % 2 ? (int)tb.uniform(3, 12) : 40;
    for (int i = 0; i < writes; ++i) {
      uint32_t next;
      const int kind = (int)tb.uniform(i < 30 || stages % 2 ? 2 : 0, 19);
      if (kind < 2) next = head + 64;
      else if (kind < 4) next = head + 65;
      else if (kind < 6) next = tail - 1;
      else if (kind < 7) next = head + 127;
      else if (kind < 13) next = tail + (uint32_t)tb.uniform(0, 3);
      else if (kind < 17) next = head + (uint32_t)tb.uniform(0, 70);
      else next = (uint32_t)tb.uniform(0, 127);
      next &= 127;
      const uint32_t old_distance = (tail - head) & 127;
      const uint32_t new_distance = (next - head) & 127;
      const bool accept = new_distance <= 64 && new_distance >= old_distance;
      tb.axil.wr(ALY_REG_RING_TAIL, next);
      const uint32_t irq = tb.axil.rd(ALY_REG_IRQ_STATUS);
      const uint32_t seen = tb.axil.rd(ALY_REG_RING_TAIL);
      const uint32_t before = tail;
      if (accept) tail = next;
      tb.check(seen == tail,
               format("head %u: RING_TAIL write %u with the tail at %u, expected %u seen %u",
                      head, next, before, tail, seen));
      tb.check(((irq & ALY_IRQ_RING_ERROR) != 0) == !accept,
               format("head %u: RING_TAIL write %u (distance %u from %u) %s, RING_ERROR %d",
                      head, next, new_distance, old_distance, accept ? "accepted" : "refused",
                      (irq & ALY_IRQ_RING_ERROR) != 0));
      const bool error_level = irq & (ALY_IRQ_ERROR | ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR);
      tb.check(tb.dut->irq_error == error_level,
               format("irq_error %d with IRQ_STATUS 0x%02x", tb.dut->irq_error, irq));
      const uint32_t status = tb.axil.rd(ALY_REG_STATUS);
      const uint32_t queued = (tail - head) & 127;
      tb.check(((status & ALY_STATUS_RING_EMPTY) != 0) == (queued == 0) &&
                   ((status & ALY_STATUS_RING_FULL) != 0) == (queued == 64),
               format("STATUS 0x%08x with head %u and tail %u", status, head, tail));
      (accept ? accepted : refused) += 1;
      full += queued == 64;
      if (irq) tb.axil.wr(ALY_REG_IRQ_STATUS, irq);
    }
    tb.check(tb.axil.rd(ALY_REG_RING_HEAD) == head, "RING_HEAD moved with ENABLE clear");

    // exactly the entries from head to tail run
    const uint32_t queued = (tail - head) & 127;
    for (uint32_t i = 0; i < queued; ++i) {
      Job job = entries[(head + i) & 63];
      job.slot = (head + i) & 63;
      job.seq = driver.next_seq++;
      driver.pending.push_back(job);
    }
    driver.tail = tail;
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
    driver.run_until_idle(400000);
    tb.step(200);
    tb.axil.wr(ALY_REG_CTRL, 0);
    const uint32_t seq = tb.axil.rd(ALY_REG_JOB_SEQ);
    tb.check(seq == driver.next_seq && tb.axil.rd(ALY_REG_RING_HEAD) == tail,
             format("head %u, tail %u: JOB_SEQ %u and RING_HEAD %u, expected %u and %u", head,
                    tail, seq, tb.axil.rd(ALY_REG_RING_HEAD), driver.next_seq, tail));
    tb.note(format("stage %d: head %u, tail left at %u, %u jobs run from the ring", stages, head,
                   tail, queued));
    jobs_run += queued;
  }
  tb.note(format("%d stages, %d tail writes accepted, %d refused, %d with the ring full, %u "
                 "jobs",
                 stages, accepted, refused, full, jobs_run));
  tb.check(full > 0, format("no tail write filled the ring in %d ring-filling stages", fills));
  tb.check(refused > 0 && accepted > 0 && full > 0, "the sweep missed a kind of tail write");
  report(tb, driver);
}

// A reopen requested while a quiesce is in progress waits for it. The
// memory withholds WREADY, so the engine being quiesced keeps vectors it
// cannot pass on, and ENGINES must stay at one while that lasts.
void test_rule_quiesce_waits(Tb& tb) {
  tb.check(tb.build.engines > 1, "rule_quiesce_waits runs only on a build with two engines");
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 5);
  const int stall = tb.mem.w_stall_percent;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);

  int met = 0, reads_while_held = 0;
  for (int round = 0; round < 6; ++round) {
    // long K-best jobs on both engines
    std::vector<Job> jobs;
    for (int i = 0; i < 2; ++i) {
      JobSpec spec = short_spec(tb, 8, 2);
      spec.linear = false;
      spec.layers = tb.build.layers;
      spec.two_cw = false;
      spec.kbest = tb.build.kbest_max >= 16 ? ALY_KBEST_16 : ALY_KBEST_8;
      spec.prb = (int)tb.uniform(12, 24);
      jobs.push_back(make_job(tb, allocator, spec));
    }
    driver.submit(jobs);
    const uint64_t beats = tb.mem.write_beats;
    tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats; }, 400000),
             "the jobs wrote no LLRs");
    tb.step((int)tb.uniform(0, 400));

    // hold the write port, then quiesce engine 1
    tb.mem.w_stall_percent = 100;
    tb.step((int)tb.uniform(3000, 5000));
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
    uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check(ALY_PM_STATUS_ENGINES(pm) == 1,
             format("PM_STATUS 0x%08x right after ENGINE_MODE 1, ENGINES must drop at once", pm));
    bool stuck = true;
    for (uint64_t end = tb.cycle + 2000; tb.cycle < end && stuck;) {
      pm = tb.axil.rd(ALY_REG_PM_STATUS);
      stuck = pm & ALY_PM_STATUS_QUIESCE;
      tb.check(ALY_PM_STATUS_ENGINES(pm) == 1,
               format("PM_STATUS 0x%08x during the quiesce of engine 1", pm));
    }

    // a reopen asked for during the quiesce
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL);
    if (stuck) {
      ++met;
      for (uint64_t end = tb.cycle + 2000; tb.cycle < end;) {
        pm = tb.axil.rd(ALY_REG_PM_STATUS);
        ++reads_while_held;
        tb.check(ALY_PM_STATUS_ENGINES(pm) == 1 && (pm & ALY_PM_STATUS_QUIESCE),
                 format("PM_STATUS 0x%08x after a reopen was asked for during a quiesce that "
                        "cannot end while the write port is held, expected ENGINES 1 and "
                        "QUIESCE set",
                        pm));
      }
    }
    tb.note(format("round %d: quiesce %s when the reopen was asked for", round,
                   stuck ? "held for 2,000 cycles" : "ended"));

    // release the port, both engines come back
    tb.mem.w_stall_percent = stall;
    const uint64_t released = tb.cycle;
    for (;;) {
      pm = tb.axil.rd(ALY_REG_PM_STATUS);
      if (ALY_PM_STATUS_ENGINES(pm) == 2 && !(pm & ALY_PM_STATUS_QUIESCE)) break;
      if (tb.cycle - released > 200000)
        tb.fail(format("PM_STATUS 0x%08x 200,000 cycles after the write port was released",
                       pm));
    }
    driver.run_until_idle(2000000);
  }
  tb.note(format("%d of 6 reopens asked for during a held quiesce, %d PM_STATUS reads while "
                 "it was held",
                 met, reads_while_held));
  tb.check(met > 0, "no reopen was asked for while a quiesce was held");
  report(tb, driver);
}

}  // namespace tb
