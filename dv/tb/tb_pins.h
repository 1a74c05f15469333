// Port values of the testbench top, one cycle at a time
#pragma once

#include <array>
#include <cstdint>

struct Pins {
  // Inputs of the block
  bool rst_n = false;
  bool lookup_valid = false;
  std::array<uint32_t, 5> lookup_data{};
  bool result_ready = false;
  bool credit_valid = false;
  unsigned credit_tenant = 0;
  unsigned credit_count = 0;
  bool update_valid = false;
  std::array<uint32_t, 12> update_data{};
  bool update_rsp_ready = false;
  bool arready = false;
  bool rvalid = false;
  unsigned rid = 0;
  std::array<uint32_t, 16> rdata{};
  unsigned rresp = 0;
  bool rlast = false;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  unsigned paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  unsigned pprot = 0;

  // Outputs of the block
  bool lookup_ready = false;
  unsigned ingress_space = 0;
  bool result_valid = false;
  uint64_t result_data = 0;
  bool credit_ready = false;
  bool update_ready = false;
  bool update_rsp_valid = false;
  uint32_t update_rsp = 0;
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0;
  unsigned arsize = 0;
  unsigned arburst = 0;
  unsigned arcache = 0;
  unsigned arprot = 0;
  bool rready = false;
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0;
  unsigned awsize = 0;
  unsigned awburst = 0;
  unsigned awcache = 0;
  unsigned awprot = 0;
  bool wvalid = false;
  std::array<uint32_t, 16> wdata{};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
  // Internal valids of the lookup path, bit 0 admission to bit 5 decision
  unsigned stage_valid = 0;
};
