// Flow table top level. Admission picks one slot a cycle, a lookup or a
// command engine pass or write, hashing finds its four candidates, and the
// table reads or writes all four ways in its RAM stage. Completion returns
// lookup results in tenant order, the command engine commits commands in
// order, and the age unit sweeps the age RAMs and reports removals.
module swl_flow
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup requests
    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input flow_lookup_req_t s_lookup_tdata_i,
    output logic [T-1:0] ingress_space_o,

    // Lookup results
    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output flow_result_t m_result_tdata_o,

    // Result credits
    input logic credit_valid_i,
    output logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,

    // Commands and responses
    input logic s_cmd_tvalid_i,
    output logic s_cmd_tready_o,
    input flow_cmd_t s_cmd_tdata_i,
    output logic m_rsp_tvalid_o,
    input logic m_rsp_tready_i,
    output flow_rsp_t m_rsp_tdata_o,

    // Aged-out entries
    output logic m_event_tvalid_o,
    input logic m_event_tready_i,
    output flow_event_t m_event_tdata_o,

    // APB4 registers
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output logic irq_o
);

  `include "swl_assert.svh"

  logic rst_n;
  logic table_init_done;
  logic age_init_done;
  logic ready;

  // Configuration
  flow_tenant_cfg_t [T-1:0] tenant_cfg;
  weight_t lookup_weight;
  weight_t cmd_weight;
  matrices_t matrices;
  logic sweep_enable;
  interval_t sweep_interval;
  logic matrix_write;

  // Pipeline
  logic cmd_slot_valid;
  logic cmd_slot_ready;
  pipe_slot_t cmd_slot;
  logic drain_req;
  logic pipe_valid;
  pipe_slot_t pipe;
  logic hashed_valid;
  hashed_slot_t hashed;
  logic result_valid;
  table_result_t result;
  logic pass_valid;
  pass_result_t pass;
  logic age_valid;
  age_req_t age_req;

  // Removals and events
  logic removal_valid;
  logic removal_ready;
  removal_t removal;
  logic event_valid;
  flow_event_t event_data;
  logic event_space;

  // Result buffer accounting
  logic release_valid;
  tenant_t release_tenant;
  quota_t [T-1:0] in_use;
  logic [QuotaW:0] shared_in_use;

  // Status and statistics
  entry_count_t [T-1:0] entries;
  logic table_empty;
  logic cmd_idle;
  credit_count_t [T-1:0] credits;
  logic [T-1:0] credit_stall;
  flow_stat_t stat;
  logic admission_lookup;
  tenant_t admission_lookup_tenant;
  logic bad_tenant;
  logic credit_overflow;
  tenant_t credit_overflow_tenant;
  logic cmd_insert;
  logic cmd_insert_fail;
  logic cmd_delete;
  logic cmd_aged;
  tenant_t cmd_tenant;
  logic cmd_move;
  logic cmd_pass;
  logic cmd_depth_valid;
  logic [DepthBinW-1:0] cmd_depth;
  logic [FlowErrCauses-1:0] err_event;
  tenant_t [FlowErrCauses-1:0] err_tenant;

  swl_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Ports take transfers once every valid bit is cleared
  assign ready = table_init_done && age_init_done;

  swl_flow_regs #(
      .Build(Build)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ready_i(ready),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .tenant_cfg_o(tenant_cfg),
      .lookup_weight_o(lookup_weight),
      .cmd_weight_o(cmd_weight),
      .matrices_o(matrices),
      .sweep_enable_o(sweep_enable),
      .sweep_interval_o(sweep_interval),
      .matrix_write_o(matrix_write),
      .in_use_i(in_use),
      .shared_in_use_i(shared_in_use),
      .entries_i(entries),
      .table_empty_i(table_empty),
      .cmd_idle_i(cmd_idle),
      .credits_i(credits),
      .credit_stall_i(credit_stall),
      .stat_i(stat),
      .err_event_i(err_event),
      .err_tenant_i(err_tenant),
      .irq_o(irq_o)
  );

  swl_flow_admission #(
      .Build(Build)
  ) u_admission (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ready_i(ready),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tready_o(s_lookup_tready_o),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .ingress_space_o(ingress_space_o),
      .tenant_cfg_i(tenant_cfg),
      .lookup_weight_i(lookup_weight),
      .cmd_weight_i(cmd_weight),
      .release_valid_i(release_valid),
      .release_tenant_i(release_tenant),
      .cmd_slot_valid_i(cmd_slot_valid),
      .cmd_slot_ready_o(cmd_slot_ready),
      .cmd_slot_i(cmd_slot),
      .cmd_idle_i(cmd_idle),
      .drain_req_i(drain_req),
      .pipe_valid_o(pipe_valid),
      .pipe_o(pipe),
      .in_use_o(in_use),
      .shared_in_use_o(shared_in_use),
      .lookup_o(admission_lookup),
      .lookup_tenant_o(admission_lookup_tenant),
      .bad_tenant_o(bad_tenant)
  );

  swl_flow_hash #(
      .Build(Build)
  ) u_hash (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .matrices_i(matrices),
      .in_valid_i(pipe_valid),
      .in_i(pipe),
      .out_valid_o(hashed_valid),
      .out_o(hashed)
  );

  swl_flow_table #(
      .Build(Build)
  ) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_o(table_init_done),
      .in_valid_i(hashed_valid),
      .in_i(hashed),
      .result_valid_o(result_valid),
      .result_o(result),
      .pass_valid_o(pass_valid),
      .pass_o(pass),
      .age_valid_o(age_valid),
      .age_o(age_req)
  );

  swl_flow_cmd #(
      .Build(Build)
  ) u_cmd (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ready_i(ready),
      .s_cmd_tvalid_i(s_cmd_tvalid_i),
      .s_cmd_tready_o(s_cmd_tready_o),
      .s_cmd_tdata_i(s_cmd_tdata_i),
      .m_rsp_tvalid_o(m_rsp_tvalid_o),
      .m_rsp_tready_i(m_rsp_tready_i),
      .m_rsp_tdata_o(m_rsp_tdata_o),
      .tenant_cfg_i(tenant_cfg),
      .matrix_write_i(matrix_write),
      .slot_valid_o(cmd_slot_valid),
      .slot_ready_i(cmd_slot_ready),
      .slot_o(cmd_slot),
      .pass_valid_i(pass_valid),
      .pass_i(pass),
      .removal_valid_i(removal_valid),
      .removal_ready_o(removal_ready),
      .removal_i(removal),
      .event_valid_o(event_valid),
      .event_o(event_data),
      .event_space_i(event_space),
      .entries_o(entries),
      .table_empty_o(table_empty),
      .idle_o(cmd_idle),
      .insert_o(cmd_insert),
      .insert_fail_o(cmd_insert_fail),
      .delete_o(cmd_delete),
      .aged_o(cmd_aged),
      .stat_tenant_o(cmd_tenant),
      .move_o(cmd_move),
      .pass_o(cmd_pass),
      .depth_valid_o(cmd_depth_valid),
      .depth_o(cmd_depth)
  );

  swl_flow_age #(
      .Build(Build)
  ) u_age (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_o(age_init_done),
      .tenant_cfg_i(tenant_cfg),
      .sweep_enable_i(sweep_enable),
      .sweep_interval_i(sweep_interval),
      .age_valid_i(age_valid),
      .age_i(age_req),
      .drain_req_o(drain_req),
      .removal_valid_o(removal_valid),
      .removal_ready_i(removal_ready),
      .removal_o(removal),
      .event_valid_i(event_valid),
      .event_i(event_data),
      .event_space_o(event_space),
      .m_event_tvalid_o(m_event_tvalid_o),
      .m_event_tready_i(m_event_tready_i),
      .m_event_tdata_o(m_event_tdata_o)
  );

  swl_flow_completion #(
      .Build(Build)
  ) u_completion (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ready_i(ready),
      .result_valid_i(result_valid),
      .result_i(result),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready_o),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(m_result_tvalid_o),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(m_result_tdata_o),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .credit_stall_o(credit_stall),
      .credit_overflow_o(credit_overflow),
      .credit_overflow_tenant_o(credit_overflow_tenant)
  );

  // Statistic events
  always_comb begin
    stat = '0;
    stat.lookup = admission_lookup;
    stat.lookup_tenant = admission_lookup_tenant;
    stat.hit = result_valid && (result.status == LookupHit);
    stat.miss = result_valid && (result.status == LookupMiss);
    stat.result_tenant = result.tenant;
    stat.insert = cmd_insert;
    stat.insert_fail = cmd_insert_fail;
    stat.delete_done = cmd_delete;
    stat.aged = cmd_aged;
    stat.cmd_tenant = cmd_tenant;
    stat.move = cmd_move;
    stat.pass = cmd_pass;
    stat.depth_valid = cmd_depth_valid;
    stat.depth = cmd_depth;
  end

  // Error causes
  always_comb begin
    err_event = '0;
    err_tenant = '0;
    err_event[FlowErrCreditOverflow] = credit_overflow;
    err_tenant[FlowErrCreditOverflow] = credit_overflow_tenant;
    err_event[FlowErrBadTenant] = bad_tenant;
    err_tenant[FlowErrBadTenant] = s_lookup_tdata_i.tenant;
    err_event[FlowErrFull] = cmd_insert_fail && (cmd_depth_valid && cmd_depth == DepthBinW'(MaxMoves + 1));
    err_tenant[FlowErrFull] = cmd_tenant;
  end

  // Interface checks
  `SWL_ASSERT_HANDSHAKE(ResultStable, m_result_tvalid_o, m_result_tready_i, m_result_tdata_o)
  `SWL_ASSERT_HANDSHAKE(RspStable, m_rsp_tvalid_o, m_rsp_tready_i, m_rsp_tdata_o)
  `SWL_ASSERT_HANDSHAKE(EventStable, m_event_tvalid_o, m_event_tready_i, m_event_tdata_o)
  `SWL_ASSERT(NoLookupBeforeReady, !ready |-> !s_lookup_tready_o)
  `SWL_ASSERT(NoCmdBeforeReady, !ready |-> !s_cmd_tready_o)
  `SWL_ASSERT(NoCreditBeforeReady, !ready |-> !credit_ready_o)
  `SWL_ASSERT(NoSlotBeforeReady, !ready |-> !pipe_valid)

endmodule
