// Interface of the flow table's cmd unit; the logic follows
module swl_flow_cmd
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_cmd_tvalid_i,
    output logic s_cmd_tready_o,
    input flow_cmd_t s_cmd_tdata_i,
    output logic m_rsp_tvalid_o,
    input logic m_rsp_tready_i,
    output flow_rsp_t m_rsp_tdata_o,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic matrix_write_i,
    output logic slot_valid_o,
    input logic slot_ready_i,
    output pipe_slot_t slot_o,
    input logic pass_valid_i,
    input pass_result_t pass_i,
    input logic removal_valid_i,
    output logic removal_ready_o,
    input removal_t removal_i,
    output logic event_valid_o,
    output flow_event_t event_o,
    input logic event_space_i,
    output entry_count_t [T-1:0] entries_o,
    output logic table_empty_o,
    output logic idle_o,
    output logic insert_o,
    output logic insert_fail_o,
    output logic delete_o,
    output logic aged_o,
    output tenant_t stat_tenant_o,
    output logic move_o,
    output logic pass_o,
    output logic depth_valid_o,
    output logic [DepthBinW-1:0] depth_o
);

  assign s_cmd_tready_o = '0;
  assign m_rsp_tvalid_o = '0;
  assign m_rsp_tdata_o = '0;
  assign slot_valid_o = '0;
  assign slot_o = '0;
  assign removal_ready_o = '0;
  assign event_valid_o = '0;
  assign event_o = '0;
  assign entries_o = '0;
  assign table_empty_o = '0;
  assign idle_o = '0;
  assign insert_o = '0;
  assign insert_fail_o = '0;
  assign delete_o = '0;
  assign aged_o = '0;
  assign stat_tenant_o = '0;
  assign move_o = '0;
  assign pass_o = '0;
  assign depth_valid_o = '0;
  assign depth_o = '0;

endmodule
