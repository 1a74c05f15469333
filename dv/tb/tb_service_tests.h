// Top-level tests of the result service a tenant gets among busy ones
#pragma once

#include "tb_bench.h"

void test_decision_wait(Bench& b);
void test_decision_run(Bench& b);
void test_decision_loaded(Bench& b);
void test_result_marks(Bench& b);
