// Proof harness of swl_flow_completion with free inputs
module swl_flow_completion_formal
  import swl_flow_pkg::*;
#(
    parameter int unsigned Tenants = 2,
    parameter int unsigned Entries = 32,
    localparam flow_cfg_t Cfg = '{
        num_tenants: Tenants,
        way_depth: 1024,
        result_entries: Entries
    },
    localparam int unsigned T = Tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic result_valid_i,
    input table_result_t result_i,
    input logic credit_valid_i,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,
    input logic m_result_tready_i,
    input logic track_pick_i
);

  logic started_q = 1'b0;
  logic credit_ready;
  logic result_tvalid;
  flow_result_t result_tdata;
  logic release_valid;
  tenant_t release_tenant;
  credit_count_t [T-1:0] credits;
  logic [T-1:0] credit_stall;
  logic credit_overflow;
  tenant_t credit_overflow_tenant;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  swl_flow_completion #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(result_tvalid),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(result_tdata),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .credit_stall_o(credit_stall),
      .credit_overflow_o(credit_overflow),
      .credit_overflow_tenant_o(credit_overflow_tenant)
  );

  swl_flow_completion_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(result_tvalid),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(result_tdata),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .track_pick_i(track_pick_i)
  );

endmodule
