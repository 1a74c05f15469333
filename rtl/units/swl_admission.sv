// Lookup admission. Requests wait in a four-deep queue per tenant, and each
// cycle we pick one tenant among those with a queued lookup and a context they
// may take, then allocate the context and broadcast the lookup. The pick is
// round robin, except that a tenant whose lookup found its queue empty while
// it had no earlier lookup in completion's order list goes first once,
// straight from the port when it would be the early pick anyway. The charge
// (guarantee or shared pool) and the bank are kept per context, so that a
// release returns them to the right counters.
module swl_admission
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup request stream
    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input lookup_req_t s_lookup_tdata_i,
    output logic [T-1:0] ingress_space_o,

    // Live tenant configuration
    input logic engine_enable_i,
    input tenant_cfg_t [T-1:0] tenant_cfg_i,

    // Bubble requests, one pulse per free cycle wanted downstream
    input logic [1:0] hold_req_i,

    // Admitted lookup, to hashing, completion and the probe scheduler
    output logic adm_valid_o,
    output lookup_t adm_o,

    // Context releases from priority select
    input logic [1:0] release_valid_i,
    input ctx_t [1:0] release_ctx_i,

    // Per tenant: completion's order list holds a lookup
    input logic [T-1:0] listed_i,

    // Quota and drain state, to the register file
    output quota_t [T-1:0] guarantee_charged_o,
    output quota_t shared_in_use_o,
    output logic [T-1:0][1:0] bank_busy_o,
    output logic idle_o,
    output err_event_t bad_tenant_o,

    // Per tenant: a lookup is queued and no context can be charged
    output logic [T-1:0] adm_stall_o,

    // Per tenant: a lookup is queued, and a lookup is queued or a context
    // is held
    output logic [T-1:0] waiting_o,
    output logic [T-1:0] active_o
);

  `include "swl_assert.svh"

  localparam int unsigned C = Cfg.num_ctx;
  localparam int unsigned IdW = $clog2(C);
  localparam int unsigned CountW = $clog2(C + 1);
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SumW = QuotaW + TenantIdxW;
  localparam int unsigned ColumnW = CtxColumnW;
  localparam int unsigned Columns = 1 << ColumnW;
  localparam int unsigned Rows = C / Columns;
  localparam int unsigned RowW = $clog2(Rows);

  // Nothing is admitted while a bubble is owed, so priority select can only
  // ask for further rounds of contexts already in flight (fewer than C x NB in
  // all) and Bloom for its filter writes. The count is sized for that with one
  // bit of margin.
  localparam int unsigned OwedW = $clog2(C * Cfg.num_banks) + 1;

  typedef logic [IdW-1:0] id_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  typedef enum logic {
    ChargeGuarantee = 1'b0,
    ChargeShared = 1'b1
  } charge_e;

  typedef struct packed {
    family_e family;
    tag_t tag;
    key_t key;
  } entry_t;

  typedef struct packed {
    tenant_t tenant;
    charge_e charge;
    logic bank;
  } record_t;

  // Request intake

  logic ready_q;
  logic in_bad;
  tenant_idx_t in_index;
  logic in_fire;
  entry_t in_entry;

  logic [T-1:0] queue_push;
  logic [T-1:0] queue_in_ready;
  logic [T-1:0] queue_valid;
  logic [T-1:0] queue_pop;
  entry_t [T-1:0] queue_head;

  if (T < MaxTenants) begin : gen_bad_tenant
    assign in_bad = (s_lookup_tdata_i.tenant >= tenant_t'(T));
  end else begin : gen_no_bad_tenant
    assign in_bad = 1'b0;
  end

  assign in_index = s_lookup_tdata_i.tenant[TenantIdxW-1:0];
  assign in_entry.family = s_lookup_tdata_i.family;
  assign in_entry.tag = s_lookup_tdata_i.tag;
  assign in_entry.key = s_lookup_tdata_i.key;

  assign s_lookup_tready_o = ready_q &&
      !(s_lookup_tvalid_i && !in_bad && !queue_in_ready[in_index]);
  assign in_fire = s_lookup_tvalid_i && s_lookup_tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      bad_tenant_o <= '0;
    end else begin
      ready_q <= 1'b1;
      bad_tenant_o.valid <= in_fire && in_bad;
      if (in_fire && in_bad) begin
        bad_tenant_o.tenant <= s_lookup_tdata_i.tenant;
      end
    end
  end

  // Ingress queues

  logic bypass;

  for (genvar t = 0; t < T; t++) begin : gen_push
    assign queue_push[t] = in_fire && !in_bad && !bypass && (in_index == tenant_idx_t'(t));
  end

  swl_ingress_queues #(
      .Tenants(T),
      .Depth  (QueueDepth),
      .Width  ($bits(entry_t))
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

  // Quota state

  quota_t [T-1:0] charged_q;
  quota_t [T-1:0] charged_d;
  quota_t [T-1:0] shared_q;
  quota_t [T-1:0] shared_d;
  count_t shared_in_use_q;
  count_t shared_in_use_d;
  count_t [T-1:0][1:0] bank_count_q;
  count_t [T-1:0][1:0] bank_count_d;

  // Shared pool. The pool register lags two cycles behind the charges and the
  // guarantees, which never over-commits because a charge never raises
  // max(g, gc) and a release only lowers it, and shared charges are held off
  // while a guarantee change or the reset value may still be in the register.
  quota_t [T-1:0] guarantee_q;
  quota_t [T-1:0] floor_q;
  logic [SumW-1:0] floor_sum;
  count_t pool_q;
  logic guarantee_moved;
  logic [1:0] moved_history_q;
  logic pool_open;

  always_comb begin
    guarantee_moved = 1'b0;
    floor_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      guarantee_moved |= (guarantee_q[t] != tenant_cfg_i[t].guarantee);
      floor_sum += SumW'(floor_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guarantee_q <= '0;
      floor_q <= '0;
      pool_q <= '0;
      moved_history_q <= '1;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        guarantee_q[t] <= tenant_cfg_i[t].guarantee;
        floor_q[t] <= (charged_q[t] > tenant_cfg_i[t].guarantee) ? charged_q[t] :
            tenant_cfg_i[t].guarantee;
      end
      pool_q <= (floor_sum >= SumW'(C)) ? '0 : count_t'(SumW'(C) - floor_sum);
      moved_history_q <= {moved_history_q[0], guarantee_moved};
    end
  end

  assign pool_open = (shared_in_use_q < pool_q) && !guarantee_moved && (moved_history_q == '0);

  // Eligible tenants

  logic [T-1:0] take_guarantee;
  logic [T-1:0] chargeable;
  logic [T-1:0] eligible;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      take_guarantee[t] = (charged_q[t] < tenant_cfg_i[t].guarantee);
      chargeable[t] = take_guarantee[t] ||
          ((shared_q[t] < tenant_cfg_i[t].shared_max) && pool_open);
      eligible[t] = queue_valid[t] && chargeable[t];
    end
  end

  // Early turns. A lookup that finds its tenant's queue empty while the
  // tenant is idle marks the tenant, and a marked tenant is picked ahead of
  // the round robin once. Idle means that no lookup of the tenant waits in
  // completion's order list or is on its way there. A backlogged tenant's
  // queue can run empty for a moment, and without that condition such a
  // tenant would take an early turn right after its round robin turn. The
  // round robin sees only unmarked tenants, and a marked pick never follows
  // another while an unmarked tenant is eligible, so it keeps at least every
  // other admission.
  logic [T-1:0] idle_q;
  logic [T-1:0][1:0] admitted_q;
  logic [T-1:0] in_transit;
  logic [T-1:0] early_q;
  logic [T-1:0] early_d;
  logic early_last_q;
  logic [T-1:0] early_eligible;
  logic [T-1:0] plain_eligible;
  logic early_valid;
  logic plain_valid;
  logic use_early;

  for (genvar t = 0; t < T; t++) begin : gen_idle
    assign in_transit[t] = (admitted_q[t] != '0);
  end

  assign early_eligible = eligible & early_q;
  assign plain_eligible = eligible & ~early_q;
  assign use_early = early_valid && !(early_last_q && plain_valid);

  // Arbitration and context allocation

  logic [OwedW-1:0] owed_q;
  logic [OwedW-1:0] owed_d;
  logic grant_valid;
  logic [T-1:0] grant;
  tenant_idx_t grant_index;
  logic admit_queued;
  tenant_idx_t admit_index;
  logic [T-1:0] bypass_ready;
  logic bypass_open;
  logic [T-1:0] take;
  logic [T-1:0] rr_grant;
  tenant_idx_t rr_index;
  logic [T-1:0] early_grant;
  tenant_idx_t early_index;
  logic ctx_valid;
  id_t ctx_id;
  count_t free_count;
  logic admit;
  logic [1:0] release_valid_q;
  id_t [1:0] release_id_q;

  swl_rr_arb #(
      .N(T)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(plain_eligible),
      .advance_i(admit_queued && !use_early),
      .gnt_valid_o(plain_valid),
      .gnt_o(rr_grant),
      .gnt_idx_o(rr_index)
  );

  swl_rr_arb #(
      .N(T)
  ) u_early_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(early_eligible),
      .advance_i(admit_queued && use_early),
      .gnt_valid_o(early_valid),
      .gnt_o(early_grant),
      .gnt_idx_o(early_index)
  );

  assign grant = use_early ? early_grant : rr_grant;
  assign grant_index = use_early ? early_index : rr_index;
  assign grant_valid = early_valid || plain_valid;

  // Bypass of an empty queue. The request is taken as the early pick of this
  // cycle, so it needs what a mark needs and the same room: no other marked
  // tenant eligible and no early pick just before while an unmarked tenant
  // waits. Everything but the tenant select comes from flops, which keeps the
  // port's path short.
  assign bypass_ready = ~queue_valid & idle_q & chargeable;
  assign bypass_open = ready_q && ctx_valid && (owed_q == '0) && (early_eligible == '0) &&
      !(early_last_q && plain_valid);
  assign bypass = s_lookup_tvalid_i && !in_bad && bypass_open && bypass_ready[in_index];

  assign admit_queued = grant_valid && ctx_valid && (owed_q == '0) && !bypass;
  assign admit = admit_queued || bypass;
  assign admit_index = bypass ? in_index : grant_index;
  assign queue_pop = admit_queued ? grant : '0;

  for (genvar t = 0; t < T; t++) begin : gen_take
    assign take[t] = queue_pop[t] || (bypass && (in_index == tenant_idx_t'(t)));
  end

  // Idle flags. A lookup admitted in cycle 0 is broadcast in cycle 1,
  // appended in cycle 2 and listed from cycle 3, and the list state reaches
  // the flag through its register in cycle 4. The tenant's own admissions
  // therefore hold the flag low for cycles 1 to 3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
      admitted_q <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        idle_q[t] <= !listed_i[t] && !take[t] && !in_transit[t];
        admitted_q[t] <= {admitted_q[t][0], take[t]};
      end
    end
  end

  always_comb begin
    early_d = early_q;
    for (int unsigned t = 0; t < T; t++) begin
      if (queue_push[t] && !queue_valid[t] && idle_q[t]) begin
        early_d[t] = 1'b1;
      end
      if (queue_pop[t]) begin
        early_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
      early_last_q <= 1'b0;
    end else begin
      early_q <= early_d;
      if (admit) begin
        early_last_q <= ((queue_pop & early_q) != '0) || bypass;
      end
    end
  end

  swl_free_list #(
      .Depth(C)
  ) u_free_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_o(ctx_valid),
      .alloc_ready_i(admit),
      .alloc_id_o(ctx_id),
      .release_valid_i(release_valid_q),
      .release_id_i(release_id_q),
      .free_count_o(free_count)
  );

  // Admitted lookup

  entry_t grant_entry;
  logic grant_bank;
  logic grant_enable;
  logic grant_guarantee;
  logic adm_valid_q;
  lookup_t adm_q;

  assign grant_entry = bypass ? in_entry : queue_head[grant_index];
  assign grant_bank = tenant_cfg_i[admit_index].active_bank;
  assign grant_enable = tenant_cfg_i[admit_index].enable;
  assign grant_guarantee = take_guarantee[admit_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_valid_q <= 1'b0;
    end else begin
      adm_valid_q <= admit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      adm_q.ctx <= ctx_t'(ctx_id);
      adm_q.tenant <= tenant_t'(admit_index);
      adm_q.family <= grant_entry.family;
      adm_q.bank <= grant_bank;
      adm_q.enabled <= engine_enable_i && grant_enable;
      adm_q.tag <= grant_entry.tag;
      adm_q.key <= grant_entry.key;
    end
  end

  assign adm_valid_o = adm_valid_q;
  assign adm_o = adm_q;

  // Per-context records. The write lands one cycle after the admission, from
  // a registered row and column decode and a copy of the record per row, so
  // that no single flop drives all the records. A release comes far later.
  record_t records_q[C];
  record_t admit_record;
  logic [Rows-1:0] record_row_q;
  logic [Columns-1:0] record_column_q;
  record_t [Rows-1:0] record_data_q;

  assign admit_record = '{
          tenant: tenant_t'(admit_index),
          charge: grant_guarantee ? ChargeGuarantee : ChargeShared,
          bank: grant_bank
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_row_q <= '0;
      record_column_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        record_row_q[r] <= admit && (ctx_id[IdW-1:ColumnW] == RowW'(r));
      end
      for (int unsigned c = 0; c < Columns; c++) begin
        record_column_q[c] <= (ctx_id[ColumnW-1:0] == ColumnW'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Rows; r++) begin
      if (admit && (ctx_id[IdW-1:ColumnW] == RowW'(r))) begin
        record_data_q[r] <= admit_record;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Rows; r++) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        if (record_row_q[r] && record_column_q[c]) begin
          records_q[r*Columns+c] <= record_data_q[r];
        end
      end
    end
  end

  // Releases. The ids are registered as they enter and go to the free list,
  // the records are read in the next cycle and the counters follow one cycle
  // after that. The late decrement only holds a context back for a cycle.
  logic [1:0] return_valid_q;
  record_t [1:0] return_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_id_q <= '0;
      return_valid_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      for (int unsigned p = 0; p < 2; p++) begin
        release_id_q[p] <= release_ctx_i[p][IdW-1:0];
      end
      return_valid_q <= release_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (release_valid_q[p]) begin
        return_record_q[p] <= records_q[release_id_q[p]];
      end
    end
  end

  // Counter updates. The returns are known early in the cycle, so both
  // outcomes of an admission are formed first and the grant only selects.
  logic [T-1:0][1:0] return_guarantee;
  logic [T-1:0][1:0] return_shared;
  logic [T-1:0][1:0][1:0] return_bank;
  logic [1:0] return_pool;

  always_comb begin
    return_guarantee = '0;
    return_shared = '0;
    return_bank = '0;
    return_pool = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned t = 0; t < T; t++) begin
        if (return_valid_q[p] && (return_record_q[p].tenant[TenantIdxW-1:0] == tenant_idx_t'(t)))
        begin
          return_guarantee[t][p] = (return_record_q[p].charge == ChargeGuarantee);
          return_shared[t][p] = (return_record_q[p].charge == ChargeShared);
          return_bank[t][return_record_q[p].bank][p] = 1'b1;
        end
      end
      return_pool[p] = return_valid_q[p] && (return_record_q[p].charge == ChargeShared);
    end
  end

  function automatic quota_t quota_less(quota_t value, logic [1:0] taken);
    return value - quota_t'(taken[0]) - quota_t'(taken[1]);
  endfunction

  function automatic count_t count_less(count_t value, logic [1:0] taken);
    return value - count_t'(taken[0]) - count_t'(taken[1]);
  endfunction

  always_comb begin
    quota_t charged_base;
    quota_t shared_base;
    count_t bank_base;
    count_t pool_base;

    for (int unsigned t = 0; t < T; t++) begin
      charged_base = quota_less(charged_q[t], return_guarantee[t]);
      shared_base  = quota_less(shared_q[t], return_shared[t]);
      charged_d[t] = (take[t] && take_guarantee[t]) ? charged_base + quota_t'(1) : charged_base;
      shared_d[t]  = (take[t] && !take_guarantee[t]) ? shared_base + quota_t'(1) : shared_base;
      for (int unsigned b = 0; b < 2; b++) begin
        bank_base = count_less(bank_count_q[t][b], return_bank[t][b]);
        bank_count_d[t][b] = (take[t] && (tenant_cfg_i[t].active_bank == b[0])) ?
            bank_base + count_t'(1) : bank_base;
      end
    end

    pool_base = count_less(shared_in_use_q, return_pool);
    shared_in_use_d = (admit && !grant_guarantee) ? pool_base + count_t'(1) : pool_base;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
      shared_q <= '0;
      shared_in_use_q <= '0;
      bank_count_q <= '0;
    end else begin
      charged_q <= charged_d;
      shared_q <= shared_d;
      shared_in_use_q <= shared_in_use_d;
      bank_count_q <= bank_count_d;
    end
  end

  // Bubbles. Any cycle without an admission pays one, including the cycle of
  // the request itself, since that empty slot still reaches the requester.
  logic bubble_paid;

  assign bubble_paid = !admit && ((owed_q != '0) || (hold_req_i != '0));
  assign owed_d = owed_q + OwedW'(hold_req_i[0]) + OwedW'(hold_req_i[1]) - OwedW'(bubble_paid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // Status outputs

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      guarantee_charged_o[t] = charged_q[t];
      for (int unsigned b = 0; b < 2; b++) begin
        bank_busy_o[t][b] = (bank_count_q[t][b] != '0);
      end
    end
  end

  assign shared_in_use_o = quota_t'(shared_in_use_q);
  assign idle_o = (free_count == count_t'(C));

  for (genvar t = 0; t < T; t++) begin : gen_active
    assign waiting_o[t] = queue_valid[t];
    assign active_o[t]  = queue_valid[t] || (|bank_busy_o[t]);
  end

  // Assertions

`ifndef SYNTHESIS
  logic [SumW-1:0] exact_floor_sum;
  logic [SumW-1:0] charged_sum;
  logic [SumW-1:0] shared_sum;

  always_comb begin
    exact_floor_sum = '0;
    charged_sum = '0;
    shared_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      exact_floor_sum += SumW'((charged_q[t] > tenant_cfg_i[t].guarantee) ? charged_q[t] :
          tenant_cfg_i[t].guarantee);
      charged_sum += SumW'(charged_q[t]);
      shared_sum += SumW'(shared_q[t]);
    end
  end

  `SWL_ASSERT(SharedWithinPool,
              admit && !grant_guarantee |-> SumW'(shared_in_use_q) + exact_floor_sum < SumW'(C))
  `SWL_ASSERT(SharedSumMatches, SumW'(shared_in_use_q) == shared_sum)
  // Returned contexts are back in the free list a cycle before the counters drop
  `SWL_ASSERT(
      ContextsBalance,
      SumW'(C - free_count) + SumW'(return_valid_q[0]) + SumW'(return_valid_q[1]) == charged_sum + shared_sum)
`endif

  `SWL_ASSERT_HANDSHAKE(LookupHeld, s_lookup_tvalid_i, s_lookup_tready_o, s_lookup_tdata_i)
  `SWL_ASSERT_KNOWN(LookupReadyKnown, s_lookup_tready_o)
  `SWL_ASSERT_KNOWN(LookupTenantKnown, s_lookup_tvalid_i ? s_lookup_tdata_i.tenant : '0)
  `SWL_ASSERT_KNOWN(AdmValidKnown, adm_valid_o)
  `SWL_ASSERT_KNOWN(AdmKnown, adm_valid_o ? adm_o : '0)
  `SWL_ASSERT_KNOWN(ReleaseValidKnown, release_valid_i)
  `SWL_ASSERT_ONEHOT0(PopOneHot, queue_pop)
  `SWL_ASSERT_ONEHOT0(TakeOneHot, take)
  `SWL_ASSERT(BypassFired, bypass |-> in_fire)
  `SWL_ASSERT(OwedNeverSaturates, owed_q <= {OwedW{1'b1}} - OwedW'(2))
  `SWL_ASSERT(NoAdmitWhileOwed, adm_valid_o |-> $past(owed_q) == '0)
  `SWL_ASSERT(ReleasesDiffer, &release_valid_i |-> release_ctx_i[0] != release_ctx_i[1])
  `SWL_ASSERT(EarlyOnlyWhenQueued, (early_q & ~queue_valid) == '0)
  `SWL_ASSERT(EarlyOnlyFromIdle, (early_d & ~early_q & (listed_i | in_transit)) == '0)
  `SWL_ASSERT(BypassOnlyFromIdle, bypass |-> !listed_i[in_index] && !in_transit[in_index])
  `SWL_ASSERT(EarlyNotTwice,
              admit && (use_early || bypass) && early_last_q |-> (eligible & ~early_q) == '0)
  `SWL_ASSERT(PlainPickUnmarked, admit_queued && !use_early |-> (queue_pop & early_q) == '0)
  `SWL_ASSERT(SharedInUseInRange, shared_in_use_q <= count_t'(C))
  if (C < MaxCtx) begin : gen_release_check
    for (genvar p = 0; p < 2; p++) begin : gen_port
      `SWL_ASSERT(ReleaseInRange, release_valid_i[p] |-> release_ctx_i[p] < ctx_t'(C))
    end
  end
  for (genvar t = 0; t < T; t++) begin : gen_count_check
    `SWL_ASSERT(ChargedInRange, charged_q[t] <= quota_t'(C))
    `SWL_ASSERT(SharedInRange, shared_q[t] <= quota_t'(C))
    `SWL_ASSERT(BankCountInRange,
                (bank_count_q[t][0] <= count_t'(C)) && (bank_count_q[t][1] <= count_t'(C)))
    // Fails when the hold after an admission is shorter than its way to the list
    `SWL_ASSERT(IdleNotListed, idle_q[t] |-> !listed_i[t])
  end

  // Statistics: queued with no context to take
  for (genvar t = 0; t < T; t++) begin : gen_stall
    assign adm_stall_o[t] = queue_valid[t] && !(eligible[t] && ctx_valid);
  end

endmodule
