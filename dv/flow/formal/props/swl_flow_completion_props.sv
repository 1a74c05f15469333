// Per-tenant order, credits and progress of swl_flow_completion
module swl_flow_completion_props
  import swl_flow_pkg::*;
#(
    parameter flow_cfg_t Cfg = FlowCfgLarge,
    // A refill round, two cycles to land, an output round and the skid
    parameter int unsigned WaitBound = 2 * Cfg.num_tenants + 4,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic result_valid_i,
    input table_result_t result_i,
    input logic credit_valid_i,
    input logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,
    input logic m_result_tvalid_o,
    input logic m_result_tready_i,
    input flow_result_t m_result_tdata_o,
    input logic release_valid_o,
    input tenant_t release_tenant_o,
    input credit_count_t [T-1:0] credits_o,
    input logic track_pick_i
);

  `include "swl_formal.svh"

`ifdef SWL_UNIT_FLOW_COMPLETION
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  localparam int unsigned B = Cfg.result_entries;
  localparam int unsigned HeldW = $clog2(B + 1);
  localparam int unsigned WaitW = $clog2(WaitBound + 1);
  localparam int unsigned CreditMax = (1 << CreditCountW) - 1;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;

  typedef logic [HeldW-1:0] held_t;

  typedef struct packed {
    tag_t tag;
    lookup_status_e status;
    action_t action;
  } payload_t;

  // Results of each tenant inside the unit
  logic handshake;
  tenant_t sent_tenant;
  logic [T-1:0] arrive;
  logic [T-1:0] sent;
  held_t [T-1:0] held_q;
  held_t [T-1:0] held_d;
  held_t held_total;
  logic sent_known;

  assign handshake   = m_result_tvalid_o && m_result_tready_i;
  assign sent_tenant = m_result_tdata_o.tenant;

  always_comb begin
    held_total = '0;
    sent_known = 1'b0;
    for (int unsigned t = 0; t < T; t++) begin
      arrive[t] = result_valid_i && (result_i.tenant == tenant_t'(t));
      sent[t]   = handshake && (sent_tenant == tenant_t'(t));
      held_d[t] = held_q[t] + held_t'(arrive[t]) - held_t'(sent[t]);
      held_total += held_q[t];
      sent_known |= sent[t] && (held_q[t] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // Tracking. The tracked result has ahead_q results of its tenant in front
  // of it, so it must be the next of its tenant to leave once that is zero.
  logic track_q;
  tenant_t track_tenant_q;
  payload_t track_payload_q;
  held_t ahead_q;
  payload_t arrive_payload;
  payload_t sent_payload;
  logic track_sent;

  assign arrive_payload = '{tag: result_i.tag, status: result_i.status, action: result_i.action};
  assign sent_payload = '{
          tag: m_result_tdata_o.tag,
          status: m_result_tdata_o.status,
          action: m_result_tdata_o.action
      };
  assign track_sent = track_q && handshake && (sent_tenant == track_tenant_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_tenant_q <= '0;
      ahead_q <= '0;
    end else if (!track_q) begin
      if (result_valid_i && track_pick_i) begin
        track_q <= 1'b1;
        track_tenant_q <= result_i.tenant;
        ahead_q <= held_q[result_i.tenant[TenantIdxW-1:0]] -
            held_t'(sent[result_i.tenant[TenantIdxW-1:0]]);
      end
    end else if (track_sent) begin
      if (ahead_q == '0) begin
        track_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - held_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && result_valid_i && track_pick_i) begin
      track_payload_q <= arrive_payload;
    end
  end

  // Reference credit counters
  credit_count_t [T-1:0] credit_ref_q;
  credit_count_t [T-1:0] credit_ref_d;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      logic [CreditCountW:0] sum;
      sum = (CreditCountW + 1)'(credit_ref_q[t]);
      if (credit_valid_i && credit_ready_o && (credit_tenant_i == tenant_t'(t))) begin
        sum += (CreditCountW + 1)'(credit_count_i);
      end
      sum -= (CreditCountW + 1)'(sent[t]);
      credit_ref_d[t] = (sum > (CreditCountW + 1)'(CreditMax)) ? credit_count_t'(CreditMax) :
          sum[CreditCountW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ref_q <= '0;
    end else begin
      credit_ref_q <= credit_ref_d;
    end
  end

  // Cycles a tenant waits with a result, a credit and TREADY high
  logic [T-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        if ((held_q[t] == '0) || (credits_o[t] == '0) || !m_result_tready_i || sent[t]) begin
          wait_q[t] <= '0;
        end else if (wait_q[t] != WaitW'(WaitBound)) begin
          wait_q[t] <= wait_q[t] + WaitW'(1);
        end
      end
    end
  end

  // Output held back last cycle
  logic stalled_q;
  flow_result_t stalled_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= m_result_tvalid_o && !m_result_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_data_q <= m_result_tdata_o;
  end

  // Inputs
  `SWL_ASSUME(ArrivalInRange, !result_valid_i || (result_i.tenant < tenant_t'(T)))
  `SWL_ASSUME(ArrivalWhenReady, ready_i || !result_valid_i)
  `SWL_ASSUME(ArrivalWithinBuffer, !result_valid_i || (held_total < held_t'(B)))

  // Order, loss and duplication
  `SWL_PROVE(SentOnlyHeld, !handshake || sent_known)
  `SWL_PROVE(TrackedInOrder, !(track_sent && (ahead_q == '0)) || (sent_payload == track_payload_q))
  `SWL_PROVE(TrackedAheadHeld, !track_q || (ahead_q < held_q[track_tenant_q[TenantIdxW-1:0]]))

  // Stream and releases
  `SWL_PROVE(ResultHeld, !stalled_q || (m_result_tvalid_o && (m_result_tdata_o == stalled_data_q)))
  `SWL_PROVE(ReleaseIsHandshake,
             (release_valid_o == handshake) && (!handshake || (release_tenant_o == sent_tenant)))

  // Credits
  `SWL_PROVE(CreditNeverNegative, !handshake || (credits_o[sent_tenant[TenantIdxW-1:0]] != '0))
  `SWL_PROVE(CreditsMatch, credits_o == credit_ref_q)
  `SWL_PROVE(CreditReadyWhenReady, credit_ready_o == ready_i)

  // Progress
  for (genvar t = 0; t < T; t++) begin : gen_wait
    `SWL_PROVE(SentWithinBound, wait_q[t] != WaitW'(WaitBound))
  end

endmodule
