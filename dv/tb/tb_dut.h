// Simulator-independent handle on the compiled testbench top
#pragma once

#include <cstdint>
#include <memory>
#include <string>

#include "tb_pins.h"

class Dut {
 public:
  // random_init: registers and memories start from random values
  Dut(int argc, char** argv, bool random_init, uint64_t seed);
  ~Dut();

  // Applies the inputs of pins with the clock low and reads the outputs back
  void settle(Pins& pins);
  // Rising edge, then the clock goes low again on the next settle
  void edge();
  void load_filter(unsigned bank, unsigned word, uint64_t data);
  int assertion_errors() const;
  void write_coverage(const std::string& path);
  void finish();

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};
