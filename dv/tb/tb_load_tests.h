// Top-level tests of read shares, throughput and latency under mixed keys
#pragma once

#include "tb_bench.h"

void test_fairness_mixed(Bench& b);
void test_latency_mixed(Bench& b);
void test_fairness_bursty(Bench& b);
