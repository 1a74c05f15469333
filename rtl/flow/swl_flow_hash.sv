// Interface of the flow table's hash unit; the logic follows
module swl_flow_hash
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input matrices_t matrices_i,
    input logic in_valid_i,
    input pipe_slot_t in_i,
    output logic out_valid_o,
    output hashed_slot_t out_o
);

  assign out_valid_o = '0;
  assign out_o = '0;

endmodule
