// Top-level testbench entry point

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "tb_env.h"
#include "tb_tests.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

const std::map<std::string, void (*)(tb::Tb&)>& tests() {
  static const std::map<std::string, void (*)(tb::Tb&)> table = {
      {"reg_id", tb::test_reg_id},
      {"reg_reset_values", tb::test_reg_reset_values},
      {"reg_rw_fields", tb::test_reg_rw_fields},
      {"reg_bad_access", tb::test_reg_bad_access},
      {"reg_ring_window", tb::test_reg_ring_window},
      {"reg_ring_tail", tb::test_reg_ring_tail},
      {"reg_comp_rd", tb::test_reg_comp_rd},
      {"reg_irq", tb::test_reg_irq},
      {"reg_reset_mid_access", tb::test_reg_reset_mid_access},
      {"reg_same_cycle", tb::test_reg_same_cycle},
      {"reg_write_rules", tb::test_reg_write_rules},
      {"job_invalid", tb::test_job_invalid},
      {"job_comp_lag", tb::test_job_comp_lag},
      {"job_w1c_race", tb::test_job_w1c_race},
      {"job_random", tb::test_job_random},
      {"job_two_codewords", tb::test_job_two_codewords},
      {"job_back_to_back", tb::test_job_back_to_back},
      {"job_corners", tb::test_job_corners},
      {"job_linear_fine", tb::test_job_linear_fine},
      {"job_dfts", tb::test_job_dfts},
      {"job_read_error", tb::test_job_read_error},
      {"job_write_error", tb::test_job_write_error},
      {"job_abort", tb::test_job_abort},
      {"job_abort_dfts", tb::test_job_abort_dfts},
      {"job_reset_traffic", tb::test_job_reset_traffic},
      {"job_paced", tb::test_job_paced},
      {"job_light_load", tb::test_job_light_load},
      {"job_comp_rd", tb::test_job_comp_rd},
      {"job_field_corners", tb::test_job_field_corners},
      {"job_error_mix", tb::test_job_error_mix},
      {"job_aw_waits_w", tb::test_job_aw_waits_w},
      {"job_credit_race", tb::test_job_credit_race},
      {"job_abort_edge", tb::test_job_abort_edge},
      {"job_start_rate", tb::test_job_start_rate},
      {"job_abort_errors", tb::test_job_abort_errors},
      {"job_ring_reuse", tb::test_job_ring_reuse},
      {"job_abort_invalid", tb::test_job_abort_invalid},
      {"reg_same_cycle_effects", tb::test_reg_same_cycle_effects},
      {"pm_gates", tb::test_pm_gates},
      {"job_paced_credit", tb::test_job_paced_credit},
      {"job_reconfig", tb::test_job_reconfig},
      {"job_mod_k_change", tb::test_job_mod_k_change},
      {"job_abort_busy", tb::test_job_abort_busy},
      {"job_reset_quiesce", tb::test_job_reset_quiesce},
      {"job_layers", tb::test_job_layers},
      {"pm_load", tb::test_pm_load},
      {"pm_quiesce", tb::test_pm_quiesce},
      {"perf_target1_k8", tb::test_perf_target1_k8},
      {"perf_target1_k16", tb::test_perf_target1_k16},
      {"perf_target2", tb::test_perf_target2},
      {"perf_target2_dfts", tb::test_perf_target2_dfts},
      {"perf_target1_k16_auto", tb::test_perf_target1_k16_auto},
      {"perf_target4", tb::test_perf_target4},
      {"perf_rate_linear", tb::test_perf_rate_linear},
      {"perf_rate_kbest", tb::test_perf_rate_kbest},
      {"power_one_third", tb::test_power_one_third},
      {"dfts_lte_two_codewords", tb::test_dfts_lte_two_codewords},
      {"dfts_nr_256qam", tb::test_dfts_nr_256qam},
      {"dfts_sizes", tb::test_dfts_sizes},
      {"dfts_prb_extremes", tb::test_dfts_prb_extremes},
      {"dfts_corners", tb::test_dfts_corners},
      {"dfts_scaling", tb::test_dfts_scaling},
      {"dfts_abort", tb::test_dfts_abort},
      {"dfts_reset_traffic", tb::test_dfts_reset_traffic},
      {"dfts_mixed_traffic", tb::test_dfts_mixed_traffic},
      {"dfts_perf_target2", tb::test_dfts_perf_target2},
      {"dfts_abort_busy", tb::test_dfts_abort_busy},
      {"dfts_reset_quiesce", tb::test_dfts_reset_quiesce},
      {"dfts_nr_then_cp_target2", tb::test_dfts_nr_then_cp_target2},
      {"job_mixed_random", tb::test_job_mixed_random},
      {"rule_first_handshake", tb::test_rule_first_handshake},
      {"rule_pm_idle_zero", tb::test_rule_pm_idle_zero},
      {"rule_load_high_edges", tb::test_rule_load_high_edges},
      {"rule_abort_credit", tb::test_rule_abort_credit},
      {"rule_comp_rd_start", tb::test_rule_comp_rd_start},
      {"rule_ring_overwrite", tb::test_rule_ring_overwrite},
      {"rule_channel_priority", tb::test_rule_channel_priority},
      {"rule_irq_set_wins", tb::test_rule_irq_set_wins},
      {"rule_outputs_registered", tb::test_rule_outputs_registered},
      {"rule_test_en", tb::test_rule_test_en},
      {"rule_re_read_order", tb::test_rule_re_read_order},
      {"rule_abort_outcome", tb::test_rule_abort_outcome},
      {"rule_invalid_no_reads", tb::test_rule_invalid_no_reads},
      {"rule_ring_tail_wrap", tb::test_rule_ring_tail_wrap},
      {"rule_quiesce_waits", tb::test_rule_quiesce_waits},
      {"rule_write_effect", tb::test_rule_write_effect},
      {"rule_record_follows_llr", tb::test_rule_record_follows_llr},
  };
  return table;
}

void usage() {
  fprintf(stderr,
          "usage: Valy_top +test=NAME [+seed=N] [+budget=CYCLES] "
          "[+wait=PERCENT] [+trace=VCD] [+verilator+rand+reset+2 +verilator+seed+N]\n");
  fprintf(stderr, "  +pattern=N seeds the memory's wait states and latencies apart from +seed\n");
  fprintf(stderr, "  +rate_scale=PERCENT scales the rate that the perf_rate_ tests require\n");
  for (const auto& test : tests()) fprintf(stderr, "  %s\n", test.first.c_str());
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
#if VM_TRACE
  context->traceEverOn(true);
#endif

  // arguments
  tb::Options options;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (!strncmp(arg, "+test=", 6)) options.test = arg + 6;
    else if (!strncmp(arg, "+seed=", 6)) options.seed = strtoull(arg + 6, nullptr, 0);
    else if (!strncmp(arg, "+budget=", 8)) options.budget = strtoull(arg + 8, nullptr, 0);
    else if (!strncmp(arg, "+wait=", 6)) options.wait_percent = atoi(arg + 6);
    else if (!strncmp(arg, "+pattern=", 9)) options.pattern = strtoll(arg + 9, nullptr, 0);
    else if (!strncmp(arg, "+rate_scale=", 12)) options.rate_percent = atoi(arg + 12);
  }
  auto test = tests().find(options.test);
  if (test == tests().end()) {
    usage();
    printf("0 passed, 1 failed\n");
    return 1;
  }

  // run one test on one seed
  printf("test %s seed %llu build L%d R%d E%d K%d PRB%d DFTS%d\n", options.test.c_str(),
         (unsigned long long)options.seed, TB_NUM_LAYERS, TB_NUM_ANTENNAS, TB_NUM_ENGINES,
         TB_KBEST_MAX, TB_PRB_LIMIT, TB_DFTS_EN);
  if (options.pattern >= 0)
    printf("  memory wait states and latencies from pattern %lld\n", (long long)options.pattern);
  fflush(stdout);
  bool passed = false;
  std::string reason;
  uint64_t cycles = 0;
  int checks = 0;
  try {
    tb::Tb bench(context.get(), options);
    try {
      test->second(bench);
      passed = bench.deferred_count == 0;
      if (!passed)
        reason = tb::format("%d data mismatches, first at ", bench.deferred_count) +
                 bench.deferred;
    } catch (const tb::Failure& failure) {
      reason = failure.what();
      if (bench.deferred_count)
        reason += tb::format(" (after %d data mismatches, first at %s)",
                             bench.deferred_count, bench.deferred.c_str());
    } catch (const std::exception& error) {
      reason = std::string("exception: ") + error.what();
    }
    cycles = bench.cycle;
    checks = bench.checks;
    if (bench.mem.freed_reads_checked)
      printf("  freed-buffer check: %llu read beats checked, %llu of them of released input, "
             "%zu released input ranges\n",
             (unsigned long long)bench.mem.freed_reads_checked,
             (unsigned long long)bench.mem.freed_reads_failed, bench.mem.freed.ranges());

    // Keep the coverage of a passing run only. It is written while the
    // model exists, because the counters live in it.
#if VM_COVERAGE
    const char* coverage = context->commandArgsPlusMatch("coverage=");
    if (passed && !context->gotError() && coverage && *coverage)
      context->coveragep()->write(coverage + 10);
#endif
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }
  if (passed && context->gotError()) {
    passed = false;
    reason = "an assertion in the design failed";
  }

  // summary
  if (passed)
    printf("PASS %s seed %llu: %d checks in %llu cycles\n", options.test.c_str(),
           (unsigned long long)options.seed, checks, (unsigned long long)cycles);
  else
    printf("FAIL %s seed %llu: %s\n", options.test.c_str(),
           (unsigned long long)options.seed, reason.c_str());
  printf("%d passed, %d failed\n", passed ? 1 : 0, passed ? 0 : 1);

  return passed ? 0 : 1;
}
