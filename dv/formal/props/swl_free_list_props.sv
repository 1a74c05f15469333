// Identifier ownership of swl_free_list, bound into every instance
module swl_free_list_props #(
    parameter int unsigned Depth = 512,
    localparam int unsigned IdW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_o,
    input logic alloc_ready_i,
    input logic [IdW-1:0] alloc_id_o,
    input logic [1:0] release_valid_i,
    input logic [1:0][IdW-1:0] release_id_i,
    input logic [CountW-1:0] free_count_o,
    input logic [Depth-1:0] free_q,
    input logic out_valid_q,
    input logic [IdW-1:0] out_id_q
);

  `include "swl_formal.svh"

  // Set by the proof of this block alone
`ifdef SWL_UNIT_FREE_LIST
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  logic stalled_q;
  logic [IdW-1:0] stalled_id_q;
  logic [Depth-1:0] held_q;
  logic [Depth-1:0] held_d;
  logic [Depth-1:0] offered;
  logic take;
  logic waiting;
  logic waiting_q;

  // Identifiers the users hold
  assign take = alloc_valid_o && alloc_ready_i;

  always_comb begin
    held_d = held_q;
    if (take) begin
      held_d[alloc_id_o] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid_i[p]) begin
        held_d[release_id_i[p]] = 1'b0;
      end
    end
  end

  assign offered = out_valid_q ? (Depth'(1) << out_id_q) : '0;
  assign waiting = (held_q != '1) && !alloc_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      waiting_q <= 1'b0;
    end else begin
      held_q <= held_d;
      waiting_q <= waiting;
    end
  end

  // Offer left waiting last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= alloc_valid_o && !alloc_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_id_q <= alloc_id_o;
  end

  // Users release only what they hold, two different identifiers at most
  `SWL_ASSUME(ReleaseHeld0, !release_valid_i[0] || held_q[release_id_i[0]])
  `SWL_ASSUME(ReleaseHeld1, !release_valid_i[1] || held_q[release_id_i[1]])
  `SWL_ASSUME(ReleasePair, !(&release_valid_i) || (release_id_i[0] != release_id_i[1]))

  // Every identifier is free, offered or held, and only one of them
  `SWL_PROVE(NoneLost, (free_q | offered | held_q) == '1)
  `SWL_PROVE(FreeNotOffered, (free_q & offered) == '0)
  `SWL_PROVE(FreeNotHeld, (free_q & held_q) == '0)
  `SWL_PROVE(OfferedNotHeld, !alloc_valid_o || !held_q[alloc_id_o])

  // Count and offer at the ports
  `SWL_PROVE(CountMatchesHeld, free_count_o == CountW'(Depth - $countones(held_q)))
  `SWL_PROVE(OfferWithinOneCycle, !(waiting && waiting_q))
  `SWL_PROVE(OfferStable, !stalled_q || (alloc_valid_o && (alloc_id_o == stalled_id_q)))

endmodule
