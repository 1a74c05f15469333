// Proof harness of swl_rr_arb with free inputs
module swl_rr_arb_formal #(
    parameter int unsigned N = 5,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] req_i,
    input logic advance_i
);

  logic started_q = 1'b0;
  logic gnt_valid;
  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  swl_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .advance_i(advance_i),
      .gnt_valid_o(gnt_valid),
      .gnt_o(gnt),
      .gnt_idx_o(gnt_idx)
  );

endmodule
