// Flow table testbench top: flat ports sized for the large build
module swl_flow_tb_top #(
    parameter int Build = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input logic [343:0] s_lookup_tdata_i,
    output logic [15:0] ingress_space_o,

    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output logic [71:0] m_result_tdata_o,

    input logic credit_valid_i,
    output logic credit_ready_o,
    input logic [3:0] credit_tenant_i,
    input logic [7:0] credit_count_i,

    input logic s_cmd_tvalid_i,
    output logic s_cmd_tready_o,
    input logic [391:0] s_cmd_tdata_i,
    output logic m_rsp_tvalid_o,
    input logic m_rsp_tready_i,
    output logic [71:0] m_rsp_tdata_o,

    output logic m_event_tvalid_o,
    input logic m_event_tready_i,
    output logic [423:0] m_event_tdata_o,

    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [15:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output logic irq_o
);
  /* verilator coverage_off */

  import swl_flow_pkg::*;

  localparam flow_cfg_t Cfg = flow_cfg(flow_build_e'(Build));
  localparam int unsigned T = Cfg.num_tenants;

  logic [T-1:0] ingress_space;
  flow_result_t result;
  flow_rsp_t rsp;
  flow_event_t event_data;

  assign ingress_space_o = 16'(ingress_space);
  assign m_result_tdata_o = 72'(result);
  assign m_rsp_tdata_o = 72'(rsp);
  assign m_event_tdata_o = 424'(event_data);

  // A netlist has the build fixed and no parameter
`ifdef SWL_NETLIST
  swl_flow dut (
`else
  swl_flow #(
      .Build(flow_build_e'(Build))
  ) dut (
`endif
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tready_o(s_lookup_tready_o),
      .s_lookup_tdata_i(flow_lookup_req_t'(s_lookup_tdata_i)),
      .ingress_space_o(ingress_space),
      .m_result_tvalid_o(m_result_tvalid_o),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(result),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready_o),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .s_cmd_tvalid_i(s_cmd_tvalid_i),
      .s_cmd_tready_o(s_cmd_tready_o),
      .s_cmd_tdata_i(flow_cmd_t'(s_cmd_tdata_i)),
      .m_rsp_tvalid_o(m_rsp_tvalid_o),
      .m_rsp_tready_i(m_rsp_tready_i),
      .m_rsp_tdata_o(rsp),
      .m_event_tvalid_o(m_event_tvalid_o),
      .m_event_tready_i(m_event_tready_i),
      .m_event_tdata_o(event_data),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o)
  );

  /* verilator coverage_on */
endmodule
