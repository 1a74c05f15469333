// Top-level tests of the read arbitration and of the APB outputs at a reset
#pragma once

#include "tb_bench.h"

void test_fairness_weights(Bench& b);
void test_fairness_large_weights(Bench& b);
void test_fairness_heavy(Bench& b);
void test_sparse_service(Bench& b);
void test_apb_reset_edge(Bench& b);
