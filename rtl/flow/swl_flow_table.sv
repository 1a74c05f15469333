// Interface of the flow table's table unit; the logic follows
module swl_flow_table
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic in_valid_i,
    input hashed_slot_t in_i,
    output logic result_valid_o,
    output table_result_t result_o,
    output logic pass_valid_o,
    output pass_result_t pass_o,
    output logic age_valid_o,
    output age_req_t age_o
);

  assign init_done_o = '0;
  assign result_valid_o = '0;
  assign result_o = '0;
  assign pass_valid_o = '0;
  assign pass_o = '0;
  assign age_valid_o = '0;
  assign age_o = '0;

endmodule
