// Register tests

#include <algorithm>
#include <map>

#include "aly_regs.h"
#include "tb_tests.h"

namespace tb {

namespace {

struct RegisterInfo {
  uint32_t offset;
  const char* name;
  uint32_t reset;
  uint32_t rw_mask;
};

uint32_t build_value(const Build& b) {
  return (uint32_t)b.layers | (uint32_t)b.antennas << 4 |
         (uint32_t)b.engines << 8 | (b.dfts ? ALY_BUILD_DFTS : 0) |
         (b.kbest_max >= 16 ? ALY_BUILD_K16 : 0) | (uint32_t)b.prb_limit << 16;
}

std::vector<RegisterInfo> register_table(const Build& b) {
  return {
      {ALY_REG_ID, "ID", ALY_ID_VALUE, 0},
      {ALY_REG_BUILD, "BUILD", build_value(b), 0},
      {ALY_REG_VERSION, "VERSION", ALY_VERSION_VALUE, 0},
      {ALY_REG_CTRL, "CTRL", 0, ALY_CTRL_ENABLE},
      {ALY_REG_STATUS, "STATUS", ALY_STATUS_RING_EMPTY, 0},
      {ALY_REG_RING_HEAD, "RING_HEAD", 0, 0},
      {ALY_REG_RING_TAIL, "RING_TAIL", 0, 0},
      {ALY_REG_COMP_BASE, "COMP_BASE", 0, 0xFFFFFFE0u},
      {ALY_REG_COMP_WR, "COMP_WR", 0, 0},
      {ALY_REG_COMP_RD, "COMP_RD", 0, 0},
      {ALY_REG_INPUT_CREDIT, "INPUT_CREDIT", 0, 0},
      {ALY_REG_JOB_SEQ, "JOB_SEQ", 0, 0},
      {ALY_REG_IRQ_STATUS, "IRQ_STATUS", 0, 0},
      {ALY_REG_IRQ_ENABLE, "IRQ_ENABLE", 0, 0x1F},
      {ALY_REG_ERROR_INFO, "ERROR_INFO", 0, 0},
      {ALY_REG_NOISE_FLOOR, "NOISE_FLOOR", 0x00E20001u, 0x00FFFFFFu},
      {ALY_REG_LLR_CLIP, "LLR_CLIP", 0x7F, 0x7F},
      {ALY_REG_PM_CTRL, "PM_CTRL", 0x12, 0x13},
      {ALY_REG_PM_IDLE, "PM_IDLE", 16, 0xFFFF},
      {ALY_REG_PM_THRESH, "PM_THRESH", 0x00400010u, 0xFFFFFFFFu},
      {ALY_REG_PM_STATUS, "PM_STATUS", 0, 0},
  };
}

bool mapped(uint32_t offset) {
  if (offset >= ALY_REG_RING) return true;
  static const uint32_t offsets[] = {
      ALY_REG_ID,         ALY_REG_BUILD,        ALY_REG_VERSION,
      ALY_REG_CTRL,       ALY_REG_STATUS,       ALY_REG_RING_HEAD,
      ALY_REG_RING_TAIL,  ALY_REG_COMP_BASE,    ALY_REG_COMP_WR,
      ALY_REG_COMP_RD,    ALY_REG_INPUT_CREDIT, ALY_REG_JOB_SEQ,
      ALY_REG_IRQ_STATUS, ALY_REG_IRQ_ENABLE,   ALY_REG_ERROR_INFO,
      ALY_REG_NOISE_FLOOR, ALY_REG_LLR_CLIP,    ALY_REG_PM_CTRL,
      ALY_REG_PM_IDLE,    ALY_REG_PM_THRESH,    ALY_REG_PM_STATUS};
  return std::find(std::begin(offsets), std::end(offsets), offset) !=
         std::end(offsets);
}

void check_reset_values(Tb& tb, const char* when) {
  for (const auto& reg : register_table(tb.build)) {
    uint32_t seen = tb.axil.rd(reg.offset);
    // PM_CTRL resets to all engines, so engines active may read as that count
    if (reg.offset == ALY_REG_PM_STATUS &&
        ALY_PM_STATUS_ENGINES(seen) == (uint32_t)tb.build.engines)
      seen &= ~(3u << 16);
    tb.check(seen == reg.reset,
             format("%s: %s expected 0x%08x seen 0x%08x", when, reg.name,
                    reg.reset, seen));
  }
  tb.check(!tb.dut->irq_done && !tb.dut->irq_error,
           format("%s: an interrupt is high", when));
}

void expect_irq_pins(Tb& tb, uint32_t status, uint32_t enable) {
  // Interrupts are registered, so allow two cycles after the B response.
  tb.step(2);
  const bool done = status & enable & (ALY_IRQ_DONE | ALY_IRQ_ABORT_DONE);
  const bool error =
      status & enable & (ALY_IRQ_ERROR | ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR);
  tb.check(tb.dut->irq_done == done && tb.dut->irq_error == error,
           format("irq_done %d irq_error %d with IRQ_STATUS 0x%02x IRQ_ENABLE "
                  "0x%02x",
                  tb.dut->irq_done, tb.dut->irq_error, status, enable));
}

}  // namespace

// ID, BUILD and VERSION, and writes to read-only registers
void test_reg_id(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  const uint32_t id = tb.axil.rd(ALY_REG_ID);
  tb.check(id == ALY_ID_VALUE, format("ID 0x%08x", id));
  const uint32_t build = tb.axil.rd(ALY_REG_BUILD);
  tb.check(build == build_value(tb.build),
           format("BUILD expected 0x%08x seen 0x%08x", build_value(tb.build),
                  build));
  tb.check(ALY_BUILD_LAYERS(build) == (uint32_t)tb.build.layers &&
               ALY_BUILD_ANTENNAS(build) == (uint32_t)tb.build.antennas &&
               ALY_BUILD_ENGINES(build) == (uint32_t)tb.build.engines &&
               ALY_BUILD_PRB_LIMIT(build) == (uint32_t)tb.build.prb_limit,
           "BUILD fields through the header macros");
  const uint32_t version = tb.axil.rd(ALY_REG_VERSION);
  tb.check(version == ALY_VERSION_VALUE, format("VERSION 0x%08x", version));

  // read-only registers ignore writes
  for (uint32_t offset : {ALY_REG_ID, ALY_REG_BUILD, ALY_REG_VERSION,
                          ALY_REG_STATUS, ALY_REG_RING_HEAD, ALY_REG_COMP_WR,
                          ALY_REG_JOB_SEQ, ALY_REG_ERROR_INFO,
                          ALY_REG_PM_STATUS}) {
    const uint32_t before = tb.axil.rd(offset);
    tb.axil.write(offset, (uint32_t)tb.rng());
    const uint32_t after = tb.axil.rd(offset);
    tb.check(before == after,
             format("read-only 0x%03x changed from 0x%08x to 0x%08x by a write",
                    offset, before, after));
  }
}

// reset values, also after a second reset that follows writes
void test_reg_reset_values(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  check_reset_values(tb, "first reset");
  for (const auto& reg : register_table(tb.build))
    if (reg.rw_mask)
      tb.axil.wr(reg.offset, (uint32_t)tb.rng() & reg.rw_mask &
                                 ~(ALY_CTRL_ENABLE | ALY_PM_ENGINES_ONE));
  tb.axil.wr(ALY_REG_RING_TAIL, (uint32_t)tb.uniform(1, 64));
  tb.axil.wr(ALY_REG_INPUT_CREDIT, (uint32_t)tb.uniform(1, 1000));
  tb.axil.write(ALY_REG_COMP_RD, 5);
  tb.reset((int)tb.uniform(1, 30));
  check_reset_values(tb, "second reset");
}

// read-write fields hold what is written, unlisted bits read zero
void test_reg_rw_fields(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  auto table = register_table(tb.build);
  std::map<uint32_t, uint32_t> shadow;
  for (const auto& reg : table)
    if (reg.rw_mask) shadow[reg.offset] = reg.reset;
  for (int i = 0; i < 200; ++i) {
    const auto& reg = table[tb.uniform(0, table.size() - 1)];
    if (reg.rw_mask && tb.chance(60)) {
      uint32_t value = (uint32_t)tb.rng();
      // ENGINE_MODE 3 has no meaning, and ENABLE would start nothing here
      if (reg.offset == ALY_REG_PM_CTRL && (value & 3) == 3) value &= ~1u;
      if (reg.offset == ALY_REG_CTRL) value &= ~ALY_CTRL_ABORT;
      tb.axil.wr(reg.offset, value);
      shadow[reg.offset] = value & reg.rw_mask;
    } else if (reg.rw_mask) {
      const uint32_t seen = tb.axil.rd(reg.offset);
      tb.check(seen == shadow[reg.offset],
               format("%s expected 0x%08x seen 0x%08x", reg.name,
                      shadow[reg.offset], seen));
    }
  }

  // CTRL.ABORT reads zero; an abort with nothing in flight must finish
  tb.axil.wr(ALY_REG_IRQ_ENABLE, 0);
  tb.axil.wr(ALY_REG_CTRL, ALY_CTRL_ABORT);
  const bool done = tb.wait_for(
      [&] { return tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_ABORT_DONE; }, 500);
  tb.check(done, "ABORT_DONE not set by an abort with nothing in flight");
  const uint32_t ctrl = tb.axil.rd(ALY_REG_CTRL);
  tb.check((ctrl & ALY_CTRL_ABORT) == 0, format("CTRL reads 0x%08x after ABORT", ctrl));
  tb.check((tb.axil.rd(ALY_REG_STATUS) & ALY_STATUS_ABORTING) == 0,
           "ABORTING still set after ABORT_DONE");

  // INPUT_CREDIT adds and saturates
  uint32_t credit = 0;
  for (int i = 0; i < 20; ++i) {
    const uint32_t add = tb.chance(20) ? (uint32_t)tb.uniform(0, 0xFFFFF)
                                       : (uint32_t)tb.uniform(0, 5000);
    tb.axil.wr(ALY_REG_INPUT_CREDIT, add);
    credit = std::min<uint32_t>(credit + add, 0xFFFFF);
    const uint32_t seen = tb.axil.rd(ALY_REG_INPUT_CREDIT);
    tb.check(seen == credit,
             format("INPUT_CREDIT after adding %u expected %u seen %u", add,
                    credit, seen));
  }
}

// unmapped addresses and partial strobes give SLVERR and change nothing
void test_reg_bad_access(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  for (uint32_t offset = 0; offset < ALY_REG_RING; offset += 4) {
    if (mapped(offset)) continue;
    if (offset > 0x100 && !tb.chance(10)) continue;
    int resp = 0;
    const uint32_t data = tb.axil.read(offset, &resp);
    tb.check(resp == AxilMaster::RESP_SLVERR && data == 0,
             format("read of unmapped 0x%03x answered %d data 0x%08x", offset,
                    resp, data));
    resp = tb.axil.write(offset, (uint32_t)tb.rng());
    tb.check(resp == AxilMaster::RESP_SLVERR,
             format("write of unmapped 0x%03x answered %d", offset, resp));
  }

  // partial strobes on read-write registers and ring words
  const uint32_t targets[] = {ALY_REG_NOISE_FLOOR, ALY_REG_PM_THRESH,
                              ALY_REG_COMP_BASE, ALY_REG_IRQ_ENABLE,
                              ALY_REG_RING_TAIL, ALY_REG_INPUT_CREDIT,
                              ALY_RING_WORD(5, 3), ALY_RING_WORD(63, 7)};
  for (uint32_t offset : targets) {
    if (offset >= ALY_REG_RING) tb.axil.wr(offset, 0x12345678);
    const uint32_t before = tb.axil.rd(offset);
    for (int i = 0; i < 4; ++i) {
      uint8_t strobe = (uint8_t)tb.uniform(0, 14);
      const int resp = tb.axil.write(offset, 0x00000021u + (uint32_t)tb.rng() % 60, strobe);
      tb.check(resp == AxilMaster::RESP_SLVERR,
               format("write 0x%03x with strobe 0x%x answered %d", offset,
                      strobe, resp));
    }
    const uint32_t after = tb.axil.rd(offset);
    tb.check(before == after,
             format("0x%03x changed from 0x%08x to 0x%08x by partial strobes",
                    offset, before, after));
  }
  tb.check((tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_RING_ERROR) == 0,
           "a refused partial-strobe RING_TAIL write set RING_ERROR");
}

// all 512 ring words written and read back in random order
void test_reg_ring_window(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  std::vector<uint32_t> image(512);
  std::vector<int> order(512);
  for (int pass = 0; pass < 2; ++pass) {
    for (int i = 0; i < 512; ++i) order[i] = i;
    std::shuffle(order.begin(), order.end(), tb.rng);
    for (int i : order) {
      image[i] = (uint32_t)tb.rng();
      tb.axil.wr(ALY_RING_WORD(i / 8, i % 8), image[i]);
    }
    std::shuffle(order.begin(), order.end(), tb.rng);
    for (int i : order) {
      const uint32_t seen = tb.axil.rd(ALY_RING_WORD(i / 8, i % 8));
      tb.check(seen == image[i],
               format("ring entry %d word %d expected 0x%08x seen 0x%08x",
                      i / 8, i % 8, image[i], seen));
    }
  }
  tb.check(tb.axil.rd(ALY_REG_RING_HEAD) == 0 &&
               tb.axil.rd(ALY_REG_RING_TAIL) == 0,
           "ring window writes moved the ring pointers");
}

// RING_TAIL acceptance with RING_ERROR, head held at zero by ENABLE clear
void test_reg_ring_tail(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  tb.axil.wr(ALY_REG_IRQ_ENABLE, ALY_IRQ_RING_ERROR);
  uint32_t tail = 0;
  const uint32_t head = 0;
  for (int i = 0; i < 150; ++i) {
    uint32_t next;
    switch (tb.uniform(0, 4)) {
      case 0: next = (tail + 1) & 127; break;
      case 1: next = (uint32_t)tb.uniform(0, 127); break;
      case 2: next = (tail + (uint32_t)tb.uniform(0, 3)) & 127; break;
      case 3: next = (uint32_t)tb.uniform(60, 70); break;
      default: next = tail; break;
    }
    const uint32_t old_distance = (tail - head) & 127;
    const uint32_t new_distance = (next - head) & 127;
    const bool accept = new_distance <= 64 && new_distance >= old_distance;
    tb.axil.wr(ALY_REG_RING_TAIL, next);
    const uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
    const uint32_t seen = tb.axil.rd(ALY_REG_RING_TAIL);
    if (accept) tail = next;
    tb.check(seen == tail,
             format("RING_TAIL write %u from %u: expected %u seen %u", next,
                    old_distance, tail, seen));
    tb.check(((status & ALY_IRQ_RING_ERROR) != 0) == !accept,
             format("RING_TAIL write %u from %u %s but RING_ERROR is %d", next,
                    old_distance, accept ? "accepted" : "refused",
                    (status & ALY_IRQ_RING_ERROR) != 0));
    expect_irq_pins(tb, status, ALY_IRQ_RING_ERROR);
    const uint32_t st = tb.axil.rd(ALY_REG_STATUS);
    tb.check(((st & ALY_STATUS_RING_EMPTY) != 0) == (tail == head) &&
                 ((st & ALY_STATUS_RING_FULL) != 0) == (((tail - head) & 127) == 64),
             format("STATUS 0x%08x with head %u tail %u", st, head, tail));
    if (status) tb.axil.wr(ALY_REG_IRQ_STATUS, status);
  }
  tb.check(tb.axil.rd(ALY_REG_RING_HEAD) == 0,
           "RING_HEAD moved while ENABLE is clear");
}

// COMP_RD cannot pass COMP_WR, which stays zero without jobs
void test_reg_comp_rd(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  for (int i = 0; i < 30; ++i) {
    const uint32_t value = (uint32_t)tb.uniform(1, 127);
    tb.axil.wr(ALY_REG_COMP_RD, value);
    const uint32_t seen = tb.axil.rd(ALY_REG_COMP_RD);
    const uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
    tb.check(seen == 0, format("COMP_RD write %u past COMP_WR 0 accepted", value));
    tb.check(status & ALY_IRQ_COMP_ERROR,
             format("COMP_RD write %u refused but COMP_ERROR clear", value));
    tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_COMP_ERROR);
    tb.check((tb.axil.rd(ALY_REG_IRQ_STATUS) & ALY_IRQ_COMP_ERROR) == 0,
             "COMP_ERROR not cleared by writing one");
  }
}

// W1C status bits and the interrupt outputs
void test_reg_irq(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  uint32_t enable = 0;
  for (int i = 0; i < 60; ++i) {
    switch (tb.uniform(0, 4)) {
      case 0: tb.axil.wr(ALY_REG_RING_TAIL, (uint32_t)tb.uniform(65, 127)); break;
      case 1: tb.axil.wr(ALY_REG_COMP_RD, (uint32_t)tb.uniform(1, 127)); break;
      case 2:
        enable = (uint32_t)tb.uniform(0, 31);
        tb.axil.wr(ALY_REG_IRQ_ENABLE, enable);
        break;
      case 3: tb.axil.wr(ALY_REG_IRQ_STATUS, (uint32_t)tb.uniform(0, 31)); break;
      default: tb.axil.wr(ALY_REG_IRQ_STATUS, 0); break;
    }
    const uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
    tb.check((status & ~(uint32_t)(ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR)) == 0,
             format("IRQ_STATUS 0x%02x has bits no event set", status));
    expect_irq_pins(tb, status, enable);
  }

  // each bit clears alone and writing zero clears nothing
  tb.axil.wr(ALY_REG_RING_TAIL, 100);
  tb.axil.wr(ALY_REG_COMP_RD, 9);
  tb.axil.wr(ALY_REG_IRQ_STATUS, 0);
  uint32_t status = tb.axil.rd(ALY_REG_IRQ_STATUS);
  tb.check(status == (ALY_IRQ_RING_ERROR | ALY_IRQ_COMP_ERROR),
           format("IRQ_STATUS 0x%02x after both refusals", status));
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_RING_ERROR);
  status = tb.axil.rd(ALY_REG_IRQ_STATUS);
  tb.check(status == ALY_IRQ_COMP_ERROR,
           format("IRQ_STATUS 0x%02x after clearing RING_ERROR", status));

  // enabling a bit already set raises the interrupt
  tb.axil.wr(ALY_REG_IRQ_ENABLE, 0);
  expect_irq_pins(tb, status, 0);
  tb.axil.wr(ALY_REG_IRQ_ENABLE, ALY_IRQ_COMP_ERROR);
  expect_irq_pins(tb, status, ALY_IRQ_COMP_ERROR);
  tb.axil.wr(ALY_REG_IRQ_STATUS, ALY_IRQ_COMP_ERROR);
  expect_irq_pins(tb, 0, ALY_IRQ_COMP_ERROR);
}

// reset in the middle of accesses, then an access in the first cycle after
void test_reg_reset_mid_access(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  for (int i = 0; i < 40; ++i) {
    tb.axil.wr(ALY_REG_NOISE_FLOOR, (uint32_t)tb.rng() & 0xFFFFFF);
    tb.axil.wr(ALY_REG_RING_TAIL, (uint32_t)tb.uniform(1, 64));

    // interrupt a write, a read or both
    const int kind = (int)tb.uniform(0, 2);
    if (kind != 1) tb.axil.start_write(ALY_REG_PM_IDLE, (uint32_t)tb.rng() & 0xFFFF);
    if (kind != 0) tb.axil.start_read(ALY_REG_NOISE_FLOOR);
    tb.step((int)tb.uniform(0, 6));
    tb.assert_reset();
    tb.step((int)tb.uniform(1, 12));
    tb.release_reset();

    // present the next request from the first edge after release
    tb.step(1);
    const int idle = tb.axil.idle_max;
    tb.axil.idle_max = 0;
    const uint64_t released = tb.cycle - 1;
    uint32_t offset = tb.chance(50) ? ALY_REG_NOISE_FLOOR : ALY_REG_RING_TAIL;
    uint32_t expected = offset == ALY_REG_NOISE_FLOOR ? 0x00E20001u : 0;
    if (tb.chance(50)) {
      const uint32_t value = tb.axil.read(offset);
      const uint64_t edge = tb.axil.read_accept_cycle() - released + 1;
      tb.check(value == expected,
               format("first read of 0x%03x after reset gave 0x%08x", offset, value));
      tb.check(edge >= 3 && edge <= 8,
               format("first AR accepted on edge %llu after rst_n rose",
                      (unsigned long long)edge));
    } else {
      const int resp = tb.axil.write(ALY_REG_PM_IDLE, 77);
      const uint64_t edge = tb.axil.write_accept_cycle() - released + 1;
      tb.check(resp == AxilMaster::RESP_OKAY, "first write after reset refused");
      tb.check(edge >= 3 && edge <= 8,
               format("first AW accepted on edge %llu after rst_n rose",
                      (unsigned long long)edge));
      tb.check(tb.axil.rd(ALY_REG_PM_IDLE) == 77, "first write after reset lost");
      tb.check(tb.axil.rd(offset) == expected,
               format("0x%03x not at its reset value after reset", offset));
    }
    tb.axil.idle_max = idle;
    tb.check(tb.axil.rd(ALY_REG_RING_HEAD) == 0 && tb.axil.rd(ALY_REG_JOB_SEQ) == 0,
             "ring state survived reset");
  }
}

// a read and a write of one register accepted in one cycle
void test_reg_same_cycle(Tb& tb) {
  tb.reset((int)tb.uniform(1, 30));
  const int idle = tb.axil.idle_max;
  tb.axil.idle_max = 0;
  int same = 0;
  uint32_t value = 0x00E20001u;
  for (int i = 0; i < 100; ++i) {
    const uint32_t next = (uint32_t)tb.rng() & 0xFFFFFF;
    tb.axil.start_write(ALY_REG_NOISE_FLOOR, next);
    tb.axil.start_read(ALY_REG_NOISE_FLOOR);
    while (tb.axil.write_busy() || tb.axil.read_busy()) tb.step();
    const uint32_t seen = tb.axil.read_data();

    // A write is taken once both AW and W are, and no read accepted up to
    // that cycle can see it.
    const uint64_t taken = std::max(tb.axil.write_accept_cycle(), tb.axil.write_data_cycle());
    const uint64_t read = tb.axil.read_accept_cycle();
    if (read == taken) ++same;
    if (read <= taken) {
      tb.check(seen == value,
               format("read accepted %llu cycles before the write was taken returned "
                      "0x%08x, expected the old 0x%08x",
                      (unsigned long long)(taken - read), seen, value));
    } else {
      tb.check(seen == value || seen == next,
               format("read returned 0x%08x, neither 0x%08x nor 0x%08x", seen,
                      value, next));
    }
    value = next;
  }
  tb.axil.idle_max = idle;
  tb.note(format("%d of 100 reads accepted in the cycle of the write", same));
  tb.check(same > 0, "no read was accepted in the cycle its write was taken");
}

}  // namespace tb
