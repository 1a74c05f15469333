// Round-robin arbiter. The grant is combinational from the requests; the
// pointer moves past the granted requester when advance_i is set.
module swl_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] req_i,
    input logic advance_i,
    output logic gnt_valid_o,
    output logic [N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  `include "swl_assert.svh"

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & ~(masked_req - N'(1));
  assign plain_gnt = req_i & ~(req_i - N'(1));
  assign gnt_o = (|masked_req) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  // Requesters above the granted one come first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= ~((gnt_o << 1) - N'(1));
    end
  end

  `SWL_ASSERT_ONEHOT0(GrantOneHot, gnt_o)
  `SWL_ASSERT(GrantIsRequested, (gnt_o & ~req_i) == '0)

endmodule
