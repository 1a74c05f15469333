// Interface rules and hop progress of swl_probe_sched_drr
module swl_probe_sched_drr_props
  import swl_lpm_pkg::*;
#(
    parameter int unsigned N = 17,
    parameter int unsigned WaitBound = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input logic grant_valid_o,
    input logic [N-1:0] grant_o
);

  `include "swl_formal.svh"

  localparam int unsigned WaitW = $clog2(WaitBound + 2);

  logic [N-1:0][WaitW-1:0] waited_q;
  logic [N-1:0][WaitW-1:0] waited_d;
  logic [N-1:0] overdue;
  logic hop_eligible;
  logic slots_out;

  // Cycles a ready hop has gone without its grant
  always_comb begin
    for (int p = 0; p < N; p++) begin
      waited_d[p] = waited_q[p];
      if (!hop_ready_i[p] || grant_o[p]) begin
        waited_d[p] = '0;
      end else if (enable_i && (waited_q[p] != WaitW'(WaitBound + 1))) begin
        waited_d[p] = waited_q[p] + WaitW'(1);
      end
      overdue[p] = waited_q[p] > WaitW'(WaitBound);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      waited_q <= waited_d;
    end
  end

  assign hop_eligible = |(eligible_i & hop_ready_i);
  assign slots_out = (eligible_i & ~hop_ready_i) == '0;

  // Caller's side
  `SWL_ASSUME(EligibleBacklogged, (eligible_i & ~backlogged_i) == '0)
  `SWL_ASSUME(HopsBacklogged, (hop_ready_i & ~backlogged_i) == '0)
  `SWL_ASSUME(EligibleEnabled, enable_i || (eligible_i == '0))
  `SWL_ASSUME(HopsEligible, !enable_i || ((hop_ready_i & ~eligible_i) == '0))

  // Grant rules
  `SWL_PROVE(GrantOnlyEligible, (grant_o & ~eligible_i) == '0)
  `SWL_PROVE(GrantOneHot, (grant_o & (grant_o - N'(1))) == '0)
  `SWL_PROVE(GrantValidNamed, grant_valid_o == (grant_o != '0))

  // Hops need no tracker slot, so with every slot taken a hop still goes
  `SWL_PROVE(HopsAlwaysGo, !hop_eligible || grant_valid_o)
  `SWL_PROVE(HopWithoutSlot, !(hop_eligible && slots_out) || ((grant_o & hop_ready_i) != '0))

  // A hop waits a bounded number of cycles while the port has room
  `SWL_PROVE(HopWaitBound, overdue == '0)

endmodule
