// Grant budget of the probe scheduler in R channel beats. Of every 32 cycles
// 30 give their beat to the normal budget, one to a small reserve that only
// early grants may spend, and one is dropped. Normal grants therefore run at
// 15/16 of the beat rate, and a participant back from idle can send several
// reads back to back while the memory's R queue stays short. The normal
// budget banks one beat, and a beat it has no room for goes to the reserve.
// An R beat that the block held back with RREADY low is a beat the memory
// could not return, so it is owed and paid from the next normal beats.
module swl_probe_sched_pace #(
    parameter int unsigned Cost = 1,
    parameter int unsigned ReserveBeats = 8,
    parameter int unsigned Period = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic grant_i,
    input  logic held_i,
    output logic normal_ok_o,
    output logic early_ok_o
);

  `include "swl_assert.svh"

  localparam int unsigned PhaseW = $clog2(Period);
  localparam int unsigned NormalCap = 1;
  localparam int unsigned NormalW = $clog2(Cost + 2);
  localparam int unsigned ReserveW = $clog2(ReserveBeats + 1);
  localparam int unsigned SumW = ((NormalW > ReserveW) ? NormalW : ReserveW) + 1;
  localparam int unsigned DebtMax = 7;
  localparam int unsigned DebtW = $clog2(DebtMax + 1);

  if (Period < 4 || (Period & (Period - 1)) != 0) begin : gen_period_check
    $error("pace period must be a power of two of at least 4");
  end
  if (ReserveBeats < Cost) begin : gen_reserve_check
    $error("reserve must hold one read");
  end

  typedef logic [NormalW-1:0] normal_t;
  typedef logic [ReserveW-1:0] reserve_t;
  typedef logic [SumW-1:0] sum_t;

  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] phase_d;
  normal_t normal_q;
  normal_t normal_d;
  reserve_t reserve_q;
  reserve_t reserve_d;
  logic normal_ok_q;
  logic early_ok_q;
  logic [DebtW-1:0] debt_q;
  logic [DebtW-1:0] debt_d;

  // Beats of this cycle
  logic phase_beat;
  logic pay;
  logic normal_beat;
  logic reserve_beat;
  normal_t normal_avail;
  reserve_t reserve_avail;
  logic from_normal;
  normal_t normal_idle;
  normal_t normal_spent;
  logic spill;
  reserve_t reserve_idle;
  reserve_t reserve_spent;
  logic [1:0] permit_idle;
  logic [1:0] permit_spent;

  function automatic logic beat_phase(logic [PhaseW-1:0] phase);
    return (phase != '0) && (phase != PhaseW'(Period / 2));
  endfunction

  // Held beats
  assign phase_beat = beat_phase(phase_q);
  assign pay = phase_beat && (debt_q != '0);
  assign normal_beat = phase_beat && !pay;
  assign debt_d = (debt_q == DebtW'(DebtMax)) ? debt_q - DebtW'(pay) :
      debt_q + DebtW'(held_i) - DebtW'(pay);

  assign reserve_beat = (phase_q == '0) && (reserve_q != reserve_t'(ReserveBeats));
  assign normal_avail = normal_q + normal_t'(normal_beat);
  assign reserve_avail = reserve_q + reserve_t'(reserve_beat);
  assign from_normal = (normal_avail >= normal_t'(Cost));

  assign phase_d = phase_q + PhaseW'(1);

  // Spend. An early grant that finds too little in the normal budget takes
  // the rest from the reserve.
  assign normal_d = grant_i ? normal_spent : normal_idle;
  assign reserve_d = grant_i ? reserve_spent : reserve_idle;

  // Next cycle's permissions, formed for both outcomes of the grant so that
  // the grant only selects
  function automatic logic [1:0] permits(normal_t normal, reserve_t reserve,
                                         logic [PhaseW-1:0] phase, logic in_debt);
    sum_t normal_next;
    sum_t reserve_next;
    normal_next = sum_t'(normal) + sum_t'(beat_phase(phase) && !in_debt);
    reserve_next = sum_t'(reserve) + sum_t'((phase == '0) && (reserve != reserve_t'(ReserveBeats)));
    return {normal_next >= sum_t'(Cost), normal_next + reserve_next >= sum_t'(Cost)};
  endfunction

  // A beat that the normal budget cannot bank is kept in the reserve. Both
  // budgets together never hold more than NormalCap + ReserveBeats, which is
  // what bounds a window.
  assign spill = (normal_avail > normal_t'(NormalCap)) && (reserve_avail != reserve_t'(ReserveBeats));
  assign normal_idle = (normal_avail > normal_t'(NormalCap)) ? normal_t'(NormalCap) : normal_avail;
  assign reserve_idle = reserve_avail + reserve_t'(spill);
  assign normal_spent = from_normal ? normal_avail - normal_t'(Cost) : '0;
  assign reserve_spent = from_normal ? reserve_avail :
      reserve_avail - reserve_t'(sum_t'(Cost) - sum_t'(normal_avail));
  assign permit_idle = permits(normal_idle, reserve_idle, phase_d, debt_d != '0);
  assign permit_spent = permits(normal_spent, reserve_spent, phase_d, debt_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      normal_q <= normal_t'(NormalCap);
      reserve_q <= reserve_t'(ReserveBeats);
      normal_ok_q <= (NormalCap >= Cost);
      early_ok_q <= 1'b1;
      debt_q <= '0;
    end else begin
      phase_q <= phase_d;
      debt_q <= debt_d;
      normal_q <= normal_d;
      reserve_q <= reserve_d;
      {normal_ok_q, early_ok_q} <= grant_i ? permit_spent : permit_idle;
    end
  end

  assign normal_ok_o = normal_ok_q;
  assign early_ok_o  = early_ok_q;

  `SWL_ASSERT(GrantFunded, grant_i |-> early_ok_q)
  `SWL_ASSERT(NormalInRange, normal_q <= normal_t'(NormalCap))
  `SWL_ASSERT(ReserveInRange, reserve_q <= reserve_t'(ReserveBeats))
  `SWL_ASSERT(NormalOkExact, normal_ok_q == (normal_avail >= normal_t'(Cost)))
  `SWL_ASSERT(EarlyOkExact,
              early_ok_q == (sum_t'(normal_avail) + sum_t'(reserve_avail) >= sum_t'(Cost)))
  `SWL_ASSERT(NormalImpliesEarly, normal_ok_q |-> early_ok_q)
  `SWL_ASSERT(DebtBelowMax, debt_q < DebtW'(DebtMax))

`ifndef SYNTHESIS
  // A window of 256 cycles drops one beat in every period and starts with at
  // most the banked beat and the reserve, which bounds the beats it can grant
  localparam int unsigned WindowCycles = 256;
  localparam int unsigned WindowLimit =
      WindowCycles - WindowCycles / Period + ReserveBeats + NormalCap;
  logic [WindowCycles-1:0] window_q;
  int unsigned window_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      window_beats_q <= 0;
    end else begin
      window_q <= {window_q[WindowCycles-2:0], grant_i};
      window_beats_q <= window_beats_q + (grant_i ? Cost : 0) -
          (window_q[WindowCycles-1] ? Cost : 0);
    end
  end

  `SWL_ASSERT(WindowWithinBeats, window_beats_q <= WindowLimit)
`endif

endmodule
