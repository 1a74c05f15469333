// Interface rules, credit rules and hop progress of swl_probe_sched_drr
module swl_probe_sched_drr_props
  import swl_lpm_pkg::*;
#(
    parameter int unsigned N = 17,
    parameter int unsigned Cost = 1,
    parameter int unsigned DebtReads = 32,
    parameter int unsigned CreditReads = 32,
    parameter int unsigned HopReads = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic early_enable_i,
    input logic [N-1:0] waiting_i,
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input weight_t [N-1:0] weight_i,
    input logic [N-1:0] fresh_i,
    input logic grant_valid_o,
    input logic [N-1:0] grant_o,
    input logic fresh_go_o,

    // Internal state and decisions
    input logic signed [N-1:0][11:0] deficit_q,
    input logic [N-1:0] gain,
    input logic early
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
  logic [N-1:0] funded;
  logic [N-1:0] capped;
  logic [N-1:0] above_limit;

  // Position of the top set bit of a positive credit, -1 for none
  function automatic int top_bit(logic signed [11:0] deficit);
    top_bit = -1;
    for (int b = 0; b < 11; b++) begin
      if (deficit[b] && !deficit[11]) begin
        top_bit = b;
      end
    end
  endfunction

  assign hop_eligible = |(eligible_i & hop_ready_i);
  assign slots_out = (eligible_i & ~hop_ready_i) == '0;

  // Credit that covers a read, and credit within two quanta or CreditReads
  // reads a unit of weight (at most 510 beats) and what a round may leave.
  // Weights are steady wherever this is checked.
  for (genvar p = 0; p < N; p++) begin : gen_credit
    logic signed [11:0] deficit;
    int quantum;
    int kept;

    assign deficit = $signed(deficit_q[p]);
    assign quantum = (weight_i[p] == '0) ? 1 : int'(weight_i[p]);
    assign funded[p] = deficit >= $signed(12'(Cost));
    assign kept = (quantum * int'(CreditReads * Cost) < 510) ? quantum * int'(CreditReads * Cost) : 510;
    assign capped[p] = int'(deficit) <= ((2 * quantum > kept) ? 2 * quantum : kept) + int'(Cost) - 1;
    assign above_limit[p] = int'(deficit) >= -int'((DebtReads + HopReads) * Cost);
  end

  // Caller's side
  `SWL_ASSUME(EligibleBacklogged, (eligible_i & ~backlogged_i) == '0)
  `SWL_ASSUME(HopsBacklogged, (hop_ready_i & ~backlogged_i) == '0)
  `SWL_ASSUME(EarlyEnabled, !enable_i || early_enable_i)
  `SWL_ASSUME(HopsEligible, !enable_i || ((hop_ready_i & ~eligible_i) == '0))
  `SWL_ASSUME(FreshOneHot, (fresh_i & (fresh_i - N'(1))) == '0)
  `SWL_ASSUME(FreshIdle, (fresh_i & backlogged_i) == '0)

  // Every hop belongs to a primary granted earlier that holds a tracker slot,
  // which bounds the debt that hops below the floor can leave
  `SWL_ASSUME(DebtWithinLimit, above_limit == '1)

  // Grant rules
  `SWL_PROVE(GrantOnlyEligible, (grant_o & ~(eligible_i | fresh_i)) == '0)
  `SWL_PROVE(GrantOneHot, (grant_o & (grant_o - N'(1))) == '0)
  `SWL_PROVE(GrantValidNamed, grant_valid_o == (grant_o != '0))
  `SWL_PROVE(GrantEnabled, !grant_valid_o || enable_i || early_enable_i)

  // Credit rules: eligible credit is granted before a new round starts, and
  // no participant keeps more than its cap
  `SWL_PROVE(RoundOnlyWithoutCredit, (gain == '0) || ((eligible_i & funded) == '0))
  `SWL_PROVE(CreditGranted,
             !(enable_i && !early && ((eligible_i & funded) != '0)) ||
             ((grant_o & eligible_i & funded) != '0))
  `SWL_PROVE(CreditCapped, capped == '1)

  // Credit is granted by band, the top set bit of the credit, so no request
  // holds a higher band than the one granted
  for (genvar p = 0; p < N; p++) begin : gen_order
    for (genvar q = 0; q < N; q++) begin : gen_other
      if (p != q) begin : gen_pair
        `SWL_PROVE(CreditByBand,
                   !(enable_i && !early && grant_o[p] && eligible_i[q] && funded[q]) ||
                   (top_bit(deficit_q[q]) <= top_bit(deficit_q[p])))
      end
    end
  end

  // A fresh grant never goes to a participant with work waiting ahead
  `SWL_PROVE(FreshOnlyFromIdle, !fresh_go_o || ((grant_o & waiting_i) == '0))

  // Hops need no tracker slot, so with every slot taken a hop still goes. A
  // fresh read has a slot, so it never comes with the slots out.
  `SWL_PROVE(HopsAlwaysGo, !(enable_i && hop_eligible) || grant_valid_o)
  `SWL_PROVE(
      HopWithoutSlot,
      !(enable_i && hop_eligible && slots_out && (fresh_i == '0)) || ((grant_o & hop_ready_i) != '0))

endmodule
