// Test list

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include "tb_env.h"
#include "tb_jobs.h"

namespace tb {

// helpers shared by the test files
uint32_t random_comp_base(Tb& tb);
void randomize_memory_timing(Tb& tb, int wait_percent);
bool abort_done(Tb& tb);
void watch_done_order(Tb& tb, Driver& driver);
void run_jobs(Tb& tb, Driver& driver, std::vector<Job>& jobs, int batch_max, uint64_t limit);
std::vector<Job> random_jobs(Tb& tb, Allocator& allocator, int count,
                             const RandomJobOptions& options);
void report(Tb& tb, Driver& driver);
void abort_and_check(Tb& tb, Driver& driver, Allocator& allocator,
                     const RandomJobOptions& options);
std::vector<int> applicable_codes(const Build& build);
Job invalid_job(Tb& tb, Allocator& allocator, int code, bool second_fault);
void watch_write_order(Tb& tb, Driver& driver);
void watch_read_order(Tb& tb, Driver& driver);

// PM_STATUS gate bits of aly_idft and aly_white
const uint32_t PAIR_GATES = 0x300;
uint32_t present_gates(const Build& build);
uint32_t first_pm_status(Tb& tb, uint64_t released);
void check_reset_pm_status(Tb& tb, uint32_t pm);

void test_reg_id(Tb& tb);
void test_reg_reset_values(Tb& tb);
void test_reg_rw_fields(Tb& tb);
void test_reg_bad_access(Tb& tb);
void test_reg_ring_window(Tb& tb);
void test_reg_ring_tail(Tb& tb);
void test_reg_comp_rd(Tb& tb);
void test_reg_irq(Tb& tb);
void test_reg_reset_mid_access(Tb& tb);
void test_reg_same_cycle(Tb& tb);
void test_reg_write_rules(Tb& tb);

void test_job_invalid(Tb& tb);
void test_job_comp_lag(Tb& tb);
void test_job_w1c_race(Tb& tb);
void test_job_random(Tb& tb);
void test_job_two_codewords(Tb& tb);
void test_job_back_to_back(Tb& tb);
void test_job_corners(Tb& tb);
void test_job_linear_fine(Tb& tb);
void test_job_dfts(Tb& tb);
void test_job_read_error(Tb& tb);
void test_job_write_error(Tb& tb);
void test_job_abort(Tb& tb);
void test_job_abort_dfts(Tb& tb);
void test_job_reset_traffic(Tb& tb);
void test_job_paced(Tb& tb);
void test_job_light_load(Tb& tb);
void test_job_comp_rd(Tb& tb);
void test_job_field_corners(Tb& tb);
void test_job_error_mix(Tb& tb);
void test_job_aw_waits_w(Tb& tb);
void test_job_credit_race(Tb& tb);
void test_job_abort_edge(Tb& tb);
void test_job_start_rate(Tb& tb);
void test_job_abort_errors(Tb& tb);
void test_job_ring_reuse(Tb& tb);
void test_job_abort_invalid(Tb& tb);
void test_reg_same_cycle_effects(Tb& tb);

void test_pm_gates(Tb& tb);
void test_job_paced_credit(Tb& tb);
void test_job_reconfig(Tb& tb);
void test_job_mod_k_change(Tb& tb);
void test_job_abort_busy(Tb& tb);
void test_job_reset_quiesce(Tb& tb);
void test_job_layers(Tb& tb);
void test_pm_load(Tb& tb);
void test_pm_quiesce(Tb& tb);

void report_counts(Tb& tb, int jobs, int bytes);
void test_perf_target1_k8(Tb& tb);
void test_perf_target1_k16(Tb& tb);
void test_perf_target2(Tb& tb);
void test_perf_target2_dfts(Tb& tb);
void test_perf_target1_k16_auto(Tb& tb);
void test_perf_target4(Tb& tb);
void test_power_one_third(Tb& tb);
void test_perf_rate_linear(Tb& tb);
void test_perf_rate_kbest(Tb& tb);

void test_dfts_lte_two_codewords(Tb& tb);
void test_dfts_nr_256qam(Tb& tb);
void test_dfts_sizes(Tb& tb);
void test_dfts_prb_extremes(Tb& tb);
void test_dfts_corners(Tb& tb);
void test_dfts_scaling(Tb& tb);
void test_dfts_abort(Tb& tb);
void test_dfts_reset_traffic(Tb& tb);
void test_dfts_mixed_traffic(Tb& tb);
void test_dfts_perf_target2(Tb& tb);
void test_dfts_abort_busy(Tb& tb);
void test_dfts_reset_quiesce(Tb& tb);
void test_dfts_nr_then_cp_target2(Tb& tb);

void test_job_mixed_random(Tb& tb);

void test_rule_first_handshake(Tb& tb);
void test_rule_pm_idle_zero(Tb& tb);
void test_rule_load_high_edges(Tb& tb);
void test_rule_abort_credit(Tb& tb);
void test_rule_comp_rd_start(Tb& tb);
void test_rule_ring_overwrite(Tb& tb);
void test_rule_channel_priority(Tb& tb);
void test_rule_irq_set_wins(Tb& tb);
void test_rule_outputs_registered(Tb& tb);
void test_rule_test_en(Tb& tb);
void test_rule_re_read_order(Tb& tb);

void test_rule_abort_outcome(Tb& tb);
void test_rule_invalid_no_reads(Tb& tb);
void test_rule_ring_tail_wrap(Tb& tb);
void test_rule_quiesce_waits(Tb& tb);
void test_rule_write_effect(Tb& tb);
void test_rule_record_follows_llr(Tb& tb);

}  // namespace tb

#endif
