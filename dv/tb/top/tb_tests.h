// Test list

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include "tb_env.h"

namespace tb {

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

void test_job_invalid(Tb& tb);
void test_job_comp_lag(Tb& tb);
void test_job_w1c_race(Tb& tb);
void test_job_random(Tb& tb);
void test_job_two_codewords(Tb& tb);
void test_job_back_to_back(Tb& tb);
void test_job_corners(Tb& tb);
void test_job_dfts(Tb& tb);
void test_job_read_error(Tb& tb);
void test_job_write_error(Tb& tb);
void test_job_abort(Tb& tb);
void test_job_abort_dfts(Tb& tb);
void test_job_reset_traffic(Tb& tb);
void test_job_paced(Tb& tb);
void test_job_light_load(Tb& tb);

void report_counts(Tb& tb, int jobs, int bytes);
void test_perf_target1_k8(Tb& tb);
void test_perf_target1_k16(Tb& tb);
void test_perf_target2(Tb& tb);
void test_perf_target2_dfts(Tb& tb);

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

}  // namespace tb

#endif
