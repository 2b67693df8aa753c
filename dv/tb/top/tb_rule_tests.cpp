// Interface rules timed at the ports

#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "aly_regs.h"
#include "tb_jobs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// the cycle on which the block took the last register write
uint64_t write_taken(Tb& tb) {
  return std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
}

void finish_accesses(Tb& tb) {
  while (tb.axil.write_busy() || tb.axil.read_busy()) tb.step();
}

void step_to(Tb& tb, uint64_t cycle) {
  while (tb.cycle < cycle) tb.step();
}

// A write, and a read started gap cycles after it, both presented without
// idle cycles. Returns the read offset from the cycle the write was taken.
int64_t write_then_read(Tb& tb, uint32_t write_address, uint32_t data, int gap,
                        uint32_t read_address, uint32_t* read_data) {
  tb.axil.start_write(write_address, data);
  tb.step(gap);
  tb.axil.start_read(read_address);
  finish_accesses(tb);
  tb.check(tb.axil.write_resp() == AxilMaster::RESP_OKAY &&
               tb.axil.read_resp() == AxilMaster::RESP_OKAY,
           format("write of 0x%03x or read of 0x%03x not answered OKAY", write_address,
                  read_address));
  *read_data = tb.axil.read_data();
  return (int64_t)tb.axil.read_accept_cycle() - (int64_t)write_taken(tb);
}

// Reads at offsets from an event, each showing the state before or after
// it. The state must change between two neighbouring offsets.
struct Boundary {
  int64_t last_before = INT64_MIN;
  int64_t first_after = INT64_MAX;
  int reads = 0;
  void add(int64_t offset, bool after) {
    ++reads;
    if (after)
      first_after = std::min(first_after, offset);
    else
      last_before = std::max(last_before, offset);
  }
  // the first offset that shows the new state
  int64_t edge(Tb& tb, const char* what) const {
    tb.check(last_before != INT64_MIN && first_after != INT64_MAX,
             format("%s: reads on both sides of the change not seen (%d reads)", what, reads));
    tb.check(first_after == last_before + 1,
             format("%s: the last read with the old state is at offset %lld and the first "
                    "with the new one at %lld",
                    what, (long long)last_before, (long long)first_after));
    return first_after;
  }
};

// an abort with no job in flight clears the credit
void idle_abort(Tb& tb) {
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
  tb.check(tb.wait_for([&] { return abort_done(tb); }, 5000), "ABORT_DONE not set by an idle abort");
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
}

// The cycle whose state a register read returns. RDATA comes from a flop,
// so it holds the state of the cycle before RVALID rises at the latest.
uint64_t read_state_cycle(Tb& tb) { return tb.axil.read_resp_cycle() - 1; }

// The offset of the first read state that shows a register write, counted
// from the first cycle with the write's BVALID high. The register map makes
// a write take effect on the edge on which BVALID rises, which puts it at 0.
// prepare() runs before every write and returns the value the write leaves.
int64_t write_effect(Tb& tb, uint32_t address, const std::function<uint32_t(uint32_t*)>& prepare,
                     const char* name) {
  Boundary shown;
  for (int round = 0; round < 15; ++round) {
    uint32_t data = 0;
    const uint32_t after = prepare(&data);
    const uint32_t before = tb.axil.rd(address);
    tb.check(before != after, format("%s: the write must change the value", name));
    uint32_t seen = 0;
    write_then_read(tb, address, data, round % 5, address, &seen);
    const int64_t offset = (int64_t)read_state_cycle(tb) - (int64_t)tb.axil.write_resp_cycle();
    tb.check(seen == before || seen == after,
             format("%s reads 0x%08x around its write, from 0x%08x to 0x%08x", name, seen,
                    before, after));
    shown.add(offset, seen == after);
    if (round == 0)
      tb.note(format("%s: write taken on cycle %llu with BVALID from %llu, read taken on %llu "
                     "with RVALID from %llu",
                     name, (unsigned long long)write_taken(tb),
                     (unsigned long long)tb.axil.write_resp_cycle(),
                     (unsigned long long)tb.axil.read_accept_cycle(),
                     (unsigned long long)tb.axil.read_resp_cycle()));
  }
  return shown.edge(tb, format("%s after its write", name).c_str());
}

Job any_invalid_job(Tb& tb, Allocator& allocator) {
  const auto codes = applicable_codes(tb.build);
  return invalid_job(tb, allocator, codes[tb.uniform(0, codes.size() - 1)], false);
}

// Queue an INVALID job and hold its record's B response, so that the job
// stays in flight until b_gate is moved.
void hold_invalid_record(Tb& tb, Driver& driver, Allocator& allocator) {
  tb.mem.b_gate = ~0ull;
  std::vector<Job> jobs{any_invalid_job(tb, allocator)};
  driver.submit(jobs);
  tb.check(tb.wait_for([&] { return tb.mem.response_waiting(); }, 5000),
           "INVALID job wrote no record");
}

void wait_comp_wr(Tb& tb, uint32_t count, uint64_t limit) {
  tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_COMP_WR) == (count & 127); }, limit),
           format("COMP_WR did not reach %u", count & 127));
}

// Check the oldest pending job's record without writing COMP_RD.
void check_oldest(Tb& tb, Driver& driver) {
  const Job job = driver.pending.front();
  const unsigned slot = driver.comp_rd & 63;
  uint32_t record[8];
  for (int w = 0; w < 8; ++w) record[w] = tb.mem.word(driver.comp_base + 32 * slot + 4 * w);
  driver.check_job(job, record);
  driver.pending.pop_front();
  tb.mem.fill(driver.comp_base + 32 * slot, 32, 0xEE);
  driver.comp_rd = (driver.comp_rd + 1) & 127;
  ++driver.checked;
}

void drop_hooks(Tb& tb) {
  tb.mem.write_resp_hooks.clear();
  tb.mem.read_beat_hooks.clear();
  tb.mem.read_address_hooks.clear();
  tb.mem.write_address_hooks.clear();
  tb.mem.write_beat_hooks.clear();
  tb.cycle_hooks.clear();
}

}  // namespace

// The first AXI4-Lite handshake after reset, with the request presented from
// the first edge, completes on exactly the third edge after rst_n rises
void test_rule_first_handshake(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.axil.idle_max = 0;
  int count[3] = {0, 0, 0};
  for (int round = 0; round < 30; ++round) {
    // reset from idle or with a request in flight
    if (tb.chance(50)) {
      if (tb.chance(60)) tb.axil.start_write(ALY_REG_NOISE_FLOOR, (uint32_t)tb.rng() & 0xFFFFFF);
      if (tb.chance(60)) tb.axil.start_read(ALY_REG_ID);
    }
    tb.step((int)tb.uniform(0, 4));
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 12));
    tb.release_reset();
    const uint64_t released = tb.cycle;

    // present a write, a read or both from the first edge
    const int kind = round % 3;
    const uint32_t idle = (uint32_t)tb.uniform(1, 0xFFFF);
    if (kind != 1) tb.axil.start_write(ALY_REG_PM_IDLE, idle);
    if (kind != 0) tb.axil.start_read(ALY_REG_NOISE_FLOOR);
    finish_accesses(tb);
    if (kind != 1) {
      const uint64_t aw = tb.axil.write_accept_cycle() - released + 1;
      const uint64_t w = tb.axil.write_data_cycle() - released + 1;
      tb.check(aw == 3 && w == 3,
               format("first write after reset: AW on edge %llu and W on edge %llu after rst_n "
                      "rose, expected the third",
                      (unsigned long long)aw, (unsigned long long)w));
      tb.check(tb.axil.write_resp() == AxilMaster::RESP_OKAY, "first write after reset refused");
      ++count[0];
    }
    if (kind != 0) {
      const uint64_t ar = tb.axil.read_accept_cycle() - released + 1;
      tb.check(ar == 3, format("first read after reset: AR on edge %llu after rst_n rose, "
                               "expected the third",
                               (unsigned long long)ar));
      tb.check(tb.axil.read_resp() == AxilMaster::RESP_OKAY &&
                   tb.axil.read_data() == 0x00E20001u,
               format("first read after reset gave 0x%08x", tb.axil.read_data()));
      ++count[1];
    }
    if (kind == 2) ++count[2];
    const uint32_t seen = tb.axil.rd(ALY_REG_PM_IDLE);
    tb.check(seen == (kind != 1 ? idle : 16u), format("PM_IDLE reads %u after the first write", seen));
  }
  tb.note(format("first handshakes on the third edge: %d writes, %d reads, %d of them together",
                 count[0], count[1], count[2]));
}

// PM_IDLE 0 closes an idle gate on the same edge as PM_IDLE 1, and every
// further idle cycle delays the close by one edge
void test_rule_pm_idle_zero(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.axil.idle_max = 0;
  // The DFT-spread pair is not fed, so it closes without waiting for PM_IDLE.
  const uint32_t mask = present_gates(tb.build) & ~PAIR_GATES;
  Boundary closed[4];
  std::vector<std::pair<int, int>> rounds;
  for (int pass = 0; pass < 2; ++pass)
    for (int idle = 0; idle < 4; ++idle)
      for (int gap = 0; gap <= 12; ++gap) rounds.emplace_back(idle, gap);
  std::shuffle(rounds.begin(), rounds.end(), tb.rng);

  for (const auto& round : rounds) {
    // every gate open with GATE_EN clear
    tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)round.first);
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_ENGINES_ALL);
    tb.step(8);
    const uint32_t open = tb.axil.rd(ALY_REG_PM_STATUS);
    tb.check((ALY_PM_STATUS_GATES(open) & mask) == mask,
             format("PM_STATUS 0x%08x with GATE_EN clear, gates 0x%03x must be open", open, mask));

    // set GATE_EN and read PM_STATUS at a swept offset
    uint32_t pm = 0;
    const int64_t offset = write_then_read(tb, ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ALL,
                                           round.second, ALY_REG_PM_STATUS, &pm);
    const uint32_t gates = ALY_PM_STATUS_GATES(pm) & mask;
    tb.check(gates == mask || gates == 0,
             format("PM_STATUS 0x%08x %lld cycles after GATE_EN was set with PM_IDLE %d: idle "
                    "gates 0x%03x must close together",
                    pm, (long long)offset, round.first, mask));
    closed[round.first].add(offset, gates == 0);
  }

  int64_t edge[4];
  for (int idle = 0; idle < 4; ++idle) {
    edge[idle] = closed[idle].edge(tb, format("gates closing with PM_IDLE %d", idle).c_str());
    tb.note(format("PM_IDLE %d: first read with the gates closed %lld cycles after the GATE_EN "
                   "write",
                   idle, (long long)edge[idle]));
  }
  tb.check(edge[0] == edge[1],
           format("gates close %lld cycles after GATE_EN with PM_IDLE 0 and %lld with PM_IDLE 1",
                  (long long)edge[0], (long long)edge[1]));
  for (int idle = 2; idle < 4; ++idle)
    tb.check(edge[idle] == edge[1] + idle - 1,
             format("gates close %lld cycles after GATE_EN with PM_IDLE %d and %lld with PM_IDLE 1",
                    (long long)edge[idle], idle, (long long)edge[1]));
}

// LOAD_HIGH follows an INPUT_CREDIT change on the 2nd edge and a job start
// on the 7th edge after RING_HEAD advances
void test_rule_load_high_edges(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 5);
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start(false);
  Allocator allocator(0x10000000u);

  // A load above 256 sets LOAD_HIGH and a load below 256 clears it.
  tb.axil.wr(ALY_REG_PM_THRESH, ALY_PM_THRESH(1, 1));
  tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
  auto load_high = [&] { return (tb.axil.rd(ALY_REG_PM_STATUS) & ALY_PM_STATUS_LOAD_HIGH) != 0; };
  auto wait_low = [&](const char* when) {
    tb.check(tb.wait_for([&] { return !load_high(); }, 2000),
             format("LOAD_HIGH still set %s", when));
  };

  // credit of 65 records, a load of 260
  Boundary credit, credit_load;
  for (int round = 0; round < 32; ++round) {
    idle_abort(tb);
    wait_low("after the credit was cleared");
    const bool read_credit = round < 16;
    uint32_t seen = 0;
    const int64_t offset =
        write_then_read(tb, ALY_REG_INPUT_CREDIT, 65, round % 8,
                        read_credit ? ALY_REG_INPUT_CREDIT : ALY_REG_PM_STATUS, &seen);
    if (read_credit) {
      tb.check(seen == 0 || seen == 65, format("INPUT_CREDIT reads %u", seen));
      credit.add(offset, seen == 65);
    } else {
      credit_load.add(offset, seen & ALY_PM_STATUS_LOAD_HIGH);
    }
  }
  idle_abort(tb);
  const int64_t credit_edge = credit.edge(tb, "INPUT_CREDIT after its write");
  const int64_t credit_load_edge = credit_load.edge(tb, "LOAD_HIGH after an INPUT_CREDIT write");
  tb.note(format("first read with the new credit %lld cycles after the write, with LOAD_HIGH %lld",
                 (long long)credit_edge, (long long)credit_load_edge));
  tb.check(credit_load_edge - credit_edge == 2,
           format("LOAD_HIGH changed %lld edges after INPUT_CREDIT, expected 2",
                  (long long)(credit_load_edge - credit_edge)));

  // a K-best job of 768 engine cycles, far from its first RE
  RandomJobOptions options;
  auto load_job = [&] {
    JobSpec spec = random_spec(tb, options);
    spec.dfts = false;
    spec.paced = false;
    spec.linear = false;
    spec.two_cw = false;
    spec.layers = tb.build.layers;
    spec.kbest = ALY_KBEST_8;
    spec.prb = 16;
    spec.symbols = 1;
    return make_job(tb, allocator, spec, 0);
  };
  auto run_one = [&](int gap, bool read_head, uint32_t* seen) {
    Job job = load_job();
    driver.submit(job);
    wait_low("with the job in the ring");
    const int64_t offset = write_then_read(tb, ALY_REG_CTRL, ALY_CTRL_ENABLE, gap,
                                           read_head ? ALY_REG_RING_HEAD : ALY_REG_PM_STATUS, seen);
    driver.run_until_idle(400000);
    tb.axil.wr(ALY_REG_CTRL, 0);
    wait_low("after the record");
    return offset;
  };

  // find the start roughly, then sweep around it
  int64_t coarse = -1;
  {
    Job job = load_job();
    driver.submit(job);
    const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
    const uint64_t enabled = write_taken(tb);
    tb.check(tb.wait_for([&] { return tb.axil.rd(ALY_REG_RING_HEAD) != head; }, 200),
             "job not started");
    coarse = (int64_t)(tb.axil.read_accept_cycle() - enabled);
    driver.run_until_idle(400000);
    tb.axil.wr(ALY_REG_CTRL, 0);
    wait_low("after the record");
  }
  Boundary head, start_load;
  for (int pass = 0; pass < 2; ++pass) {
    for (int64_t gap = std::max<int64_t>(0, coarse - 4); gap <= coarse + 12; ++gap) {
      const uint32_t before = tb.axil.rd(ALY_REG_RING_HEAD);
      uint32_t seen = 0;
      const bool read_head = pass == 0;
      const int64_t offset = run_one((int)gap, read_head, &seen);
      if (read_head)
        head.add(offset, seen != before);
      else
        start_load.add(offset, seen & ALY_PM_STATUS_LOAD_HIGH);
    }
  }
  const int64_t head_edge = head.edge(tb, "RING_HEAD after the ENABLE write");
  const int64_t load_edge = start_load.edge(tb, "LOAD_HIGH after the ENABLE write");
  tb.note(format("first read with RING_HEAD advanced %lld cycles after ENABLE, with LOAD_HIGH %lld",
                 (long long)head_edge, (long long)load_edge));
  tb.check(load_edge - head_edge == 7,
           format("LOAD_HIGH reflected the job start %lld edges after RING_HEAD advanced, "
                  "expected 7",
                  (long long)(load_edge - head_edge)));
  report(tb, driver);
}

// An INPUT_CREDIT write in the cycle an abort completes sets the credit to
// the written value. The abort is held by an in-flight job's record, and the
// credit clear, the fall of ABORTING and the rise of ABORT_DONE are timed
// from that record's B response. All three mark the completion, so they
// must share one edge, and the credit writes are swept around it.
void test_rule_abort_credit(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.b_latency_min = tb.mem.b_latency_max = 1;
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  uint64_t record_cycle = 0;
  tb.mem.write_resp_hooks.push_back([&](uint32_t address, int, int, uint64_t cycle) {
    if (driver.in_ring(address)) record_cycle = cycle;
  });

  // the edge on which a credit write takes effect, against its BVALID
  const int64_t write_edge = write_effect(
      tb, ALY_REG_INPUT_CREDIT,
      [&](uint32_t* data) {
        idle_abort(tb);
        *data = (uint32_t)tb.uniform(1, 999);
        return *data;
      },
      "INPUT_CREDIT");
  tb.note(format("first cycle with a credit write in effect %lld cycles from its BVALID",
                 (long long)write_edge));
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);

  const uint32_t loaded = (uint32_t)tb.uniform(1000, 9000);
  auto arm = [&] {
    hold_invalid_record(tb, driver, allocator);
    tb.axil.wr(ALY_REG_INPUT_CREDIT, loaded);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
    tb.check(tb.axil.rd(ALY_REG_STATUS) & ALY_STATUS_ABORTING, "abort not in progress");
    record_cycle = 0;
    tb.mem.b_gate = tb.cycle + 20;
    return tb.mem.b_gate;
  };
  auto settle = [&] {
    tb.check(tb.wait_for([&] { return abort_done(tb); }, 5000), "ABORT_DONE not set");
    tb.check(record_cycle != 0, "record B response not seen");
  };
  auto tidy = [&] {
    driver.service();
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
    idle_abort(tb);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  };

  // the clear, from reads of INPUT_CREDIT polled after the record
  int64_t coarse = 0;
  {
    const uint64_t release = arm();
    step_to(tb, release);
    uint32_t credit = loaded;
    while (credit != 0 && tb.cycle < release + 500) credit = tb.axil.rd(ALY_REG_INPUT_CREDIT);
    tb.check(credit == 0, "credit not cleared by the abort");
    coarse = (int64_t)tb.axil.read_accept_cycle() - (int64_t)record_cycle;
    settle();
    tidy();
  }
  // reads of INPUT_CREDIT, STATUS and IRQ_STATUS at offsets around it
  Boundary clear, aborting, done;
  for (int round = 0; round < 72; ++round) {
    const int64_t gap = std::max<int64_t>(0, coarse - 5 + round % 8);
    const int which = round / 8 % 3;
    const uint32_t address = which == 0   ? ALY_REG_INPUT_CREDIT
                             : which == 1 ? ALY_REG_STATUS
                                          : ALY_REG_IRQ_STATUS;
    const uint64_t release = arm();
    step_to(tb, release + gap);
    tb.axil.start_read(address);
    finish_accesses(tb);
    const uint32_t value = tb.axil.read_data();
    const uint64_t state = read_state_cycle(tb);
    settle();
    const int64_t offset = (int64_t)state - (int64_t)record_cycle;
    if (which == 0) {
      tb.check(value == loaded || value == 0,
               format("INPUT_CREDIT reads %u during the abort, loaded %u", value, loaded));
      clear.add(offset, value == 0);
    } else if (which == 1) {
      aborting.add(offset, !(value & ALY_STATUS_ABORTING));
    } else {
      done.add(offset, value & ALY_IRQ_ABORT_DONE);
    }
    tidy();
  }
  // first cycles, from the record's B response, whose state shows each
  const int64_t clear_edge = clear.edge(tb, "credit clear after the record B response");
  const int64_t aborting_edge = aborting.edge(tb, "ABORTING clear after the record B response");
  const int64_t done_edge = done.edge(tb, "ABORT_DONE after the record B response");
  tb.note(format("first cycles with the credit cleared, ABORTING clear and ABORT_DONE set: "
                 "%lld, %lld and %lld cycles after the record's B response",
                 (long long)clear_edge, (long long)aborting_edge, (long long)done_edge));
  tb.check(clear_edge == aborting_edge && clear_edge == done_edge,
           format("the credit is cleared %lld cycles after the record's B response, ABORTING "
                  "clears after %lld and ABORT_DONE is set after %lld: they must change on the "
                  "edge that completes the abort",
                  (long long)clear_edge, (long long)aborting_edge, (long long)done_edge));
  const int64_t latency = clear_edge - 1;
  tb.note(format("the abort completes on the edge that ends the cycle %lld after the record's "
                 "B response",
                 (long long)latency));
  tb.check(write_edge == 0,
           format("a credit write shows %lld cycles from its BVALID, where the register map puts "
                  "it on the edge on which BVALID rises",
                  (long long)write_edge));

  // credit writes swept around that cycle, each presented so that its
  // BVALID rises a shift away from the completion
  int met = 0, before = 0, after = 0;
  int64_t write_delay = 2;  // from presenting a write to its BVALID, refined below
  for (int round = 0; round < 36; ++round) {
    const int64_t shift = (int64_t)tb.uniform(0, 4) - 2;
    const uint32_t written = (uint32_t)tb.uniform(1, 5000);
    const uint64_t release = arm();
    const int64_t start = (int64_t)release + clear_edge - write_edge - write_delay + shift;
    step_to(tb, (uint64_t)std::max<int64_t>((int64_t)tb.cycle, start));
    const uint64_t presented = tb.cycle;
    tb.axil.start_write(ALY_REG_INPUT_CREDIT, written);
    finish_accesses(tb);
    // the first cycle with the write in effect, measured above
    const uint64_t effect = tb.axil.write_resp_cycle() + write_edge;
    write_delay = (int64_t)(tb.axil.write_resp_cycle() - presented);
    settle();
    const int64_t skew = (int64_t)effect - (int64_t)record_cycle - clear_edge;
    const uint32_t credit = tb.axil.rd(ALY_REG_INPUT_CREDIT);
    const uint32_t expected = skew < 0 ? 0 : written;
    tb.check(credit == expected,
             format("INPUT_CREDIT write of %u in effect %lld cycles from the edge that completed "
                    "the abort (AW on cycle %llu, W on %llu, in effect from %llu, record B "
                    "response on %llu), with %u credit loaded: INPUT_CREDIT %u, expected %u",
                    written, (long long)skew, (unsigned long long)tb.axil.write_accept_cycle(),
                    (unsigned long long)tb.axil.write_data_cycle(), (unsigned long long)effect,
                    (unsigned long long)record_cycle, loaded, credit, expected));
    if (skew == 0) ++met;
    (skew < 0 ? before : after) += skew != 0;
    tidy();
  }
  tb.note(format("%d credit writes in the cycle the abort completed, %d before it, %d after it",
                 met, before, after));
  tb.check(met > 0, "no credit write met the completion of an abort");
  report(tb, driver);
}

// A COMP_RD write that frees the 64th completion slot cannot start the job
// it unblocks in its own cycle. Offsets count the cycle whose state a
// JOB_SEQ read returns from the first cycle with the write's BVALID high,
// the first with the write in effect. A start checked there with the new
// COMP_RD shows from the next cycle, so JOB_SEQ must still be old at offset
// 0. The start must also follow the COMP_RD write no sooner than it follows
// an ENABLE write, the reference whose start check sees the new value from
// the same cycle.
void test_rule_comp_rd_start(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.b_latency_min = tb.mem.b_latency_max = 1;
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);

  // take every completion slot
  std::vector<Job> jobs;
  for (int i = 0; i < 64; ++i) jobs.push_back(any_invalid_job(tb, allocator));
  driver.submit(jobs);
  wait_comp_wr(tb, 64, 20000);
  tb.note("64 records written and none consumed");

  Boundary by_comp_rd, by_enable;
  std::vector<std::pair<bool, int>> rounds;
  for (int pass = 0; pass < 2; ++pass)
    for (int gap = 0; gap <= 18; ++gap) {
      rounds.emplace_back(true, gap);
      rounds.emplace_back(false, gap);
    }
  std::shuffle(rounds.begin(), rounds.end(), tb.rng);
  std::map<int64_t, int> comp_rd_offsets;
  for (const auto& round : rounds) {
    const bool comp_rd_last = round.first;

    // one more job, held back by the slot count
    std::vector<Job> one{any_invalid_job(tb, allocator)};
    driver.submit(one);
    const uint32_t seq = driver.next_seq - 1;
    tb.step(40);
    tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == seq,
             format("job seq %u started with 64 completion slots taken", seq));

    // free one slot with ENABLE set, or free it first and then set ENABLE
    check_oldest(tb, driver);
    uint32_t seen = 0;
    int64_t offset = 0;
    if (comp_rd_last) {
      write_then_read(tb, ALY_REG_COMP_RD, driver.comp_rd, round.second, ALY_REG_JOB_SEQ, &seen);
      offset = (int64_t)read_state_cycle(tb) - (int64_t)tb.axil.write_resp_cycle();
    } else {
      tb.axil.wr(ALY_REG_CTRL, 0);
      tb.axil.wr(ALY_REG_COMP_RD, driver.comp_rd);
      tb.step(40);
      tb.check(tb.axil.rd(ALY_REG_JOB_SEQ) == seq,
               format("job seq %u started with ENABLE clear", seq));
      write_then_read(tb, ALY_REG_CTRL, ALY_CTRL_ENABLE, round.second, ALY_REG_JOB_SEQ, &seen);
      offset = (int64_t)read_state_cycle(tb) - (int64_t)tb.axil.write_resp_cycle();
    }
    tb.check(seen == seq || seen == seq + 1,
             format("JOB_SEQ %u after the write, expected %u or %u", seen, seq, seq + 1));
    const bool started = seen == seq + 1;
    if (comp_rd_last) {
      tb.check(!started || offset >= 1,
               format("JOB_SEQ shows the job started %lld cycles after the COMP_RD write that "
                      "freed a slot took effect: the start check used the new COMP_RD in the "
                      "cycle of the write",
                      (long long)offset));
      by_comp_rd.add(offset, started);
      ++comp_rd_offsets[offset];
    } else {
      by_enable.add(offset, started);
    }
    wait_comp_wr(tb, seq + 1, 5000);
  }
  const int64_t enable_edge = by_enable.edge(tb, "JOB_SEQ after the ENABLE write");
  const int64_t comp_rd_edge = by_comp_rd.edge(tb, "JOB_SEQ after the COMP_RD write");
  const int tested = comp_rd_offsets[enable_edge - 1];
  tb.note(format("first read with the job started %lld cycles after the ENABLE write took "
                 "effect and %lld after the COMP_RD write; %d COMP_RD rounds read at offset "
                 "%lld, where a start checked with the new COMP_RD in the cycle of the write "
                 "would show",
                 (long long)enable_edge, (long long)comp_rd_edge, tested,
                 (long long)(enable_edge - 1)));
  tb.check(comp_rd_edge >= enable_edge,
           format("the job started %lld cycles after the COMP_RD write and %lld after an ENABLE "
                  "write: the start check took the new COMP_RD in the cycle of the write",
                  (long long)comp_rd_edge, (long long)enable_edge));
  tb.check(tested > 0, "no read was placed where an early start would show");
  driver.service();
  tb.check(driver.pending.empty(), "records missing");
  report(tb, driver);
}

// Ring words written while their entry is between head and tail: with
// ENABLE clear the job follows the new words, and with ENABLE written just
// before them each word of the copy is either the old or the new one
void test_rule_ring_overwrite(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start(false);
  Allocator allocator(0x10000000u);
  RandomJobOptions options;
  options.prb_max = 3;
  options.symbols_max = 2;
  auto small_job = [&] {
    JobSpec spec = random_spec(tb, options);
    spec.dfts = false;
    spec.paced = false;
    spec.scale = 0x04;
    return make_job(tb, allocator, spec, 0);
  };
  auto rewrite = [](std::array<uint32_t, 8> desc, uint32_t scale, uint32_t tag) {
    desc[0] = (desc[0] & ~ALY_D0_SCALE(0xFF)) | ALY_D0_SCALE(scale);
    desc[1] = (desc[1] & ~ALY_D1_TAG(0xFFFF)) | ALY_D1_TAG(tag);
    return desc;
  };

  // ENABLE clear: the copy must follow the words written last
  for (int round = 0; round < 6; ++round) {
    Job job = small_job();
    driver.submit(job);
    Job& queued = driver.pending.back();
    tb.check((tb.axil.rd(ALY_REG_RING_HEAD) & 63) == queued.slot,
             format("entry %u not between head and tail", queued.slot));
    const uint32_t scale = (uint32_t)tb.uniform(0x04, 0x30);
    const uint16_t tag = (uint16_t)(queued.spec.tag ^ 0x5A5A);
    queued.desc = rewrite(queued.desc, scale, tag);
    queued.spec.scale = (int)scale;
    queued.spec.tag = tag;
    for (int w : {1, 0}) tb.axil.wr(ALY_RING_WORD(queued.slot, w), queued.desc[w]);
    tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
    driver.run_until_idle(400000);
    tb.axil.wr(ALY_REG_CTRL, 0);
  }
  tb.note(format("%d jobs followed ring words rewritten before ENABLE", driver.checked));

  // Three jobs queued, then ENABLE and the third job's words 0 and 1 written
  // at a swept gap while RING_HEAD is read without pause. A word in effect
  // by the cycle the head reaches the third entry is in RAM before that
  // entry can be copied, so the job must use it. A word taking effect after
  // the head has passed the entry comes after the copy, so the job must not.
  int outcomes[2][2] = {{0, 0}, {0, 0}};  // by word, old or new
  int mixed = 0, must_new = 0, must_old = 0;
  for (int round = 0; round < 32; ++round) {
    const int gap = round * 5 / 4;
    std::vector<Job> three{small_job(), small_job(), small_job()};
    const auto old_desc = three[2].desc;
    const uint16_t new_tag = (uint16_t)(three[2].spec.tag ^ 0xA5A5);
    const auto new_desc = rewrite(old_desc, 0x02, new_tag);
    driver.submit(three);
    const Job queued = driver.pending.back();
    const uint32_t head = tb.axil.rd(ALY_REG_RING_HEAD) & 127;
    tb.check(((head + 2) & 63) == queued.slot,
             format("entry %u is not the third from head %u", queued.slot, head));
    const int first = (int)tb.uniform(0, 1);

    // ENABLE, then both words, with RING_HEAD read alongside
    struct Planned {
      uint32_t address, data;
      uint64_t not_before, effect;
    };
    Planned writes[3] = {{ALY_REG_CTRL, ALY_CTRL_ENABLE, 0, 0},
                         {ALY_RING_WORD(queued.slot, first), new_desc[first], 0, 0},
                         {ALY_RING_WORD(queued.slot, 1 - first), new_desc[1 - first], 0, 0}};
    std::vector<std::pair<uint64_t, uint32_t>> heads;  // read accept cycle, RING_HEAD
    size_t next = 0;
    bool writing = false, reading = false;
    const uint64_t limit = tb.cycle + 3000;
    finish_accesses(tb);
    for (;;) {
      if (reading && !tb.axil.read_busy()) {
        heads.emplace_back(tb.axil.read_accept_cycle(), tb.axil.read_data() & 127);
        reading = false;
      }
      if (writing && !tb.axil.write_busy()) {
        tb.check(tb.axil.write_resp() == AxilMaster::RESP_OKAY,
                 format("write of 0x%03x not answered OKAY", writes[next - 1].address));
        writes[next - 1].effect = tb.axil.write_resp_cycle();
        if (next == 1) writes[1].not_before = writes[0].effect + gap;
        writing = false;
      }
      const bool passed = !heads.empty() && heads.back().second == ((head + 3) & 127);
      if (next == 3 && !writing && !reading && passed && tb.cycle > writes[2].effect + 4) break;
      if (!reading) {
        tb.axil.start_read(ALY_REG_RING_HEAD);
        reading = true;
      }
      if (!writing && next < 3 && tb.cycle >= writes[next].not_before) {
        tb.axil.start_write(writes[next].address, writes[next].data);
        writing = true;
        ++next;
      }
      if (tb.cycle > limit) tb.fail("the third job did not start after ENABLE");
      tb.step();
    }

    // the cycles in which the head reached and left the third entry,
    // bracketed by the reads
    uint64_t last_ahead = writes[0].effect - 1, reached = UINT64_MAX;
    uint64_t last_at = 0, left = UINT64_MAX;
    uint32_t previous = head;
    for (const auto& read : heads) {
      const uint32_t advanced = (read.second - head) & 127;
      tb.check(advanced <= 3 && advanced >= ((previous - head) & 127),
               format("RING_HEAD read %u on cycle %llu, from %u with three jobs queued",
                      read.second, (unsigned long long)read.first, head));
      previous = read.second;
      if (advanced <= 1) last_ahead = std::max(last_ahead, read.first);
      if (advanced >= 2) reached = std::min(reached, read.first);
      if (advanced <= 2) last_at = std::max(last_at, read.first);
      if (advanced == 3) left = std::min(left, read.first);
    }

    // the record and streams against every mix of the two words
    wait_comp_wr(tb, queued.seq + 1, 400000);
    tb.check(driver.service(2) == 2, "records of the first two jobs missing");
    uint32_t record[8];
    const uint32_t at = driver.comp_base + 32 * (queued.seq & 63);
    for (int w = 0; w < 8; ++w) record[w] = tb.mem.word(at + 4 * w);
    int matches = 0, word0 = 0, word1 = 0, word0_seen[2] = {0, 0};
    for (int mix = 0; mix < 4; ++mix) {
      auto desc = old_desc;
      if (mix & 1) desc[0] = new_desc[0];
      if (mix & 2) desc[1] = new_desc[1];
      const auto result = aly_model::run_job(
          model_build(tb.build), driver.registers, desc, queued.seq, queued.slot,
          [&tb](uint32_t address) { return tb.mem.byte(address); },
          [](uint32_t) { return false; });
      bool same = true;
      for (int w = 0; w < 8; ++w) same &= record[w] == result.record[w];
      for (int c = 0; c < (queued.spec.two_cw ? 2 : 1) && same; ++c) {
        const uint32_t base = queued.desc[ALY_DESC_LLR_BASE0 + c];
        for (uint32_t i = 0; i < llr_stream_bytes(queued.spec, c) && same; ++i)
          same = tb.mem.byte(base + i) == (uint8_t)result.llr[c][i];
      }
      if (same) {
        ++matches;
        word0 = mix & 1;
        word1 = (mix >> 1) & 1;
        ++word0_seen[word0];
      }
    }
    // Both scales can give the same LLRs when every LLR saturates, and
    // word 0 is then not known.
    const bool word0_known = matches == 1;
    tb.check(matches == 1 || (matches == 2 && word0_seen[0] == 1 && word0_seen[1] == 1),
             format("job seq %u with ring words 0 and 1 rewritten %d cycles after ENABLE: %d "
                    "mixes of the old and new words match its record (0x%08x) and LLRs",
                    queued.seq, gap, matches, record[0]));

    // each word against the head
    const int used[2] = {word0, word1};
    for (int w = 0; w < 2; ++w) {
      if (w == 0 && !word0_known) continue;
      const uint64_t effect = writes[w == first ? 1 : 2].effect;
      const bool before_copy = effect <= last_ahead + 1;
      const bool after_copy = left != UINT64_MAX && effect > left;
      tb.check(!before_copy || used[w] == 1,
               format("job seq %u used the old ring word %d, whose write took effect on cycle "
                      "%llu, while RING_HEAD still pointed at the job ahead of it (read on cycle "
                      "%llu)",
                      queued.seq, w, (unsigned long long)effect,
                      (unsigned long long)last_ahead));
      tb.check(!after_copy || used[w] == 0,
               format("job seq %u used the new ring word %d, whose write took effect on cycle "
                      "%llu, after RING_HEAD had passed its entry (read on cycle %llu)",
                      queued.seq, w, (unsigned long long)effect, (unsigned long long)left));
      must_new += before_copy;
      must_old += after_copy;
      ++outcomes[w][used[w]];
    }
    mixed += word0_known && word0 != word1;
    if (round < 4 || tb.options.verbose)
      tb.note(format("gap %d: ENABLE in effect on cycle %llu, head at entry %u between cycles "
                     "%llu and %llu and past it between %llu and %llu, words %d and %d in effect "
                     "on cycles %llu and %llu, used %s and %s",
                     gap, (unsigned long long)writes[0].effect, queued.slot,
                     (unsigned long long)last_ahead, (unsigned long long)reached,
                     (unsigned long long)last_at, (unsigned long long)left, first, 1 - first,
                     (unsigned long long)writes[1].effect, (unsigned long long)writes[2].effect,
                     !word0_known ? "unknown" : word0 ? "new" : "old", word1 ? "new" : "old"));

    // take the job off the driver's queue, its record is checked here
    driver.pending.pop_front();
    tb.mem.fill(at, 32, 0xEE);
    ++driver.checked;
    driver.comp_rd = (driver.comp_rd + 1) & 127;
    tb.axil.wr(ALY_REG_COMP_RD, driver.comp_rd);
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_DONE | ALY_IRQ_ERROR);
    tb.axil.wr(ALY_REG_CTRL, 0);
  }
  tb.note(format("words rewritten after ENABLE: word 0 old %d new %d, word 1 old %d new %d, "
                 "%d copies mixed, %d words in effect before the head reached their entry and "
                 "%d after it had passed",
                 outcomes[0][0], outcomes[0][1], outcomes[1][0], outcomes[1][1], mixed,
                 must_new, must_old));
  tb.check(must_new > 0 && must_old > 0,
           "the sweep never placed a word both before the copy and after it");
  report(tb, driver);
}

// With both staging buffers empty, the first channel burst of a symbol must
// be issued before any RE burst presented once the header has had time to
// arrive. Both buffers are empty at the start of a job, and at the start of
// every later symbol of a paced job whose earlier symbols have written all
// their LLRs, because the next symbol's header, channel block and records
// all wait for its credit. That credit is then given in one write.
void test_rule_channel_priority(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.read_latency_min = 1;
  tb.mem.read_latency_max = 4;
  // Withhold ARREADY, and every other ready and valid of the memory, on most
  // cycles, so that RE requests queue up behind the port.
  tb.mem.wait_percent = 85;
  Driver driver(tb, random_comp_base(tb));
  watch_read_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);

  // every AR on the cycle it is first presented
  struct Presented {
    uint64_t cycle;
    uint32_t address;
  };
  auto presented = std::make_shared<std::vector<Presented>>();
  auto accepted = std::make_shared<std::map<uint32_t, uint64_t>>();
  auto held = std::make_shared<std::pair<bool, uint32_t>>(false, 0);
  tb.cycle_hooks.push_back([&tb, presented, accepted, held] {
    // ARREADY still holds the value of the cycle before this edge
    if (held->first && tb.dut->m_axi_arready) accepted->emplace(held->second, tb.cycle - 1);
    const bool valid = tb.dut->m_axi_arvalid;
    const uint32_t address = tb.dut->m_axi_araddr;
    if (valid && (!held->first || address != held->second || tb.dut->m_axi_arready))
      presented->push_back(Presented{tb.cycle, address});
    *held = {valid, address};
  });
  auto arrivals = std::make_shared<std::map<uint32_t, uint64_t>>();
  tb.mem.read_beat_hooks.push_back([arrivals](uint32_t beat, uint64_t cycle) {
    arrivals->emplace(beat, cycle);
  });
  auto restart = [&] {
    presented->clear();
    accepted->clear();
    arrivals->clear();
  };

  // A channel request can need the header's data. Allow it this many
  // cycles from the header beat before an RE burst counts against it.
  const uint64_t slack = 16;
  int contended = 0, symbols_checked = 0;
  auto check_symbol = [&](const Job& job, int symbol, const std::string& label) {
    const JobSpec& spec = job.spec;
    const uint32_t header = job.desc[ALY_DESC_RE_BASE] + symbol * job.desc[ALY_DESC_RE_STRIDE];
    const uint32_t channel = job.desc[ALY_DESC_CH_BASE] + symbol * job.desc[ALY_DESC_CH_STRIDE];
    const uint32_t channel_bytes = subcarriers(spec) / gran_size(spec.gran) * spec.layers *
                                   tb.build.record_bytes();
    auto is_re = [&](uint32_t address) {
      return address > header && address - header < job.re_bytes_per_symbol;
    };
    auto is_channel = [&](uint32_t address) {
      return address >= channel && address - channel < channel_bytes;
    };
    tb.check(arrivals->count(header) != 0, label + ": header beat not read");
    const uint64_t header_cycle = arrivals->at(header);
    size_t first_channel = presented->size();
    for (size_t i = 0; i < presented->size(); ++i)
      if (is_channel((*presented)[i].address)) {
        first_channel = i;
        break;
      }
    tb.check(first_channel < presented->size(), label + ": no channel burst seen");
    const uint64_t channel_cycle = (*presented)[first_channel].cycle;
    int re_before = 0, re_after = 0, waiting = 0;
    std::string order;
    for (size_t i = 0; i < presented->size(); ++i) {
      const Presented& ar = (*presented)[i];
      if (order.size() < 40)
        order += ar.address == header ? 'H' : is_channel(ar.address) ? 'C' : is_re(ar.address) ? 'R' : '-';
      if (!is_re(ar.address)) continue;
      if (i > first_channel) {
        // An RE burst presented right after a channel burst was taken, long
        // after the header arrived, had waited behind it.
        const Presented& previous = (*presented)[i - 1];
        const auto taken = accepted->find(previous.address);
        if (is_channel(previous.address) && taken != accepted->end() &&
            ar.cycle <= taken->second + 3 && ar.cycle >= header_cycle + slack)
          ++waiting;
        if (is_channel(previous.address) && taken != accepted->end())
          order += format("(%llu)", (unsigned long long)(ar.cycle - taken->second));
        ++re_after;
        continue;
      }
      ++re_before;
      tb.check(ar.cycle < header_cycle + slack,
               format("%s: RE burst at 0x%08x presented on cycle %llu, %llu cycles after the "
                      "header beat, ahead of the first channel burst (cycle %llu)",
                      label.c_str(), ar.address, (unsigned long long)ar.cycle,
                      (unsigned long long)(ar.cycle - header_cycle),
                      (unsigned long long)channel_cycle));
    }
    if (waiting > 0) ++contended;
    ++symbols_checked;
    tb.note(format("%s: header beat on cycle %llu, first channel burst presented on %llu, "
                   "%d RE bursts before it and %d after, %d of them right behind a channel "
                   "burst, AR order %s (cycles from a channel burst taken to the next RE)",
                   label.c_str(), (unsigned long long)header_cycle,
                   (unsigned long long)channel_cycle, re_before, re_after, waiting,
                   order.c_str()));
  };
  auto priority_spec = [&](int symbols) {
    RandomJobOptions options;
    JobSpec spec = random_spec(tb, options);
    spec.dfts = false;
    spec.paced = false;
    spec.linear = false;
    spec.two_cw = false;
    spec.channel_reuse = false;
    spec.layers = tb.build.layers;
    spec.kbest = ALY_KBEST_4;
    spec.gran = ALY_GRAN_12;
    spec.prb = tb.build.antennas == 8 ? 20 : 40;
    spec.symbols = symbols;
    return spec;
  };

  // unpaced jobs, each from its start
  for (int round = 0; round < 6; ++round) {
    Job job = make_job(tb, allocator, priority_spec(1), 0);
    restart();
    driver.submit(job);
    driver.run_until_idle(2000000);
    check_symbol(job, 0, format("job %d", round));
  }

  // paced jobs, every symbol credited once the one before is written
  for (int round = 0; round < 2; ++round) {
    JobSpec spec = priority_spec(3);
    spec.paced = true;
    Job job = make_job(tb, allocator, spec, 0);
    for (const auto& record : job.paced_records) tb.mem.write_bytes(record.first, record.second);
    driver.submit(job);
    const uint32_t per_symbol = llr_stream_bytes(spec, 0) / spec.symbols;
    const uint32_t base = job.desc[ALY_DESC_LLR_BASE0];
    for (int symbol = 0; symbol < spec.symbols; ++symbol) {
      tb.step(200);
      restart();
      tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)subcarriers(spec));
      const uint32_t end = per_symbol * (symbol + 1);
      tb.check(tb.wait_for([&] { return tb.mem.write_count(base + end - 1) == 1; }, 2000000),
               format("paced job seq %u did not write symbol %d", job.seq, symbol));
      check_symbol(job, symbol, format("paced job %d symbol %d", round, symbol));
    }
    driver.run_until_idle(2000000);
  }

  tb.note(format("%d of %d symbols had an RE burst presented within 3 cycles of a channel burst "
                 "being taken, %llu or more cycles after the header arrived",
                 contended, symbols_checked, (unsigned long long)slack));
  tb.check(contended > 0, "RE reads never waited behind a channel read");
  report(tb, driver);
}

namespace {

// One bit of IRQ_STATUS set by an event the testbench times, raced against
// a W1C of that bit. The set and clear latencies are measured on the
// interrupt output first, and a W1C that meets the set must leave it set.
struct SetRace {
  const char* name;
  uint32_t bit;
  bool done_pin;
  std::function<void()> arm;      // event waits for tb.mem.b_gate
  std::function<void()> tidy;
};

int race_set_against_clear(Tb& tb, const SetRace& race, uint64_t& event_cycle) {
  tb.axil.wr(ALY_REG_IRQ_ENABLE, race.bit);
  auto rise = std::make_shared<uint64_t>(0);
  auto fall = std::make_shared<uint64_t>(0);
  const bool done_pin = race.done_pin;
  auto pin = [&tb, done_pin] { return done_pin ? tb.dut->irq_done != 0 : tb.dut->irq_error != 0; };
  auto level = std::make_shared<bool>(pin());
  tb.cycle_hooks.push_back([&tb, rise, fall, level, pin] {
    if (pin() != *level) *(pin() ? rise : fall) = tb.cycle;
    *level = pin();
  });

  // set path from the event
  race.arm();
  event_cycle = 0;
  tb.mem.b_gate = tb.cycle;
  tb.step(100);
  tb.check(event_cycle != 0 && *rise > event_cycle,
           format("%s: the event did not raise the interrupt", race.name));
  const int64_t set_latency = (int64_t)*rise - (int64_t)event_cycle;

  // clear path from the W1C
  const uint64_t present = tb.cycle;
  tb.axil.start_write(ALY_REG_IRQ_STATUS, race.bit);
  finish_accesses(tb);
  tb.step(100);
  const uint64_t accepted = write_taken(tb);
  tb.check(*fall > accepted, format("%s: W1C did not lower the interrupt", race.name));
  const int64_t clear_latency = (int64_t)*fall - (int64_t)accepted;
  const int64_t accept_delay = (int64_t)(accepted - present);
  race.tidy();
  tb.note(format("%s: the interrupt rises %lld cycles after the event and falls %lld after a W1C",
                 race.name, (long long)set_latency, (long long)clear_latency));

  // events released around the W1C
  int same = 0;
  std::map<int64_t, int> skews;
  for (int i = 0; i < 40; ++i) {
    const int64_t shift = (int64_t)tb.uniform(0, 4) - 2;
    race.arm();
    tb.axil.wr(ALY_REG_IRQ_STATUS, race.bit);
    tb.step(10);
    event_cycle = 0;

    // release the event and present the W1C so that they meet, shifted
    const int64_t lead = accept_delay + clear_latency - set_latency + shift;
    const uint64_t base = tb.cycle + 8;
    tb.mem.b_gate = base + (uint64_t)std::max<int64_t>(0, lead);
    step_to(tb, base + (uint64_t)std::max<int64_t>(0, -lead));
    tb.axil.start_write(ALY_REG_IRQ_STATUS, race.bit);
    while (tb.axil.write_busy() || event_cycle == 0) tb.step();
    tb.step(20);
    const int64_t skew =
        ((int64_t)event_cycle + set_latency) - ((int64_t)write_taken(tb) + clear_latency);
    const bool set = tb.axil.rd(ALY_REG_IRQ_STATUS) & race.bit;
    if (skew == 0) ++same;
    ++skews[skew];
    tb.check(set == (skew >= 0),
             format("%s: event on cycle %llu, W1C on %llu (skew %lld): bit %s", race.name,
                    (unsigned long long)event_cycle, (unsigned long long)write_taken(tb),
                    (long long)skew, set ? "set" : "clear"));
    race.tidy();
  }
  tb.cycle_hooks.pop_back();
  std::string table;
  for (const auto& entry : skews) table += format(" %lld:%d", (long long)entry.first, entry.second);
  tb.note(format("%s: %d of 40 events set the bit in the cycle of its W1C, events by skew:%s",
                 race.name, same, table.c_str()));
  return same;
}

// A refused register write sets its error bit. The W1C can follow it only
// after the register port has answered it, so this measures how close the
// two come and checks the outcome of each pair.
void refused_write_race(Tb& tb, const char* name, uint32_t bit, uint32_t address,
                        const std::function<uint32_t()>& refused_value) {
  tb.axil.wr(ALY_REG_IRQ_ENABLE, bit);
  auto rise = std::make_shared<uint64_t>(0);
  auto fall = std::make_shared<uint64_t>(0);
  auto level = std::make_shared<bool>(tb.dut->irq_error != 0);
  tb.cycle_hooks.push_back([&tb, rise, fall, level] {
    const bool now = tb.dut->irq_error != 0;
    if (now != *level) *(now ? rise : fall) = tb.cycle;
    *level = now;
  });
  tb.axil.start_write(address, refused_value());
  finish_accesses(tb);
  tb.step(50);
  const uint64_t refused = write_taken(tb);
  tb.check(*rise > refused, format("%s: refused write did not raise irq_error", name));
  const int64_t set_latency = (int64_t)(*rise - refused);
  tb.axil.start_write(ALY_REG_IRQ_STATUS, bit);
  finish_accesses(tb);
  tb.step(50);
  tb.check(*fall > write_taken(tb), format("%s: W1C did not lower irq_error", name));
  const int64_t clear_latency = (int64_t)(*fall - write_taken(tb));

  int64_t closest = INT64_MIN;
  int same = 0;
  for (int i = 0; i < 12; ++i) {
    tb.axil.start_write(address, refused_value());
    finish_accesses(tb);
    const uint64_t first = write_taken(tb);
    tb.step(i % 4);
    tb.axil.start_write(ALY_REG_IRQ_STATUS, bit);
    finish_accesses(tb);
    const int64_t skew =
        ((int64_t)first + set_latency) - ((int64_t)write_taken(tb) + clear_latency);
    closest = std::max(closest, skew);
    same += skew == 0;
    tb.step(10);
    const bool set = tb.axil.rd(ALY_REG_IRQ_STATUS) & bit;
    tb.check(set == (skew >= 0),
             format("%s: refused write on cycle %llu, W1C on %llu (skew %lld): bit %s", name,
                    (unsigned long long)first, (unsigned long long)write_taken(tb),
                    (long long)skew, set ? "set" : "clear"));
    if (set) tb.axil.wr(ALY_REG_IRQ_STATUS, bit);
  }
  tb.cycle_hooks.pop_back();
  tb.note(format("%s: set %lld and clear %lld cycles from the write to irq_error; a W1C right "
                 "behind the refused write comes %lld cycles %s the set, %d of 12 in its cycle",
                 name, (long long)set_latency, (long long)clear_latency,
                 (long long)(closest < 0 ? -closest : closest), closest < 0 ? "after" : "before",
                 same));
}

}  // namespace

// A W1C in the cycle an event sets ERROR or ABORT_DONE leaves the bit set.
// RING_ERROR and COMP_ERROR are set by register writes, and how close a W1C
// can follow is measured.
void test_rule_irq_set_wins(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 0);
  tb.mem.b_latency_min = tb.mem.b_latency_max = 1;
  tb.axil.idle_max = 0;
  Driver driver(tb, random_comp_base(tb));
  driver.start();
  Allocator allocator(0x10000000u);
  uint64_t event_cycle = 0;
  tb.mem.write_resp_hooks.push_back([&](uint32_t address, int, int, uint64_t cycle) {
    if (driver.in_ring(address)) event_cycle = cycle;
  });

  // ERROR with the record of an INVALID job
  SetRace error{"ERROR", ALY_IRQ_ERROR, false,
                [&] { hold_invalid_record(tb, driver, allocator); },
                [&] { driver.service(); }};
  const int error_met = race_set_against_clear(tb, error, event_cycle);

  // ABORT_DONE when the held record frees the last context
  SetRace abort{"ABORT_DONE", ALY_IRQ_ABORT_DONE, true,
                [&] {
                  hold_invalid_record(tb, driver, allocator);
                  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
                },
                [&] {
                  tb.check(tb.wait_for(
                               [&] { return !(tb.axil.rd(ALY_REG_STATUS) & ALY_STATUS_ABORTING); },
                               5000),
                           "abort not completed");
                  driver.service();
                  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_ABORT_DONE);
                  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
                }};
  const int abort_met = race_set_against_clear(tb, abort, event_cycle);
  tb.check(error_met > 0 && abort_met > 0,
           format("set met W1C %d times for ERROR and %d for ABORT_DONE", error_met, abort_met));

  // error bits of refused writes
  tb.axil.wr(ALY_REG_CTRL, 0);
  refused_write_race(tb, "RING_ERROR", ALY_IRQ_RING_ERROR, ALY_REG_RING_TAIL, [&] {
    return (tb.axil.rd(ALY_REG_RING_HEAD) + (uint32_t)tb.uniform(65, 127)) & 127;
  });
  refused_write_race(tb, "COMP_ERROR", ALY_IRQ_COMP_ERROR, ALY_REG_COMP_RD, [&] {
    return (tb.axil.rd(ALY_REG_COMP_WR) + (uint32_t)tb.uniform(1, 63)) & 127;
  });
  report(tb, driver);
}

namespace {

// every output port, in full
void output_values(const Valy_top* d, std::vector<uint64_t>& v) {
  v.clear();
  v.push_back(d->irq_done);
  v.push_back(d->irq_error);
  v.push_back(d->s_axil_awready);
  v.push_back(d->s_axil_wready);
  v.push_back(d->s_axil_bresp);
  v.push_back(d->s_axil_bvalid);
  v.push_back(d->s_axil_arready);
  v.push_back(d->s_axil_rdata);
  v.push_back(d->s_axil_rresp);
  v.push_back(d->s_axil_rvalid);
  v.push_back(d->m_axi_awid);
  v.push_back(d->m_axi_awaddr);
  v.push_back(d->m_axi_awlen);
  v.push_back(d->m_axi_awsize);
  v.push_back(d->m_axi_awburst);
  v.push_back(d->m_axi_awlock);
  v.push_back(d->m_axi_awcache);
  v.push_back(d->m_axi_awprot);
  v.push_back(d->m_axi_awqos);
  v.push_back(d->m_axi_awvalid);
  for (int w = 0; w < 8; ++w) v.push_back(d->m_axi_wdata[w]);
  v.push_back(d->m_axi_wstrb);
  v.push_back(d->m_axi_wlast);
  v.push_back(d->m_axi_wvalid);
  v.push_back(d->m_axi_bready);
  v.push_back(d->m_axi_arid);
  v.push_back(d->m_axi_araddr);
  v.push_back(d->m_axi_arlen);
  v.push_back(d->m_axi_arsize);
  v.push_back(d->m_axi_arburst);
  v.push_back(d->m_axi_arlock);
  v.push_back(d->m_axi_arcache);
  v.push_back(d->m_axi_arprot);
  v.push_back(d->m_axi_arqos);
  v.push_back(d->m_axi_arvalid);
  v.push_back(d->m_axi_rready);
}

const char* const OUTPUT_NAMES[] = {
    "irq_done",       "irq_error",      "s_axil_awready", "s_axil_wready",  "s_axil_bresp",
    "s_axil_bvalid",  "s_axil_arready", "s_axil_rdata",   "s_axil_rresp",   "s_axil_rvalid",
    "m_axi_awid",     "m_axi_awaddr",   "m_axi_awlen",    "m_axi_awsize",   "m_axi_awburst",
    "m_axi_awlock",   "m_axi_awcache",  "m_axi_awprot",   "m_axi_awqos",    "m_axi_awvalid",
    "m_axi_wdata[0]", "m_axi_wdata[1]", "m_axi_wdata[2]", "m_axi_wdata[3]", "m_axi_wdata[4]",
    "m_axi_wdata[5]", "m_axi_wdata[6]", "m_axi_wdata[7]", "m_axi_wstrb",    "m_axi_wlast",
    "m_axi_wvalid",   "m_axi_bready",   "m_axi_arid",     "m_axi_araddr",   "m_axi_arlen",
    "m_axi_arsize",   "m_axi_arburst",  "m_axi_arlock",   "m_axi_arcache",  "m_axi_arprot",
    "m_axi_arqos",    "m_axi_arvalid",  "m_axi_rready"};

// every input port except clk, rst_n and test_en
struct Inputs {
  uint32_t axil[11];
  uint32_t axi[10];
  uint32_t rdata[8];
};

Inputs save_inputs(const Valy_top* d) {
  Inputs in;
  in.axil[0] = d->s_axil_awaddr;
  in.axil[1] = d->s_axil_awprot;
  in.axil[2] = d->s_axil_awvalid;
  in.axil[3] = d->s_axil_wdata;
  in.axil[4] = d->s_axil_wstrb;
  in.axil[5] = d->s_axil_wvalid;
  in.axil[6] = d->s_axil_bready;
  in.axil[7] = d->s_axil_araddr;
  in.axil[8] = d->s_axil_arprot;
  in.axil[9] = d->s_axil_arvalid;
  in.axil[10] = d->s_axil_rready;
  in.axi[0] = d->m_axi_awready;
  in.axi[1] = d->m_axi_wready;
  in.axi[2] = d->m_axi_bid;
  in.axi[3] = d->m_axi_bresp;
  in.axi[4] = d->m_axi_bvalid;
  in.axi[5] = d->m_axi_arready;
  in.axi[6] = d->m_axi_rid;
  in.axi[7] = d->m_axi_rresp;
  in.axi[8] = d->m_axi_rlast;
  in.axi[9] = d->m_axi_rvalid;
  for (int w = 0; w < 8; ++w) in.rdata[w] = d->m_axi_rdata[w];
  return in;
}

void load_inputs(Valy_top* d, const Inputs& in) {
  d->s_axil_awaddr = in.axil[0] & 0xFFF;
  d->s_axil_awprot = in.axil[1] & 7;
  d->s_axil_awvalid = in.axil[2] & 1;
  d->s_axil_wdata = in.axil[3];
  d->s_axil_wstrb = in.axil[4] & 0xF;
  d->s_axil_wvalid = in.axil[5] & 1;
  d->s_axil_bready = in.axil[6] & 1;
  d->s_axil_araddr = in.axil[7] & 0xFFF;
  d->s_axil_arprot = in.axil[8] & 7;
  d->s_axil_arvalid = in.axil[9] & 1;
  d->s_axil_rready = in.axil[10] & 1;
  d->m_axi_awready = in.axi[0] & 1;
  d->m_axi_wready = in.axi[1] & 1;
  d->m_axi_bid = in.axi[2] & 0xF;
  d->m_axi_bresp = in.axi[3] & 3;
  d->m_axi_bvalid = in.axi[4] & 1;
  d->m_axi_arready = in.axi[5] & 1;
  d->m_axi_rid = in.axi[6] & 0xF;
  d->m_axi_rresp = in.axi[7] & 3;
  d->m_axi_rlast = in.axi[8] & 1;
  d->m_axi_rvalid = in.axi[9] & 1;
  for (int w = 0; w < 8; ++w) d->m_axi_rdata[w] = in.rdata[w];
}

}  // namespace

// No output follows an input without a clock edge. After every rising edge
// the inputs are replaced by random values, the model is evaluated with the
// clock held high, and every output must keep its value.
void test_rule_outputs_registered(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, 10);
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);

  uint64_t probes = 0;
  std::map<std::string, uint64_t> active;
  std::vector<uint64_t> before, after;
  std::mt19937_64 noise(tb.options.seed * 7919 + 3);
  tb.cycle_hooks.push_back([&] {
    Valy_top* d = tb.dut.get();
    output_values(d, before);
    const Inputs kept = save_inputs(d);
    for (int trial = 0; trial < 2; ++trial) {
      Inputs random;
      for (auto& value : random.axil) value = (uint32_t)noise();
      for (auto& value : random.axi) value = (uint32_t)noise();
      for (auto& value : random.rdata) value = (uint32_t)noise();
      load_inputs(d, random);
      d->eval();
      output_values(d, after);
      ++probes;
      for (size_t i = 0; i < before.size(); ++i)
        if (before[i] != after[i])
          tb.fail(format("%s changed from 0x%llx to 0x%llx when the inputs changed between "
                         "edges",
                         OUTPUT_NAMES[i], (unsigned long long)before[i],
                         (unsigned long long)after[i]));
    }
    load_inputs(d, kept);
    d->eval();
    if (d->m_axi_arvalid) ++active["m_axi_arvalid"];
    if (d->m_axi_wvalid) ++active["m_axi_wvalid"];
    if (d->m_axi_bready) ++active["m_axi_bready"];
    if (d->s_axil_rvalid) ++active["s_axil_rvalid"];
    if (d->s_axil_bvalid) ++active["s_axil_bvalid"];
    if (d->irq_done) ++active["irq_done"];
  });

  // random jobs, an abort in flight, then jobs again
  RandomJobOptions options;
  options.prb_max = 4;
  options.symbols_max = 2;
  options.allow_paced = false;
  auto jobs = random_jobs(tb, allocator, 6, options);
  jobs.push_back(any_invalid_job(tb, allocator));
  run_jobs(tb, driver, jobs, 3, 800000);
  auto busy = random_jobs(tb, allocator, 3, options);
  driver.submit(busy);
  const uint64_t beats = tb.mem.write_beats;
  tb.check(tb.wait_for([&] { return tb.mem.write_beats > beats; }, 400000), "no LLR written");
  abort_and_check(tb, driver, allocator, options);
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ENABLE);
  auto last = random_jobs(tb, allocator, 3, options);
  run_jobs(tb, driver, last, 3, 800000);
  tb.cycle_hooks.pop_back();

  std::string seen;
  for (const auto& entry : active)
    seen += format(" %s %llu", entry.first.c_str(), (unsigned long long)entry.second);
  tb.note(format("%llu input changes between edges, cycles with outputs high:%s",
                 (unsigned long long)probes, seen.c_str()));
  tb.check(active.size() == 6, "an output group never went high, so its probe saw no traffic");
  report(tb, driver);
}

namespace {

// VALID, LAST and interrupt outputs, the handshakes of the READY outputs,
// and the payloads that a VALID qualifies, for one cycle
struct PortSample {
  uint32_t flags;
  uint64_t payload;
  bool operator!=(const PortSample& other) const {
    return flags != other.flags || payload != other.payload;
  }
};

void mix(uint64_t& hash, uint64_t value) {
  hash ^= value;
  hash *= 0x100000001B3ull;
}

PortSample sample_ports(const Valy_top* d) {
  PortSample s;
  s.flags = d->irq_done | d->irq_error << 1 | d->s_axil_bvalid << 4 | d->s_axil_rvalid << 6 |
            d->m_axi_awvalid << 7 | d->m_axi_wvalid << 8 | d->m_axi_arvalid << 10 |
            (d->m_axi_wvalid && d->m_axi_wlast) << 12;
  uint64_t h = 0xCBF29CE484222325ull;
  if (d->s_axil_bvalid) mix(h, d->s_axil_bresp);
  if (d->s_axil_rvalid) {
    mix(h, d->s_axil_rdata);
    mix(h, d->s_axil_rresp);
  }
  if (d->m_axi_awvalid) {
    for (uint64_t field : {(uint64_t)d->m_axi_awaddr, (uint64_t)d->m_axi_awlen,
                           (uint64_t)d->m_axi_awid, (uint64_t)d->m_axi_awsize,
                           (uint64_t)d->m_axi_awburst, (uint64_t)d->m_axi_awlock,
                           (uint64_t)d->m_axi_awcache, (uint64_t)d->m_axi_awprot,
                           (uint64_t)d->m_axi_awqos})
      mix(h, field);
  }
  if (d->m_axi_arvalid) {
    for (uint64_t field : {(uint64_t)d->m_axi_araddr, (uint64_t)d->m_axi_arlen,
                           (uint64_t)d->m_axi_arid, (uint64_t)d->m_axi_arsize,
                           (uint64_t)d->m_axi_arburst, (uint64_t)d->m_axi_arlock,
                           (uint64_t)d->m_axi_arcache, (uint64_t)d->m_axi_arprot,
                           (uint64_t)d->m_axi_arqos})
      mix(h, field);
  }
  if (d->m_axi_wvalid) {
    mix(h, d->m_axi_wstrb);
    for (int b = 0; b < 32; ++b)
      if (d->m_axi_wstrb >> b & 1) mix(h, (d->m_axi_wdata[b / 4] >> (8 * (b % 4))) & 0xFF);
  }
  s.payload = h;
  return s;
}

}  // namespace

// With test_en high the block must run every job as in mission mode and
// PM_STATUS must still follow the gate rules. The same seeded run is made
// from reset with test_en low and then high, each checked on its own, and
// the first cycle in which the ports differ is reported. Cycle-exact
// agreement is reported, not required, because the ports promise none.
void test_rule_test_en(Tb& tb) {
  std::vector<PortSample> trace[2];
  int closed_reads[2] = {0, 0};
  for (int run = 0; run < 2; ++run) {
    tb.rng.seed(tb.options.seed * 0x9E3779B97F4A7C15ull + 101);
    tb.test_en = run == 1;
    tb.mem.clear_write_regions();
    tb.mem.b_gate = 0;
    tb.reset((int)tb.uniform(1, 30));
    tb.note(format("run with test_en %d", run));
    auto& samples = trace[run];
    auto readies = std::make_shared<uint32_t>(0);
    tb.cycle_hooks.push_back([&tb, &samples, readies] {
      // A READY output counts only where the input VALID met it, because
      // the level of an idle ready can follow a clock that test_en keeps
      // running. The inputs still hold the values of the cycle before this
      // edge, and the outputs of the last hook were presented with them.
      const Valy_top* d = tb.dut.get();
      const uint32_t valids = d->s_axil_awvalid << 2 | d->s_axil_wvalid << 3 |
                              d->s_axil_arvalid << 5 | d->m_axi_bvalid << 9 |
                              d->m_axi_rvalid << 11;
      if (!samples.empty()) samples.back().flags |= (*readies & valids) << 16;
      *readies = d->s_axil_awready << 2 | d->s_axil_wready << 3 | d->s_axil_arready << 5 |
                 d->m_axi_bready << 9 | d->m_axi_rready << 11;
      samples.push_back(sample_ports(d));
    });
    {
      randomize_memory_timing(tb, 10);
      Driver driver(tb, random_comp_base(tb));
      watch_done_order(tb, driver);
      driver.start();
      tb.axil.wr(ALY_REG_PM_IDLE, (uint32_t)tb.uniform(1, 4));
      tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_AUTO);
      Allocator allocator(0x10000000u);
      RandomJobOptions options;
      options.prb_max = 4;
      options.symbols_max = 2;
      options.allow_paced = false;
      for (int round = 0; round < 4; ++round) {
        auto jobs = random_jobs(tb, allocator, (int)tb.uniform(1, 3), options);
        jobs.push_back(any_invalid_job(tb, allocator));
        run_jobs(tb, driver, jobs, 3, 800000);

        // idle long enough for the gates to close
        tb.step((int)tb.uniform(30, 300));
        const uint32_t pm = tb.axil.rd(ALY_REG_PM_STATUS);
        const uint32_t fed = present_gates(tb.build) & ~PAIR_GATES;
        if ((ALY_PM_STATUS_GATES(pm) & fed) == 0) ++closed_reads[run];
      }
      report(tb, driver);
    }
    drop_hooks(tb);
  }
  tb.test_en = false;
  tb.note(format("PM_STATUS read with every fed gate closed in %d of 4 idle reads with test_en "
                 "low and %d of 4 with it high",
                 closed_reads[0], closed_reads[1]));
  tb.check(closed_reads[0] == 4, "a gate did not close by the idle rule with test_en low");
  tb.check(closed_reads[1] == 4, "a gate did not close by the idle rule with test_en high");

  // the first cycle after reset in which the ports differ
  const size_t common = std::min(trace[0].size(), trace[1].size());
  size_t first = common;
  for (size_t i = 0; i < common && first == common; ++i)
    if (trace[0][i] != trace[1][i]) first = i;
  if (first == common && trace[0].size() == trace[1].size()) {
    printf("RESULT test_en high: ports identical to test_en low for all %zu cycles\n", common);
    return;
  }
  std::string low, high;
  for (size_t i = first; i < std::min(common, first + 4); ++i) {
    low += format(" %05x", trace[0][i].flags);
    high += format(" %05x", trace[1][i].flags);
  }
  printf("RESULT test_en high: ports identical to test_en low for %zu cycles after reset, then "
         "flags%s with test_en low and%s with it high\n",
         first, low.c_str(), high.c_str());
}

namespace {

// one job's input blocks as the read port sees them
struct ReadJob {
  Job job;
  uint64_t first_credit = 0;  // credit count before its first record, if paced
  uint32_t records = 0;
  uint32_t beats_per_symbol = 0;
  uint32_t re_beats = 0;
  uint32_t channel_bytes = 0;
  std::set<uint32_t> issued;  // RE beats taken on AR
  bool complete() const { return issued.size() == re_beats; }
};

enum BeatKind { OTHER_BEAT, HEADER_BEAT, CHANNEL_BEAT, RE_BEAT };

struct BeatOf {
  BeatKind kind = OTHER_BEAT;
  int symbol = 0;
  uint32_t last_record = 0;  // job-local index of the beat's last record
};

BeatOf classify(const Build& build, const ReadJob& read, uint32_t beat) {
  const uint32_t* d = read.job.desc.data();
  const uint32_t m = (uint32_t)subcarriers(read.job.spec);
  const uint32_t record = (uint32_t)build.record_bytes();
  for (int s = 0; s < read.job.spec.symbols; ++s) {
    const uint32_t block = d[ALY_DESC_RE_BASE] + s * d[ALY_DESC_RE_STRIDE];
    if (beat == block) return BeatOf{HEADER_BEAT, s, 0};
    if (beat > block && beat - block < 32 + m * record) {
      const uint32_t last = std::min(m - 1, (beat - block) / record - 1);
      return BeatOf{RE_BEAT, s, s * m + last};
    }
    // A block reused through CH_STRIDE 0 counts as symbol 0's.
    const uint32_t channel = d[ALY_DESC_CH_BASE] + s * d[ALY_DESC_CH_STRIDE];
    const bool own = s == 0 || d[ALY_DESC_CH_STRIDE] != 0;
    if (own && beat >= channel && beat - channel < ((read.channel_bytes + 31) & ~31u))
      return BeatOf{CHANNEL_BEAT, s, 0};
  }
  return BeatOf{};
}

// RE beats of a paced job whose records all fall below a credit count
uint32_t beats_allowed(const ReadJob& read, uint64_t credit) {
  const uint32_t m = (uint32_t)subcarriers(read.job.spec);
  const uint32_t per_beat = m / read.beats_per_symbol;
  if (credit <= read.first_credit) return 0;
  const uint64_t records = std::min<uint64_t>(credit - read.first_credit, read.records);
  return (uint32_t)(records / m * read.beats_per_symbol + records % m / per_beat);
}

// INPUT_CREDIT writes with the cycle the block took each of them
struct CreditLog {
  std::vector<std::pair<uint64_t, uint64_t>> taken;  // cycle, total after it
  uint64_t total = 0;
  bool in_flight = false;
  uint64_t pending_total = 0;

  // credit the block can have used for a request on this cycle
  uint64_t before(Tb& tb, uint64_t cycle) const {
    uint64_t credit = 0;
    for (const auto& write : taken)
      if (write.first < cycle) credit = write.second;
    if (in_flight && tb.axil.write_accept_cycle() && tb.axil.write_data_cycle() &&
        write_taken(tb) < cycle)
      credit = pending_total;
    return credit;
  }

  void give(Tb& tb, uint64_t amount) {
    pending_total = total + amount;
    tb.axil.start_write(ALY_REG_INPUT_CREDIT, (uint32_t)amount);
    in_flight = true;
    while (tb.axil.write_busy()) tb.step();
    tb.check(tb.axil.write_resp() == AxilMaster::RESP_OKAY, "INPUT_CREDIT write refused");
    taken.emplace_back(write_taken(tb), pending_total);
    total = pending_total;
    in_flight = false;
  }
};

struct OrderCounts {
  bool holding = false;
  int re_behind = 0;         // RE beats checked against older jobs
  int ahead = 0;             // header and channel beats with an older job's RE beats open
  int ahead_holding = 0;     // the same while a paced job was held without credit
  int side_reordered = 0;    // header and channel beats after a later job's
  size_t side_newest = 0;
  bool side_seen = false;
};

}  // namespace

// A paced job that waits for input credit holds back the RE reads of every
// later job, while header and channel reads of later jobs can run ahead.
// Every AR is split into beats and checked: an RE beat only once every RE
// beat of every older job has been issued, a paced RE beat only once all
// its records have credit, and a paced symbol's header and channel beats
// only once the symbol's first record has credit, counting a credit write
// from the cycle after the block took it. At each credit stop the test
// waits until INPUT_CREDIT holds only the records that cannot yet be
// requested (a lone record of a two-record beat in the small build) and the
// held job has issued exactly the RE beats its credit allows, then holds
// the credit for 1,000 to 4,000 cycles. The specification leaves open, and
// the test only reports, whether and how far header and channel reads of
// later jobs run ahead, their order between jobs once a paced job has been
// held (an unpaced job's header may pass a paced job that waits at a symbol
// end), how soon reads follow a
// credit write (the test allows 200,000 cycles), and repeated reads of one
// beat.
void test_rule_re_read_order(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  randomize_memory_timing(tb, (int)tb.uniform(10, 30));
  Driver driver(tb, random_comp_base(tb));
  watch_read_order(tb, driver);
  watch_write_order(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);

  // Draw a paced job, then later jobs with at most one more paced job. The
  // large build gets at least one later DFT-spread job, because RE reads
  // keep job order across the modes too.
  RandomJobOptions options;
  options.allow_dfts = true;
  options.prb_max = 6;
  options.symbols_max = 3;
  const int count = (int)tb.uniform(3, 5);
  const int second_paced = tb.chance(50) ? (int)tb.uniform(2, count - 1) : -1;
  const int dfts_job = tb.build.dfts ? (int)tb.uniform(1, count - 1) : -1;
  auto reads = std::make_shared<std::vector<ReadJob>>();
  std::vector<Job> jobs;
  uint64_t paced_total = 0;
  const uint32_t record = (uint32_t)tb.build.record_bytes();
  for (int i = 0; i < count; ++i) {
    JobSpec spec = random_spec(tb, options);
    while (i == dfts_job && !spec.dfts) spec = random_spec(tb, options);
    spec.paced = i == 0 || i == second_paced;
    if (i == 0) spec.symbols = (int)tb.uniform(2, 3);
    jobs.push_back(make_job(tb, allocator, spec));
    tb.check(jobs.back().invalid_field == 0, "testbench: drew an INVALID job");
    ReadJob read;
    read.job = jobs.back();
    read.job.seq = driver.next_seq + i;
    const uint32_t m = (uint32_t)subcarriers(spec);
    read.records = spec.paced ? (uint32_t)read.job.paced_records.size() : 0;
    read.first_credit = paced_total;
    read.beats_per_symbol = m * record / 32;
    read.re_beats = read.beats_per_symbol * spec.symbols;
    read.channel_bytes = m / gran_size(spec.gran) * spec.layers * record;
    paced_total += read.records;
    reads->push_back(read);
    tb.note(format("job seq %u %s", read.job.seq, describe(spec).c_str()));
  }

  // check every AR beat against the jobs and the credit
  auto credit = std::make_shared<CreditLog>();
  auto counts = std::make_shared<OrderCounts>();
  tb.mem.read_address_hooks.push_back([&tb, reads, credit, counts](uint32_t address, int beats,
                                                                   uint64_t cycle) {
    for (int i = 0; i < beats; ++i) {
      const uint32_t beat = address + 32u * i;
      size_t j = 0;
      BeatOf of;
      for (; j < reads->size(); ++j) {
        of = classify(tb.build, (*reads)[j], beat);
        if (of.kind != OTHER_BEAT) break;
      }
      tb.check(j < reads->size(),
               format("AR beat 0x%08x on cycle %llu lies outside every job's RE and channel blocks",
                      beat, (unsigned long long)cycle));
      ReadJob& read = (*reads)[j];
      const bool paced = read.job.spec.paced;
      const uint64_t available = credit->before(tb, cycle);
      size_t open = 0;
      while (open < reads->size() && (*reads)[open].complete()) ++open;
      const uint32_t m = (uint32_t)subcarriers(read.job.spec);

      if (of.kind == RE_BEAT) {
        if (open < j) {
          const ReadJob& older = (*reads)[open];
          tb.fail(format("RE beat 0x%08x of job seq %u (symbol %d) issued on cycle %llu while "
                         "older job seq %u had issued %zu of its %u RE beats, %llu records "
                         "credited in all; expected no RE read of job seq %u before job seq %u "
                         "has issued all its RE beats",
                         beat, read.job.seq, of.symbol, (unsigned long long)cycle,
                         older.job.seq, older.issued.size(), older.re_beats,
                         (unsigned long long)available, read.job.seq, older.job.seq));
        }
        if (j > 0) ++counts->re_behind;
        if (paced)
          tb.check(read.first_credit + of.last_record < available,
                   format("RE beat 0x%08x of paced job seq %u issued on cycle %llu needs %llu "
                          "records credited, %llu were",
                          beat, read.job.seq, (unsigned long long)cycle,
                          (unsigned long long)(read.first_credit + of.last_record + 1),
                          (unsigned long long)available));
        read.issued.insert(beat);
        continue;
      }

      // header and channel beats
      if (paced)
        tb.check(read.first_credit + (uint64_t)of.symbol * m < available,
                 format("%s beat 0x%08x of paced job seq %u symbol %d issued on cycle %llu "
                        "with %llu records credited, its first record needs %llu",
                        of.kind == HEADER_BEAT ? "header" : "channel", beat, read.job.seq,
                        of.symbol, (unsigned long long)cycle, (unsigned long long)available,
                        (unsigned long long)(read.first_credit + (uint64_t)of.symbol * m + 1)));
      if (open < j) {
        ++counts->ahead;
        if (counts->holding) ++counts->ahead_holding;
      }
      if (counts->side_seen && j < counts->side_newest) ++counts->side_reordered;
      counts->side_newest = std::max(counts->side_newest, j);
      counts->side_seen = true;
    }
  });

  // write the records of a credit range into memory before they are credited
  auto arrive = [&](uint64_t from, uint64_t to) {
    for (const ReadJob& read : *reads) {
      for (uint32_t r = 0; r < read.records; ++r) {
        const uint64_t index = read.first_credit + r;
        if (index < from || index >= to) continue;
        const auto& bytes = read.job.paced_records[r];
        tb.mem.write_bytes(bytes.first, bytes.second);
      }
    }
  };

  // Credit stops: a symbol end of the first job (0 is the end before its
  // first symbol), a record inside one of its symbols, and a record inside
  // the second paced job.
  const ReadJob& first = reads->front();
  const uint32_t m0 = (uint32_t)subcarriers(first.job.spec);
  const int symbols0 = first.job.spec.symbols;
  std::vector<uint64_t> stops;
  stops.push_back(tb.chance(40) ? 0 : m0 * (uint64_t)tb.uniform(1, symbols0 - 1));
  stops.push_back(m0 * (uint64_t)tb.uniform(0, symbols0 - 1) + tb.uniform(1, m0 - 1));
  if (second_paced > 0) {
    const ReadJob& second = (*reads)[second_paced];
    stops.push_back(second.first_credit + tb.uniform(0, second.records - 1));
  }
  std::sort(stops.begin(), stops.end());
  stops.erase(std::unique(stops.begin(), stops.end()), stops.end());

  driver.submit(jobs);
  for (uint64_t stop : stops) {
    // the paced job that holds at this stop
    size_t held = 0;
    while (!((*reads)[held].job.spec.paced && stop < (*reads)[held].first_credit +
                                                         (*reads)[held].records))
      ++held;
    const ReadJob& hold = (*reads)[held];
    const uint32_t per_beat = 32 / record;
    const uint32_t left = (uint32_t)((stop - hold.first_credit) % per_beat);
    const uint32_t allowed = beats_allowed(hold, stop);

    arrive(credit->total, stop);
    if (stop > credit->total) credit->give(tb, stop - credit->total);
    const uint64_t local = stop - hold.first_credit;
    const uint64_t m = (uint64_t)subcarriers(hold.job.spec);
    tb.note(format("credit %llu of %llu records: job seq %u holds at its record %llu (%s symbol "
                   "%llu), %u of its %u RE beats allowed",
                   (unsigned long long)stop, (unsigned long long)paced_total, hold.job.seq,
                   (unsigned long long)local, local % m ? "inside" : "before",
                   (unsigned long long)(local / m), allowed, hold.re_beats));

    // wait for the held job to use its credit
    auto settled = [&](uint32_t* credit_now) {
      *credit_now = tb.axil.rd(ALY_REG_INPUT_CREDIT);
      for (size_t i = 0; i < held; ++i)
        if (!(*reads)[i].complete()) return false;
      return *credit_now == left && hold.issued.size() == allowed;
    };
    uint32_t credit_now = 0;
    const uint64_t limit = tb.cycle + 200000;
    while (!settled(&credit_now)) {
      tb.check(tb.cycle < limit,
               format("200,000 cycles after credit %llu: INPUT_CREDIT %u, expected %u, and job "
                      "seq %u issued %zu RE beats, expected %u",
                      (unsigned long long)stop, credit_now, left, hold.job.seq,
                      hold.issued.size(), allowed));
      if (driver.service() == 0) tb.step((int)tb.uniform(10, 100));
    }

    // hold the credit and watch that no later RE beat is issued
    counts->holding = true;
    const int ahead = counts->ahead_holding;
    const uint64_t hold_start = tb.cycle;
    const uint64_t hold_end = tb.cycle + tb.uniform(1000, 4000);
    while (tb.cycle < hold_end)
      if (driver.service() == 0) tb.step((int)tb.uniform(20, 200));
    counts->holding = false;
    credit_now = tb.axil.rd(ALY_REG_INPUT_CREDIT);
    tb.check(credit_now == left && hold.issued.size() == allowed,
             format("after the hold: INPUT_CREDIT %u, expected %u, and job seq %u issued %zu "
                    "RE beats, expected %u",
                    credit_now, left, hold.job.seq, hold.issued.size(), allowed));
    for (size_t j = held + 1; j < reads->size(); ++j)
      tb.check((*reads)[j].issued.empty(),
               format("job seq %u issued RE beats while job seq %u was held", (*reads)[j].job.seq,
                      hold.job.seq));
    tb.note(format("held %llu cycles with INPUT_CREDIT %u, %d header and channel beats of "
                   "later jobs read meanwhile",
                   (unsigned long long)(tb.cycle - hold_start), credit_now,
                   counts->ahead_holding - ahead));
  }

  // the rest of the credit, then every record and LLR byte against the model
  arrive(credit->total, paced_total);
  credit->give(tb, paced_total - credit->total);
  driver.run_until_idle(1000000);
  tb.check(driver.checked == count, format("%d of %d jobs checked", driver.checked, count));
  for (const ReadJob& read : *reads)
    tb.check(read.complete(), format("job seq %u issued %zu of its %u RE beats", read.job.seq,
                                     read.issued.size(), read.re_beats));
  const uint32_t credit_end = tb.axil.rd(ALY_REG_INPUT_CREDIT);
  tb.check(credit_end == 0,
           format("INPUT_CREDIT %u after every paced record was read, expected 0", credit_end));
  tb.check(counts->re_behind > 0, "no RE beat of a later job was checked");
  tb.note(format("%d RE beats of later jobs checked against older jobs, %d header and channel "
                 "beats read ahead of an older job's RE beats (%d while credit was held), %d "
                 "header and channel beats after a later job's",
                 counts->re_behind, counts->ahead, counts->ahead_holding,
                 counts->side_reordered));
  report(tb, driver);
}

// Every register write takes effect on the edge on which its BVALID rises.
// A read whose RVALID rises on that edge must return the old value, and one
// whose RVALID rises on the next edge the new value, because RDATA comes
// from a flop. Five read-write registers are swept, INPUT_CREDIT from zero
// after an idle abort.
void test_rule_write_effect(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.axil.idle_max = 0;
  struct Swept {
    const char* name;
    uint32_t address, mask;
  };
  const Swept registers[] = {{"NOISE_FLOOR", ALY_REG_NOISE_FLOOR, 0x00FFFFFFu},
                             {"LLR_CLIP", ALY_REG_LLR_CLIP, 0x7Fu},
                             {"PM_IDLE", ALY_REG_PM_IDLE, 0xFFFFu},
                             {"COMP_BASE", ALY_REG_COMP_BASE, 0xFFFFFFE0u}};
  std::string table;
  bool all_zero = true;
  for (const Swept& reg : registers) {
    const int64_t edge = write_effect(
        tb, reg.address,
        [&](uint32_t* data) {
          const uint32_t current = tb.axil.rd(reg.address);
          do *data = (uint32_t)tb.rng() & reg.mask;
          while (*data == current);
          return *data;
        },
        reg.name);
    table += format(" %s %lld", reg.name, (long long)edge);
    all_zero &= edge == 0;
  }
  const int64_t credit_edge = write_effect(
      tb, ALY_REG_INPUT_CREDIT,
      [&](uint32_t* data) {
        idle_abort(tb);
        *data = (uint32_t)tb.uniform(1, 0xFFFFF);
        return *data;
      },
      "INPUT_CREDIT");
  table += format(" INPUT_CREDIT %lld", (long long)credit_edge);
  all_zero &= credit_edge == 0;
  tb.note("first cycle with the write in effect, counted from the first cycle with BVALID "
          "high:" + table);
  tb.check(all_zero, "a register write took effect on another edge than the one on which its "
                     "BVALID rose (offsets above, 0 expected)");
}

namespace {

// Cycles allowed from the later of a job's last LLR B response and the AW
// of the previous job's record to the rise of the job's own record AWVALID.
const uint64_t RECORD_WAIT_BOUND = 64;

struct RecordWait {
  uint32_t seq = 0;
  std::string job;
  uint64_t last_response = 0, previous_record = 0, raised = 0;
  int later_bursts = 0, later_dfts_bursts = 0;
  int held_bursts = 0;  // LLR bursts of later jobs after the job's last LLR B
};

struct RecordWatch {
  std::map<uint32_t, uint64_t> last_response;  // last LLR B response, by seq
  std::map<uint32_t, uint64_t> last_burst;     // last LLR AW, by seq
  std::vector<std::pair<uint64_t, uint32_t>> bursts;  // LLR AW cycle and seq
  std::map<uint32_t, uint64_t> record_taken;   // record AW handshake, by seq
  std::map<uint32_t, bool> dfts;               // mode of each job, by seq
  uint32_t records_taken = 0, records_raised = 0;
  bool valid_before = false;
  uint64_t taken_cycle = ~0ull;
  std::vector<RecordWait> waits;
};

// Time every record AW against the job's last LLR B response and the
// previous record. A wait past the bound is reported and the run goes on,
// so that every job's wait is printed.
std::shared_ptr<RecordWatch> watch_record_waits(Tb& tb, Driver& driver) {
  auto watch = std::make_shared<RecordWatch>();

  tb.mem.write_address_hooks.push_back(
      [&driver, watch](uint32_t address, int beats, uint64_t cycle) {
        watch->taken_cycle = cycle;
        if (driver.in_ring(address)) {
          for (int i = 0; i < beats; ++i) watch->record_taken[watch->records_taken++] = cycle;
          return;
        }
        const Job* job = driver.llr_owner(address, true);
        if (!job) return;
        watch->last_burst[job->seq] = cycle;
        watch->bursts.emplace_back(cycle, job->seq);
        watch->dfts[job->seq] = job->spec.dfts;
      });

  tb.mem.write_resp_hooks.push_back(
      [&driver, watch](uint32_t address, int, int, uint64_t cycle) {
        if (driver.in_ring(address)) return;
        const Job* job = driver.llr_owner(address, true);
        if (job) watch->last_response[job->seq] = cycle;
      });

  // find the first cycle of every record AW
  tb.cycle_hooks.push_back([&tb, &driver, watch] {
    const bool valid = tb.dut->m_axi_awvalid;
    const bool fresh = valid && (!watch->valid_before || watch->taken_cycle == tb.cycle - 1);
    watch->valid_before = valid;
    if (!fresh || !driver.in_ring(tb.dut->m_axi_awaddr)) return;

    RecordWait wait;
    wait.seq = watch->records_raised++;
    wait.raised = tb.cycle;
    for (const Job& job : driver.pending)
      if (job.seq == wait.seq) wait.job = describe(job.spec);
    auto response = watch->last_response.find(wait.seq);
    ++tb.checks;
    if (response == watch->last_response.end()) {
      tb.defer(format("record of job seq %u raised on cycle %llu before any B response of its "
                      "LLR writes",
                      wait.seq, (unsigned long long)tb.cycle));
      return;
    }
    wait.last_response = response->second;
    if (wait.seq > 0) {
      auto previous = watch->record_taken.find(wait.seq - 1);
      tb.check(previous != watch->record_taken.end(),
               format("record of job seq %u raised before the AW of record %u was taken",
                      wait.seq, wait.seq - 1));
      wait.previous_record = previous->second;
    }

    // LLR bursts of later jobs issued after the job's own last LLR burst
    const uint64_t own_last = watch->last_burst[wait.seq];
    for (auto burst = watch->bursts.rbegin();
         burst != watch->bursts.rend() && burst->first > own_last; ++burst) {
      if (burst->second <= wait.seq) continue;
      ++wait.later_bursts;
      if (watch->dfts[burst->second]) ++wait.later_dfts_bursts;
      if (burst->first > wait.last_response) ++wait.held_bursts;
    }

    const uint64_t start = std::max(wait.last_response, wait.previous_record);
    const uint64_t gap = wait.raised - start;
    const std::string previous =
        wait.seq ? format("previous record AW on %llu", (unsigned long long)wait.previous_record)
                 : std::string("no previous record");
    tb.note(format("job seq %u [%s]: last LLR B on cycle %llu, %s, record AWVALID on %llu, "
                   "%llu cycles after the later of the two, %llu after its last LLR B; LLR "
                   "bursts of later jobs after its own last burst %d (%d DFT-spread), after its "
                   "last B %d",
                   wait.seq, wait.job.c_str(), (unsigned long long)wait.last_response,
                   previous.c_str(), (unsigned long long)wait.raised, (unsigned long long)gap,
                   (unsigned long long)(wait.raised - wait.last_response), wait.later_bursts,
                   wait.later_dfts_bursts, wait.held_bursts));
    if (gap > RECORD_WAIT_BOUND)
      tb.defer(format("record of job seq %u raised %llu cycles after its last LLR B response "
                      "(cycle %llu) and the previous record's AW (cycle %llu), expected at most "
                      "%llu; %d LLR bursts of later jobs came between",
                      wait.seq, (unsigned long long)gap, (unsigned long long)wait.last_response,
                      (unsigned long long)wait.previous_record,
                      (unsigned long long)RECORD_WAIT_BOUND, wait.later_bursts));
    watch->waits.push_back(wait);
  });
  return watch;
}

JobSpec record_spec(Tb& tb, bool dfts, int prb, int layers, int kbest, int symbols, int mod = 1) {
  JobSpec spec;
  spec.dfts = dfts;
  spec.prb = prb;
  spec.layers = layers;
  spec.kbest = kbest;
  spec.mod0 = mod;
  spec.symbols = symbols;
  spec.tag = (uint16_t)tb.uniform(0, 0xFFFF);
  return spec;
}

// Give paced records their credit as they arrive and service records
// until every job has completed.
void run_paced(Tb& tb, Driver& driver, Pacer& pacer, uint64_t limit) {
  const uint64_t end = tb.cycle + limit;
  while (!pacer.finished() || !driver.pending.empty()) {
    tb.check(tb.cycle < end, format("%zu jobs pending after %llu cycles", driver.pending.size(),
                                    (unsigned long long)limit));
    pacer.pump(driver);
  }
}

}  // namespace

// A job's completion record must follow its last LLR B response within
// RECORD_WAIT_BOUND cycles once every older record has been issued, also
// when jobs of the two modes interleave. Seed 1 runs the field case: a
// DFT-spread job of 10 PRB, 2 layers and K = 8, and a CP-OFDM job of 60 PRB,
// 4 layers, K = 16, G = 2 and two symbols, both 16-QAM, unpaced, behind one
// doorbell with default registers and no wait states. Seed 2 paces the
// CP-OFDM job, with the second half of its second symbol credited 20,000
// cycles after the doorbell, so a record held behind that symbol waits for
// input that has not arrived. Seed 3 queues 4 to 7 random jobs of both modes,
// a third of them paced at about air rate, in one or two doorbells.
//
// Seed 4 tries the other direction, a CP-OFDM record held behind a later
// DFT-spread symbol. Reads and credit are in job order, so the DFT-spread
// symbol can be ready at the merges before the older CP-OFDM job's last
// symbol has ended only if that symbol is slow to detect and the DFT-spread
// symbol fast to transform. Each round therefore queues a CP-OFDM job at
// K = 16 on one engine and a DFT-spread job of 1 to 5 PRB behind it. The
// DFT-spread items still pass aly_mmse behind every item of the CP-OFDM
// job, so only the smallest symbols can come close, and their hold would be
// short. The test reports per round whether LLR bursts of the DFT-spread job
// came between the CP-OFDM job's last LLR burst and its record, which the
// ports show but which does not prove that the record was held.
//
// Write channels take AW and W without wait states in every seed, so the
// memory does not stretch the wait. Records, COMP_WR and DONE are checked in
// job order, and every record and LLR byte against the model.
void test_rule_record_follows_llr(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.check(tb.build.dfts, "rule_record_follows_llr needs the DFT-spread path of the large build");
  const uint64_t variant = tb.options.seed;
  if (variant == 3) {
    tb.mem.read_latency_min = (int)tb.uniform(2, 8);
    tb.mem.read_latency_max = tb.mem.read_latency_min + (int)tb.uniform(0, 40);
    tb.mem.b_latency_min = (int)tb.uniform(1, 4);
    tb.mem.b_latency_max = tb.mem.b_latency_min + (int)tb.uniform(0, 20);
  }
  Driver driver(tb, random_comp_base(tb));
  watch_done_order(tb, driver);
  watch_write_order(tb, driver);
  auto watch = watch_record_waits(tb, driver);
  driver.start();
  Allocator allocator(0x10000000u);
  const int kbest8 = 1, kbest16 = 2;

  if (variant == 1 || variant == 2) {
    // the field case, with the CP-OFDM job paced on seed 2
    std::vector<Job> jobs;
    jobs.push_back(make_job(tb, allocator, record_spec(tb, true, 10, 2, kbest8, 1), 0));
    JobSpec cp = record_spec(tb, false, 60, 4, kbest16, 2);
    cp.paced = variant == 2;
    jobs.push_back(make_job(tb, allocator, cp, 0));
    for (size_t i = 0; i < jobs.size(); ++i)
      tb.note(format("job seq %zu %s", i, describe(jobs[i].spec).c_str()));
    Pacer pacer(tb);
    pacer.install();
    driver.submit(jobs);
    const uint64_t doorbell = tb.cycle;
    if (variant == 2) {
      // the first symbol and half of the second at once, the rest late
      const size_t records = jobs[1].paced_records.size();
      const size_t early = records / 2 + records / 4;
      std::vector<uint64_t> arrivals(records, doorbell);
      for (size_t r = early; r < records; ++r) arrivals[r] = doorbell + 20000;
      pacer.add_job(jobs[1], arrivals);
      tb.note(format("%zu of %zu records credited at the doorbell, the rest on cycle %llu",
                     early, records, (unsigned long long)(doorbell + 20000)));
    }
    run_paced(tb, driver, pacer, 400000);
  } else if (variant == 4) {
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | ALY_PM_ENGINES_ONE);
    struct Pair {
      int cp_prb, dfts_prb, dfts_layers;
    };
    const Pair pairs[] = {{24, 1, 1}, {24, 2, 1}, {24, 3, 1}, {40, 5, 1}, {24, 1, 2},
                          {40, 2, 2}, {40, 1, 4}, {60, 3, 2}};
    int reached = 0, round = 0;
    for (const Pair& pair : pairs) {
      std::vector<Job> jobs;
      jobs.push_back(make_job(tb, allocator, record_spec(tb, false, pair.cp_prb, 4, kbest16, 2), 0));
      jobs.push_back(make_job(
          tb, allocator, record_spec(tb, true, pair.dfts_prb, pair.dfts_layers, kbest16, 1, 3), 0));
      const uint32_t first = driver.next_seq;
      tb.note(format("round %d: job seq %u %s, job seq %u %s", round, first,
                     describe(jobs[0].spec).c_str(), first + 1, describe(jobs[1].spec).c_str()));
      const size_t seen = watch->waits.size();
      driver.submit(jobs);
      driver.run_until_idle(400000);
      tb.check(watch->waits.size() == seen + 2,
               format("round %d: %zu records timed, expected 2", round, watch->waits.size() - seen));
      const RecordWait& older = watch->waits[seen];
      const bool behind = older.later_dfts_bursts > 0;
      reached += behind;
      tb.note(format("round %d: %s", round,
                     behind ? format("%d LLR bursts of the DFT-spread job came between the "
                                     "CP-OFDM job's last LLR burst and its record, %d of them "
                                     "after its last LLR B",
                                     older.later_dfts_bursts, older.held_bursts).c_str()
                            : "no LLR burst of the DFT-spread job came before the CP-OFDM "
                              "job's record"));
      ++round;
    }
    tb.note(format("a DFT-spread LLR burst came before the CP-OFDM record in %d of %d rounds",
                   reached, round));
  } else {
    // random jobs of both modes, some paced
    tb.axil.wr(ALY_REG_PM_CTRL, ALY_PM_GATE_EN | (uint32_t)tb.uniform(0, 2));
    RandomJobOptions options;
    options.allow_dfts = true;
    options.prb_max = 40;
    options.symbols_max = 3;
    const int count = (int)tb.uniform(4, 7);
    std::vector<Job> jobs;
    std::vector<int> modes;
    for (int i = 0; i < count; ++i) modes.push_back(i < 2 ? i : (int)tb.chance(45));
    std::shuffle(modes.begin(), modes.end(), tb.rng);
    for (int i = 0; i < count; ++i) {
      JobSpec spec = random_spec(tb, options);
      while ((int)spec.dfts != modes[i]) spec = random_spec(tb, options);
      spec.paced = tb.chance(35);
      jobs.push_back(make_job(tb, allocator, spec, 0));
      tb.note(format("job seq %d %s", i, describe(spec).c_str()));
    }

    // air times: a few cycles per record, with a gap before some symbols
    Pacer pacer(tb);
    pacer.install();
    const size_t split = (size_t)tb.uniform(1, count);
    std::vector<Job> first(jobs.begin(), jobs.begin() + split);
    driver.submit(first);
    uint64_t air = tb.cycle + tb.uniform(0, 2000);
    for (const Job& job : jobs) {
      if (!job.spec.paced) continue;
      const size_t per_symbol = job.paced_records.size() / job.spec.symbols;
      std::vector<uint64_t> arrivals;
      for (size_t r = 0; r < job.paced_records.size(); ++r) {
        if (r % per_symbol == 0 && tb.chance(50)) air += tb.uniform(0, 3000);
        air += tb.uniform(0, 3);
        arrivals.push_back(air);
      }
      pacer.add_job(job, arrivals);
    }
    if (split < jobs.size()) {
      tb.step((int)tb.uniform(0, 2000));
      std::vector<Job> second(jobs.begin() + split, jobs.end());
      driver.submit(second);
    }
    tb.note(format("%zu jobs behind the first doorbell, %zu behind the second", split,
                   jobs.size() - split));
    run_paced(tb, driver, pacer, 1000000);
  }

  // every record timed, and the worst wait
  tb.check(watch->records_raised == driver.next_seq,
           format("%u records raised for %u jobs", watch->records_raised, driver.next_seq));
  uint64_t worst = 0;
  for (const RecordWait& wait : watch->waits)
    worst = std::max(worst, wait.raised - std::max(wait.last_response, wait.previous_record));
  tb.note(format("%zu records timed, worst wait %llu cycles, bound %llu", watch->waits.size(),
                 (unsigned long long)worst, (unsigned long long)RECORD_WAIT_BOUND));
  report(tb, driver);
}

}  // namespace tb
