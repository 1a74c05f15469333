// Interface of the flow table's regs unit; the logic follows
module swl_flow_regs
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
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
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output flow_tenant_cfg_t [T-1:0] tenant_cfg_o,
    output weight_t lookup_weight_o,
    output weight_t cmd_weight_o,
    output matrices_t matrices_o,
    output logic sweep_enable_o,
    output interval_t sweep_interval_o,
    output logic matrix_write_o,
    input quota_t [T-1:0] in_use_i,
    input logic [QuotaW:0] shared_in_use_i,
    input entry_count_t [T-1:0] entries_i,
    input logic table_empty_i,
    input logic cmd_idle_i,
    input credit_count_t [T-1:0] credits_i,
    input logic [T-1:0] credit_stall_i,
    input flow_stat_t stat_i,
    input logic [FlowErrCauses-1:0] err_event_i,
    input tenant_t [FlowErrCauses-1:0] err_tenant_i,
    output logic irq_o
);

  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign tenant_cfg_o = '0;
  assign lookup_weight_o = '0;
  assign cmd_weight_o = '0;
  assign matrices_o = '0;
  assign sweep_enable_o = '0;
  assign sweep_interval_o = '0;
  assign matrix_write_o = '0;
  assign irq_o = '0;

endmodule
