// Proof harness of swl_free_list with free inputs
module swl_free_list_formal #(
    parameter int unsigned Depth = 32,
    localparam int unsigned IdW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_ready_i,
    input logic [1:0] release_valid_i,
    input logic [1:0][IdW-1:0] release_id_i
);

  logic started_q = 1'b0;
  logic alloc_valid;
  logic [IdW-1:0] alloc_id;
  logic [CountW-1:0] free_count;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  swl_free_list #(
      .Depth(Depth)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready_i),
      .alloc_id_o(alloc_id),
      .release_valid_i(release_valid_i),
      .release_id_i(release_id_i),
      .free_count_o(free_count)
  );

endmodule
