module swl_prio_select
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic cand_valid_i,
  input  cand_t cand_i,
  input  budget_t [T-1:0][1:0] budget_i,

  // Rounds of primaries to the probe scheduler
  output logic round_valid_o,
  input  logic round_ready_i,
  output round_req_t round_o,
  output logic hold_req_o,

  input  logic issue_valid_i,
  input  issue_t issue_i,

  input  logic outcome_valid_i,
  input  outcome_t outcome_i,

  output logic decision_valid_o,
  output decision_t decision_o,

  input  logic sent_valid_i,
  input  ctx_t sent_ctx_i,

  output logic [1:0] release_valid_o,
  output ctx_t [1:0] release_ctx_o
);

endmodule
