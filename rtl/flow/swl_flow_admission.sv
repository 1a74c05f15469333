// Interface of the flow table's admission unit; the logic follows
module swl_flow_admission
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input flow_lookup_req_t s_lookup_tdata_i,
    output logic [T-1:0] ingress_space_o,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input weight_t lookup_weight_i,
    input weight_t cmd_weight_i,
    input logic release_valid_i,
    input tenant_t release_tenant_i,
    input logic cmd_slot_valid_i,
    output logic cmd_slot_ready_o,
    input pipe_slot_t cmd_slot_i,
    input logic drain_req_i,
    output logic pipe_valid_o,
    output pipe_slot_t pipe_o,
    output quota_t [T-1:0] in_use_o,
    output logic [QuotaW:0] shared_in_use_o,
    output logic lookup_o,
    output tenant_t lookup_tenant_o,
    output logic bad_tenant_o
);

  assign s_lookup_tready_o = '0;
  assign ingress_space_o = '0;
  assign cmd_slot_ready_o = '0;
  assign pipe_valid_o = '0;
  assign pipe_o = '0;
  assign in_use_o = '0;
  assign shared_in_use_o = '0;
  assign lookup_o = '0;
  assign lookup_tenant_o = '0;
  assign bad_tenant_o = '0;

endmodule
