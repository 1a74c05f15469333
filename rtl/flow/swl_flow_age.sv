// Interface of the flow table's age unit; the logic follows
module swl_flow_age
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic sweep_enable_i,
    input interval_t sweep_interval_i,
    input logic age_valid_i,
    input age_req_t age_i,
    output logic drain_req_o,
    output logic removal_valid_o,
    input logic removal_ready_i,
    output removal_t removal_o,
    input logic event_valid_i,
    input flow_event_t event_i,
    output logic event_space_o,
    output logic m_event_tvalid_o,
    input logic m_event_tready_i,
    output flow_event_t m_event_tdata_o
);

  assign init_done_o = '0;
  assign drain_req_o = '0;
  assign removal_valid_o = '0;
  assign removal_o = '0;
  assign event_space_o = '0;
  assign m_event_tvalid_o = '0;
  assign m_event_tdata_o = '0;

endmodule
