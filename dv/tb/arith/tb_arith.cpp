// aly_rsqrt and aly_recip testbench

#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

#include "Vtb_arith_top.h"
#include "aly_arith.h"
#include "tb_unit.h"

namespace {

constexpr int kRsqrtLatency = 5;
constexpr int kRecipLatency = 4;
constexpr uint64_t kRsqrtMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kRecipMask = (uint64_t(1) << 32) - 1;

// relative error limit of the numerical specification
const double kErrorLimit = std::ldexp(1.0, -13);

struct Input {
  bool valid = false;
  uint64_t value = 0;
};

class ArithBench {
 public:
  ArithBench(int argc, char** argv) : unit_(argc, argv) {}

  int run() {
    unit_.set_budget(200000);
    return unit_.run({
        {"arith_table", [this] { test_table(); }},
        {"arith_random", [this] { test_random(); }},
        {"arith_reset", [this] { test_reset(); }},
    });
  }

 private:
  Vtb_arith_top& top() { return unit_.top(); }

  // Every rsqrt index at every even shift that can reach it, and every recip
  // index at every shift, each at both bucket edges and one value inside.
  void test_table() {
    std::vector<uint64_t> rsqrt_inputs;
    for (int shift = 0; shift <= 38; shift += 2) {
      for (int index = 0; index < 96; ++index) {
        const uint64_t low_u = uint64_t(index + 32) << 33;
        const uint64_t high_u = uint64_t(index + 33) << 33;
        const uint64_t low = (low_u + (uint64_t(1) << shift) - 1) >> shift;
        const uint64_t high = ((high_u + (uint64_t(1) << shift) - 1) >> shift) - 1;
        if (low > high) continue;
        rsqrt_inputs.push_back(low);
        rsqrt_inputs.push_back(high);
        rsqrt_inputs.push_back(uint64_t(unit_.range(int64_t(low), int64_t(high))));
      }
    }
    std::vector<uint64_t> recip_inputs;
    for (int shift = 0; shift <= 31; ++shift) {
      for (int index = 0; index < 64; ++index) {
        const uint64_t low_u = uint64_t(index + 64) << 25;
        const uint64_t high_u = uint64_t(index + 65) << 25;
        const uint64_t low = (low_u + (uint64_t(1) << shift) - 1) >> shift;
        const uint64_t high = ((high_u + (uint64_t(1) << shift) - 1) >> shift) - 1;
        if (low > high) continue;
        recip_inputs.push_back(low);
        recip_inputs.push_back(high);
        recip_inputs.push_back(uint64_t(unit_.range(int64_t(low), int64_t(high))));
      }
    }
    unit_.note("table sweep: %zu rsqrt and %zu recip inputs, one per cycle",
               rsqrt_inputs.size(), recip_inputs.size());
    stream(rsqrt_inputs, recip_inputs, 0.0);
    report_errors();
  }

  // random inputs, log-uniform and uniform, with random gaps
  void test_random() {
    std::vector<uint64_t> rsqrt_inputs = {0, 1, 2, 3, 4, kRsqrtMask, kRsqrtMask - 1};
    std::vector<uint64_t> recip_inputs = {0, 1, 2, 3, kRecipMask, kRecipMask - 1};
    for (int bit = 2; bit < 40; bit += 2) {
      rsqrt_inputs.push_back((uint64_t(1) << bit) - 1);
      rsqrt_inputs.push_back(uint64_t(1) << bit);
    }
    for (int bit = 1; bit < 32; ++bit) {
      recip_inputs.push_back((uint64_t(1) << bit) - 1);
      recip_inputs.push_back(uint64_t(1) << bit);
    }
    for (int i = 0; i < 20000; ++i) {
      const int rsqrt_bits = int(unit_.range(1, 40));
      const int recip_bits = int(unit_.range(1, 32));
      rsqrt_inputs.push_back(unit_.chance(0.5)
                                 ? uint64_t(unit_.random()()) & kRsqrtMask
                                 : uint64_t(unit_.random()()) >> (64 - rsqrt_bits));
      recip_inputs.push_back(unit_.chance(0.5)
                                 ? uint64_t(unit_.random()()) & kRecipMask
                                 : uint64_t(unit_.random()()) >> (64 - recip_bits));
    }
    unit_.note("random: %zu rsqrt and %zu recip inputs with gaps", rsqrt_inputs.size(),
               recip_inputs.size());
    stream(rsqrt_inputs, recip_inputs, 0.3);
    report_errors();
  }

  // reset with inputs in flight, then a valid input in the first cycle after
  void test_reset() {
    for (int round = 0; round < 20; ++round) {
      std::vector<uint64_t> rsqrt_inputs;
      std::vector<uint64_t> recip_inputs;
      for (int i = 0; i < 40; ++i) {
        rsqrt_inputs.push_back(uint64_t(unit_.random()()) & kRsqrtMask);
        recip_inputs.push_back(uint64_t(unit_.random()()) & kRecipMask);
      }
      stream(rsqrt_inputs, recip_inputs, 0.2, int(unit_.range(1, 30)));
      if (unit_.stopped()) return;
    }
    unit_.note("20 resets in mid-stream done");
    report_errors();
  }

  // Drive both blocks, compare every output, and optionally assert reset
  // after reset_after cycles with inputs still in the pipeline.
  void stream(const std::vector<uint64_t>& rsqrt_inputs,
              const std::vector<uint64_t>& recip_inputs, double gap, int reset_after = -1) {
    unit_.reset(int(unit_.range(2, 6)));
    std::deque<Input> rsqrt_history(kRsqrtLatency);
    std::deque<Input> recip_history(kRecipLatency);
    size_t rsqrt_next = 0;
    size_t recip_next = 0;
    int cycles = 0;
    int drain = 0;
    while (!unit_.stopped()) {
      if (reset_after >= 0 && cycles == reset_after) {
        // Pulse reset while both pipelines hold inputs. Nothing sampled
        // before it may come out afterwards.
        top().rsqrt_in_valid = 0;
        top().recip_in_valid = 0;
        unit_.reset(int(unit_.range(1, 3)));
        for (auto& entry : rsqrt_history) entry = Input();
        for (auto& entry : recip_history) entry = Input();
        reset_after = -1;
      }
      const bool done = rsqrt_next >= rsqrt_inputs.size() && recip_next >= recip_inputs.size();
      if (done && ++drain > kRsqrtLatency + 2) break;

      Input rsqrt_in;
      if (rsqrt_next < rsqrt_inputs.size() && !unit_.chance(gap))
        rsqrt_in = {true, rsqrt_inputs[rsqrt_next++]};
      Input recip_in;
      if (recip_next < recip_inputs.size() && !unit_.chance(gap))
        recip_in = {true, recip_inputs[recip_next++]};
      top().rsqrt_in_valid = rsqrt_in.valid;
      top().rsqrt_in_value = rsqrt_in.valid ? rsqrt_in.value : uint64_t(unit_.random()()) & kRsqrtMask;
      top().recip_in_valid = recip_in.valid;
      top().recip_in_value = recip_in.valid ? recip_in.value : uint32_t(unit_.random()());
      unit_.eval();

      check_rsqrt(rsqrt_history.front());
      check_recip(recip_history.front());
      rsqrt_history.pop_front();
      rsqrt_history.push_back(rsqrt_in);
      recip_history.pop_front();
      recip_history.push_back(recip_in);
      unit_.tick();
      ++cycles;
    }
    top().rsqrt_in_valid = 0;
    top().recip_in_valid = 0;
  }

  void check_rsqrt(const Input& expected) {
    const bool valid = top().rsqrt_out_valid;
    if (!unit_.check(valid == expected.valid, "rsqrt out_valid %d, expected %d (latency %d)",
                     valid, expected.valid, kRsqrtLatency) ||
        !valid)
      return;
    const auto model = aly_model::rsqrt_bits(expected.value);
    const int64_t mant = top().rsqrt_out_mant;
    const int exponent = int(int8_t(top().rsqrt_out_exp << 1)) >> 1;
    unit_.check(mant == model.mant && exponent == model.exp,
                "rsqrt X=0x%010llx: Y=%lld E=%d, model Y=%lld E=%d",
                (unsigned long long)expected.value, (long long)mant, exponent,
                (long long)model.mant, model.exp);
    unit_.check(mant >= 32768 && mant <= 65536, "rsqrt X=0x%010llx: Y=%lld outside [2^15, 2^16]",
                (unsigned long long)expected.value, (long long)mant);
    const double x = expected.value ? double(expected.value) : 1.0;
    const double error = std::fabs(std::ldexp(double(mant), -16 - exponent) * std::sqrt(x) - 1.0);
    rsqrt_error_ = std::max(rsqrt_error_, error);
    unit_.check(error < kErrorLimit, "rsqrt X=0x%010llx: relative error 2^%.2f",
                (unsigned long long)expected.value, std::log2(error));
    ++rsqrt_count_;
  }

  void check_recip(const Input& expected) {
    const bool valid = top().recip_out_valid;
    if (!unit_.check(valid == expected.valid, "recip out_valid %d, expected %d (latency %d)",
                     valid, expected.valid, kRecipLatency) ||
        !valid)
      return;
    const auto model = aly_model::recip_bits(expected.value);
    const int64_t mant = top().recip_out_mant;
    const int exponent = int(int8_t(top().recip_out_exp << 1)) >> 1;
    unit_.check(mant == model.mant && exponent == model.exp,
                "recip X=0x%08llx: Y=%lld E=%d, model Y=%lld E=%d",
                (unsigned long long)expected.value, (long long)mant, exponent,
                (long long)model.mant, model.exp);
    unit_.check(mant >= 65535 && mant <= 131072, "recip X=0x%08llx: Y=%lld outside [2^16-1, 2^17]",
                (unsigned long long)expected.value, (long long)mant);
    const double x = expected.value ? double(expected.value) : 1.0;
    const double error = std::fabs(std::ldexp(double(mant), -17 - exponent) * x - 1.0);
    recip_error_ = std::max(recip_error_, error);
    unit_.check(error < kErrorLimit, "recip X=0x%08llx: relative error 2^%.2f",
                (unsigned long long)expected.value, std::log2(error));
    ++recip_count_;
  }

  void report_errors() {
    unit_.note("checked %llu rsqrt and %llu recip outputs", (unsigned long long)rsqrt_count_,
               (unsigned long long)recip_count_);
    if (rsqrt_count_)
      unit_.note("RESULT largest relative error: rsqrt 2^%.2f, recip 2^%.2f",
                 std::log2(rsqrt_error_), std::log2(recip_error_));
  }

  tb::Unit<Vtb_arith_top> unit_;
  double rsqrt_error_ = 0.0;
  double recip_error_ = 0.0;
  uint64_t rsqrt_count_ = 0;
  uint64_t recip_count_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  ArithBench bench(argc, argv);
  return bench.run();
}
