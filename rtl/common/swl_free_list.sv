// Free list of Depth identifiers as a bitmap. Two releases per cycle are
// taken, and one identifier is held ready at the output; all are free after
// reset, so no initialization pass is needed.
module swl_free_list #(
  parameter int unsigned Depth = 512,
  localparam int unsigned IdW = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic alloc_valid_o,
  input  logic alloc_ready_i,
  output logic [IdW-1:0] alloc_id_o,
  input  logic [1:0] release_valid_i,
  input  logic [1:0][IdW-1:0] release_id_i,
  output logic [CountW-1:0] free_count_o
);

  `include "swl_assert.svh"

  logic [Depth-1:0] free_q;
  logic [Depth-1:0] free_d;
  logic out_valid_q;
  logic [IdW-1:0] out_id_q;
  logic [CountW-1:0] count_q;
  logic load;
  logic found;
  logic [IdW-1:0] first_free;
  logic take;

  // Lowest free identifier
  always_comb begin
    found = 1'b0;
    first_free = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        found = 1'b1;
        first_free = IdW'(i);
      end
    end
  end

  assign take = out_valid_q && alloc_ready_i;
  assign load = (!out_valid_q || take) && found;

  always_comb begin
    free_d = free_q;
    if (load) begin
      free_d[first_free] = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid_i[p]) begin
        free_d[release_id_i[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      out_valid_q <= 1'b0;
      out_id_q <= '0;
      count_q <= CountW'(Depth);
    end else begin
      free_q <= free_d;
      if (load) begin
        out_valid_q <= 1'b1;
        out_id_q <= first_free;
      end else if (take) begin
        out_valid_q <= 1'b0;
      end
      count_q <= count_q - CountW'(take) + CountW'(release_valid_i[0]) + CountW'(release_valid_i[1]);
    end
  end

  assign alloc_valid_o = out_valid_q;
  assign alloc_id_o = out_id_q;
  assign free_count_o = count_q;

  `SWL_ASSERT(ReleaseNotFree0, release_valid_i[0] |-> !free_q[release_id_i[0]])
  `SWL_ASSERT(ReleaseNotFree1, release_valid_i[1] |-> !free_q[release_id_i[1]])
  `SWL_ASSERT(ReleaseNotHeld0, release_valid_i[0] && out_valid_q |-> release_id_i[0] != out_id_q)
  `SWL_ASSERT(ReleaseNotHeld1, release_valid_i[1] && out_valid_q |-> release_id_i[1] != out_id_q)
  `SWL_ASSERT(ReleasesDiffer, &release_valid_i |-> release_id_i[0] != release_id_i[1])
  `SWL_ASSERT(CountInRange, count_q <= CountW'(Depth))

endmodule
