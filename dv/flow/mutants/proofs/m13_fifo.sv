// FIFO for the m13 proof. Both copies take the miter's free outputs.
module swl_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    output logic in_ready_o,
    input logic [Width-1:0] in_data_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  assign in_ready_o = m13_miter.meta_in_ready_i;
  assign out_valid_o = m13_miter.meta_out_valid_i;
  assign out_data_o = Width'(m13_miter.meta_out_data_i);
  assign count_o = CountW'(m13_miter.meta_count_i);

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, in_valid_i, in_data_i, out_ready_i};

endmodule
