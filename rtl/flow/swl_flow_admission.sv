// Lookups wait in a queue of four per tenant, and each cycle we pick one
// tenant round robin among those with a queued lookup and a result buffer
// entry it may charge. Deficit round robin on pipeline slots then chooses
// between that lookup and the command engine's slot, and the winner is
// registered onto the pipeline. Whether a tenant can be charged is worked out
// a cycle ahead, so the pick starts from flops.
module swl_flow_admission
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    parameter flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Lookup requests
    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input flow_lookup_req_t s_lookup_tdata_i,
    output logic [T-1:0] ingress_space_o,

    // Configuration
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input weight_t lookup_weight_i,
    input weight_t cmd_weight_i,

    // Result buffer releases from completion
    input logic release_valid_i,
    input tenant_t release_tenant_i,

    // Command engine slots
    input logic cmd_slot_valid_i,
    output logic cmd_slot_ready_o,
    input pipe_slot_t cmd_slot_i,
    input logic cmd_idle_i,

    // Empty lookup slot for the age unit's hit mark buffer
    input logic drain_req_i,

    // Pipeline
    output logic pipe_valid_o,
    output pipe_slot_t pipe_o,

    // Quota state and statistics
    output quota_t [T-1:0] in_use_o,
    output logic [QuotaW:0] shared_in_use_o,
    output logic lookup_o,
    output tenant_t lookup_tenant_o,
    output logic bad_tenant_o
);

  `include "swl_assert.svh"

  localparam int unsigned B = Cfg.result_entries;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned SumW = QuotaW + TenantIdxW + 1;

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [SumW-1:0] sum_t;

  typedef struct packed {
    tag_t tag;
    key_t key;
  } queued_t;

  typedef enum logic {
    SideLookup = 1'b0,
    SideCmd = 1'b1
  } side_e;

  // Request intake

  logic in_bad;
  tenant_idx_t in_index;
  logic in_fire;
  queued_t in_entry;
  logic [T-1:0] queue_push;
  logic [T-1:0] queue_in_ready;
  logic [T-1:0] queue_valid;
  logic [T-1:0] queue_pop;
  queued_t [T-1:0] queue_head;

  if (T < MaxTenants) begin : gen_bad_tenant
    assign in_bad = (s_lookup_tdata_i.tenant >= tenant_t'(T));
  end else begin : gen_no_bad_tenant
    assign in_bad = 1'b0;
  end

  assign in_index = s_lookup_tdata_i.tenant[TenantIdxW-1:0];
  assign in_entry.tag = s_lookup_tdata_i.tag;
  assign in_entry.key = s_lookup_tdata_i.key;

  assign s_lookup_tready_o = ready_i && (in_bad || queue_in_ready[in_index]);
  assign in_fire = s_lookup_tvalid_i && s_lookup_tready_o;
  assign bad_tenant_o = in_fire && in_bad;

  // Ingress queues

  for (genvar t = 0; t < T; t++) begin : gen_push
    assign queue_push[t] = in_fire && !in_bad && (in_index == tenant_idx_t'(t));
  end

  swl_ingress_queues #(
      .Tenants(T),
      .Depth  (IngressDepth),
      .Width  ($bits(queued_t))
  ) u_queues (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(queue_push),
      .push_data_i(in_entry),
      .in_ready_o(queue_in_ready),
      .space_o(ingress_space_o),
      .valid_o(queue_valid),
      .pop_i(queue_pop),
      .head_o(queue_head)
  );

  // Quota configuration, registered with its sums. A change of any quota
  // blocks lookups for two cycles, because the chargeable flags used in them
  // were formed from the old values.
  quota_t [T-1:0] guaranteed_q;
  quota_t [T-1:0] shared_limit_q;
  sum_t [T-1:0] limit_q;
  sum_t pool_q;
  sum_t guaranteed_sum;
  logic quota_moved;
  logic quota_moved_q;
  logic quota_block;

  always_comb begin
    quota_moved = 1'b0;
    guaranteed_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      quota_moved |= (tenant_cfg_i[t].quota_guaranteed != guaranteed_q[t]) ||
          (tenant_cfg_i[t].quota_shared != shared_limit_q[t]);
      guaranteed_sum += sum_t'(tenant_cfg_i[t].quota_guaranteed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guaranteed_q <= '0;
      shared_limit_q <= '0;
      limit_q <= '0;
      pool_q <= '0;
      quota_moved_q <= 1'b1;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        guaranteed_q[t] <= tenant_cfg_i[t].quota_guaranteed;
        shared_limit_q[t] <= tenant_cfg_i[t].quota_shared;
        limit_q[t] <= sum_t'(tenant_cfg_i[t].quota_guaranteed) +
            sum_t'(tenant_cfg_i[t].quota_shared);
      end
      pool_q <= (guaranteed_sum >= sum_t'(B)) ? '0 : sum_t'(B) - guaranteed_sum;
      quota_moved_q <= quota_moved;
    end
  end

  assign quota_block = quota_moved || quota_moved_q;

  // Tenant pick

  logic [T-1:0] chargeable_q;
  logic [T-1:0] eligible;
  logic lookup_want;
  logic grant_valid;
  logic [T-1:0] grant;
  tenant_idx_t grant_index;
  logic lookup_go;

  assign eligible = ready_i ? (queue_valid & chargeable_q) : '0;
  assign lookup_want = grant_valid && !drain_req_i;

  swl_rr_arb #(
      .N(T)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(eligible),
      .advance_i(lookup_go),
      .gnt_valid_o(grant_valid),
      .gnt_o(grant),
      .gnt_idx_o(grant_index)
  );

  assign queue_pop = lookup_go ? grant : '0;

  // Slot split between lookups and commands. Whichever side sends pays one
  // slot from its own deficit, so a side that takes a slot the turn's side
  // leaves unused pays for it out of its next turn. The turn moves only when
  // its side's deficit is spent or its side is idle, and a side still in debt
  // after its quantum is passed over. A drain cycle, or a cycle in which a
  // quota change holds back the lookup whose turn it is, leaves the state as
  // it was. Reloading there would let every QUOTA write start the lookup turn
  // over while the command slot waits.
  localparam int unsigned DeficitW = WeightW + 2;

  typedef logic signed [DeficitW-1:0] deficit_t;

  // Lowest deficit, one turn of the largest weight in debt
  localparam deficit_t DeficitFloor = -deficit_t'(2 ** WeightW);

  side_e turn_q;
  side_e turn_d;
  deficit_t lookup_deficit_q;
  deficit_t lookup_deficit_d;
  deficit_t cmd_deficit_q;
  deficit_t cmd_deficit_d;
  deficit_t lookup_charged;
  deficit_t cmd_charged;
  deficit_t turn_charged;
  deficit_t other_charged;
  deficit_t turn_rest;
  deficit_t other_next;
  weight_t lookup_quantum;
  weight_t cmd_quantum;
  weight_t turn_quantum;
  weight_t other_quantum;
  logic lookup_idle;
  logic cmd_idle;
  logic turn_idle;
  logic other_idle;
  logic turn_over;
  logic cmd_want;
  logic cmd_go;
  logic lookup_turn;
  logic lookup_held;

  assign lookup_quantum = (lookup_weight_i == '0) ? weight_t'(1) : lookup_weight_i;
  assign cmd_quantum = (cmd_weight_i == '0) ? weight_t'(1) : cmd_weight_i;

  // A write also waits out a drain cycle, because its age operation would take
  // the age RAM write port that the drain is meant to free
  assign cmd_want = ready_i && cmd_slot_valid_i && !(drain_req_i && (cmd_slot_i.kind == SlotWrite));
  // A lookup held back by a quota change still keeps its turn from the
  // command side, which keeps the quota compare off cmd_slot_ready_o
  assign lookup_turn = lookup_want && (!cmd_want || (turn_q == SideLookup));
  assign lookup_held = lookup_turn && quota_block;
  assign lookup_go = lookup_turn && !quota_block;
  assign cmd_go = cmd_want && !lookup_turn;
  assign cmd_slot_ready_o = cmd_go;

  // Idle sides. A lookup that may not be charged cannot use a slot, but the
  // engine's gaps between passes and writes of queued work are not idle.
  assign lookup_idle = !grant_valid;
  assign cmd_idle = cmd_idle_i && !cmd_slot_valid_i;

  function automatic deficit_t charge(deficit_t deficit, logic sent);
    return (sent && (deficit != DeficitFloor)) ? deficit - deficit_t'(1) : deficit;
  endfunction

  assign lookup_charged = charge(lookup_deficit_q, lookup_go);
  assign cmd_charged = charge(cmd_deficit_q, cmd_go);

  always_comb begin
    if (turn_q == SideLookup) begin
      turn_charged  = lookup_charged;
      other_charged = cmd_charged;
      turn_quantum  = lookup_quantum;
      other_quantum = cmd_quantum;
      turn_idle     = lookup_idle;
      other_idle    = cmd_idle;
    end else begin
      turn_charged  = cmd_charged;
      other_charged = lookup_charged;
      turn_quantum  = cmd_quantum;
      other_quantum = lookup_quantum;
      turn_idle     = cmd_idle;
      other_idle    = lookup_idle;
    end
  end

  // An idle side loses what was left of its turn but keeps its debt
  assign turn_over  = (turn_charged <= deficit_t'(0)) || (turn_idle && !other_idle);
  assign turn_rest  = (turn_idle && (turn_charged > deficit_t'(0))) ? deficit_t'(0) : turn_charged;
  assign other_next = other_charged + deficit_t'(other_quantum);

  always_comb begin
    deficit_t turn_deficit;
    deficit_t other_deficit;
    turn_d = turn_q;
    turn_deficit = turn_charged;
    other_deficit = other_charged;
    if (turn_over) begin
      if (other_next > deficit_t'(0)) begin
        turn_d = (turn_q == SideLookup) ? SideCmd : SideLookup;
        turn_deficit = turn_rest;
        other_deficit = other_next;
      end else begin
        turn_deficit  = turn_rest + deficit_t'(turn_quantum);
        other_deficit = other_next;
      end
    end

    lookup_deficit_d = (turn_q == SideLookup) ? turn_deficit : other_deficit;
    cmd_deficit_d = (turn_q == SideLookup) ? other_deficit : turn_deficit;
    if (drain_req_i || lookup_held) begin
      turn_d = turn_q;
      lookup_deficit_d = lookup_deficit_q;
      cmd_deficit_d = cmd_deficit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= SideLookup;
      lookup_deficit_q <= deficit_t'(1);
      cmd_deficit_q <= '0;
    end else begin
      turn_q <= turn_d;
      lookup_deficit_q <= lookup_deficit_d;
      cmd_deficit_q <= cmd_deficit_d;
    end
  end

  // Pipeline register

  logic pipe_valid_q;
  pipe_slot_t pipe_q;
  pipe_slot_t lookup_slot;
  logic lookup_sent_q;

  always_comb begin
    lookup_slot = '0;
    lookup_slot.kind = SlotLookup;
    lookup_slot.disabled = !tenant_cfg_i[grant_index].enable;
    lookup_slot.tenant = tenant_t'(grant_index);
    lookup_slot.tag = queue_head[grant_index].tag;
    lookup_slot.key = queue_head[grant_index].key;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q  <= 1'b0;
      lookup_sent_q <= 1'b0;
    end else begin
      pipe_valid_q  <= lookup_go || cmd_go;
      lookup_sent_q <= lookup_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_go) begin
      pipe_q <= lookup_slot;
    end else if (cmd_go) begin
      pipe_q <= cmd_slot_i;
    end
  end

  assign pipe_valid_o = pipe_valid_q;
  assign pipe_o = pipe_q;
  assign lookup_o = lookup_sent_q;
  assign lookup_tenant_o = pipe_q.tenant;

  // Releases are registered on entry, already decoded, and counted a cycle
  // later, which only holds an entry back for that cycle
  logic release_valid_q;
  logic [T-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      released_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      for (int unsigned t = 0; t < T; t++) begin
        released_q[t] <= release_valid_i && (release_tenant_i[TenantIdxW-1:0] == tenant_idx_t'(t));
      end
    end
  end

  // Quota counters

  quota_t [T-1:0] in_use_q;
  quota_t [T-1:0] in_use_base;
  quota_t [T-1:0] in_use_d;
  quota_t total_q;
  quota_t total_base;
  quota_t total_d;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      in_use_base[t] = in_use_q[t] - quota_t'(released_q[t]);
      in_use_d[t] = in_use_base[t] + quota_t'(queue_pop[t]);
    end
    total_base = total_q - quota_t'(release_valid_q);
    total_d = total_base + quota_t'(lookup_go);
  end

  // Chargeable flags for the next cycle. Every outcome of this cycle's pick
  // is formed from flops, and the pick only selects, so the quota sums stay
  // off the arbiter's path.
  sum_t shared_base;
  logic [T-1:0] over_guarantee;
  logic shared_charge;
  logic [1:0] pool_open;
  logic [1:0] total_open;
  logic [T-1:0][1:0] guarantee_open;
  logic [T-1:0][1:0] limit_open;
  logic [T-1:0] chargeable_d;
  logic [QuotaW:0] shared_in_use_q;

  always_comb begin
    shared_base = '0;
    for (int unsigned t = 0; t < T; t++) begin
      over_guarantee[t] = (in_use_base[t] >= guaranteed_q[t]);
      if (in_use_base[t] > guaranteed_q[t]) begin
        shared_base += sum_t'(in_use_base[t]) - sum_t'(guaranteed_q[t]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      pool_open[c]  = (shared_base + sum_t'(c) < pool_q);
      total_open[c] = (sum_t'(total_base) + sum_t'(c) < sum_t'(B));
      for (int unsigned t = 0; t < T; t++) begin
        guarantee_open[t][c] = (sum_t'(in_use_base[t]) + sum_t'(c) < sum_t'(guaranteed_q[t]));
        limit_open[t][c] = (sum_t'(in_use_base[t]) + sum_t'(c) < limit_q[t]);
      end
    end
  end

  assign shared_charge = lookup_go && ((grant & over_guarantee) != '0);

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      chargeable_d[t] = total_open[lookup_go] && (guarantee_open[t][queue_pop[t]] ||
          (limit_open[t][queue_pop[t]] && pool_open[shared_charge]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
      total_q <= '0;
      chargeable_q <= '0;
      shared_in_use_q <= '0;
    end else begin
      in_use_q <= in_use_d;
      total_q <= total_d;
      chargeable_q <= chargeable_d;
      shared_in_use_q <= (QuotaW + 1)'(shared_base + sum_t'(shared_charge));
    end
  end

  assign in_use_o = in_use_q;
  assign shared_in_use_o = shared_in_use_q;

  // Fields that admission does not use
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{s_lookup_tdata_i.reserved, release_tenant_i};
    for (int unsigned t = 0; t < T; t++) begin
      unused_inputs ^= ^{tenant_cfg_i[t].entry_limit, tenant_cfg_i[t].age_limit};
    end
  end

  // Assertions

`ifndef SYNTHESIS
  sum_t in_use_sum;
  logic [T-1:0] in_use_nonzero;

  always_comb begin
    in_use_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      in_use_sum += sum_t'(in_use_q[t]);
      in_use_nonzero[t] = (in_use_q[t] != '0);
    end
  end

  `SWL_ASSERT(TotalMatches, in_use_sum == sum_t'(total_q))
  `SWL_ASSERT_ONEHOT0(ReleaseOneHot, released_q)
`endif

  `SWL_ASSERT_HANDSHAKE(LookupHeld, s_lookup_tvalid_i, s_lookup_tready_o, s_lookup_tdata_i)
  `SWL_ASSERT_KNOWN(LookupReadyKnown, s_lookup_tready_o)
  `SWL_ASSERT_KNOWN(PipeValidKnown, pipe_valid_o)
  `SWL_ASSERT_KNOWN(PipeKnown, pipe_valid_o ? pipe_o : '0)
  `SWL_ASSERT_KNOWN(ReleaseValidKnown, release_valid_i)
  `SWL_ASSERT_ONEHOT0(PopOneHot, queue_pop)
  `SWL_ASSERT(NoSlotBeforeReady, !ready_i |=> !pipe_valid_o)
  `SWL_ASSERT(NoLookupInDrain, drain_req_i |=> !lookup_o)
  `SWL_ASSERT(NoWriteInDrain, drain_req_i && cmd_go |-> cmd_slot_i.kind != SlotWrite)

  // Slot split: the turn's side holds a deficit and the other side none, and
  // only the lookup side runs into debt
  `SWL_ASSERT(TurnHasDeficit, ((turn_q == SideLookup) ? lookup_deficit_q : cmd_deficit_q) > 0)
  `SWL_ASSERT(OtherHasNone, ((turn_q == SideLookup) ? cmd_deficit_q : lookup_deficit_q) <= 0)
  `SWL_ASSERT(CmdNoDebt, cmd_deficit_q >= 0)
  `SWL_ASSERT(
      DeficitInRange,
      (lookup_deficit_q >= DeficitFloor) && (lookup_deficit_q < deficit_t'(2 ** WeightW)) && (cmd_deficit_q < deficit_t'(2 ** WeightW)))
  `SWL_ASSERT(HeldInDrain, drain_req_i |=> $stable({turn_q, lookup_deficit_q, cmd_deficit_q}))
  `SWL_ASSERT(ReleaseOnlyInUse, (released_q & ~in_use_nonzero) == '0)
  `SWL_ASSERT(TotalWithinBuffer, total_q <= quota_t'(B))
  `SWL_ASSERT(SharedWithinBuffer, shared_in_use_q <= (QuotaW + 1)'(B))
  if (T < MaxTenants) begin : gen_release_check
    `SWL_ASSERT(ReleaseInRange, release_valid_i |-> release_tenant_i < tenant_t'(T))
  end

endmodule
