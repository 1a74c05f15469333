// Two-entry skid buffer: registers valid, data and ready
module swl_skid #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    output logic in_ready_o,
    input logic [Width-1:0] in_data_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [Width-1:0] out_data_o
);

  `include "swl_assert.svh"

  logic out_valid_q;
  logic [Width-1:0] out_data_q;
  logic spare_valid_q;
  logic [Width-1:0] spare_data_q;

  assign in_ready_o  = !spare_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_ready_i) begin
        out_valid_q   <= spare_valid_q || in_valid_i;
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && !spare_valid_q) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_ready_i) begin
      out_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    if (in_valid_i && in_ready_o && out_valid_q && !out_ready_i) begin
      spare_data_q <= in_data_i;
    end
  end

  `SWL_ASSERT_HANDSHAKE(OutStable, out_valid_o, out_ready_i, out_data_o)

endmodule
