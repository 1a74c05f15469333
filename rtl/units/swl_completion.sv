module swl_completion
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Order list append at admission
  input  logic adm_valid_i,
  input  lookup_t adm_i,

  input  logic decision_valid_i,
  input  decision_t decision_i,

  input  logic [T-1:0][1:0][1:0] default_valid_i,
  input  nexthop_t [T-1:0][1:0][1:0] default_nexthop_i,

  // Result credits
  input  logic credit_valid_i,
  output logic credit_ready_o,
  input  tenant_t credit_tenant_i,
  input  logic [CreditW-1:0] credit_count_i,

  // Result stream
  output logic m_result_tvalid_o,
  input  logic m_result_tready_i,
  output result_t m_result_tdata_o,

  output logic sent_valid_o,
  output ctx_t sent_ctx_o,

  output err_event_t credit_overflow_o
);

endmodule
