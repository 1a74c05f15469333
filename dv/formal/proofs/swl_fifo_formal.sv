// Proof harness of swl_fifo and swl_skid with free inputs
module swl_fifo_formal #(
    parameter  int unsigned Depth  = 3,
    parameter  int unsigned Width  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fifo_in_valid_i,
    input logic [Width-1:0] fifo_in_data_i,
    input logic fifo_out_ready_i,
    input logic skid_in_valid_i,
    input logic [Width-1:0] skid_in_data_i,
    input logic skid_out_ready_i
);

  logic started_q = 1'b0;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic [Width-1:0] fifo_out_data;
  logic [CountW-1:0] fifo_count;
  logic skid_in_ready;
  logic skid_out_valid;
  logic [Width-1:0] skid_out_data;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  swl_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fifo_in_valid_i),
      .in_ready_o(fifo_in_ready),
      .in_data_i(fifo_in_data_i),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready_i),
      .out_data_o(fifo_out_data),
      .count_o(fifo_count)
  );

  swl_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(skid_in_valid_i),
      .in_ready_o(skid_in_ready),
      .in_data_i(skid_in_data_i),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready_i),
      .out_data_o(skid_out_data)
  );

endmodule
