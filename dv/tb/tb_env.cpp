#include "tb_env.h"

#include <algorithm>
#include <cstdio>

static constexpr uint64_t kPrintLimit = 25;

void Checks::vfail(const char* format, va_list args) {
  failed_++;
  if (printed_ < kPrintLimit) {
    printed_++;
    std::printf("%s: FAIL at cycle %llu: ", test_.c_str(), static_cast<unsigned long long>(cycle));
    std::vprintf(format, args);
    std::printf("\n");
  } else if (printed_ == kPrintLimit) {
    printed_++;
    std::printf("%s: further failures not printed\n", test_.c_str());
  }
}

bool Checks::check(bool condition, const char* format, ...) {
  if (condition) {
    passed_++;
    return true;
  }
  va_list args;
  va_start(args, format);
  vfail(format, args);
  va_end(args);
  return false;
}

void Checks::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  vfail(format, args);
  va_end(args);
}

void Checks::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("%s: ", test_.c_str());
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

Env::Env(Dut& dut, Checks& checks, uint64_t seed) : dut_(dut), checks_(checks), rng_(seed) {}

void Env::remove(Agent* agent) {
  agents_.erase(std::remove(agents_.begin(), agents_.end(), agent), agents_.end());
}

void Env::step() {
  checks_.cycle = cycle_;
  if (tick) tick();
  for (Agent* agent : agents_) agent->drive(pins_);
  dut_.settle(pins_);
  for (Agent* agent : agents_) agent->sample(pins_);
  if (before_edge) before_edge();
  if (pins_.rst_n && edges_since_reset_ < trace_cycles) {
    const Pins& p = pins_;
    std::printf("trace %llu edges %llu: lookup %d/%d credit %d/%d apb sel %d en %d ready %d err %d "
                "result %d/%d ar %d/%d r %d/%d\n",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(edges_since_reset_),
                p.lookup_valid, p.lookup_ready, p.credit_valid, p.credit_ready, p.psel, p.penable,
                p.pready, p.pslverr, p.result_valid, p.result_ready, p.arvalid, p.arready, p.rvalid,
                p.rready);
  }

  int errors = dut_.assertion_errors();
  if (errors != assertion_errors_) {
    checks_.fail("%d assertion failure(s) in the design", errors - assertion_errors_);
    assertion_errors_ = errors;
  }

  dut_.edge();
  cycle_++;
  if (pins_.rst_n) edges_since_reset_++;
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung; i++) step();
}

bool Env::wait_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  if (hung) return false;
  uint64_t start = cycle_;
  last_progress_ = cycle_;
  while (!done()) {
    if (hung) return false;
    if (cycle_ - last_progress_ >= watchdog) {
      checks_.fail("watchdog: nothing completed for %llu cycles while waiting for %s",
                   static_cast<unsigned long long>(watchdog), what);
      hung = true;
      return false;
    }
    if (cycle_ - start >= limit) {
      checks_.fail("timeout after %llu cycles waiting for %s",
                   static_cast<unsigned long long>(limit), what);
      hung = true;
      return false;
    }
    step();
  }
  checks_.pass();
  return true;
}

void Env::set_reset(bool asserted) {
  pins_.rst_n = !asserted;
  if (asserted) {
    edges_since_reset_ = 0;
    for (Agent* agent : agents_) agent->reset();
  }
}

void Env::reset(unsigned cycles) {
  set_reset(true);
  for (unsigned i = 0; i < cycles; i++) {
    for (Agent* agent : agents_) agent->reset();
    step();
  }
  set_reset(false);
}
