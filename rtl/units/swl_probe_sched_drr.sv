// Deficit round robin on read beats for the probe scheduler. A round gives
// every active participant its quantum, and an active participant keeps the
// credit it could not spend, up to two quanta or CreditReads reads a unit of
// weight, so that a participant whose reads all wait at the memory sends its
// share when they come back. Grants go to the eligible participants whose
// credit covers a read, highest credit band first (the top set bit of the
// credit) and in rotation within the band, and the next round starts only
// when none of them has credit left, in the same cycle as its first grant. A
// participant back from idle, with nothing queued here or waiting ahead of
// the scheduler, is served early while it may borrow. Overflow hops always
// go, and every grant is charged.
module swl_probe_sched_drr
  import swl_lpm_pkg::*;
#(
    parameter int unsigned N = 17,
    parameter int unsigned Cost = 1,
    parameter int unsigned DebtReads = 32,
    parameter int unsigned CreditReads = 32,
    parameter int unsigned HopReads = 512,
    parameter int unsigned ArriveW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants allowed this cycle, and early grants, which may overdraw the
    // grant budget
    input logic enable_i,
    input logic early_enable_i,

    // Participant state: work waiting ahead of the scheduler, work held and
    // queued reads (all three registered by the caller), a read that needs
    // no tracker slot, and a read that can go this cycle
    input logic [N-1:0] waiting_i,
    input logic [N-1:0] active_i,
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input weight_t [N-1:0] weight_i,

    // Reads queued this cycle, counted for a participant back from idle
    input logic [N-1:0][ArriveW-1:0] arrive_i,

    // Idle participant whose arriving read can go this cycle, at most one
    input logic [N-1:0] fresh_i,

    output logic grant_valid_o,
    output logic [N-1:0] grant_o,
    output logic fresh_go_o
);

  `include "swl_assert.svh"

  localparam int unsigned DeficitW = 12;
  localparam int signed DeficitFloor = -int'(DebtReads * Cost);
  localparam int signed BorrowMin = int'(Cost) + DeficitFloor;

  // Hops granted below the floor take the deficit further down, by at most
  // one read for every slot that holds a primary
  localparam int signed DebtLimit = DeficitFloor - int'(HopReads * Cost);

  // Credit kept from round to round: two quanta, or CreditReads reads for
  // each unit of weight up to the largest two quanta, and the part of a read
  // that a round may leave. With small weights a round lasts a few cycles,
  // far less than the memory latency for which a busy participant's list can
  // stay empty, so two quanta alone would let it lose most of its share. The
  // kept credit follows the weight, so every participant can cover the same
  // number of rounds.
  localparam int signed CreditUnit = int'(CreditReads * Cost);
  localparam int signed TwoQuantaMax = 2 * (2 ** WeightW - 1);
  localparam int signed KeptReset = (CreditUnit < TwoQuantaMax) ? CreditUnit : TwoQuantaMax;
  localparam int signed CapReset = ((KeptReset > 2) ? KeptReset : 2) + int'(Cost) - 1;
  localparam int signed CapMax = TwoQuantaMax + int'(Cost) - 1;

  // Credit bands 1 and up, band b holding credit of 2**b or more. Band 0
  // holds every funded participant, so it orders nothing.
  localparam int unsigned BandCount = $clog2(CapMax + 1);

  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic signed [DeficitW+1:0] deficit_wide_t;

  if (DebtLimit < -(2 ** (DeficitW - 1)) || CapMax > 2 ** (DeficitW - 1) - 1) begin : gen_width_check
    $error("deficit too narrow for the largest debt or credit");
  end

  deficit_t [N-1:0] deficit_q;
  deficit_t [N-1:0] deficit_d;
  logic [N-1:0][ArriveW-1:0] early_q;
  logic [N-1:0][ArriveW-1:0] early_d;
  logic [N-1:0] last_q;
  logic [N-1:0] last_d;
  logic [N-1:0] early_last_q;
  logic [N-1:0] early_last_d;

  deficit_t [N-1:0] quantum;
  deficit_t [N-1:0] quantum_q;
  deficit_t [N-1:0] cap_q;
  deficit_wide_t [N-1:0] threshold_q;
  logic [N-1:0] member;
  logic [N-1:0] funded;
  logic [N-1:0] funded_round;
  logic [N-1:0] borrow_ok;
  logic [N-1:0] early_req;
  logic [N-1:0] fresh_req;
  logic fresh;
  logic [N-1:0] credit_req;
  logic [N-1:0][BandCount-1:1] band_q;
  logic [N-1:0][BandCount-1:1] band_d;
  logic [BandCount-1:1] band_used;
  logic [N-1:0] top_band;
  logic [N-1:0] top_req;
  logic [N-1:0] round_req;
  logic [N-1:0] spare_req;
  logic [N-1:0] above_last;
  logic [N-1:0] above_early;
  logic [N-1:0] early_pick;
  logic [N-1:0] credit_pick;
  logic [N-1:0] round_pick;
  logic [N-1:0] spare_pick;
  logic [N-1:0] gain;
  logic early;
  logic normal;
  logic held;
  logic new_round;

  // Lowest set bit, by a prefix OR in log2(N) levels rather than the ripple
  // of an increment
  function automatic logic [N-1:0] lowest(logic [N-1:0] vec);
    logic [N-1:0] below;
    below = vec << 1;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      below = below | (below << span);
    end
    return vec & ~below;
  endfunction

  // Bits at and above the set bit of a one-hot vector, by a prefix OR
  function automatic logic [N-1:0] at_or_above(logic [N-1:0] onehot);
    logic [N-1:0] mask;
    mask = onehot;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      mask = mask | (mask << span);
    end
    return mask;
  endfunction

  // First requester at or after a position, wrapping round
  function automatic logic [N-1:0] rotate_first(logic [N-1:0] req, logic [N-1:0] from);
    return (|(req & from)) ? lowest(req & from) : lowest(req);
  endfunction

  // Quantum, credit cap and round threshold, registered from the weights, so
  // that a weight reaches the deficit one cycle after it is written and the
  // round test is one compare
  for (genvar p = 0; p < N; p++) begin : gen_quantum
    deficit_t two_quanta;
    deficit_t kept;
    deficit_t cap;
    logic [DeficitW+WeightW-1:0] product;

    assign quantum[p] = (weight_i[p] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight_i[p]});
    assign two_quanta = quantum[p] + quantum[p];
    assign product = (DeficitW + WeightW)'(quantum[p]) * (DeficitW + WeightW)'(CreditUnit);
    assign kept = (product > (DeficitW + WeightW)'(TwoQuantaMax)) ? deficit_t'(TwoQuantaMax) :
        deficit_t'(product);
    assign cap = ((two_quanta > kept) ? two_quanta : kept) + deficit_t'(Cost) - deficit_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quantum_q[p]   <= deficit_t'(1);
        cap_q[p]       <= deficit_t'(CapReset);
        threshold_q[p] <= deficit_wide_t'(Cost) - deficit_wide_t'(1);
      end else begin
        quantum_q[p]   <= quantum[p];
        cap_q[p]       <= cap;
        threshold_q[p] <= deficit_wide_t'(Cost) - deficit_wide_t'(quantum[p]);
      end
    end
  end

  // Per-participant tests
  for (genvar p = 0; p < N; p++) begin : gen_test
    assign member[p]       = active_i[p] || backlogged_i[p];
    assign funded[p]       = deficit_q[p] >= deficit_t'(Cost);
    assign funded_round[p] = deficit_wide_t'(deficit_q[p]) >= threshold_q[p];
    assign borrow_ok[p]    = deficit_q[p] >= deficit_t'(BorrowMin);
  end

  // Early grants, ahead of the rotation and one read each in turn
  for (genvar p = 0; p < N; p++) begin : gen_early
    assign early_req[p] = early_enable_i && eligible_i[p] && (early_q[p] != '0) && borrow_ok[p];
  end

  // A fresh arrival goes first, so the caller knows from few inputs whether
  // it still has to queue the read
  for (genvar p = 0; p < N; p++) begin : gen_fresh
    assign fresh_req[p] = early_enable_i && fresh_i[p] && !waiting_i[p] && borrow_ok[p];
  end

  assign fresh = |fresh_req;
  assign fresh_go_o = fresh;
  assign above_early = at_or_above(early_last_q) << 1;
  assign early = fresh || (|early_req);
  assign early_pick = fresh ? fresh_req : rotate_first(early_req, above_early);
  assign early_last_d = early ? early_pick : early_last_q;

  // Rotation over credit, registered state only. Credit that is left with a
  // participant waiting for a tracker slot holds the round back, and the
  // cycle goes to a spare grant.
  assign above_last = at_or_above(last_q) << 1;
  assign credit_req = eligible_i & funded;
  assign round_req = eligible_i & funded_round;
  assign spare_req = eligible_i & (hop_ready_i | borrow_ok);
  assign credit_pick = rotate_first(top_req, above_last);
  assign round_pick = rotate_first(round_req, above_last);
  assign spare_pick = rotate_first(spare_req, above_last);
  assign held = |(backlogged_i & funded);
  assign normal = enable_i && !early;
  assign new_round = normal && !held && (|eligible_i);
  assign gain = new_round ? member : '0;

  // Highest credit band among the requests. A participant is in it when it
  // holds every band that some request holds, the bands being thermometer
  // coded.
  for (genvar b = 1; b < BandCount; b++) begin : gen_band_used
    logic [N-1:0] holders;

    for (genvar p = 0; p < N; p++) begin : gen_holder
      assign holders[p] = band_q[p][b];
    end
    assign band_used[b] = |(credit_req & holders);
  end

  for (genvar p = 0; p < N; p++) begin : gen_top
    assign top_band[p] = (band_used & ~band_q[p]) == '0;
  end

  assign top_req = credit_req & top_band;

  always_comb begin
    if (early) begin
      grant_o = early_pick;
    end else if (!normal) begin
      grant_o = '0;
    end else if (|credit_req) begin
      grant_o = credit_pick;
    end else if (new_round && (|round_req)) begin
      grant_o = round_pick;
    end else begin
      grant_o = spare_pick;
    end
  end

  assign grant_valid_o = |grant_o;
  assign last_d = (normal && grant_valid_o) ? grant_o : last_q;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      deficit_wide_t sum;
      deficit_wide_t base;
      deficit_wide_t gained;
      deficit_t [1:0][1:0] next;

      // The four outcomes of gain and grant are formed ahead of both, which
      // arrive late from the round start and the grant, and then only select.
      // Credit above the cap is left only by a weight just lowered.
      sum = deficit_wide_t'(deficit_q[p]) + deficit_wide_t'(quantum_q[p]);
      base = (deficit_q[p] > cap_q[p]) ? deficit_wide_t'(cap_q[p]) : deficit_wide_t'(deficit_q[p]);
      gained = (sum > deficit_wide_t'(cap_q[p])) ? deficit_wide_t'(cap_q[p]) : sum;
      next[0][0] = deficit_t'(base);
      next[0][1] = deficit_t'(base - deficit_wide_t'(Cost));
      next[1][0] = deficit_t'(gained);
      next[1][1] = deficit_t'(gained - deficit_wide_t'(Cost));
      deficit_d[p] = next[gain[p]][grant_o[p]];

      // Idle participants drop credit and repay debt as rounds start. Debt
      // is cleared once nothing is queued anywhere, or a lightly loaded
      // participant would collect it one early read at a time.
      if (!member[p] && !fresh_req[p]) begin
        if (deficit_q[p] > 0 || !(|backlogged_i)) begin
          deficit_d[p] = '0;
        end else if (new_round) begin
          deficit_d[p] = (sum > 0) ? '0 : deficit_t'(sum);
        end
      end else if (!(|backlogged_i) && !fresh_req[p] && deficit_q[p] < 0) begin
        deficit_d[p] = '0;
      end

      // Reads to serve early, counted when the participant leaves idle. One
      // with work waiting ahead is busy even while its list is empty.
      early_d[p] = early_q[p];
      if (!backlogged_i[p]) begin
        early_d[p] = waiting_i[p] ? '0 : arrive_i[p] - ArriveW'(fresh_req[p]);
      end else if (grant_o[p] && early_q[p] != '0) begin
        early_d[p] = early_q[p] - ArriveW'(1);
      end

      // Credit band of the next cycle, registered to keep the top set bit
      // off the grant path
      for (int b = 1; b < BandCount; b++) begin
        band_d[p][b] = !deficit_d[p][DeficitW-1] && (|(deficit_d[p][DeficitW-2:0] >> b));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      band_q <= '0;
      early_q <= '0;
      last_q <= N'(1);
      early_last_q <= N'(1);
    end else begin
      deficit_q <= deficit_d;
      band_q <= band_d;
      early_q <= early_d;
      last_q <= last_d;
      early_last_q <= early_last_d;
    end
  end

  `SWL_ASSERT_ONEHOT0(GrantOneHot, grant_o)
  `SWL_ASSERT(GrantEligible, (grant_o & ~(eligible_i | fresh_req)) == '0)
  `SWL_ASSERT_ONEHOT0(FreshOneHot, fresh_i)
  `SWL_ASSERT(FreshIdle, (fresh_i & backlogged_i) == '0)
  `SWL_ASSERT(EligibleBacklogged, (eligible_i & ~backlogged_i) == '0)
  `SWL_ASSERT(EarlyEnabled, enable_i |-> early_enable_i)
  `SWL_ASSERT(GrantEnabled, grant_valid_o |-> (early ? early_enable_i : enable_i))
  `SWL_ASSERT(HopsEligible, enable_i |-> (hop_ready_i & ~eligible_i) == '0)
  `SWL_ASSERT(LastOneHot, $onehot(last_q))
  `SWL_ASSERT(EarlyLastOneHot, $onehot(early_last_q))
  `SWL_ASSERT(HopsAlwaysGo, enable_i && (|(eligible_i & hop_ready_i)) |-> grant_valid_o)
  // Credit that covers an eligible read is spent before the next round
  `SWL_ASSERT(RoundOnlyWithoutCredit, new_round |-> credit_req == '0)
  `SWL_ASSERT(CreditFirst, normal && (|credit_req) |-> (grant_o & top_req) != '0)
  `SWL_ASSERT(RoundGrants, new_round && (|round_req) |-> (grant_o & round_req) != '0)
  for (genvar p = 0; p < N; p++) begin : gen_assert
    `SWL_ASSERT(DeficitAboveLimit, deficit_q[p] >= deficit_t'(DebtLimit))
    for (genvar b = 1; b < BandCount; b++) begin : gen_band_assert
      `SWL_ASSERT(BandOfCredit, band_q[p][b] == (deficit_q[p] >= deficit_t'(2 ** b)))
    end
    // A participant under the floor sends no primary until its debt is repaid
    `SWL_ASSERT(PrimaryAboveFloor,
                grant_o[p] && !hop_ready_i[p] |-> deficit_d[p] >= deficit_t'(DeficitFloor))
    `SWL_ASSERT(FreshArrives, fresh_i[p] |-> arrive_i[p] != '0)
    `SWL_ASSERT(IdleNoCredit, $past(!member[p] && !fresh_req[p]) |-> deficit_q[p] <= 0)
    `SWL_ASSERT(CreditCapped, $stable(cap_q[p]) |-> deficit_q[p] <= cap_q[p])
    // Only a participant with nothing waiting ahead is served early
    `SWL_ASSERT(FreshOnlyIdle, fresh_req[p] |-> !waiting_i[p])
    `SWL_ASSERT(EarlyOnlyIdle, early_q[p] != '0 |-> $past(!waiting_i[p] || early_q[p] != '0))
  end

endmodule
