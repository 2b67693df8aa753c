// Unit testbench harness

#ifndef TB_UNIT_H
#define TB_UNIT_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

// two's-complement value of the low width bits of a port word
inline int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1;
  return int32_t(value ^ sign) - int32_t(sign);
}

// Clock, reset, watchdog and check counting around one Verilated top. The
// design samples inputs on the rising edge, so the testbench sets its inputs
// after an edge and reads outputs before the next one.
template <typename Top>
class Unit {
 public:
  Unit(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Top(context_.get()));
    const char* arg = context_->commandArgsPlusMatch("seed=");
    if (arg && *arg) seed_ = std::strtoull(arg + 6, nullptr, 0);
    arg = context_->commandArgsPlusMatch("test=");
    if (arg && *arg) test_ = arg + 6;
    arg = context_->commandArgsPlusMatch("budget=");
    if (arg && *arg) budget_ = std::strtoull(arg + 8, nullptr, 0);
    arg = context_->commandArgsPlusMatch("dump=");
    if (arg && *arg) dump_path_ = arg + 6;
    random_.seed(seed_ * 0x9E3779B97F4A7C15ull + std::hash<std::string>()(test_));
  }

  ~Unit() { top_->final(); }

  Top& top() { return *top_; }
  std::mt19937_64& random() { return random_; }
  uint64_t seed() const { return seed_; }
  const std::string& test() const { return test_; }
  const std::string& dump_path() const { return dump_path_; }
  uint64_t cycle() const { return cycle_; }
  void set_budget(uint64_t cycles) {
    if (budget_ == 0) budget_ = cycles;
  }

  // uniform integer in [low, high]
  int64_t range(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(random_);
  }
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < probability;
  }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(random_); }

  // hold reset for a few cycles, then release it
  // Reset is raised first so that the asynchronous reset sees a falling
  // edge, also from a random initial state.
  void reset(int cycles) {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();

    // Count coverage from the first reset on, because the random state before
    // it reaches branches that no stimulus does.
#if VM_COVERAGE
    if (!reset_seen_) context_->coveragep()->zero();
#endif
    reset_seen_ = true;
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; ++i) tick();
    top_->rst_n = 1;
    top_->eval();
  }

  // one rising and one falling edge; false once the watchdog or an
  // assertion has fired
  bool tick() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (context_->gotError() && !assert_reported_) {
      assert_reported_ = true;
      fail("design assertion fired at cycle %llu", (unsigned long long)cycle_);
    }
    if (budget_ && cycle_ > budget_ && !watchdog_reported_) {
      watchdog_reported_ = true;
      fail("watchdog: more than %llu cycles", (unsigned long long)budget_);
    }
    return !watchdog_reported_ && !assert_reported_;
  }

  void eval() { top_->eval(); }

  bool check(bool condition, const char* format, ...) {
    ++checks_;
    if (condition) return true;
    va_list args;
    va_start(args, format);
    report(format, args);
    va_end(args);
    return false;
  }

  void fail(const char* format, ...) {
    ++checks_;
    va_list args;
    va_start(args, format);
    report(format, args);
    va_end(args);
  }

  void note(const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("[%8llu] ", (unsigned long long)cycle_);
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
  }

  int failures() const { return failures_; }
  bool stopped() const { return watchdog_reported_ || assert_reported_ || failures_ > 20; }

  // run the selected test and print the verdict
  int run(const std::map<std::string, std::function<void()>>& tests) {
    auto found = tests.find(test_);
    if (found == tests.end()) {
      std::printf("FAIL %s: unknown test\n", test_.c_str());
      for (const auto& entry : tests) std::printf("  %s\n", entry.first.c_str());
      return 2;
    }
    note("test %s seed %llu", test_.c_str(), (unsigned long long)seed_);
    found->second();
    if (checks_ == 0) fail("the test made no check");
    if (failures_ == 0) {
      std::printf("PASS %s seed %llu: %llu checks, %llu cycles\n", test_.c_str(),
                  (unsigned long long)seed_, (unsigned long long)checks_,
                  (unsigned long long)cycle_);
      write_coverage();
      return 0;
    }
    std::printf("FAIL %s seed %llu: %d failed checks\n", test_.c_str(),
                (unsigned long long)seed_, failures_);
    return 1;
  }

 private:
  // keep the coverage of a passing run only
  void write_coverage() {
#if VM_COVERAGE
    const char* arg = context_->commandArgsPlusMatch("coverage=");
    if (arg && *arg) context_->coveragep()->write(arg + 10);
#endif
  }

  void report(const char* format, va_list args) {
    ++failures_;
    if (failures_ > 20) return;
    std::printf("FAIL [%8llu] ", (unsigned long long)cycle_);
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  std::mt19937_64 random_;
  uint64_t seed_ = 1;
  uint64_t budget_ = 0;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  int failures_ = 0;
  bool watchdog_reported_ = false;
  bool assert_reported_ = false;
  bool reset_seen_ = false;
  std::string test_;
  std::string dump_path_;
};

}  // namespace tb

#endif
