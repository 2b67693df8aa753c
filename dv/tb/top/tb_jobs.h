// Jobs, memory images and the software driver

#ifndef TB_JOBS_H
#define TB_JOBS_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "aly_model.h"
#include "aly_regs.h"
#include "tb_env.h"

namespace tb {

struct JobSpec {
  bool dfts = false;
  bool linear = false;
  bool seed = false;
  bool two_cw = false;
  bool paced = false;
  int layers = 1;
  int kbest = 0;  // descriptor code
  int gran = 0;   // descriptor code
  int mod0 = 0, mod1 = 0;
  int scale = 0x10;
  int prb = 1;
  int symbols = 1;
  uint16_t tag = 0;
  bool channel_reuse = false;
};

struct RandomJobOptions {
  bool allow_dfts = false;
  bool allow_paced = false;
  int prb_max = 8;
  int symbols_max = 3;
  int corner_percent = 10;
};

// spec-rule helpers
int subcarriers(const JobSpec& spec);
int gran_size(int code);
int bits_per_symbol(int mod);
int codeword_layers(const JobSpec& spec, int codeword);
uint32_t llr_stream_bytes(const JobSpec& spec, int codeword);
bool ends_mid_beat(const JobSpec& spec);
int layer_modulation(const JobSpec& spec, int layer);
bool dfts_size_ok(int m);
uint8_t expected_field(const Build& build, const std::array<uint32_t, 8>& d);
std::array<uint32_t, 8> encode(const JobSpec& spec);
std::string describe(const JobSpec& spec);

// the header, RE and channel bytes that a descriptor names, one entry per
// symbol and buffer, rounded out to whole beats
struct InputRange {
  uint32_t low, high;
  const char* kind;
  int symbol;
};
std::vector<InputRange> input_ranges(const Build& build, const std::array<uint32_t, 8>& desc);

struct Job {
  JobSpec spec;
  std::array<uint32_t, 8> desc{};
  uint32_t seq = 0;
  unsigned slot = 0;
  uint8_t invalid_field = 0;
  uint32_t re_bytes_per_symbol = 0;
  // paced RE records and their bytes, written at air time
  std::vector<std::pair<uint32_t, std::vector<uint8_t>>> paced_records;
  bool expect_write_error = false;
  uint64_t record_cycle = 0;  // first W beat of its record, zero before
};

// bump allocator for job buffers
class Allocator {
 public:
  explicit Allocator(uint32_t base) : next_(base) {}
  uint32_t take(uint32_t size, Tb& tb, bool jitter = true);

 private:
  uint32_t next_;
};

// build a job's descriptor and memory image and register its LLR streams
Job make_job(Tb& tb, Allocator& allocator, const JobSpec& spec,
             int corner_percent = 10);
JobSpec random_spec(Tb& tb, const RandomJobOptions& options);

// software side of the ring and completion ring
class Driver : public InputOwner {
 public:
  Driver(Tb& tb, uint32_t comp_base);
  ~Driver() override;
  Driver(const Driver&) = delete;
  Driver& operator=(const Driver&) = delete;

  // freed-buffer check: a record releases its job's input
  void beat_written(uint32_t beat, uint32_t strobe, uint64_t cycle) override;
  bool in_flight(uint32_t address) const override;
  int inputs_released = 0;

  void start(bool enable = true);
  void submit(std::vector<Job>& jobs);
  void submit(Job& job) {
    std::vector<Job> one{job};
    submit(one);
  }

  // consume acknowledged records and return how many were checked
  int service(uint32_t max_records = 64);
  void run_until_idle(uint64_t limit);

  // expected record and LLRs for a job
  void check_job(const Job& job, const uint32_t record[8]);

  // whether an address lies in the completion ring
  bool in_ring(uint32_t address) const {
    return address >= comp_base && address - comp_base < ALY_RING_ENTRIES * 32;
  }
  // the pending job whose LLR streams hold an address, counting each stream
  // to its end or, with whole_beats, to the end of its last 32-byte beat
  const Job* llr_owner(uint32_t address, bool whole_beats = false) const;

  std::function<bool(uint32_t beat)> beat_error;
  std::function<void(const Job& job, const uint32_t record[8])> on_record;
  aly_model::RegisterState registers;
  std::deque<Job> pending;
  uint32_t tail = 0, comp_rd = 0, next_seq = 0;
  uint32_t comp_base;
  uint64_t record_acks = 0;
  int checked = 0;
  int llr_bytes_checked = 0;
  std::set<std::string> covered;
  bool clear_done = true;
  bool abort_mode = false;

 private:
  Tb& tb_;
  InputOwner* previous_owner_;
};

// RE records written at air time, with credit given as they arrive
class Pacer {
 public:
  explicit Pacer(Tb& tb) : tb_(tb) {}

  void add_job(const Job& job, const std::vector<uint64_t>& arrival_cycles);
  void install();
  // one step of the software loop: give credit, consume records or wait
  void pump(Driver& driver);
  bool finished() const { return next_ == arrivals_.size(); }
  uint64_t credited() const { return credited_; }
  uint64_t arrival_cycle(size_t record) const { return arrivals_[record].cycle; }

  int staging_depth = 0;  // in beats, zero leaves the lag unchecked
  uint64_t max_lag = 0;

 private:
  struct Arrival {
    uint64_t cycle;
    uint32_t address;
    const std::vector<uint8_t>* bytes;
  };
  Tb& tb_;
  std::vector<Arrival> arrivals_;
  size_t next_ = 0;
  std::map<uint32_t, uint64_t> beat_last_record_;
  std::map<uint32_t, uint64_t> beat_order_;
  uint64_t beats_arrived_ = 0;
  uint32_t credit_due_ = 0;
  uint64_t credited_ = 0;
};

aly_model::BuildConfig model_build(const Build& build);

}  // namespace tb

#endif
