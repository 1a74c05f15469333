// Turns of the commands that wait in their context before their first write,
// and one DELETE fence per tenant. A spare-bucket ADD writes once every
// earlier command of its tenant is past its filter word, and is refused when
// one of them failed and had not responded when the ADD was first presented. A
// DELETE waits only for the entries its context marked at start, the empty
// filter output and an empty admission cycle since the last filter write.
// The DELETEs of a tenant that have their turn share one flip of the tenant's
// generation and all write once the old generation has drained.
module swl_update_turn
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgLarge,
    parameter  int unsigned SeqW  = 7,
    parameter  int unsigned FailW = 8,
    localparam int unsigned T     = Cfg.num_tenants,
    localparam int unsigned U     = Cfg.num_uctx
) (
    input logic clk_i,
    input logic rst_ni,

    // Contexts waiting for their turn, with the push count and failed
    // responses seen at first presentation of a spare ADD, or whether every
    // entry that a DELETE waits for is past its filter step
    input logic [U-1:0] waiting_i,
    input logic [U-1:0] delete_i,
    input tenant_t [U-1:0] tenant_i,
    input logic [U-1:0][SeqW-1:0] seq_i,
    input logic [U-1:0][FailW-1:0] failed_seen_i,
    input logic [U-1:0] nest_clear_i,

    // Filter state from the retirement queue
    input logic [T-1:0][SeqW-1:0] filtered_seq_i,
    input logic [T-1:0][FailW-1:0] failed_i,
    input logic fw_idle_i,
    input logic fw_landed_i,

    // Fence
    output logic [T-1:0] flip_o,
    input  logic [T-1:0] drained_i,

    // Turn given, or a spare ADD refused
    output logic [U-1:0] go_o,
    output logic [U-1:0] refuse_o
);

  `include "swl_assert.svh"

  localparam int unsigned TenantIdxW = $clog2(T);

  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  logic [U-1:0] in_order;
  logic [U-1:0] in_order_q;
  logic [U-1:0] failed_after;
  logic [U-1:0] failed_after_q;
  logic [U-1:0] fenced_q;
  logic [U-1:0] spare_go;
  logic [U-1:0] eligible;
  logic [U-1:0][T-1:0] tenant_hot;
  logic [T-1:0] request;
  logic [T-1:0] fence_busy_q;
  logic [T-1:0] fence_clear;

  // Order compare, registered for timing. It stays true while the command
  // waits, because the count it matches moves on only once this command has
  // passed its own filter step, and a context that has left its wait is
  // masked by waiting_i. Once a spare ADD is in order, every earlier command
  // of its tenant is in the failed count, and no later one can be.
  for (genvar u = 0; u < U; u++) begin : gen_in_order
    tenant_idx_t tenant;

    assign tenant = tenant_i[u][TenantIdxW-1:0];
    assign in_order[u] = waiting_i[u] &&
        (delete_i[u] ? nest_clear_i[u] : (seq_i[u] == filtered_seq_i[tenant]));
    assign failed_after[u] = (failed_i[tenant] != failed_seen_i[u]);
    assign tenant_hot[u] = T'(1) << tenant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_order_q <= '0;
      failed_after_q <= '0;
    end else begin
      in_order_q <= in_order;
      failed_after_q <= failed_after;
    end
  end

  for (genvar u = 0; u < U; u++) begin : gen_eligible
    assign spare_go[u] = in_order_q[u] && waiting_i[u] && !delete_i[u] && !failed_after_q[u];
    assign refuse_o[u] = in_order_q[u] && waiting_i[u] && !delete_i[u] && failed_after_q[u];
    assign eligible[u] = in_order_q[u] && waiting_i[u] && delete_i[u] && !fenced_q[u] &&
        fw_idle_i && fw_landed_i;
  end

  // One request per tenant. A tenant flips only on a free fence, so the
  // generation it takes over has drained.
  always_comb begin
    request = '0;
    for (int u = 0; u < U; u++) begin
      if (eligible[u]) begin
        request = request | tenant_hot[u];
      end
    end
  end

  assign flip_o = request & ~fence_busy_q;
  assign fence_clear = fence_busy_q & drained_i;

  // Every flipped DELETE of a tenant goes when its fence clears
  for (genvar u = 0; u < U; u++) begin : gen_go
    assign go_o[u] = spare_go[u] || (fenced_q[u] && ((fence_clear & tenant_hot[u]) != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
    end else begin
      for (int u = 0; u < U; u++) begin
        if (eligible[u] && ((flip_o & tenant_hot[u]) != '0)) begin
          fenced_q[u] <= 1'b1;
        end else if (go_o[u]) begin
          fenced_q[u] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_busy_q <= '0;
    end else begin
      fence_busy_q <= (fence_busy_q & ~fence_clear) | flip_o;
    end
  end

  // Fence holders
  for (genvar t = 0; t < T; t++) begin : gen_fence_check
    logic [U-1:0] holders;

    for (genvar u = 0; u < U; u++) begin : gen_holder
      assign holders[u] = fenced_q[u] && tenant_hot[u][t];
    end

    `SWL_ASSERT(FenceHeld, fence_busy_q[t] |-> holders != '0)
    `SWL_ASSERT(FlipClearApart, !(flip_o[t] && fence_clear[t]))
  end
  for (genvar u = 0; u < U; u++) begin : gen_fenced_check
    `SWL_ASSERT(FencedOnBusy, fenced_q[u] |-> (fence_busy_q & tenant_hot[u]) != '0)
    `SWL_ASSERT(WaitingTenantInRange, waiting_i[u] |-> 32'(tenant_i[u]) < T)
  end
  `SWL_ASSERT(TurnInOrder, (go_o & ~in_order) == '0)
  `SWL_ASSERT(RefuseInOrder, (refuse_o & ~in_order) == '0)
  `SWL_ASSERT(RefuseNotGo, (refuse_o & go_o) == '0)
  `SWL_ASSERT(FencedWaits, (fenced_q & ~(waiting_i & delete_i)) == '0)
  `SWL_ASSERT_KNOWN(OutputsKnown, {flip_o, go_o, refuse_o})

endmodule
