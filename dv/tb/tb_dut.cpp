// Only this file sees the generated model of the testbench top
#include "tb_dut.h"

#include "Vswl_tb_top.h"
#include "Vswl_tb_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

struct Dut::Impl {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vswl_tb_top> top;
  svScope scope = nullptr;
  bool finished = false;
};

template <typename W>
static void put_words(W& wide, const uint32_t* words, unsigned count) {
  for (unsigned i = 0; i < count; i++) wide[i] = words[i];
}

template <typename W>
static void get_words(const W& wide, uint32_t* words, unsigned count) {
  for (unsigned i = 0; i < count; i++) words[i] = wide[i];
}

Dut::Dut(int argc, char** argv, bool random_init, uint64_t seed) : impl_(new Impl) {
  impl_->context.reset(new VerilatedContext);
  impl_->context->commandArgs(argc, argv);
  // Assertion failures are counted by the harness instead of ending the run
  impl_->context->fatalOnError(false);
  impl_->context->errorLimit(1000000);
  if (random_init) {
    impl_->context->randReset(2);
    impl_->context->randSeed(static_cast<int>(seed & 0x7fffffff));
  }
  impl_->top.reset(new Vswl_tb_top(impl_->context.get(), "TOP"));
  // rst_ni falls after time 0 and is held over one clock edge. From a random
  // start state an internal reset net may already be low, so its flops see
  // no falling edge and are cleared only by the clock.
  Vswl_tb_top& top = *impl_->top;
  top.clk_i = 0;
  top.rst_ni = 1;
  top.eval();
  impl_->context->timeInc(1);
  top.rst_ni = 0;
  top.eval();
  impl_->context->timeInc(1);
  top.clk_i = 1;
  top.eval();
  impl_->context->timeInc(1);
  top.clk_i = 0;
  top.eval();
  impl_->scope = svGetScopeFromName("TOP.swl_tb_top");
}

Dut::~Dut() { finish(); }

void Dut::settle(Pins& p) {
  Vswl_tb_top& t = *impl_->top;
  t.clk_i = 0;
  t.rst_ni = p.rst_n;
  t.s_lookup_tvalid_i = p.lookup_valid;
  put_words(t.s_lookup_tdata_i, p.lookup_data.data(), 5);
  t.m_result_tready_i = p.result_ready;
  t.credit_valid_i = p.credit_valid;
  t.credit_tenant_i = p.credit_tenant;
  t.credit_count_i = p.credit_count;
  t.s_update_tvalid_i = p.update_valid;
  put_words(t.s_update_tdata_i, p.update_data.data(), 12);
  t.m_update_tready_i = p.update_rsp_ready;
  t.m_axi_arready_i = p.arready;
  t.m_axi_rvalid_i = p.rvalid;
  t.m_axi_rid_i = p.rid;
  put_words(t.m_axi_rdata_i, p.rdata.data(), 16);
  t.m_axi_rresp_i = p.rresp;
  t.m_axi_rlast_i = p.rlast;
  t.m_axi_awready_i = p.awready;
  t.m_axi_wready_i = p.wready;
  t.m_axi_bvalid_i = p.bvalid;
  t.m_axi_bid_i = p.bid;
  t.m_axi_bresp_i = p.bresp;
  t.psel_i = p.psel;
  t.penable_i = p.penable;
  t.pwrite_i = p.pwrite;
  t.paddr_i = p.paddr;
  t.pwdata_i = p.pwdata;
  t.pstrb_i = p.pstrb;
  t.pprot_i = p.pprot;
  t.eval();

  p.lookup_ready = t.s_lookup_tready_o;
  p.ingress_space = t.ingress_space_o;
  p.result_valid = t.m_result_tvalid_o;
  p.result_data = t.m_result_tdata_o;
  p.credit_ready = t.credit_ready_o;
  p.update_ready = t.s_update_tready_o;
  p.update_rsp_valid = t.m_update_tvalid_o;
  p.update_rsp = t.m_update_tdata_o;
  p.arvalid = t.m_axi_arvalid_o;
  p.arid = t.m_axi_arid_o;
  p.araddr = t.m_axi_araddr_o;
  p.arlen = t.m_axi_arlen_o;
  p.arsize = t.m_axi_arsize_o;
  p.arburst = t.m_axi_arburst_o;
  p.arcache = t.m_axi_arcache_o;
  p.arprot = t.m_axi_arprot_o;
  p.rready = t.m_axi_rready_o;
  p.awvalid = t.m_axi_awvalid_o;
  p.awid = t.m_axi_awid_o;
  p.awaddr = t.m_axi_awaddr_o;
  p.awlen = t.m_axi_awlen_o;
  p.awsize = t.m_axi_awsize_o;
  p.awburst = t.m_axi_awburst_o;
  p.awcache = t.m_axi_awcache_o;
  p.awprot = t.m_axi_awprot_o;
  p.wvalid = t.m_axi_wvalid_o;
  get_words(t.m_axi_wdata_o, p.wdata.data(), 16);
  p.wstrb = t.m_axi_wstrb_o;
  p.wlast = t.m_axi_wlast_o;
  p.bready = t.m_axi_bready_o;
  p.prdata = t.prdata_o;
  p.pready = t.pready_o;
  p.pslverr = t.pslverr_o;
  p.irq = t.irq_o;
  p.stage_valid = t.stage_valid_o;
}

void Dut::edge() {
  impl_->top->clk_i = 1;
  impl_->top->eval();
  impl_->context->timeInc(1);
}

void Dut::load_filter(unsigned bank, unsigned word, uint64_t data) {
  svSetScope(impl_->scope);
  tb_filter_load(bank, word, data);
  impl_->top->eval();
}

int Dut::assertion_errors() const { return impl_->context->errorCount(); }

void Dut::write_coverage(const std::string& path) {
#if VM_COVERAGE
  impl_->context->coveragep()->write(path.c_str());
#else
  (void)path;
#endif
}

void Dut::finish() {
  if (!impl_->finished && impl_->top) {
    impl_->top->final();
    impl_->finished = true;
  }
}
