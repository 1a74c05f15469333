// Pins of the flow table testbench top and the handle on its compiled model
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>

struct FlowPins {
  bool rst_n = false;

  bool lookup_valid = false;
  std::array<uint32_t, 11> lookup_data{};
  bool lookup_ready = false;
  uint16_t ingress_space = 0;

  bool result_valid = false;
  bool result_ready = false;
  std::array<uint32_t, 3> result_data{};

  bool credit_valid = false;
  bool credit_ready = false;
  unsigned credit_tenant = 0;
  unsigned credit_count = 0;

  bool cmd_valid = false;
  bool cmd_ready = false;
  std::array<uint32_t, 13> cmd_data{};
  bool rsp_valid = false;
  bool rsp_ready = false;
  std::array<uint32_t, 3> rsp_data{};

  bool event_valid = false;
  bool event_ready = false;
  std::array<uint32_t, 14> event_data{};

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  unsigned paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  unsigned pprot = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
};

// Field access on the little-endian word arrays of wide ports
template <size_t N>
uint64_t get_field(const std::array<uint32_t, N>& words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <size_t N>
void set_field(std::array<uint32_t, N>& words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    words[bit / 32] = ((value >> i) & 1) ? (words[bit / 32] | mask) : (words[bit / 32] & ~mask);
  }
}

class FlowDut {
 public:
  FlowDut(int argc, char** argv, bool random_init, uint64_t seed);
  ~FlowDut();

  // Applies the inputs with the clock low and reads the outputs back
  void settle(FlowPins& pins);
  // Drives rst_ni alone with the clock low, between two edges, and reads the outputs back
  void set_reset(FlowPins& pins);
  void edge();
  int assertion_errors() const;
  void finish();

  // Test plan cover points go into the coverage data beside the design's own
  void cover(const std::string& name, uint64_t count);
  void write_coverage(const std::string& path);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};
