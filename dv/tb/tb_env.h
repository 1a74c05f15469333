// Clock loop, check counting and the agents that share it
#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "tb_dut.h"
#include "tb_pins.h"

class Checks {
 public:
  explicit Checks(std::string test) : test_(std::move(test)) {}

  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void pass() { passed_++; }
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));

  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }
  const std::string& test() const { return test_; }
  uint64_t cycle = 0;

 private:
  void vfail(const char* format, va_list args);

  std::string test_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  uint64_t printed_ = 0;
};

// An agent drives its inputs before the edge and samples the settled
// outputs, so a handshake seen in sample() completes at the coming edge.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(Pins& pins) = 0;
  virtual void sample(const Pins& pins) = 0;
  // Called while rst_ni is low; drops every transfer in flight
  virtual void reset() {}
};

class Env {
 public:
  Env(Dut& dut, Checks& checks, uint64_t seed);

  void add(Agent* agent) { agents_.push_back(agent); }
  void remove(Agent* agent);
  void step();
  void run(uint64_t cycles);
  // Runs until done() holds. Fails and returns false when no transfer has
  // completed for watchdog cycles or after limit cycles in total, and
  // returns false once an agent has set hung.
  bool wait_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void progress() { last_progress_ = cycle_; }

  // Reset with rst_ni low for the given cycles; agents drop their state
  void reset(unsigned cycles);
  void set_reset(bool asserted);
  bool in_reset() const { return !pins_.rst_n; }
  // Rising edges since rst_ni last rose
  uint64_t edges_since_reset() const { return edges_since_reset_; }

  uint64_t cycle() const { return cycle_; }
  Pins& pins() { return pins_; }
  Dut& dut() { return dut_; }
  Checks& checks() { return checks_; }
  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t range(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }

  // Called at the start of every cycle, for stimulus that follows the traffic
  std::function<void()> tick;
  // Called after the agents sample and before the rising edge. It may
  // change inputs between the edges and settle the design again.
  std::function<void()> before_edge;
  uint64_t watchdog = 4000;
  // Cycles after each reset release whose port values are printed
  uint64_t trace_cycles = 0;
  bool hung = false;

 private:
  Dut& dut_;
  Checks& checks_;
  Pins pins_;
  std::vector<Agent*> agents_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t edges_since_reset_ = 0;
  int assertion_errors_ = 0;
};
