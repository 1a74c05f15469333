// Top-level tests of the result service a tenant gets among busy ones
#pragma once

#include "tb_bench.h"

void test_decision_wait(Bench& b);
void test_decision_run(Bench& b);
void test_decision_loaded(Bench& b);
void test_result_marks(Bench& b);

// Lookups measured and over the limit, and the worst wait with its request
// handshake and a count the test chooses
struct WaitTally {
  uint64_t measured = 0;
  uint64_t late = 0;
  uint64_t worst = 0;
  uint64_t worst_at = 0;
  uint64_t worst_others = 0;

  void add(uint64_t took, uint64_t limit, uint64_t accepted, uint64_t others) {
    measured++;
    if (took > limit) late++;
    if (took > worst) {
      worst = took;
      worst_at = accepted;
      worst_others = others;
    }
  }
};

// Every read one latency drawn from [low, high], ARREADY high and a due
// beat returned in every cycle
void set_memory(Bench& b, unsigned low, unsigned high);

// Every tenant enabled with one IPv4 slot (/24), BUDGET 1, a table of 16
// empty buckets, a filter region of one word, GUARANTEE 32 and nothing
// shared
swl::Config one_read_config(Bench& b, std::mt19937_64& rng);
// Sets the filter word of tenants first_busy and up to all ones, so each of
// their lookups makes one read that misses and decides it DEFAULT
void fill_one_read_words(Bench& b, unsigned first_busy);
