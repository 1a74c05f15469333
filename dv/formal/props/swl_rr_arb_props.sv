// Grant rules and bounded wait of swl_rr_arb
module swl_rr_arb_props #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] req_i,
    input logic advance_i,
    input logic gnt_valid_o,
    input logic [N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o
);

  `include "swl_formal.svh"

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] waited_q;
  logic [N-1:0][WaitW-1:0] waited_d;
  logic [N-1:0] overdue;
  logic granted;

  // Grants that went to others while a request stayed up
  assign granted = advance_i && gnt_valid_o;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      waited_d[i] = waited_q[i];
      if (!req_i[i] || (granted && gnt_o[i])) begin
        waited_d[i] = '0;
      end else if (granted && (waited_q[i] != WaitW'(N))) begin
        waited_d[i] = waited_q[i] + WaitW'(1);
      end
      overdue[i] = waited_q[i] > WaitW'(N - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      waited_q <= waited_d;
    end
  end

  // Grant rules
  `SWL_PROVE(GrantOnlyRequested, (gnt_o & ~req_i) == '0)
  `SWL_PROVE(GrantOneHot, (gnt_o & (gnt_o - N'(1))) == '0)
  `SWL_PROVE(GrantWhenRequested, gnt_valid_o == (req_i != '0))
  `SWL_PROVE(GrantNamed, (gnt_valid_o == (gnt_o != '0)) && (!gnt_valid_o || gnt_o[gnt_idx_o]))

  // A request held up is granted within N - 1 grants to others
  `SWL_PROVE(GrantWithinBound, overdue == '0)

endmodule
