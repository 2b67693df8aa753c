// Top-level testbench environment

#include "tb_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <iterator>
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

// ---------------------------------------------------------------- Tb

Tb::Tb(VerilatedContext* context, const Options& opts)
    : options(opts),
      rng(opts.seed * 0x9E3779B97F4A7C15ull + 17),
      dut(new Valy_top(context)),
      axil(*this),
      mem(*this),
      context_(context) {
  if (opts.pattern >= 0)
    pattern_rng.reset(new std::mt19937_64((uint64_t)opts.pattern * 0xD1B54A32D192ED03ull + 29));

  // Clock the random state with rst_n high, then drop rst_n. Flops behind
  // the reset synchronizer see a falling reset edge only if it was released,
  // and a gated flop sees no clock edge in reset.
  dut->test_en = 0;
  dut->rst_n = 1;
  axil.drive(dut.get());
  mem.drive(dut.get());
  for (int i = 0; i < 4; ++i) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->clk = 0;
  dut->eval();
  if (context->gotError()) {
    printf("  design assertions before the first reset edge ignored\n");
    context->gotError(false);
    context->errorCount(0);
    // Verilator ignores every later $stop while gotFinish is set.
    context->gotFinish(false);
  }

  // Count coverage from the first reset on, because the random state before
  // it reaches branches that no stimulus does.
#if VM_COVERAGE
  context->coveragep()->zero();
#endif
  dut->rst_n = 0;
  dut->eval();

  // A build with ALY_TRACE=1 writes a VCD of the traced scopes to the file
  // given by +trace=, from the first reset on.
#if VM_TRACE
  const char* trace = context->commandArgsPlusMatch("trace=");
  if (trace && *trace) {
    trace_.reset(new VerilatedVcdC);
    dut->trace(trace_.get(), 99);
    trace_->open(trace + 7);
    printf("  tracing to %s\n", trace + 7);
  }
#endif
}

Tb::~Tb() { finish(); }

void Tb::finish() {
  if (finished_) return;
  finished_ = true;
  dut->final();
#if VM_TRACE
  if (trace_) trace_->close();
#endif
}

void Tb::dump() {
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
}

std::map<std::string, Activity>& activity_reports() {
  static std::map<std::string, Activity> reports;
  return reports;
}

uint64_t Tb::uniform(uint64_t low, uint64_t high) {
  if (high <= low) return low;
  return low + rng() % (high - low + 1);
}

uint64_t Tb::memory_uniform(uint64_t low, uint64_t high) {
  if (!pattern_rng) return uniform(low, high);
  if (high <= low) return low;
  return low + (*pattern_rng)() % (high - low + 1);
}

void Tb::fail(const std::string& message) {
  throw Failure(format("cycle %llu: ", (unsigned long long)cycle) + message);
}

void Tb::defer(const std::string& message) {
  if (!deferred_count++)
    deferred = format("cycle %llu: ", (unsigned long long)cycle) + message;
  note("mismatch: " + message);
}

void Tb::note(const std::string& message) {
  printf("  [%llu] %s\n", (unsigned long long)cycle, message.c_str());
  fflush(stdout);
}

void Tb::check_reset_outputs() {
  if (port_live()) return;
  const bool any = dut->s_axil_awready || dut->s_axil_wready ||
                   dut->s_axil_bvalid || dut->s_axil_arready ||
                   dut->s_axil_rvalid || dut->m_axi_awvalid ||
                   dut->m_axi_wvalid || dut->m_axi_bready ||
                   dut->m_axi_arvalid || dut->m_axi_rready || dut->irq_done ||
                   dut->irq_error;
  ++checks;
  if (any)
    fail(format("a VALID, READY or interrupt output is high %s "
                "(awr %d wr %d bv %d arr %d rv %d | awv %d wv %d br %d arv %d "
                "rr %d | irq %d %d)",
                rst_n_ ? "before the third edge after rst_n rises"
                       : "while rst_n is low",
                dut->s_axil_awready, dut->s_axil_wready, dut->s_axil_bvalid,
                dut->s_axil_arready, dut->s_axil_rvalid, dut->m_axi_awvalid,
                dut->m_axi_wvalid, dut->m_axi_bready, dut->m_axi_arvalid,
                dut->m_axi_rready, dut->irq_done, dut->irq_error));
}

void Tb::step(int cycles) {
  for (int i = 0; i < cycles; ++i) {
    // drive inputs ahead of the edge
    dut->clk = 0;
    dut->rst_n = rst_n_;
    dut->test_en = test_en;
    axil.drive(dut.get());
    mem.drive(dut.get());
    dut->eval();
    dump();
    context_->timeInc(1);

    // sample handshakes
    check_reset_outputs();
    if (rst_n_) {
      axil.sample(dut.get(), cycle);
      mem.sample(dut.get(), cycle, cycles_since_release_ >= 3);
    }

    // rising edge
    dut->clk = 1;
    dut->eval();
    dump();
    context_->timeInc(1);
    ++cycle;
    if (rst_n_) ++cycles_since_release_;

    if (context_->gotError())
      fail("a design assertion failed (message above)");
    for (auto& hook : cycle_hooks) hook();
    if (cycle > options.budget)
      fail(format("watchdog: cycle budget of %llu exceeded",
                  (unsigned long long)options.budget));
  }
}

void Tb::assert_reset() {
  // Assert between edges, so the asynchronous reset acts without a clock.
  rst_n_ = false;
  cycles_since_release_ = 0;
  dut->rst_n = 0;
  dut->eval();
  axil.on_reset();
  mem.on_reset();
}

void Tb::release_reset() {
  rst_n_ = true;
  cycles_since_release_ = 0;
}

void Tb::reset(int low_cycles) {
  assert_reset();
  step(low_cycles);
  release_reset();
  step(2);
}

bool Tb::wait_for(const std::function<bool()>& predicate, uint64_t limit) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (predicate()) return true;
    step();
  }
  return predicate();
}

// ---------------------------------------------------------------- AXI4-Lite

void AxilMaster::start_write(uint32_t address, uint32_t data, uint8_t strobe) {
  if (write_.active) tb_.fail("testbench: write started while one is active");
  write_ = Write();
  write_.active = true;
  write_.address = address;
  write_.data = data;
  write_.strobe = strobe;
  write_.aw_delay = (int)tb_.uniform(0, idle_max);
  write_.w_delay = (int)tb_.uniform(0, idle_max);
  write_.b_delay = (int)tb_.uniform(0, idle_max);
}

void AxilMaster::start_read(uint32_t address) {
  if (read_.active) tb_.fail("testbench: read started while one is active");
  read_ = Read();
  read_.active = true;
  read_.address = address;
  read_.ar_delay = (int)tb_.uniform(0, idle_max);
  read_.r_delay = (int)tb_.uniform(0, idle_max);
}

void AxilMaster::drive(Valy_top* dut) {
  // AXI allows VALID only from the first edge after ARESETn rises
  const bool live = !tb_.in_reset() && tb_.cycles_since_release() >= 1;
  dut->s_axil_awvalid =
      live && write_.active && !write_.aw_done && write_.aw_delay == 0;
  dut->s_axil_awaddr = write_.address & 0xFFF;
  dut->s_axil_awprot = 0;
  dut->s_axil_wvalid =
      live && write_.active && !write_.w_done && write_.w_delay == 0;
  dut->s_axil_wdata = write_.data;
  dut->s_axil_wstrb = write_.strobe;
  dut->s_axil_bready = live && write_.active && write_.b_delay == 0;
  dut->s_axil_arvalid =
      live && read_.active && !read_.ar_done && read_.ar_delay == 0;
  dut->s_axil_araddr = read_.address & 0xFFF;
  dut->s_axil_arprot = 0;
  dut->s_axil_rready = live && read_.active && read_.r_delay == 0;
}

void AxilMaster::sample(Valy_top* dut, uint64_t cycle) {
  // check the slave holds its responses
  if (b_seen_) {
    tb_.check(dut->s_axil_bvalid && dut->s_axil_bresp == b_seen_resp_,
              "s_axil BVALID dropped or BRESP changed before BREADY");
  }
  if (r_seen_) {
    tb_.check(dut->s_axil_rvalid && dut->s_axil_rresp == r_seen_resp_ &&
                  dut->s_axil_rdata == r_seen_data_,
              "s_axil RVALID dropped or R payload changed before RREADY");
  }
  if (dut->s_axil_bvalid)
    tb_.check(write_.active && write_.aw_done && write_.w_done,
              "s_axil BVALID without a completed AW and W");
  if (dut->s_axil_rvalid)
    tb_.check(read_.active && read_.ar_done, "s_axil RVALID without an AR");

  // write channels
  if (dut->s_axil_bvalid && write_.active && !write_.resp_cycle) write_.resp_cycle = cycle;
  if (dut->s_axil_awvalid && dut->s_axil_awready) {
    write_.aw_done = true;
    write_.accept_cycle = cycle;
  }
  if (dut->s_axil_wvalid && dut->s_axil_wready) {
    write_.w_done = true;
    write_.data_cycle = cycle;
  }
  if (write_.active && !write_.aw_done && write_.aw_delay > 0)
    --write_.aw_delay;
  if (write_.active && !write_.w_done && write_.w_delay > 0) --write_.w_delay;
  b_seen_ = dut->s_axil_bvalid && !dut->s_axil_bready;
  b_seen_resp_ = dut->s_axil_bresp;
  if (dut->s_axil_bvalid && dut->s_axil_bready) {
    write_.resp = dut->s_axil_bresp;
    write_.active = false;
  } else if (write_.active && write_.b_delay > 0 && dut->s_axil_bvalid) {
    --write_.b_delay;
  }

  // read channels
  if (dut->s_axil_rvalid && read_.active && !read_.resp_cycle) read_.resp_cycle = cycle;
  if (dut->s_axil_arvalid && dut->s_axil_arready) {
    read_.ar_done = true;
    read_.accept_cycle = cycle;
  }
  if (read_.active && !read_.ar_done && read_.ar_delay > 0) --read_.ar_delay;
  r_seen_ = dut->s_axil_rvalid && !dut->s_axil_rready;
  r_seen_resp_ = dut->s_axil_rresp;
  r_seen_data_ = dut->s_axil_rdata;
  if (dut->s_axil_rvalid && dut->s_axil_rready) {
    read_.resp = dut->s_axil_rresp;
    read_.data = dut->s_axil_rdata;
    read_.active = false;
  } else if (read_.active && read_.r_delay > 0 && dut->s_axil_rvalid) {
    --read_.r_delay;
  }
}

void AxilMaster::on_reset() {
  if (write_.active) write_.resp = RESP_RESET;
  if (read_.active) read_.resp = RESP_RESET;
  write_.active = false;
  read_.active = false;
  b_seen_ = false;
  r_seen_ = false;
}

int AxilMaster::write(uint32_t address, uint32_t data, uint8_t strobe) {
  tb_.step((int)tb_.uniform(0, idle_max));
  start_write(address, data, strobe);
  while (write_.active) tb_.step();
  return write_.resp;
}

uint32_t AxilMaster::read(uint32_t address, int* resp) {
  tb_.step((int)tb_.uniform(0, idle_max));
  start_read(address);
  while (read_.active) tb_.step();
  if (resp) *resp = read_.resp;
  return read_.data;
}

void AxilMaster::wr(uint32_t address, uint32_t data) {
  const int resp = write(address, data);
  tb_.check(resp == RESP_OKAY,
            format("register write 0x%03x = 0x%08x answered %d, expected OKAY",
                   address, data, resp));
}

uint32_t AxilMaster::rd(uint32_t address) {
  int resp = 0;
  const uint32_t data = read(address, &resp);
  tb_.check(resp == RESP_OKAY,
            format("register read 0x%03x answered %d, expected OKAY", address,
                   resp));
  return data;
}

// ---------------------------------------------------------------- memory

uint8_t AxiMemory::byte(uint32_t address) const {
  auto page = pages_.find(address >> 12);
  if (page == pages_.end()) return 0;
  return page->second[address & 0xFFF];
}

void AxiMemory::set_byte(uint32_t address, uint8_t value) {
  auto& page = pages_[address >> 12];
  if (page.empty()) page.assign(4096, 0);
  page[address & 0xFFF] = value;
}

void AxiMemory::write_bytes(uint32_t address,
                            const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i)
    set_byte(address + (uint32_t)i, bytes[i]);
}

void AxiMemory::fill(uint32_t address, uint32_t size, uint8_t value) {
  for (uint32_t i = 0; i < size; ++i) set_byte(address + i, value);
}

uint32_t AxiMemory::word(uint32_t address) const {
  return byte(address) | byte(address + 1) << 8 | byte(address + 2) << 16 |
         (uint32_t)byte(address + 3) << 24;
}

void AxiMemory::allow_writes(uint32_t base, uint32_t size, bool single_write) {
  for (auto it = regions_.begin(); it != regions_.end();) {
    if (it->base < base + size && base < it->base + it->size)
      it = regions_.erase(it);
    else
      ++it;
  }
  regions_.push_back(Region{base, size, single_write,
                            std::vector<uint8_t>(size, 0)});
}

AxiMemory::Region* AxiMemory::region_of(uint32_t address) {
  for (auto& region : regions_)
    if (address >= region.base && address - region.base < region.size)
      return &region;
  return nullptr;
}

int AxiMemory::write_count(uint32_t address) const {
  for (auto& region : regions_)
    if (address >= region.base && address - region.base < region.size)
      return region.count[address - region.base];
  return 0;
}

bool AxiMemory::chance(int percent) { return (int)tb_.memory_uniform(0, 99) < percent; }

// ---------------------------------------------------------------- freed input

void FreedInputs::release(uint32_t low, uint32_t high, const Owner& owner) {
  if (high <= low) return;

  // cut the older ranges that overlap
  auto it = ranges_.upper_bound(low);
  if (it != ranges_.begin() && std::prev(it)->second.high > low) --it;
  std::vector<std::pair<uint32_t, Range>> kept;
  while (it != ranges_.end() && it->first < high) {
    if (it->first < low) kept.emplace_back(it->first, Range{low, it->second.owner});
    if (it->second.high > high) kept.emplace_back(high, Range{it->second.high, it->second.owner});
    it = ranges_.erase(it);
  }
  for (auto& piece : kept) ranges_.insert(piece);
  ranges_[low] = Range{high, owner};
}

const FreedInputs::Owner* FreedInputs::find(uint32_t address) const {
  auto it = ranges_.upper_bound(address);
  if (it == ranges_.begin()) return nullptr;
  --it;
  return address < it->second.high ? &it->second.owner : nullptr;
}

void AxiMemory::check_freed(const char* what, uint32_t beat, uint64_t cycle) {
  if (!input_owner) return;
  ++freed_reads_checked;
  ++tb_.checks;
  const FreedInputs::Owner* owner = freed.find(beat);
  if (!owner || input_owner->in_flight(beat)) return;

  // Report the first read of each job's released input and let the run go
  // on, so that its other checks still run. The run fails at its end.
  ++freed_reads_failed;
  if (!freed_reported_.insert(owner->record_cycle).second) return;
  static const char* statuses[] = {"OK", "INVALID", "READ_ERROR", "WRITE_ERROR", "ABORTED"};
  tb_.defer(format("%s of 0x%08x on cycle %llu reads the %s of symbol %d of job seq %u, whose "
                  "%s record was written on cycle %llu and released that input",
                  what, beat, (unsigned long long)cycle, owner->kind, owner->symbol, owner->seq,
                  owner->status < 5 ? statuses[owner->status] : "unknown-status",
                  (unsigned long long)owner->record_cycle));
}

void AxiMemory::drive(Valy_top* dut) {
  const bool live = !tb_.in_reset();
  arready_ = live && !chance(wait_percent);
  awready_ = live && !chance(wait_percent) &&
             (!aw_waits_for_w || dut->m_axi_wvalid);
  // take W beats only once their burst's address is accepted, as AXI allows
  wready_ = live && !aw_queue_.empty() && !chance(wait_percent) &&
            !chance(w_stall_percent);

  // read data, held until taken
  if (!r_hold_) {
    rvalid_ = live && !reads_.empty() &&
              reads_.front().ready_cycle <= tb_.cycle && !chance(wait_percent);
    if (rvalid_) {
      const ReadBurst& burst = reads_.front();
      const uint32_t beat = burst.address + 32u * burst.next;
      for (int w = 0; w < 8; ++w) dut->m_axi_rdata[w] = word(beat + 4 * w);
      dut->m_axi_rresp = read_resp ? read_resp(beat) : 0;
      dut->m_axi_rlast = burst.next == burst.beats - 1;
    }
  }
  dut->m_axi_rvalid = rvalid_;
  dut->m_axi_rid = 0;

  // write responses, held until taken
  if (!b_hold_) {
    bvalid_ = live && !b_queue_.empty() && tb_.cycle >= b_gate &&
              b_queue_.front().ready_cycle <= tb_.cycle && !chance(wait_percent);
    if (bvalid_) dut->m_axi_bresp = b_queue_.front().resp;
  }
  dut->m_axi_bvalid = bvalid_;
  dut->m_axi_bid = 0;

  dut->m_axi_arready = arready_;
  dut->m_axi_awready = awready_;
  dut->m_axi_wready = wready_;
}

void AxiMemory::check_burst(const char* channel, uint32_t id,
                            uint32_t address, uint32_t len, uint32_t size,
                            uint32_t burst, uint32_t lock, uint32_t cache,
                            uint32_t prot, uint32_t qos) {
  tb_.check(id == 0, format("%s ID %u, expected 0", channel, id));
  tb_.check(burst == 1, format("%s burst type %u, expected INCR", channel,
                               burst));
  tb_.check(size == 5, format("%s size %u, expected 5 (32 bytes)", channel,
                              size));
  tb_.check(len <= 15, format("%s length %u beats, limit 16", channel,
                              len + 1));
  tb_.check((address & 31) == 0,
            format("%s address 0x%08x not 32-byte aligned", channel, address));
  tb_.check((address & 0xFFF) + 32 * (len + 1) <= 4096,
            format("%s burst at 0x%08x of %u beats crosses 4 KB", channel,
                   address, len + 1));
  tb_.check(lock == 0 && prot == 0 && qos == 0,
            format("%s LOCK %u PROT %u QOS %u, expected 0", channel, lock,
                   prot, qos));
  tb_.check(cache == 3, format("%s CACHE 0x%x, expected 0x3", channel, cache));
}

void AxiMemory::sample(Valy_top* dut, uint64_t cycle, bool checks_on) {
  // master holds requests until taken, with every field of the payload
  const uint32_t ar_now[9] = {dut->m_axi_araddr,  dut->m_axi_arlen,   dut->m_axi_arid,
                              dut->m_axi_arsize,  dut->m_axi_arburst, dut->m_axi_arlock,
                              dut->m_axi_arcache, dut->m_axi_arprot,  dut->m_axi_arqos};
  const uint32_t aw_now[9] = {dut->m_axi_awaddr,  dut->m_axi_awlen,   dut->m_axi_awid,
                              dut->m_axi_awsize,  dut->m_axi_awburst, dut->m_axi_awlock,
                              dut->m_axi_awcache, dut->m_axi_awprot,  dut->m_axi_awqos};
  uint32_t w_now[10];
  for (int w = 0; w < 8; ++w) w_now[w] = dut->m_axi_wdata[w];
  w_now[8] = dut->m_axi_wstrb;
  w_now[9] = dut->m_axi_wlast;
  if (ar_pending_)
    tb_.check(dut->m_axi_arvalid && std::equal(ar_now, ar_now + 9, ar_held_),
              "m_axi ARVALID dropped or AR payload changed before ARREADY");
  if (aw_pending_)
    tb_.check(dut->m_axi_awvalid && std::equal(aw_now, aw_now + 9, aw_held_),
              "m_axi AWVALID dropped or AW payload changed before AWREADY");
  if (w_pending_)
    tb_.check(dut->m_axi_wvalid && std::equal(w_now, w_now + 10, w_held_),
              "m_axi WVALID dropped or WDATA, WSTRB or WLAST changed before WREADY");
  ar_pending_ = dut->m_axi_arvalid && !arready_;
  aw_pending_ = dut->m_axi_awvalid && !awready_;
  w_pending_ = dut->m_axi_wvalid && !wready_;
  std::copy(ar_now, ar_now + 9, ar_held_);
  std::copy(aw_now, aw_now + 9, aw_held_);
  std::copy(w_now, w_now + 10, w_held_);

  // A closed clock gate may hold RREADY and BREADY low, so they are checked
  // only while a burst is outstanding.
  if (checks_on) {
    if (!reads_.empty())
      tb_.check(dut->m_axi_rready, "m_axi RREADY low with a read burst outstanding");
    if (writes_outstanding_ > 0)
      tb_.check(dut->m_axi_bready, "m_axi BREADY low with a write response outstanding");
  }

  // read address
  if (dut->m_axi_arvalid && arready_) {
    check_burst("AR", dut->m_axi_arid, dut->m_axi_araddr, dut->m_axi_arlen,
                dut->m_axi_arsize, dut->m_axi_arburst, dut->m_axi_arlock,
                dut->m_axi_arcache, dut->m_axi_arprot, dut->m_axi_arqos);
    tb_.check(reads_.size() < 16, "more than 16 read bursts outstanding");
    for (uint32_t i = 0; i <= dut->m_axi_arlen; ++i)
      check_freed("AR burst beat", dut->m_axi_araddr + 32 * i, cycle);
      reads_.push_back(ReadBurst{
        dut->m_axi_araddr, (int)dut->m_axi_arlen + 1, 0,
        cycle + tb_.memory_uniform(read_latency_min, read_latency_max)});
      for (auto& hook : read_address_hooks)
      hook(dut->m_axi_araddr, (int)dut->m_axi_arlen + 1, cycle);
  }

  // read data
  r_hold_ = rvalid_ && !dut->m_axi_rready;
  if (rvalid_ && dut->m_axi_rready) {
    ReadBurst& burst = reads_.front();
    const uint32_t beat = burst.address + 32u * burst.next;
    ++read_beats;
    check_freed("R beat", beat, cycle);
    for (auto& hook : read_beat_hooks) hook(beat, cycle);
    if (++burst.next == burst.beats) reads_.pop_front();
  }

  // write address
  if (dut->m_axi_awvalid && awready_) {
    check_burst("AW", dut->m_axi_awid, dut->m_axi_awaddr, dut->m_axi_awlen,
                dut->m_axi_awsize, dut->m_axi_awburst, dut->m_axi_awlock,
                dut->m_axi_awcache, dut->m_axi_awprot, dut->m_axi_awqos);
    tb_.check(writes_outstanding_ < 16, "more than 16 write bursts outstanding");
    ++writes_outstanding_;
    aw_queue_.push_back(
        WriteBurst{dut->m_axi_awaddr, (int)dut->m_axi_awlen + 1, 0});
    for (auto& hook : write_address_hooks)
      hook(dut->m_axi_awaddr, (int)dut->m_axi_awlen + 1, cycle);
  }

  // write data
  if (dut->m_axi_wvalid) {
    // an AW accepted in this same cycle is already queued
    tb_.check(!aw_queue_.empty() || dut->m_axi_awvalid,
              "m_axi WVALID before the AWVALID of its burst");
  }
  if (dut->m_axi_wvalid && wready_) {
    WriteBurst& burst = aw_queue_.front();
    const uint32_t beat = burst.address + 32u * burst.next;
    const uint32_t strobe = dut->m_axi_wstrb;
    for (int b = 0; b < 32; ++b) {
      if (!(strobe >> b & 1)) continue;
      const uint32_t address = beat + b;
      Region* region = region_of(address);
      tb_.check(region != nullptr,
                format("write strobe outside the LLR streams and records at "
                       "0x%08x",
                       address));
      uint8_t& count = region->count[address - region->base];
      if (count < 255) ++count;
      tb_.check(!region->single_write || count == 1,
                format("LLR byte at 0x%08x written %d times", address, count));
      set_byte(address, (uint8_t)(dut->m_axi_wdata[b / 4] >> (8 * (b % 4))));
    }
    ++write_beats;
    if (input_owner) input_owner->beat_written(beat, strobe, cycle);
    for (auto& hook : write_beat_hooks) hook(beat, strobe, cycle);
    const bool last = burst.next == burst.beats - 1;
    tb_.check(dut->m_axi_wlast == last,
              format("WLAST %d on beat %d of a %d-beat burst at 0x%08x",
                     dut->m_axi_wlast, burst.next + 1, burst.beats,
                     burst.address));
    if (++burst.next == burst.beats) {
      const int resp = write_resp ? write_resp(burst.address) : 0;
          b_queue_.push_back(
          Resp{burst.address, burst.beats, resp,
               cycle + tb_.memory_uniform(b_latency_min, b_latency_max)});
          aw_queue_.pop_front();
    }
  }

  // write response
  b_hold_ = bvalid_ && !dut->m_axi_bready;
  if (bvalid_ && dut->m_axi_bready) {
    const Resp resp = b_queue_.front();
    b_queue_.pop_front();
    --writes_outstanding_;
    ++bresp_count;
    last_write_resp_cycle = cycle;
    for (auto& hook : write_resp_hooks)
      hook(resp.address, resp.beats, resp.resp, cycle);
  }
}

void AxiMemory::on_reset() {
  // The interconnect side resets with the block and memory keeps its contents.
  reads_.clear();
  aw_queue_.clear();
  b_queue_.clear();
  writes_outstanding_ = 0;
  arready_ = awready_ = wready_ = rvalid_ = bvalid_ = false;
  r_hold_ = b_hold_ = false;
  ar_pending_ = aw_pending_ = w_pending_ = false;
}

}  // namespace tb

// Called by the bound checkers' final blocks when ALY_ACTIVITY is defined. A
// second report of a unit replaces the first.
extern "C" void aly_activity_report(const char* unit, unsigned long long enable_bits,
                                    unsigned long long flop_bits) {
  tb::Activity& activity = tb::activity_reports()[unit];
  activity.enable_bits = enable_bits;
  activity.flop_bits = flop_bits;
  ++activity.reports;
}
