// Result buffer quotas, slot split and drain cycles of swl_flow_admission
module swl_flow_admission_props
  import swl_flow_pkg::*;
#(
    parameter  flow_cfg_t   Cfg = FlowCfgLarge,
    localparam int unsigned T   = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_lookup_tvalid_i,
    input logic s_lookup_tready_o,
    input flow_lookup_req_t s_lookup_tdata_i,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input weight_t lookup_weight_i,
    input weight_t cmd_weight_i,
    input logic release_valid_i,
    input tenant_t release_tenant_i,
    input logic cmd_slot_valid_i,
    input logic cmd_slot_ready_o,
    input pipe_slot_t cmd_slot_i,
    input logic cmd_idle_i,
    input logic drain_req_i,
    input quota_t [T-1:0] in_use_o,
    input logic [QuotaW:0] shared_in_use_o,
    input pipe_slot_t pipe_o,
    input logic lookup_o,
    input tenant_t lookup_tenant_o,
    input logic track_pick_i
);

  `include "swl_formal.svh"

`ifdef SWL_UNIT_FLOW_ADMISSION
  localparam bit AssumeInputs = 1'b1;
`else
  localparam bit AssumeInputs = 1'b0;
`endif

  localparam int unsigned B = Cfg.result_entries;
  localparam int unsigned SumW = QuotaW + $clog2(T) + 2;
  localparam int unsigned WaitW = WeightW + 2;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;

  typedef logic [SumW-1:0] sum_t;

  // Buffer use against the quota settings
  sum_t in_use_sum;
  sum_t guaranteed_sum;
  sum_t pool;
  sum_t shared_sum;
  logic [T-1:0] within_limit;

  always_comb begin
    in_use_sum = '0;
    guaranteed_sum = '0;
    shared_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      in_use_sum += sum_t'(in_use_o[t]);
      guaranteed_sum += sum_t'(tenant_cfg_i[t].quota_guaranteed);
      if (in_use_o[t] > tenant_cfg_i[t].quota_guaranteed) begin
        shared_sum += sum_t'(in_use_o[t]) - sum_t'(tenant_cfg_i[t].quota_guaranteed);
      end
      within_limit[t] = (sum_t'(in_use_o[t]) <= sum_t'(tenant_cfg_i[t].quota_guaranteed) +
                                                 sum_t'(tenant_cfg_i[t].quota_shared));
    end
    pool = (guaranteed_sum >= sum_t'(B)) ? '0 : sum_t'(B) - guaranteed_sum;
  end

  // Held entries of each tenant, for releases
  logic [T-1:0][QuotaW:0] charged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        charged_q[t] <= charged_q[t] +
            (QuotaW + 1)'(lookup_o && (lookup_tenant_o == tenant_t'(t))) -
            (QuotaW + 1)'(release_valid_i && (release_tenant_i == tenant_t'(t)));
      end
    end
  end

  // Lookups of each tenant waiting in admission, and one tracked lookup with
  // the number of its tenant's lookups ahead of it
  localparam int unsigned QueuedW = $clog2(IngressDepth + 2);

  logic accept;
  logic [T-1:0] accepted;
  logic [T-1:0] left;
  logic [T-1:0][QueuedW-1:0] queued_q;
  logic track_q;
  tenant_t track_tenant_q;
  tag_t track_tag_q;
  key_t track_key_q;
  logic [QueuedW-1:0] ahead_q;
  logic track_left;

  assign accept = s_lookup_tvalid_i && s_lookup_tready_o && (s_lookup_tdata_i.tenant < tenant_t'(T));
  assign track_left = track_q && lookup_o && (lookup_tenant_o == track_tenant_q);

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      accepted[t] = accept && (s_lookup_tdata_i.tenant == tenant_t'(t));
      left[t] = lookup_o && (lookup_tenant_o == tenant_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      track_q <= 1'b0;
      track_tenant_q <= '0;
      ahead_q <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        queued_q[t] <= queued_q[t] + QueuedW'(accepted[t]) - QueuedW'(left[t]);
      end
      if (!track_q) begin
        if (accept && track_pick_i) begin
          track_q <= 1'b1;
          track_tenant_q <= s_lookup_tdata_i.tenant;
          ahead_q <= queued_q[s_lookup_tdata_i.tenant[TenantIdxW-1:0]] -
              QueuedW'(left[s_lookup_tdata_i.tenant[TenantIdxW-1:0]]);
        end
      end else if (track_left) begin
        if (ahead_q == '0) begin
          track_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - QueuedW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && accept && track_pick_i) begin
      track_tag_q <= s_lookup_tdata_i.tag;
      track_key_q <= s_lookup_tdata_i.key;
    end
  end

  // Cycles the command side waits with a slot that may go. A lookup turn
  // takes the weight of the cycle it starts in, so the bound uses the largest
  // lookup weight since the last command slot outside a drain cycle, which
  // leaves the turn as it was.
  logic [WaitW-1:0] cmd_wait_q;
  weight_t weight_seen_q;
  weight_t weight_seen;
  logic [WaitW-1:0] cmd_bound;
  logic cmd_blocked;

  assign cmd_blocked = !ready_i || !cmd_slot_valid_i || drain_req_i;
  assign weight_seen = (lookup_weight_i > weight_seen_q) ? lookup_weight_i : weight_seen_q;
  assign cmd_bound   = WaitW'((weight_seen == '0) ? 1 : weight_seen) + WaitW'(1);

  // A quota change blocks lookups for two cycles, and so does the change that
  // reset makes. They keep their turn, which starts afresh because no side
  // sends, so we count the wait again from the end of the block.
  logic quota_recent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q <= '0;
      weight_seen_q <= '0;
    end else begin
      weight_seen_q <= (cmd_slot_ready_o && !drain_req_i) ? lookup_weight_i : weight_seen;
      if (cmd_blocked || quota_recent || cmd_slot_ready_o) begin
        cmd_wait_q <= '0;
      end else if (cmd_wait_q <= cmd_bound) begin
        cmd_wait_q <= cmd_wait_q + WaitW'(1);
      end
    end
  end

  // Command slots sent outside drain cycles since the command side last
  // waited. A wait happens only in a lookup turn, so the first command slot
  // after it begins a whole command turn, and gaps in the engine's stream
  // must not end that turn while the engine is busy. The bound takes the
  // smallest command weight since the wait.
  logic cmd_may_go;
  logic cmd_waits;
  logic cmd_waited_q;
  logic cmd_turn_q;
  logic [WeightW:0] cmd_run_q;
  weight_t cmd_weight_low_q;
  weight_t cmd_weight_low;
  logic [WeightW:0] cmd_turn_bound;

  assign cmd_may_go = ready_i && cmd_slot_valid_i && !(drain_req_i && (cmd_slot_i.kind == SlotWrite));
  assign cmd_waits = cmd_may_go && !cmd_slot_ready_o;
  assign cmd_weight_low = (cmd_weight_i < cmd_weight_low_q) ? cmd_weight_i : cmd_weight_low_q;
  assign cmd_turn_bound = (WeightW + 1)'((cmd_weight_low == '0) ? 1 : cmd_weight_low);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_waited_q <= 1'b0;
      cmd_turn_q <= 1'b0;
      cmd_run_q <= '0;
      cmd_weight_low_q <= '0;
    end else if (cmd_waits) begin
      cmd_waited_q <= 1'b1;
      cmd_turn_q <= 1'b0;
      cmd_run_q <= '0;
      cmd_weight_low_q <= cmd_weight_i;
    end else begin
      if (cmd_slot_ready_o && !drain_req_i) begin
        cmd_turn_q <= cmd_waited_q || cmd_turn_q;
        if (cmd_run_q <= cmd_turn_bound) begin
          cmd_run_q <= cmd_run_q + (WeightW + 1)'(1);
        end
      end
      if (cmd_idle_i && !cmd_slot_valid_i) begin
        cmd_waited_q <= 1'b0;
        cmd_turn_q   <= 1'b0;
      end
      cmd_weight_low_q <= cmd_weight_low;
    end
  end

  // Drain request, settings and counters of the last cycle
  logic drain_q;
  logic settled_q;
  logic steady_q;
  logic same_q;
  flow_tenant_cfg_t [T-1:0] cfg_q;
  quota_t [T-1:0] in_use_q;
  logic [T-1:0] released_q;
  logic quota_same;
  logic same_now;
  logic settled2_q;
  logic [TenantIdxW:0] quota_changed;
  sum_t claimed_sum;

  always_ff @(posedge clk_i) begin
    cfg_q <= tenant_cfg_i;
    in_use_q <= in_use_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      settled_q <= 1'b0;
      steady_q <= 1'b1;
      same_q <= 1'b1;
      settled2_q <= 1'b0;
      released_q <= '0;
    end else begin
      drain_q <= drain_req_i;
      settled_q <= 1'b1;
      steady_q <= steady_q && same_now;
      same_q <= same_now;
      settled2_q <= settled_q;
      for (int unsigned t = 0; t < T; t++) begin
        released_q[t] <= release_valid_i && (release_tenant_i == tenant_t'(t));
      end
    end
  end

  // A QUOTA write changes one tenant's pair. The register file refuses it when
  // the sum over tenants of max(G, in_use) with the new G exceeds B, reading
  // in_use_o of its own cycle, and admission sees the new pair a cycle later.
  assign same_now = !settled_q || quota_same;
  assign quota_recent = !settled2_q || !same_now || !same_q;

  always_comb begin
    quota_same = 1'b1;
    quota_changed = '0;
    claimed_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      if ((tenant_cfg_i[t].quota_guaranteed != cfg_q[t].quota_guaranteed) ||
          (tenant_cfg_i[t].quota_shared != cfg_q[t].quota_shared)) begin
        quota_same = 1'b0;
        quota_changed += (TenantIdxW + 1)'(1);
      end
      claimed_sum += (tenant_cfg_i[t].quota_guaranteed > in_use_q[t]) ?
          sum_t'(tenant_cfg_i[t].quota_guaranteed) : sum_t'(in_use_q[t]);
    end
  end

  // Each charge follows the quota rule on the counters and settings of its
  // own cycle, seen here a cycle later with lookup_o
  logic [T-1:0] charge_ok;
  logic [T-1:0] charge_ok_q;
  logic total_open_q;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      sum_t base;
      sum_t limit;
      base = sum_t'(in_use_o[t]) - sum_t'(released_q[t]);
      limit = sum_t'(tenant_cfg_i[t].quota_guaranteed) + sum_t'(tenant_cfg_i[t].quota_shared);
      charge_ok[t] = (base < sum_t'(tenant_cfg_i[t].quota_guaranteed)) ||
          ((base < limit) && (sum_t'(shared_in_use_o) < pool));
    end
  end

  always_ff @(posedge clk_i) begin
    charge_ok_q  <= charge_ok;
    total_open_q <= (in_use_sum < sum_t'(B));
  end

  // Inputs. Weights may change in any cycle, and quotas as the register file
  // allows.
  `SWL_ASSUME(
      QuotaWriteAllowed,
      !settled_q || quota_same || ((quota_changed == (TenantIdxW + 1)'(1)) && (claimed_sum <= sum_t'(B))))
  `SWL_ASSUME(GuaranteesFit, guaranteed_sum <= sum_t'(B))
  `SWL_ASSUME(ReleaseInRange, !release_valid_i || (release_tenant_i < tenant_t'(T)))
  `SWL_ASSUME(ReleaseOnlyCharged,
              !release_valid_i || (charged_q[release_tenant_i[TenantIdxW-1:0]] != '0))

  // Quotas
  `SWL_PROVE(BufferNeverOver, in_use_sum <= sum_t'(B))
  `SWL_PROVE(ChargeWithinRule,
             !lookup_o || (total_open_q && charge_ok_q[lookup_tenant_o[TenantIdxW-1:0]]))

  // While the quotas have not changed since reset. A lowered quota leaves a
  // tenant above its new limit until its results drain.
  `SWL_PROVE(TenantWithinLimit, !(steady_q && same_now) || (within_limit == '1))
  `SWL_PROVE(SharedWithinPool, !(steady_q && same_now) || (shared_sum <= pool))

  // shared_in_use_o is formed from quotas registered a cycle earlier, so it
  // follows a change two cycles later
  `SWL_PROVE(SharedReported, !(same_now && same_q) || (sum_t'(shared_in_use_o) == shared_sum))

  // Lookup order
  `SWL_PROVE(LookupLeftQueued, !lookup_o || (queued_q[lookup_tenant_o[TenantIdxW-1:0]] != '0))
  `SWL_PROVE(
      LookupInOrder,
      !(track_left && (ahead_q == '0)) || ((pipe_o.kind == SlotLookup) && (pipe_o.tag == track_tag_q) && (pipe_o.key == track_key_q)))

  // Slot split and drain cycles
  `SWL_PROVE(CmdWithinBound, cmd_wait_q <= cmd_bound)
  `SWL_PROVE(CmdTurnKept,
             !(cmd_turn_q && cmd_may_go && (cmd_run_q < cmd_turn_bound)) || cmd_slot_ready_o)
  `SWL_PROVE(NoWriteInDrain, !(drain_req_i && cmd_slot_ready_o) || (cmd_slot_i.kind != SlotWrite))
  `SWL_PROVE(NoLookupAfterDrain, !(drain_q && lookup_o))
  `SWL_PROVE(NoSlotBeforeReady, ready_i || !cmd_slot_ready_o)

endmodule
