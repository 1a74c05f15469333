// Order and occupancy of swl_fifo against a reference queue
module swl_fifo_props #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 8,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic [Width-1:0] in_data_i,
    input logic out_valid_o,
    input logic out_ready_i,
    input logic [Width-1:0] out_data_o,
    input logic [CountW-1:0] count_o,
    input logic [Depth-1:0][Width-1:0] mem_q,
    input logic [PtrW-1:0] wr_ptr_q,
    input logic [PtrW-1:0] rd_ptr_q
);

  `include "swl_formal.svh"

  logic stalled_q;
  logic [Width-1:0] stalled_data_q;
  logic [Depth-1:0][Width-1:0] ref_q;
  logic [Depth-1:0][Width-1:0] ref_d;
  logic [CountW-1:0] ref_count_q;
  logic [CountW-1:0] ref_count_d;
  logic push;
  logic pop;
  logic [Depth-1:0] stored_ok;
  logic [PtrW:0] wr_expected;

  // Reference queue, head in entry 0
  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_comb begin
    ref_d = ref_q;
    ref_count_d = ref_count_q;
    if (pop) begin
      for (int i = 0; i < Depth - 1; i++) begin
        ref_d[i] = ref_q[i+1];
      end
      ref_count_d = ref_count_d - CountW'(1);
    end
    if (push) begin
      ref_d[ref_count_d] = in_data_i;
      ref_count_d = ref_count_d + CountW'(1);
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

  // Storage seen from the read pointer, for the induction step
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [PtrW:0] index;
      index = (PtrW + 1)'(rd_ptr_q) + (PtrW + 1)'(i);
      if (index >= (PtrW + 1)'(Depth)) begin
        index = index - (PtrW + 1)'(Depth);
      end
      stored_ok[i] = (i >= ref_count_q) || (mem_q[index[PtrW-1:0]] == ref_q[i]);
    end
    wr_expected = (PtrW + 1)'(rd_ptr_q) + (PtrW + 1)'(ref_count_q);
    if (wr_expected >= (PtrW + 1)'(Depth)) begin
      wr_expected = wr_expected - (PtrW + 1)'(Depth);
    end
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
  `SWL_PROVE(CountInRange, ref_count_q <= CountW'(Depth))
  `SWL_PROVE(CountMatches, count_o == ref_count_q)
  `SWL_PROVE(ValidWhenFilled, out_valid_o == (ref_count_q != '0))
  `SWL_PROVE(ReadyWhenRoom, in_ready_o == (ref_count_q != CountW'(Depth)))
  `SWL_PROVE(HeadInOrder, !out_valid_o || (out_data_o == ref_q[0]))
  `SWL_PROVE(OutStable, !stalled_q || (out_valid_o && (out_data_o == stalled_data_q)))

  // Pointers and storage
  `SWL_PROVE(StorageInOrder, stored_ok == '1)
  `SWL_PROVE(PointersApart, wr_ptr_q == wr_expected[PtrW-1:0])
  `SWL_PROVE(PointersInRange, (int'(rd_ptr_q) < int'(Depth)) && (int'(wr_ptr_q) < int'(Depth)))

endmodule
