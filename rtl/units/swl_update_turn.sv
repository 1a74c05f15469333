// Turns of the commands that wait in their context before their first write,
// and one DELETE fence per tenant. Such a command waits until every earlier
// command of its own tenant is past its filter word. A spare-bucket ADD then
// writes at once. A DELETE also needs the filter output empty and an empty
// admission cycle since the last filter write, flips its tenant's generation
// and writes once the old generation has drained, so DELETEs of different
// tenants fence and write at the same time.
module swl_update_turn
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg  = CfgLarge,
    parameter  int unsigned SeqW = 7,
    localparam int unsigned T    = Cfg.num_tenants,
    localparam int unsigned U    = Cfg.num_uctx
) (
    input logic clk_i,
    input logic rst_ni,

    // Contexts waiting for their turn
    input logic [U-1:0] waiting_i,
    input logic [U-1:0] delete_i,
    input tenant_t [U-1:0] tenant_i,
    input logic [U-1:0][SeqW-1:0] seq_i,

    // Filter state from the retirement queue
    input logic [T-1:0][SeqW-1:0] filtered_seq_i,
    input logic fw_idle_i,
    input logic fw_landed_i,

    // Fence
    output logic flip_valid_o,
    output tenant_t flip_tenant_o,
    input logic [T-1:0] drained_i,

    // Turn given
    output logic [U-1:0] go_o
);

  `include "swl_assert.svh"

  localparam int unsigned UIdxW = $clog2(U);
  localparam int unsigned TenantIdxW = $clog2(T);

  typedef logic [UIdxW-1:0] uidx_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  logic [U-1:0] in_order;
  logic [U-1:0] in_order_q;
  logic [U-1:0] fenced_q;
  logic [U-1:0] spare_go;
  logic [U-1:0] eligible;
  logic [T-1:0] fence_busy_q;
  uidx_t [T-1:0] fence_ctx_q;
  uidx_t pick;
  tenant_idx_t pick_tenant;
  logic [T-1:0] fence_clear;

  // Every earlier command of the tenant is past its filter word. The compare
  // is registered for timing. It stays true while the command waits, since
  // the filtered count moves past it only after this command is done, and a
  // context that has left its wait is masked by waiting_i.
  for (genvar u = 0; u < U; u++) begin : gen_in_order
    tenant_idx_t tenant;

    assign tenant = tenant_i[u][TenantIdxW-1:0];
    assign in_order[u] = waiting_i[u] && (seq_i[u] == filtered_seq_i[tenant]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_order_q <= '0;
    end else begin
      in_order_q <= in_order;
    end
  end

  // Only one DELETE of a tenant is in order at a time, and the fence of its
  // tenant is free by then, because the previous DELETE's fence cleared
  // before its writes. So a context only has to remember its own flip.
  for (genvar u = 0; u < U; u++) begin : gen_eligible
    assign spare_go[u] = in_order_q[u] && waiting_i[u] && !delete_i[u];
    assign eligible[u] = in_order_q[u] && waiting_i[u] && delete_i[u] && !fenced_q[u] &&
        fw_idle_i && fw_landed_i;
  end

  // One flip per cycle, lowest context first
  always_comb begin
    pick = '0;
    for (int u = U - 1; u >= 0; u--) begin
      if (eligible[u]) begin
        pick = uidx_t'(u);
      end
    end
  end

  assign pick_tenant   = tenant_i[pick][TenantIdxW-1:0];
  assign flip_valid_o  = (eligible != '0);
  assign flip_tenant_o = tenant_i[pick];

  // Fences end when the old generation has drained
  assign fence_clear   = fence_busy_q & drained_i;

  always_comb begin
    go_o = spare_go;
    for (int t = 0; t < T; t++) begin
      if (fence_clear[t]) begin
        go_o[fence_ctx_q[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
    end else begin
      for (int u = 0; u < U; u++) begin
        if (flip_valid_o && (pick == uidx_t'(u))) begin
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
      fence_ctx_q  <= '0;
    end else begin
      for (int t = 0; t < T; t++) begin
        if (flip_valid_o && (pick_tenant == tenant_idx_t'(t))) begin
          fence_busy_q[t] <= 1'b1;
          fence_ctx_q[t]  <= pick;
        end else if (fence_clear[t]) begin
          fence_busy_q[t] <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < T; t++) begin : gen_fence_check
    `SWL_ASSERT(FenceHolder,
                fence_busy_q[t] |-> waiting_i[fence_ctx_q[t]] && delete_i[fence_ctx_q[t]])
  end
  `SWL_ASSERT(WaitingTenantInRange, flip_valid_o |-> 32'(flip_tenant_o) < T)
  `SWL_ASSERT(TurnInOrder, (go_o & ~in_order) == '0)
  `SWL_ASSERT(FlipOnFreeFence, flip_valid_o |-> !fence_busy_q[pick_tenant])
  `SWL_ASSERT(FencedWaits, (fenced_q & ~(waiting_i & delete_i)) == '0)
  `SWL_ASSERT_KNOWN(OutputsKnown, {flip_valid_o, go_o})

endmodule
