// Identifier ownership of swl_free_list, bound into every instance
module swl_free_list_props #(
    parameter int unsigned Depth = 512,
    localparam int unsigned IdW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned QueueDepth = 3,
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1)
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
    input logic [QueueDepth-1:0][IdW-1:0] held_q,
    input logic [QueueCountW-1:0] held_count_q
);

  `include "swl_formal.svh"

  // Set by the proof of this block alone
`ifdef SWL_UNIT_FREE_LIST
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  // The block calls its output queue held_q. Here an identifier is owned
  // from the cycle a user takes it to the cycle the user releases it.
  logic stalled_q;
  logic [IdW-1:0] stalled_id_q;
  logic [Depth-1:0] owned_q;
  logic [Depth-1:0] owned_d;
  logic [Depth-1:0] queued;
  logic queue_apart;
  logic take;
  logic waiting;
  logic waiting_q;

  // Identifiers the users own
  assign take = alloc_valid_o && alloc_ready_i;

  always_comb begin
    owned_d = owned_q;
    if (take) begin
      owned_d[alloc_id_o] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid_i[p]) begin
        owned_d[release_id_i[p]] = 1'b0;
      end
    end
  end

  // Identifiers in the output queue, and no entry twice
  always_comb begin
    queued = '0;
    queue_apart = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      if (QueueCountW'(i) < held_count_q) begin
        queued[held_q[i]] = 1'b1;
        for (int j = 0; j < i; j++) begin
          if (held_q[j] == held_q[i]) begin
            queue_apart = 1'b0;
          end
        end
      end
    end
  end

  assign waiting = (owned_q != '1) && !alloc_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q   <= '0;
      waiting_q <= 1'b0;
    end else begin
      owned_q   <= owned_d;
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

  // Users release only what they own, two different identifiers at most
  `SWL_ASSUME(ReleaseOwned0, !release_valid_i[0] || owned_q[release_id_i[0]])
  `SWL_ASSUME(ReleaseOwned1, !release_valid_i[1] || owned_q[release_id_i[1]])
  `SWL_ASSUME(ReleasePair, !(&release_valid_i) || (release_id_i[0] != release_id_i[1]))

  // Every identifier is free, queued or owned, and only one of them
  `SWL_PROVE(QueueInRange, held_count_q <= QueueCountW'(QueueDepth))
  `SWL_PROVE(QueueApart, queue_apart)
  `SWL_PROVE(NoneLost, (free_q | queued | owned_q) == '1)
  `SWL_PROVE(FreeNotQueued, (free_q & queued) == '0)
  `SWL_PROVE(FreeNotOwned, (free_q & owned_q) == '0)
  `SWL_PROVE(QueuedNotOwned, (queued & owned_q) == '0)
  `SWL_PROVE(OfferedNotOwned, !alloc_valid_o || !owned_q[alloc_id_o])

  // Count and offer at the ports
  `SWL_PROVE(CountMatchesOwned, free_count_o == CountW'(Depth - $countones(owned_q)))
  `SWL_PROVE(OfferWithinOneCycle, !(waiting && waiting_q))
  `SWL_PROVE(OfferStable, !stalled_q || (alloc_valid_o && (alloc_id_o == stalled_id_q)))

endmodule
