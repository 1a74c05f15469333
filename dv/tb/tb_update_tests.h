// Top-level tests of table updates
#pragma once

#include "tb_bench.h"

void test_update_random(Bench& b);
void test_update_bucket_race(Bench& b);
void test_update_torn_slot(Bench& b);
void test_update_overflow(Bench& b);
void test_update_longer_add(Bench& b);
void test_update_spare_reuse(Bench& b);
void test_update_epoch_renumber(Bench& b);
void test_update_epoch_credits(Bench& b);
void test_update_epoch_refused(Bench& b);
void test_update_errors(Bench& b);
void test_update_write_errors(Bench& b);
void test_update_rsp_backpressure(Bench& b);
void test_perf_update(Bench& b);
void test_perf_update_double(Bench& b);
void test_perf_update_replace_one_tenant(Bench& b);
void test_perf_update_replace_spread(Bench& b);
void test_perf_update_replace_one_tenant_double(Bench& b);
void test_perf_update_replace_spread_double(Bench& b);
void test_update_delete_fence(Bench& b);
void test_update_delete_group(Bench& b);
void test_update_delete_burst(Bench& b);
void test_update_delete_readd(Bench& b);
void test_update_delete_group_epoch(Bench& b);
void test_update_delete_group_tenants(Bench& b);
void test_update_delete_nested_pair(Bench& b);
void test_update_bad_tenant_in_group(Bench& b);
void test_update_spare_after_failed_delete(Bench& b);
void test_update_spare_unused(Bench& b);
void test_update_unwritten_entry(Bench& b);
void test_update_length_write_error(Bench& b);
void test_update_same_bucket(Bench& b);
void test_update_slow_head(Bench& b);
void test_update_fence_liveness(Bench& b);
void test_update_reset(Bench& b);
void test_update_epoch_random(Bench& b);
void test_update_delete_other_tenant(Bench& b);
void test_update_spare_failed_tenants(Bench& b);
void test_update_spare_failure_responded(Bench& b);
void test_update_spare_after_failed_read(Bench& b);
void test_update_spare_failed_before_accept(Bench& b);
void test_update_replace_covering(Bench& b);
void test_update_delete_behind_adds(Bench& b);
void test_update_delete_past_add(Bench& b);
void test_update_delete_group_split(Bench& b);
void test_update_epoch_mid_group(Bench& b);
void test_update_held_one_tenant(Bench& b);
void test_update_delete_behind_filter_write(Bench& b);
void test_update_delete_freed_add(Bench& b);
void test_update_delete_nested_consecutive(Bench& b);
void test_isolation_switch(Bench& b);
void test_isolation_filter_words(Bench& b);
void test_isolation_neighbours(Bench& b);
void test_isolation_enable_retry(Bench& b);
