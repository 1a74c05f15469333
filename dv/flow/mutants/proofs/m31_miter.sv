// The flow register file against its copy with the m31 mutant, from a common reset
module m31_miter
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowSmall,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    input quota_t [T-1:0] in_use_i,
    input logic [QuotaW:0] shared_in_use_i,
    input entry_count_t [T-1:0] entries_i,
    input logic table_empty_i,
    input logic cmd_idle_i,
    input credit_count_t [T-1:0] credits_i,
    input logic [T-1:0] credit_stall_i,
    input flow_stat_t stat_i,
    input logic [FlowErrCauses-1:0] err_event_i,
    input tenant_t [FlowErrCauses-1:0] err_tenant_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle, where the flops without reset start alike
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.pready_q == u_gate.pready_q);
      assume (u_gold.pslverr_q == u_gate.pslverr_q);
      assume (u_gold.prdata_q == u_gate.prdata_q);
      assume (u_gold.irq_q == u_gate.irq_q);
    end
  end

  logic [1:0][31:0] prdata;
  logic [1:0] pready;
  logic [1:0] pslverr;
  flow_tenant_cfg_t [1:0][T-1:0] tenant_cfg;
  weight_t [1:0] lookup_weight;
  weight_t [1:0] cmd_weight;
  matrices_t [1:0] matrices;
  logic [1:0] sweep_enable;
  interval_t [1:0] sweep_interval;
  logic [1:0] matrix_write;
  logic [1:0] irq;

  swl_flow_regs_gold #(
      .Build(Build)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata[0]),
      .pready_o(pready[0]),
      .pslverr_o(pslverr[0]),
      .tenant_cfg_o(tenant_cfg[0]),
      .lookup_weight_o(lookup_weight[0]),
      .cmd_weight_o(cmd_weight[0]),
      .matrices_o(matrices[0]),
      .sweep_enable_o(sweep_enable[0]),
      .sweep_interval_o(sweep_interval[0]),
      .matrix_write_o(matrix_write[0]),
      .in_use_i(in_use_i),
      .shared_in_use_i(shared_in_use_i),
      .entries_i(entries_i),
      .table_empty_i(table_empty_i),
      .cmd_idle_i(cmd_idle_i),
      .credits_i(credits_i),
      .credit_stall_i(credit_stall_i),
      .stat_i(stat_i),
      .err_event_i(err_event_i),
      .err_tenant_i(err_tenant_i),
      .irq_o(irq[0])
  );

  swl_flow_regs_gate #(
      .Build(Build)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata[1]),
      .pready_o(pready[1]),
      .pslverr_o(pslverr[1]),
      .tenant_cfg_o(tenant_cfg[1]),
      .lookup_weight_o(lookup_weight[1]),
      .cmd_weight_o(cmd_weight[1]),
      .matrices_o(matrices[1]),
      .sweep_enable_o(sweep_enable[1]),
      .sweep_interval_o(sweep_interval[1]),
      .matrix_write_o(matrix_write[1]),
      .in_use_i(in_use_i),
      .shared_in_use_i(shared_in_use_i),
      .entries_i(entries_i),
      .table_empty_i(table_empty_i),
      .cmd_idle_i(cmd_idle_i),
      .credits_i(credits_i),
      .credit_stall_i(credit_stall_i),
      .stat_i(stat_i),
      .err_event_i(err_event_i),
      .err_tenant_i(err_tenant_i),
      .irq_o(irq[1])
  );

  // Same outputs in every cycle
  always_comb begin
    assert (prdata[0] == prdata[1]);
    assert (pready[0] == pready[1]);
    assert (pslverr[0] == pslverr[1]);
    assert (tenant_cfg[0] == tenant_cfg[1]);
    assert (lookup_weight[0] == lookup_weight[1]);
    assert (cmd_weight[0] == cmd_weight[1]);
    assert (matrices[0] == matrices[1]);
    assert (sweep_enable[0] == sweep_enable[1]);
    assert (sweep_interval[0] == sweep_interval[1]);
    assert (matrix_write[0] == matrix_write[1]);
    assert (irq[0] == irq[1]);
  end

  // The same state, with the write flag equal while an access is decoded
  always_comb begin
    assert (u_gold.dec_q == u_gate.dec_q);
    assert (u_gold.strobe_full_q == u_gate.strobe_full_q);
    assert (u_gold.wdata_q == u_gate.wdata_q);
    assert (u_gold.decoded_q == u_gate.decoded_q);
    assert (u_gold.pready_q == u_gate.pready_q);
    assert (u_gold.pslverr_q == u_gate.pslverr_q);
    assert (u_gold.prdata_q == u_gate.prdata_q);
    assert (u_gold.sweep_enable_q == u_gate.sweep_enable_q);
    assert (u_gold.err_status_q == u_gate.err_status_q);
    assert (u_gold.irq_mask_q == u_gate.irq_mask_q);
    assert (u_gold.err_tenant_q == u_gate.err_tenant_q);
    assert (u_gold.sweep_interval_q == u_gate.sweep_interval_q);
    assert (u_gold.lookup_weight_q == u_gate.lookup_weight_q);
    assert (u_gold.cmd_weight_q == u_gate.cmd_weight_q);
    assert (u_gold.irq_q == u_gate.irq_q);
    assert (u_gold.tenant_enable_q == u_gate.tenant_enable_q);
    assert (u_gold.entry_limit_q == u_gate.entry_limit_q);
    assert (u_gold.age_limit_q == u_gate.age_limit_q);
    assert (u_gold.guaranteed_q == u_gate.guaranteed_q);
    assert (u_gold.shared_q == u_gate.shared_q);
    assert (u_gold.matrix_q == u_gate.matrix_q);
    assert (u_gold.entries_group_q == u_gate.entries_group_q);
    assert (u_gold.entries_total_q == u_gate.entries_total_q);
    assert (u_gold.u_stats.step_q == u_gate.u_stats.step_q);
    assert (u_gold.u_stats.clear_q == u_gate.u_stats.clear_q);
    assert (u_gold.u_stats.low_q == u_gate.u_stats.low_q);
    assert (u_gold.u_stats.high_q == u_gate.u_stats.high_q);
    assert (u_gold.u_stats.low_full_q == u_gate.u_stats.low_full_q);
    assert (u_gold.u_stats.select_q == u_gate.u_stats.select_q);
    assert (u_gold.u_stats.read_high_q == u_gate.u_stats.read_high_q);
    assert (u_gold.u_stats.held_q == u_gate.u_stats.held_q);
    if (u_gold.decoded_q) begin
      assert (u_gold.write_q == u_gate.write_q);
    end
  end

endmodule
