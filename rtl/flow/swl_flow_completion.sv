// Interface of the flow table's completion unit; the logic follows
module swl_flow_completion
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic result_valid_i,
    input table_result_t result_i,
    input logic credit_valid_i,
    output logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,
    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output flow_result_t m_result_tdata_o,
    output logic release_valid_o,
    output tenant_t release_tenant_o,
    output credit_count_t [T-1:0] credits_o,
    output logic [T-1:0] credit_stall_o,
    output logic credit_overflow_o,
    output tenant_t credit_overflow_tenant_o
);

  assign credit_ready_o = '0;
  assign m_result_tvalid_o = '0;
  assign m_result_tdata_o = '0;
  assign release_valid_o = '0;
  assign release_tenant_o = '0;
  assign credits_o = '0;
  assign credit_stall_o = '0;
  assign credit_overflow_o = '0;
  assign credit_overflow_tenant_o = '0;

endmodule
