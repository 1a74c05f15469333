module swl_admission
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Lookup request stream
  input  logic s_lookup_tvalid_i,
  output logic s_lookup_tready_o,
  input  lookup_req_t s_lookup_tdata_i,
  output logic [T-1:0] ingress_space_o,

  // Live tenant configuration
  input  logic engine_enable_i,
  input  tenant_cfg_t [T-1:0] tenant_cfg_i,

  // Bubble requests, one pulse per free cycle wanted downstream
  input  logic [1:0] hold_req_i,

  // Admitted lookup, to hashing, completion and the probe scheduler
  output logic adm_valid_o,
  output lookup_t adm_o,

  // Context releases from priority select
  input  logic [1:0] release_valid_i,
  input  ctx_t [1:0] release_ctx_i,

  // Quota and drain state, to the register file
  output quota_t [T-1:0] guarantee_charged_o,
  output quota_t shared_in_use_o,
  output logic [T-1:0][1:0] bank_busy_o,
  output logic idle_o,
  output err_event_t bad_tenant_o
);

endmodule
