// Top-level tests of lookups decided early among tenants of one read each
#pragma once

#include "tb_bench.h"

void test_decision_burst(Bench& b);
void test_early_turn_held(Bench& b);
