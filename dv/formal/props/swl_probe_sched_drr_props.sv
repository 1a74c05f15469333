// Interface rules and hop progress of swl_probe_sched_drr
module swl_probe_sched_drr_props #(
    parameter int unsigned N = 17
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic early_enable_i,
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input logic [N-1:0] fresh_i,
    input logic grant_valid_o,
    input logic [N-1:0] grant_o
);

  `include "swl_formal.svh"

  // Set by the proof of this block alone
`ifdef SWL_UNIT_DRR
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  logic hop_eligible;
  logic slots_out;

  assign hop_eligible = |(eligible_i & hop_ready_i);
  assign slots_out = (eligible_i & ~hop_ready_i) == '0;

  // Caller's side
  `SWL_ASSUME(EligibleBacklogged, (eligible_i & ~backlogged_i) == '0)
  `SWL_ASSUME(HopsBacklogged, (hop_ready_i & ~backlogged_i) == '0)
  `SWL_ASSUME(EarlyEnabled, !enable_i || early_enable_i)
  `SWL_ASSUME(HopsEligible, !enable_i || ((hop_ready_i & ~eligible_i) == '0))
  `SWL_ASSUME(FreshOneHot, (fresh_i & (fresh_i - N'(1))) == '0)
  `SWL_ASSUME(FreshIdle, (fresh_i & backlogged_i) == '0)

  // Grant rules
  `SWL_PROVE(GrantOnlyEligible, (grant_o & ~(eligible_i | fresh_i)) == '0)
  `SWL_PROVE(GrantOneHot, (grant_o & (grant_o - N'(1))) == '0)
  `SWL_PROVE(GrantValidNamed, grant_valid_o == (grant_o != '0))
  `SWL_PROVE(GrantEnabled, !grant_valid_o || enable_i || early_enable_i)

  // Hops need no tracker slot, so with every slot taken a hop still goes. A
  // fresh read has a slot, so it never comes with the slots out.
  `SWL_PROVE(HopsAlwaysGo, !(enable_i && hop_eligible) || grant_valid_o)
  `SWL_PROVE(
      HopWithoutSlot,
      !(enable_i && hop_eligible && slots_out && (fresh_i == '0)) || ((grant_o & hop_ready_i) != '0))

endmodule
