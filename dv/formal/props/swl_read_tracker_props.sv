// Slot ownership and delivery of swl_read_tracker
module swl_read_tracker_props
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned IdW = $clog2(Cfg.num_reads),
    localparam int unsigned ListQueueDepth = 3,
    localparam int unsigned ListQueueCountW = $clog2(ListQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_avail_o,
    input rslot_t slot_id_o,
    input logic slot_take_i,
    input logic slot_wr_valid_i,
    input rslot_t slot_wr_id_i,
    input logic skip_beat_i,
    input logic m_axi_rvalid_i,
    input logic m_axi_rready_o,
    input logic beat_held_o,
    input logic [IdW-1:0] m_axi_rid_i,
    input logic m_axi_rlast_i,
    input logic ovf_valid_o,
    input overflow_req_t ovf_o,
    input logic outcome_valid_o,
    input logic upd_data_valid_o,
    input logic release_valid,
    input logic [IdW-1:0] release_id_q,

    // Pipeline and slot state inside the tracker
    input logic s1_valid_q,
    input logic s1_last_q,
    input logic [IdW-1:0] s1_rid_q,
    input logic s2_valid_q,
    input logic s2_last,
    input logic s2_hop,
    input logic [IdW-1:0] s2_rid,
    input logic [Cfg.num_reads-1:0] hop_q,
    input logic [Cfg.num_reads-1:0] list_free,
    input logic [ListQueueDepth-1:0][IdW-1:0] list_queue,
    input logic [ListQueueCountW-1:0] list_queue_count
);

  `include "swl_formal.svh"

  // Set by the proof of this block alone
`ifdef SWL_UNIT_READ_TRACKER
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  localparam int unsigned R = Cfg.num_reads;
  localparam bit TwoBeats = (Cfg.beats_per_bucket > 1);
  localparam int unsigned Latency = 3;

  // Per slot: held from take to release, issued once, a read awaited from
  // issue or hop to its last beat, the first of two beats seen, hopped once
  logic [R-1:0] owned_q;
  logic [R-1:0] issued_q;
  logic [R-1:0] awaited_q;
  logic [R-1:0] first_q;
  logic [R-1:0] hopped_q;
  logic [R-1:0] owned_d;
  logic [R-1:0] issued_d;
  logic [R-1:0] awaited_d;
  logic [R-1:0] first_d;
  logic [R-1:0] hopped_d;

  // Last beats on their way to a delivery
  logic [Latency-1:0] final_q;
  logic [Latency-1:0][IdW-1:0] final_id_q;

  logic beat;
  logic final_beat;
  logic take;
  logic [IdW-1:0] take_id;
  logic [IdW-1:0] wr_id;
  logic [IdW-1:0] hop_id;
  logic delivered;

  assign beat = m_axi_rvalid_i && m_axi_rready_o;
  assign final_beat = beat && (!TwoBeats || m_axi_rlast_i);
  assign take = slot_avail_o && slot_take_i;
  assign take_id = slot_id_o[IdW-1:0];
  assign wr_id = slot_wr_id_i[IdW-1:0];
  assign hop_id = ovf_o.rslot[IdW-1:0];
  assign delivered = outcome_valid_o || ovf_valid_o || upd_data_valid_o;

  always_comb begin
    owned_d   = owned_q;
    issued_d  = issued_q;
    awaited_d = awaited_q;
    first_d   = first_q;
    hopped_d  = hopped_q;
    if (take) begin
      owned_d[take_id] = 1'b1;
    end
    if (slot_wr_valid_i) begin
      issued_d[wr_id]  = 1'b1;
      awaited_d[wr_id] = 1'b1;
    end
    if (beat) begin
      first_d[m_axi_rid_i] = !final_beat;
      if (final_beat) begin
        awaited_d[m_axi_rid_i] = 1'b0;
      end
    end
    if (ovf_valid_o) begin
      awaited_d[hop_id] = 1'b1;
      hopped_d[hop_id]  = 1'b1;
    end
    if (release_valid) begin
      owned_d[release_id_q]  = 1'b0;
      issued_d[release_id_q] = 1'b0;
      hopped_d[release_id_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q   <= '0;
      issued_q  <= '0;
      awaited_q <= '0;
      first_q   <= '0;
      hopped_q  <= '0;
      final_q   <= '0;
    end else begin
      owned_q   <= owned_d;
      issued_q  <= issued_d;
      awaited_q <= awaited_d;
      first_q   <= first_d;
      hopped_q  <= hopped_d;
      final_q   <= {final_q[Latency-2:0], final_beat};
    end
  end

  always_ff @(posedge clk_i) begin
    final_id_q <= {final_id_q[Latency-2:0], m_axi_rid_i};
  end

  // Scheduler and memory side
  `SWL_ASSUME(TakeOffered, !slot_take_i || slot_avail_o)
  `SWL_ASSUME(IssueInRange, !slot_wr_valid_i || (int'(slot_wr_id_i) < int'(R)))
  `SWL_ASSUME(
      IssueOwnedOnce,
      !slot_wr_valid_i || ((owned_q[wr_id] || (take && (take_id == wr_id))) && !issued_q[wr_id]))
  `SWL_ASSUME(BeatAwaited, !m_axi_rvalid_i || awaited_q[m_axi_rid_i])
  `SWL_ASSUME(BeatOrder, !m_axi_rvalid_i || !TwoBeats || (m_axi_rlast_i == first_q[m_axi_rid_i]))

  // Every last beat is delivered once, for its own slot, three cycles later
  `SWL_PROVE(DeliveredOnce, delivered == final_q[Latency-1])
  `SWL_PROVE(
      DeliveryOneKind,
      !((outcome_valid_o && ovf_valid_o) || (outcome_valid_o && upd_data_valid_o) || (ovf_valid_o && upd_data_valid_o)))
  `SWL_PROVE(ReleaseOwnSlot,
             !release_valid || (owned_q[release_id_q] && (release_id_q == final_id_q[Latency-1])))
  `SWL_PROVE(HopOwnSlot, !ovf_valid_o || (owned_q[hop_id] && (hop_id == final_id_q[Latency-1])))

  // Pipeline stages and slot flags against the reference, for the induction
  logic [R-1:0] list_queued;
  logic [R-1:0] hop_expected;
  logic [R-1:0] in_flight;

  always_comb begin
    list_queued = '0;
    for (int i = 0; i < ListQueueDepth; i++) begin
      if (ListQueueCountW'(i) < list_queue_count) begin
        list_queued[list_queue[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    hop_expected = hopped_q;
    if (release_valid) begin
      hop_expected[release_id_q] = 1'b0;
    end
    if (ovf_valid_o) begin
      hop_expected[hop_id] = 1'b1;
    end
    in_flight = '0;
    for (int i = 0; i < Latency; i++) begin
      if (final_q[i]) begin
        in_flight[final_id_q[i]] = 1'b1;
      end
    end
  end

  `SWL_PROVE(OwnedNotFree, (owned_q & (list_free | list_queued)) == '0)
  `SWL_PROVE(FreeNotOwned, (owned_q | list_free | list_queued) == '1)
  `SWL_PROVE(FlagsOwned, ((issued_q | awaited_q | hopped_q | in_flight) & ~owned_q) == '0)
  `SWL_PROVE(AwaitedIssued, ((awaited_q | in_flight) & ~issued_q) == '0)
  `SWL_PROVE(HoppedIssued, (hopped_q & ~issued_q) == '0)
  `SWL_PROVE(FirstAwaited, (first_q & ~awaited_q) == '0)
  `SWL_PROVE(InFlightNotAwaited, (in_flight & awaited_q) == '0)
  `SWL_PROVE(StageOne, (s1_valid_q && s1_last_q) == final_q[0])
  `SWL_PROVE(StageOneSlot, !final_q[0] || (s1_rid_q == final_id_q[0]))
  `SWL_PROVE(StageTwo, (s2_valid_q && s2_last) == final_q[1])
  `SWL_PROVE(StageTwoSlot, !final_q[1] || (s2_rid == final_id_q[1]))
  `SWL_PROVE(
      InFlightApart,
      !(final_q[0] && final_q[1] && (final_id_q[0] == final_id_q[1])) && !(final_q[0] && final_q[2] && (final_id_q[0] == final_id_q[2])) && !(final_q[1] && final_q[2] && (final_id_q[1] == final_id_q[2])))
  `SWL_PROVE(HopFlags, hop_q == hop_expected)
  `SWL_PROVE(StageTwoHop, !final_q[1] || (s2_hop == hop_q[s2_rid]))

  // RREADY follows the skip asked one cycle earlier, and a beat presented
  // while it is low is reported as held one cycle later
  logic out_of_reset_q;
  logic skip_past_q;
  logic held_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      skip_past_q <= 1'b0;
      held_past_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      skip_past_q <= skip_beat_i;
      held_past_q <= m_axi_rvalid_i && !m_axi_rready_o;
    end
  end

  `SWL_PROVE(RreadyAsAsked, !out_of_reset_q || (m_axi_rready_o == !skip_past_q))
  `SWL_PROVE(HeldReported, beat_held_o == held_past_q)

  // A hop keeps its slot and is taken once per slot
  `SWL_PROVE(HopOnce, !ovf_valid_o || !hopped_q[hop_id])
  `SWL_PROVE(HopNotOffered, !ovf_valid_o || !slot_avail_o || (slot_id_o[IdW-1:0] != hop_id))
  `SWL_PROVE(OfferNotOwned, !slot_avail_o || !owned_q[take_id])

endmodule
