// Top-level testbench environment

#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "Valy_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

struct Build {
  int layers = TB_NUM_LAYERS;
  int antennas = TB_NUM_ANTENNAS;
  int engines = TB_NUM_ENGINES;
  int kbest_max = TB_KBEST_MAX;
  int prb_limit = TB_PRB_LIMIT;
  bool dfts = TB_DFTS_EN != 0;
  int record_bytes() const { return 4 * antennas; }
};

class Failure : public std::runtime_error {
 public:
  explicit Failure(const std::string& what) : std::runtime_error(what) {}
};

std::string format(const char* fmt, ...);

class Tb;

// AXI4-Lite master on s_axil
class AxilMaster {
 public:
  enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_RESET = 0x100 };

  explicit AxilMaster(Tb& tb) : tb_(tb) {}

  void start_write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  void start_read(uint32_t address);
  bool write_busy() const { return write_.active; }
  bool read_busy() const { return read_.active; }
  int write_resp() const { return write_.resp; }
  int read_resp() const { return read_.resp; }
  uint32_t read_data() const { return read_.data; }
  uint64_t write_accept_cycle() const { return write_.accept_cycle; }
  uint64_t write_data_cycle() const { return write_.data_cycle; }
  // first cycle with BVALID high, the first with the write in effect
  uint64_t write_resp_cycle() const { return write_.resp_cycle; }
  uint64_t read_accept_cycle() const { return read_.accept_cycle; }
  // first cycle with RVALID high for the last read
  uint64_t read_resp_cycle() const { return read_.resp_cycle; }

  int write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  uint32_t read(uint32_t address, int* resp = nullptr);

  // write and read that must answer OKAY
  void wr(uint32_t address, uint32_t data);
  uint32_t rd(uint32_t address);

  int idle_max = 3;

  void drive(Valy_top* dut);
  void sample(Valy_top* dut, uint64_t cycle);
  void on_reset();

 private:
  struct Write {
    bool active = false;
    uint32_t address = 0, data = 0;
    uint8_t strobe = 0xF;
    int aw_delay = 0, w_delay = 0, b_delay = 0;
    bool aw_done = false, w_done = false;
    int resp = 0;
    uint64_t accept_cycle = 0, data_cycle = 0, resp_cycle = 0;
  };
  struct Read {
    bool active = false;
    uint32_t address = 0;
    int ar_delay = 0, r_delay = 0;
    bool ar_done = false;
    int resp = 0;
    uint32_t data = 0;
    uint64_t accept_cycle = 0, resp_cycle = 0;
  };
  Tb& tb_;
  Write write_;
  Read read_;
  bool b_seen_ = false, r_seen_ = false;
  uint32_t r_seen_data_ = 0;
  int b_seen_resp_ = 0, r_seen_resp_ = 0;
};

// Input buffers of jobs whose completion records have been written, each
// with the job that released it. A newer release of a byte replaces the
// older one.
class FreedInputs {
 public:
  struct Owner {
    uint32_t seq = 0;
    uint32_t status = 0;
    uint64_t record_cycle = 0;
    const char* kind = "";
    int symbol = 0;
  };
  void release(uint32_t low, uint32_t high, const Owner& owner);
  const Owner* find(uint32_t address) const;
  size_t ranges() const { return ranges_.size(); }

 private:
  struct Range {
    uint32_t high;
    Owner owner;
  };
  std::map<uint32_t, Range> ranges_;  // by low address, disjoint
};

// The side that knows the jobs: it is told of every W beat, releases the
// input of a job whose record the beat writes, and says which bytes a job
// still in flight names.
class InputOwner {
 public:
  virtual ~InputOwner() = default;
  virtual void beat_written(uint32_t beat, uint32_t strobe, uint64_t cycle) = 0;
  virtual bool in_flight(uint32_t address) const = 0;
};

// sparse byte memory and AXI4 slave on m_axi
class AxiMemory {
 public:
  explicit AxiMemory(Tb& tb) : tb_(tb) {}

  // contents
  uint8_t byte(uint32_t address) const;
  void set_byte(uint32_t address, uint8_t value);
  void write_bytes(uint32_t address, const std::vector<uint8_t>& bytes);
  void fill(uint32_t address, uint32_t size, uint8_t value);
  uint32_t word(uint32_t address) const;

  // regions that LLR streams and records may strobe
  void allow_writes(uint32_t base, uint32_t size, bool single_write);
  void clear_write_regions() { regions_.clear(); }
  int write_count(uint32_t address) const;

  // settings
  int wait_percent = 0;
  int read_latency_min = 2, read_latency_max = 20;
  int b_latency_min = 1, b_latency_max = 12;
  int w_stall_percent = 0;
  uint64_t b_gate = 0;  // no write response before this cycle
  bool aw_waits_for_w = false;  // AWREADY only while WVALID is high
  std::function<int(uint32_t beat_address)> read_resp;
  std::function<int(uint32_t burst_address)> write_resp;
  std::vector<std::function<void(uint32_t beat_address, uint64_t cycle)>>
      read_beat_hooks;
  std::vector<std::function<void(uint32_t burst_address, int beats,
                                 uint64_t cycle)>>
      read_address_hooks;
  std::vector<std::function<void(uint32_t burst_address, int beats, int resp,
                                 uint64_t cycle)>>
      write_resp_hooks;
  std::vector<std::function<void(uint32_t burst_address, int beats,
                                 uint64_t cycle)>>
      write_address_hooks;
  std::vector<std::function<void(uint32_t beat_address, uint32_t strobe,
                                 uint64_t cycle)>>
      write_beat_hooks;

  // freed-buffer check, fed by the driver
  InputOwner* input_owner = nullptr;
  FreedInputs freed;
  uint64_t freed_reads_checked = 0, freed_reads_failed = 0;

  // statistics
  uint64_t read_beats = 0, write_beats = 0, bresp_count = 0;
  uint64_t last_write_resp_cycle = 0;
  int reads_outstanding() const { return (int)reads_.size(); }
  int writes_outstanding() const { return writes_outstanding_; }
  bool response_waiting() const { return !b_queue_.empty(); }

  void drive(Valy_top* dut);
  void sample(Valy_top* dut, uint64_t cycle, bool checks_on);
  void on_reset();

 private:
  struct ReadBurst {
    uint32_t address;
    int beats;
    int next = 0;
    uint64_t ready_cycle;
  };
  struct WriteBurst {
    uint32_t address;
    int beats;
    int next = 0;
  };
  struct Resp {
    uint32_t address;
    int beats;
    int resp;
    uint64_t ready_cycle;
  };
  struct Region {
    uint32_t base, size;
    bool single_write;
    std::vector<uint8_t> count;
  };

  void check_burst(const char* channel, uint32_t id, uint32_t address,
                   uint32_t len, uint32_t size, uint32_t burst, uint32_t lock,
                   uint32_t cache, uint32_t prot, uint32_t qos);
  Region* region_of(uint32_t address);
  bool chance(int percent);
  void check_freed(const char* what, uint32_t beat, uint64_t cycle);

  Tb& tb_;
  std::unordered_map<uint32_t, std::vector<uint8_t>> pages_;
  std::vector<Region> regions_;
  std::set<uint64_t> freed_reported_;  // record cycles of the jobs reported
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<Resp> b_queue_;
  int writes_outstanding_ = 0;
  bool arready_ = false, awready_ = false, wready_ = false;
  bool rvalid_ = false, bvalid_ = false;
  bool r_hold_ = false, b_hold_ = false;
  bool ar_pending_ = false, aw_pending_ = false, w_pending_ = false;
  uint32_t ar_held_[9] = {}, aw_held_[9] = {}, w_held_[10] = {};
};

// enable counts that a bound checker reports from its final block
struct Activity {
  uint64_t enable_bits = 0;
  uint64_t flop_bits = 0;
  int reports = 0;
};
std::map<std::string, Activity>& activity_reports();

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t budget = 2000000;
  int wait_percent = -1;  // overrides a measurement's wait states
  int64_t pattern = -1;   // seeds the memory timing apart from the test
  int rate_percent = 100; // scales the rate that perf_rate_ tests require
  bool verbose = false;
};

class Tb {
 public:
  Tb(VerilatedContext* context, const Options& options);
  ~Tb();

  Build build;
  Options options;
  std::mt19937_64 rng;

  // The memory model draws its wait states and latencies through
  // memory_uniform, from pattern_rng if +pattern= gave one. Otherwise they
  // come from rng, as the test's own draws do.
  std::unique_ptr<std::mt19937_64> pattern_rng;

  uint64_t cycle = 0;
  std::unique_ptr<Valy_top> dut;
  AxilMaster axil;
  AxiMemory mem;
  std::vector<std::function<void()>> cycle_hooks;
  int checks = 0;
  bool test_en = false;  // driven on every cycle after the first reset

  // run the design's final blocks once, so bound checkers report
  void finish();

  void step(int cycles = 1);
  void reset(int low_cycles);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_n_; }
  bool port_live() const { return rst_n_ && cycles_since_release_ >= 2; }
  uint64_t cycles_since_release() const { return cycles_since_release_; }

  [[noreturn]] void fail(const std::string& message);
  // a data mismatch that lets the run go on and fails it at the end
  void defer(const std::string& message);
  std::string deferred;
  int deferred_count = 0;
  void check(bool condition, const std::string& message) {
    ++checks;
    if (!condition) fail(message);
  }
  void note(const std::string& message);

  uint64_t uniform(uint64_t low, uint64_t high);
  uint64_t memory_uniform(uint64_t low, uint64_t high);
  bool chance(int percent) { return (int)uniform(0, 99) < percent; }

  // run until predicate holds or the limit is reached
  bool wait_for(const std::function<bool()>& predicate, uint64_t limit);

 private:
  void check_reset_outputs();
  void dump();

  VerilatedContext* context_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  bool finished_ = false;
  bool rst_n_ = false;
  uint64_t cycles_since_release_ = 0;
};

}  // namespace tb

#endif
