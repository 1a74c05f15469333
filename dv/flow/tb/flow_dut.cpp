// Only this file sees the generated model of the flow testbench top
#include "flow_dut.h"

#include <algorithm>
#include <deque>

#include "Vswl_flow_tb_top.h"
#include "verilated.h"
#include "verilated_cov.h"

struct FlowDut::Impl {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vswl_flow_tb_top> top;
  bool finished = false;
  std::deque<uint32_t> plan_counts;
};

template <typename W, size_t N>
static void put_words(W& wide, const std::array<uint32_t, N>& words) {
  for (size_t i = 0; i < N; i++) wide[i] = words[i];
}

template <typename W, size_t N>
static void get_words(const W& wide, std::array<uint32_t, N>& words) {
  for (size_t i = 0; i < N; i++) words[i] = wide[i];
}

static void read_outputs(const Vswl_flow_tb_top& t, FlowPins& p) {
  p.lookup_ready = t.s_lookup_tready_o;
  p.ingress_space = t.ingress_space_o;
  p.result_valid = t.m_result_tvalid_o;
  get_words(t.m_result_tdata_o, p.result_data);
  p.credit_ready = t.credit_ready_o;
  p.cmd_ready = t.s_cmd_tready_o;
  p.rsp_valid = t.m_rsp_tvalid_o;
  get_words(t.m_rsp_tdata_o, p.rsp_data);
  p.event_valid = t.m_event_tvalid_o;
  get_words(t.m_event_tdata_o, p.event_data);
  p.prdata = t.prdata_o;
  p.pready = t.pready_o;
  p.pslverr = t.pslverr_o;
  p.irq = t.irq_o;
}

FlowDut::FlowDut(int argc, char** argv, bool random_init, uint64_t seed) : impl_(new Impl) {
  impl_->context.reset(new VerilatedContext);
  impl_->context->commandArgs(argc, argv);
  // Assertion failures are counted by the harness instead of ending the run
  impl_->context->fatalOnError(false);
  impl_->context->errorLimit(1000000);
  if (random_init) {
    impl_->context->randReset(2);
    impl_->context->randSeed(static_cast<int>(seed & 0x7fffffff));
  }
  impl_->top.reset(new Vswl_flow_tb_top(impl_->context.get(), "TOP"));

  // rst_ni falls after time 0 and is held over one edge, so flops reached
  // from a random start see a falling edge of the reset
  Vswl_flow_tb_top& top = *impl_->top;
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
}

FlowDut::~FlowDut() { finish(); }

void FlowDut::cover(const std::string& name, uint64_t count) {
#if VM_COVERAGE
  // Inserting a point clears its counter, so the count is stored after it
  impl_->plan_counts.push_back(0);
  VL_COVER_INSERT(impl_->context->coveragep(), "TOP.plan", &impl_->plan_counts.back(), "page", "v_user/plan",
                  "comment", name.c_str());
  impl_->plan_counts.back() = static_cast<uint32_t>(std::min<uint64_t>(count, 0xffffffffu));
#else
  (void)name;
  (void)count;
#endif
}

void FlowDut::write_coverage(const std::string& path) {
#if VM_COVERAGE
  impl_->context->coveragep()->write(path.c_str());
#else
  (void)path;
#endif
}

void FlowDut::settle(FlowPins& p) {
  Vswl_flow_tb_top& t = *impl_->top;
  t.clk_i = 0;
  t.rst_ni = p.rst_n;
  t.s_lookup_tvalid_i = p.lookup_valid;
  put_words(t.s_lookup_tdata_i, p.lookup_data);
  t.m_result_tready_i = p.result_ready;
  t.credit_valid_i = p.credit_valid;
  t.credit_tenant_i = p.credit_tenant;
  t.credit_count_i = p.credit_count;
  t.s_cmd_tvalid_i = p.cmd_valid;
  put_words(t.s_cmd_tdata_i, p.cmd_data);
  t.m_rsp_tready_i = p.rsp_ready;
  t.m_event_tready_i = p.event_ready;
  t.psel_i = p.psel;
  t.penable_i = p.penable;
  t.pwrite_i = p.pwrite;
  t.paddr_i = p.paddr;
  t.pwdata_i = p.pwdata;
  t.pstrb_i = p.pstrb;
  t.pprot_i = p.pprot;
  t.eval();
  impl_->context->timeInc(1);
  read_outputs(t, p);
}

void FlowDut::set_reset(FlowPins& p) {
  Vswl_flow_tb_top& t = *impl_->top;
  t.rst_ni = p.rst_n;
  t.eval();
  impl_->context->timeInc(1);
  read_outputs(t, p);
}

void FlowDut::edge() {
  impl_->top->clk_i = 1;
  impl_->top->eval();
  impl_->context->timeInc(1);
}

int FlowDut::assertion_errors() const { return impl_->context->errorCount(); }

void FlowDut::finish() {
  if (!impl_->finished && impl_->top) {
    impl_->top->final();
    impl_->finished = true;
  }
}
