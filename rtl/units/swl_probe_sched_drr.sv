// Deficit round robin on read beats for the probe scheduler. The pointer
// moves over backlogged participants in one cycle: it stays while its
// participant's deficit covers a read, and otherwise goes to the next one
// whose deficit covers a read once its quantum is added, adding the quantum
// to every participant it passes. Participants back from idle are granted
// ahead of the pointer one read each in turn while they may borrow, and a
// participant under the pointer that waits for a tracker slot keeps the
// pointer while others send their overflow hops. An idle participant whose
// reads arrive in a cycle where they could go is granted in that same cycle,
// ahead of the others served early. Every grant is charged.
module swl_probe_sched_drr
  import swl_lpm_pkg::*;
#(
    parameter int unsigned N = 17,
    parameter int unsigned Cost = 1,
    parameter int unsigned DebtReads = 32,
    parameter int unsigned HopReads = 512,
    parameter int unsigned ArriveW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants allowed this cycle, and early grants, which may overdraw the
    // grant budget
    input logic enable_i,
    input logic early_enable_i,

    // Participant state: queued reads (registered by the caller), a read that
    // needs no tracker slot, and a read that can go this cycle
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input weight_t [N-1:0] weight_i,

    // Reads queued this cycle, counted for a participant that was idle
    input logic [N-1:0][ArriveW-1:0] arrive_i,

    // Idle participant whose arriving read can go this cycle, at most one
    input logic [N-1:0] fresh_i,

    output logic grant_valid_o,
    output logic [N-1:0] grant_o,
    output logic fresh_go_o
);

  `include "swl_assert.svh"

  localparam int unsigned DeficitW = 12;
  localparam int signed DeficitMax = 2 ** (DeficitW - 1) - 1;
  localparam int signed DeficitFloor = -int'(DebtReads * Cost);
  localparam int signed BorrowMin = int'(Cost) + DeficitFloor;

  // Hops granted below the floor take the deficit further down, by at most
  // one read for every slot that holds a primary
  localparam int signed DebtLimit = DeficitFloor - int'(HopReads * Cost);

  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic signed [DeficitW+1:0] deficit_wide_t;

  if (DebtLimit < -(2 ** (DeficitW - 1))) begin : gen_width_check
    $error("deficit too narrow for the largest debt");
  end

  deficit_t [N-1:0] deficit_q;
  deficit_t [N-1:0] deficit_d;
  logic [N-1:0][ArriveW-1:0] early_q;
  logic [N-1:0][ArriveW-1:0] early_d;
  logic [N-1:0] ptr_q;
  logic [N-1:0] ptr_d;
  logic [N-1:0] early_last_q;
  logic [N-1:0] early_last_d;

  deficit_t [N-1:0] quantum;
  deficit_t [N-1:0] quantum_q;
  deficit_wide_t [N-1:0] threshold_q;
  logic [N-1:0] stay_ok;
  logic [N-1:0] visit_ok;
  logic [N-1:0] borrow_ok;
  logic [N-1:0] early_req;
  logic [N-1:0] fresh_req;
  logic fresh;
  logic [N-1:0] visit_req;
  logic [N-1:0] spare_req;
  logic [N-1:0] above_ptr;
  logic [N-1:0] above_early;
  logic [N-1:0] from_ptr;
  logic [N-1:0] early_pick;
  logic [N-1:0] visit_pick;
  logic [N-1:0] spare_pick;
  logic [N-1:0] target;
  logic [N-1:0] passed;
  logic [N-1:0] gain;
  logic visit_wrapped;
  logic early;
  logic stay;
  logic move;
  logic lap;
  logic wrap;
  logic target_go;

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

  // First requester at or after the pointer, wrapping round
  function automatic logic [N-1:0] rotate_first(logic [N-1:0] req, logic [N-1:0] from);
    return (|(req & from)) ? lowest(req & from) : lowest(req);
  endfunction

  // Quantum and visit threshold from registered weights, so that a weight
  // reaches the deficit one cycle after it is written. The threshold turns
  // the visit test into one compare instead of an add and a compare.
  for (genvar p = 0; p < N; p++) begin : gen_quantum
    assign quantum[p] = (weight_i[p] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight_i[p]});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quantum_q[p]   <= deficit_t'(1);
        threshold_q[p] <= deficit_wide_t'(Cost) - deficit_wide_t'(1);
      end else begin
        quantum_q[p]   <= quantum[p];
        threshold_q[p] <= deficit_wide_t'(Cost) - deficit_wide_t'(quantum[p]);
      end
    end
  end

  // Per-participant tests
  for (genvar p = 0; p < N; p++) begin : gen_test
    assign stay_ok[p]   = deficit_q[p] >= deficit_t'(Cost);
    assign visit_ok[p]  = deficit_wide_t'(deficit_q[p]) >= threshold_q[p];
    assign borrow_ok[p] = deficit_q[p] >= deficit_t'(BorrowMin);
  end

  assign above_ptr = at_or_above(ptr_q) << 1;
  assign from_ptr  = at_or_above(ptr_q);

  // Early grants, ahead of the pointer and one read each in turn
  for (genvar p = 0; p < N; p++) begin : gen_early
    assign early_req[p] = early_enable_i && eligible_i[p] && (early_q[p] != '0) && borrow_ok[p];
  end

  // A fresh arrival goes first, so the caller knows from few inputs whether
  // it still has to queue the read
  for (genvar p = 0; p < N; p++) begin : gen_fresh
    assign fresh_req[p] = early_enable_i && fresh_i[p] && borrow_ok[p];
  end

  assign fresh = |fresh_req;
  assign fresh_go_o = fresh;
  assign above_early = at_or_above(early_last_q) << 1;
  assign early = fresh || (|early_req);
  assign early_pick = fresh ? fresh_req : rotate_first(early_req, above_early);
  assign early_last_d = early ? early_pick : early_last_q;

  // Pointer move over the backlogged participants, registered state only
  assign visit_req = backlogged_i & visit_ok;
  assign visit_wrapped = !(|(visit_req & above_ptr));
  assign visit_pick = rotate_first(visit_req, above_ptr);
  assign stay = enable_i && !early && (|(backlogged_i & ptr_q & stay_ok));
  assign move = enable_i && !early && !stay && (|visit_req);
  assign lap = enable_i && !early && !stay && !(|visit_req) && (|backlogged_i);
  assign wrap = (move && visit_wrapped) || lap;
  assign target = stay ? ptr_q : (move ? visit_pick : '0);
  assign target_go = |(target & eligible_i);

  // Spare grant when the target cannot go: hops always, others while they may
  // borrow. A hop never waits for a slot, so it goes even below the floor.
  assign spare_req = eligible_i & (hop_ready_i | borrow_ok);
  assign spare_pick = rotate_first(spare_req, from_ptr);

  always_comb begin
    if (early) begin
      grant_o = early_pick;
    end else if (target_go) begin
      grant_o = target;
    end else if (!stay && !move && !lap) begin
      grant_o = '0;
    end else begin
      grant_o = spare_pick;
    end
  end

  assign grant_valid_o = |grant_o;

  // Participants the pointer reaches or passes gain their quantum
  always_comb begin
    passed = '0;
    if (move) begin
      passed = visit_wrapped ? (above_ptr | (visit_pick - N'(1)))
                             : (above_ptr & (visit_pick - N'(1)));
      passed = passed & backlogged_i;
    end else if (lap) begin
      passed = backlogged_i;
    end
  end

  assign gain  = passed | (move ? visit_pick : '0);
  assign ptr_d = move ? visit_pick : ptr_q;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      deficit_wide_t base;
      deficit_wide_t gained;
      deficit_t [1:0][1:0] next;
      deficit_wide_t repaid;

      // The four outcomes of gain and grant are formed ahead of both, which
      // arrive late from the pointer move and the grant, and then only select
      base = (fresh_req[p] && (deficit_q[p] > 0)) ? '0 : deficit_wide_t'(deficit_q[p]);
      gained = base + deficit_wide_t'(quantum_q[p]);
      next[0][0] = deficit_t'(base);
      next[0][1] = deficit_t'(base - deficit_wide_t'(Cost));
      next[1][0] = (gained > deficit_wide_t'(DeficitMax)) ? deficit_t'(DeficitMax) :
          deficit_t'(gained);
      next[1][1] = (gained - deficit_wide_t'(Cost) > deficit_wide_t'(DeficitMax)) ?
          deficit_t'(DeficitMax) : deficit_t'(gained - deficit_wide_t'(Cost));
      deficit_d[p] = next[gain[p]][grant_o[p]];

      // Idle participants drop credit and repay debt as the pointer wraps
      repaid = deficit_wide_t'(deficit_q[p]) + deficit_wide_t'(quantum_q[p]);
      if (!backlogged_i[p] && !fresh_req[p]) begin
        if (deficit_q[p] > 0 || !(|backlogged_i)) begin
          deficit_d[p] = '0;
        end else if (wrap) begin
          deficit_d[p] = (repaid > 0) ? '0 : deficit_t'(repaid);
        end
      end

      // Reads to serve early, counted when the participant leaves idle
      early_d[p] = early_q[p];
      if (!backlogged_i[p]) begin
        early_d[p] = arrive_i[p] - ArriveW'(fresh_req[p]);
      end else if (grant_o[p] && early_q[p] != '0) begin
        early_d[p] = early_q[p] - ArriveW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      early_q <= '0;
      ptr_q <= N'(1);
      early_last_q <= N'(1);
    end else begin
      deficit_q <= deficit_d;
      early_q <= early_d;
      ptr_q <= ptr_d;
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
  `SWL_ASSERT(PointerOneHot, $onehot(ptr_q))
  `SWL_ASSERT(EarlyLastOneHot, $onehot(early_last_q))
  `SWL_ASSERT(HopsAlwaysGo, enable_i && (|(eligible_i & hop_ready_i)) |-> grant_valid_o)
  for (genvar p = 0; p < N; p++) begin : gen_assert
    `SWL_ASSERT(DeficitAboveLimit, deficit_q[p] >= deficit_t'(DebtLimit))
    // A participant under the floor sends no primary until its debt is repaid
    `SWL_ASSERT(PrimaryAboveFloor,
                grant_o[p] && !hop_ready_i[p] |-> deficit_d[p] >= deficit_t'(DeficitFloor))
    `SWL_ASSERT(FreshArrives, fresh_i[p] |-> arrive_i[p] != '0)
    `SWL_ASSERT(IdleNoCredit, !backlogged_i[p] && $past(!backlogged_i[p]) |-> deficit_q[p] <= 0)
  end

endmodule
