// Order and handshake of swl_skid against a two-entry reference queue
module swl_skid_props #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic [Width-1:0] in_data_i,
    input logic out_valid_o,
    input logic out_ready_i,
    input logic [Width-1:0] out_data_o,
    input logic out_valid_q,
    input logic spare_valid_q,
    input logic [Width-1:0] spare_data_q
);

  `include "swl_formal.svh"

  logic stalled_q;
  logic [Width-1:0] stalled_data_q;
  logic [1:0][Width-1:0] ref_q;
  logic [1:0][Width-1:0] ref_d;
  logic [1:0] ref_count_q;
  logic [1:0] ref_count_d;
  logic push;
  logic pop;

  // Reference queue, head in entry 0
  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_comb begin
    ref_d = ref_q;
    ref_count_d = ref_count_q;
    if (pop) begin
      ref_d[0] = ref_q[1];
      ref_count_d = ref_count_d - 2'd1;
    end
    if (push) begin
      ref_d[ref_count_d[0]] = in_data_i;
      ref_count_d = ref_count_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_q <= ref_d;
  end

  // Output held back last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid_o && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_data_q <= out_data_o;
  end

  // Ports
  `SWL_PROVE(CountInRange, ref_count_q <= 2'd2)
  `SWL_PROVE(ValidWhenFilled, out_valid_o == (ref_count_q != 2'd0))
  `SWL_PROVE(ReadyWhenRoom, in_ready_o == (ref_count_q != 2'd2))
  `SWL_PROVE(HeadInOrder, !out_valid_o || (out_data_o == ref_q[0]))
  `SWL_PROVE(OutStable, !stalled_q || (out_valid_o && (out_data_o == stalled_data_q)))

  // Spare entry
  `SWL_PROVE(SpareBehindOut, !spare_valid_q || out_valid_q)
  `SWL_PROVE(SpareInOrder, !spare_valid_q || (spare_data_q == ref_q[1]))

endmodule
