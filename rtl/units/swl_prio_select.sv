// Priority select. We split each lookup's candidates into rounds of `budget`
// slots, longest first, and decide the lookup from the outcomes that the read
// tracker reports: the longest hit or error wins once every longer candidate
// has missed. Outcomes update the context state in a two-stage read-modify-
// write pipeline, and a context is released once its result has been sent and
// every requested candidate has its outcome.
module swl_prio_select
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    input logic cand_valid_i,
    input cand_t cand_i,
    input budget_t [T-1:0][1:0] budget_i,

    // Rounds of primaries to the probe scheduler
    output logic round_valid_o,
    input logic round_ready_i,
    output round_req_t round_o,
    output logic hold_req_o,

    input logic   issue_valid_i,
    input issue_t issue_i,

    input logic outcome_valid_i,
    input outcome_t outcome_i,

    output logic decision_valid_o,
    output decision_t decision_o,
    output logic skip_beat_o,

    input logic sent_valid_i,
    input ctx_t sent_ctx_i,

    output logic [1:0] release_valid_o,
    output ctx_t [1:0] release_ctx_o
);

  `include "swl_assert.svh"

  localparam int unsigned C = Cfg.num_ctx;
  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned CtxIdxW = $clog2(C);
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned CountW = $clog2(NB + 1);
  localparam int unsigned ColumnW = CtxColumnW;
  localparam int unsigned Columns = 1 << ColumnW;
  localparam int unsigned Rows = C / Columns;
  localparam int unsigned RowW = $clog2(Rows);
  // Arrivals that meet a stalled round port wait in this queue. Admission is
  // held off once it reaches Depth - FrontCycles - 1 entries, with
  // FrontCycles counted from an admission to a late first round.
  localparam int unsigned RoundQueueDepth = 16;
  localparam int unsigned FrontCycles = 7;

  typedef logic [NB-1:0] vec_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [NB-1:0][CountW-1:0] sums_t;
  typedef logic [2**CountW-1:0] count_set_t;
  typedef logic [CtxIdxW-1:0] ctx_idx_t;

  // Written at arrival. `first` holds the slots of the first round and every
  // slot below them. Every budget-th candidate is set in `bounds`, so that a
  // further round ends at the lowest bound above the slots requested so far.
  typedef struct packed {
    vec_t cand;
    vec_t first;
    vec_t bounds;
    family_e family;
    logic bank;
  } cand_entry_t;

  // Written by outcome processing. Candidates in `region` have been requested.
  typedef struct packed {
    vec_t resolved;
    vec_t region;
    logic decided;
    logic best_valid;
    logic best_error;
    slot_t best_slot;
    len_t best_length;
    nexthop_t best_nexthop;
  } ctx_state_t;

  function automatic vec_t slot_mask(slot_t slot);
    return vec_t'(1) << slot;
  endfunction

  // Slots below a count
  function automatic vec_t below(count_t limit);
    vec_t mask;
    for (int unsigned j = 0; j < NB; j++) begin
      mask[j] = (count_t'(j) < limit);
    end
    return mask;
  endfunction

  // Set bits of vec up to and including each slot, in log2(NB) levels
  function automatic sums_t prefix_count(vec_t vec);
    sums_t sum;
    for (int unsigned j = 0; j < NB; j++) begin
      sum[j] = count_t'(vec[j]);
    end
    for (int unsigned span = 1; span < NB; span = span * 2) begin
      for (int unsigned j = NB - 1; j >= span; j--) begin
        sum[j] = sum[j] + sum[j-span];
      end
    end
    return sum;
  endfunction

  // Slots up to and including the budget-th set bit of a vector, or every
  // slot when it has fewer, from the vector's prefix count
  function automatic vec_t round_region(sums_t sum, budget_t budget);
    vec_t region;
    region[0] = 1'b1;
    for (int unsigned j = 1; j < NB; j++) begin
      region[j] = (BudgetW'(sum[j-1]) < budget);
    end
    return region;
  endfunction

  // Counts from 1 to NB that are multiples of the budget
  function automatic count_set_t multiples(budget_t budget);
    count_set_t mask;
    mask = '0;
    for (int unsigned step = 1; step <= NB; step++) begin
      if (budget == budget_t'(step)) begin
        for (int unsigned count = step; count <= NB; count += step) begin
          mask[count] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Every slot up to and including the lowest bound, or every slot when
  // there is none, by a prefix OR in log2(NB) levels
  function automatic vec_t through_lowest(vec_t bounds);
    vec_t lower;
    lower = bounds << 1;
    for (int unsigned span = 1; span < NB; span = span * 2) begin
      lower = lower | (lower << span);
    end
    return ~lower;
  endfunction

  typedef struct packed {
    ctx_state_t state;
    logic emit;
    logic trigger;
    logic idle;
    vec_t next_slots;
  } merge_t;

  // One outcome merged into a context state. The lookup is decided when every
  // candidate longer than the best has resolved, or every candidate has. Both
  // possible best slots are checked in parallel to keep the compare off the
  // path to the decision.
  function automatic merge_t merge(ctx_state_t state, vec_t cand, vec_t bounds, slot_t slot,
                                   outcome_e kind, len_t length, nexthop_t nexthop);
    merge_t result;
    vec_t   resolved;
    vec_t   next_region;
    logic   better;
    logic   longer_clear;
    logic   decided;
    logic   round_done;

    resolved = state.resolved | slot_mask(slot);
    better   = (kind != OutcomeMiss) && (!state.best_valid || (slot < state.best_slot));
    if (better) begin
      longer_clear = (cand & below(count_t'(slot)) & ~resolved) == '0;
    end else begin
      longer_clear = state.best_valid &&
          ((cand & below(count_t'(state.best_slot)) & ~resolved) == '0);
    end
    decided = state.decided || ((cand & ~resolved) == '0) || longer_clear;

    // Further rounds
    round_done = ((cand & state.region & ~resolved) == '0);
    next_region = through_lowest(bounds & ~state.region);
    result.emit = decided && !state.decided;
    result.trigger = round_done && !decided;
    result.idle = round_done && decided;
    result.next_slots = cand & ~state.region & next_region;

    result.state = state;
    result.state.resolved = resolved;
    result.state.decided = decided;
    if (better) begin
      result.state.best_valid = 1'b1;
      result.state.best_error = (kind == OutcomeError);
      result.state.best_slot = slot;
      result.state.best_length = length;
      result.state.best_nexthop = nexthop;
    end
    if (result.trigger) begin
      result.state.region = next_region;
    end
    return result;
  endfunction

  // Arrival
  ctx_idx_t arrival_idx;
  budget_t arrival_budget;
  vec_t arrival_cand;
  logic arrival_reads;
  logic arrival_decide;
  vec_t arrival_slots;
  round_req_t arrival_round;
  cand_entry_t arrival_entry;

  // Outcome pipeline
  ctx_idx_t outcome_idx;
  logic s1_valid_q;
  outcome_t s1_q;
  logic s1_fresh_q;
  logic s1_forward_q;
  ctx_idx_t s1_idx;
  cand_entry_t entry;
  ctx_state_t state_rdata;
  ctx_state_t wb_q;
  ctx_state_t fresh_state;
  ctx_state_t state_next;
  merge_t merge_forward;
  merge_t merge_fresh;
  merge_t merge_read;
  merge_t merged;
  logic emit;
  logic trigger;
  logic idle;
  vec_t next_slots;
  logic sent_seen;
  decision_t s1_decision;
  logic next_valid_q;
  round_req_t next_q;

  // Per-context flags
  logic [C-1:0] fresh_q;
  logic [C-1:0] fresh_d;
  logic [C-1:0] idle_q;
  logic [C-1:0] idle_d;
  logic [C-1:0] sent_q;
  logic [C-1:0] sent_d;
  ctx_idx_t sent_idx;
  logic fresh_now;
  logic idle_now;

  logic [1:0] release_valid_q;
  ctx_t [1:0] release_ctx_q;

  // Arrival: first round, or a decision without reads
  assign arrival_idx = cand_i.ctx[CtxIdxW-1:0];
  assign arrival_cand = cand_i.cand[NB-1:0];
  assign arrival_reads = cand_valid_i && cand_i.enabled && (arrival_cand != '0);
  assign arrival_decide = cand_valid_i && !arrival_reads;

  always_comb begin
    arrival_budget = budget_i[cand_i.tenant[TenantIdxW-1:0]][cand_i.bank];
    if (arrival_budget == '0) begin
      arrival_budget = budget_t'(1);
    end
  end

  // A budget of at least NB makes every candidate part of the first round,
  // which then leaves straight from the arrival. A smaller budget needs the
  // region, which gets a cycle of its own, and every arrival behind it
  // without a gap takes the same extra cycle so that rounds keep their order
  // and one round per cycle still leaves. The prefix count is made in the
  // arrival cycle, which has nothing else on the vector.
  logic [T-1:0][1:0] whole_q;
  logic arrival_whole;
  logic arrival_late;
  logic late_valid_q;
  logic late_route_q;
  vec_t late_cand_q;
  sums_t late_sum_q;
  budget_t late_budget_q;
  count_set_t late_multiples_q;
  vec_t late_bounds;
  round_req_t late_round_q;
  vec_t late_region;
  logic round_arrival_valid;
  round_req_t round_arrival;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          whole_q[t][b] <= (budget_i[t][b] >= budget_t'(NB));
        end
      end
    end
  end

  assign arrival_whole = whole_q[cand_i.tenant[TenantIdxW-1:0]][cand_i.bank];
  assign arrival_late  = !arrival_whole || late_route_q;

  always_comb begin
    arrival_round.ctx = cand_i.ctx;
    arrival_round.tenant = cand_i.tenant;
    arrival_round.family = cand_i.family;
    arrival_round.bank = cand_i.bank;
    arrival_round.slots = slot_vec_t'(arrival_cand);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_route_q <= 1'b0;
    end else begin
      late_valid_q <= arrival_reads;
      late_route_q <= arrival_reads && arrival_late;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrival_reads) begin
      late_cand_q   <= arrival_cand;
      late_sum_q    <= prefix_count(arrival_cand);
      late_budget_q <= arrival_budget;
      late_multiples_q <= multiples(arrival_budget);
      late_round_q  <= arrival_round;
    end
  end

  // Late stage: the first round of a late arrival and the candidate entry of
  // every arrival with reads
  assign late_region   = round_region(late_sum_q, late_budget_q);
  assign arrival_slots = late_cand_q & late_region;

  always_comb begin
    for (int unsigned j = 0; j < NB; j++) begin
      late_bounds[j] = late_cand_q[j] && late_multiples_q[late_sum_q[j]];
    end
  end

  always_comb begin
    round_arrival = late_round_q;
    round_arrival.slots = slot_vec_t'(arrival_slots);
    if (!late_route_q) begin
      round_arrival = arrival_round;
    end
  end

  assign round_arrival_valid = late_route_q || (arrival_reads && !arrival_late);

  always_comb begin
    arrival_entry.cand   = late_cand_q;
    arrival_entry.first  = late_region;
    arrival_entry.bounds = late_bounds;
    arrival_entry.family = late_round_q.family;
    arrival_entry.bank   = late_round_q.bank;
  end

  swl_ram_1r1w #(
      .Depth(C),
      .Width($bits(cand_entry_t))
  ) u_cand_ram (
      .clk_i(clk_i),
      .we_i(late_valid_q),
      .waddr_i(late_round_q.ctx[CtxIdxW-1:0]),
      .wdata_i(arrival_entry),
      .re_i(outcome_valid_i),
      .raddr_i(outcome_idx),
      .rdata_o(entry)
  );

  // Stage 0: read the context. The state written by stage 1 in this same
  // cycle reads back unknown, so stage 1 takes it from wb_q instead.
  assign outcome_idx = outcome_i.ctx[CtxIdxW-1:0];

  swl_ram_1r1w #(
      .Depth(C),
      .Width($bits(ctx_state_t))
  ) u_state_ram (
      .clk_i(clk_i),
      .we_i(s1_valid_q),
      .waddr_i(s1_idx),
      .wdata_i(state_next),
      .re_i(outcome_valid_i),
      .raddr_i(outcome_idx),
      .rdata_o(state_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_fresh_q   <= 1'b0;
      s1_forward_q <= 1'b0;
    end else begin
      s1_valid_q <= outcome_valid_i;
      if (outcome_valid_i) begin
        s1_fresh_q   <= fresh_now;
        s1_forward_q <= s1_valid_q && (s1_q.ctx == outcome_i.ctx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (outcome_valid_i) begin
      s1_q <= outcome_i;
    end
    if (s1_valid_q) begin
      wb_q <= state_next;
    end
  end

  // Stage 1: merge the outcome. The merge is made from each of the three
  // possible states and the flops that choose the state only select among the
  // results, because as a select in front of the merge they drive about a
  // hundred loads each on the longest path of the stage.
  assign s1_idx = s1_q.ctx[CtxIdxW-1:0];

  always_comb begin
    fresh_state = '0;
    fresh_state.region = entry.first;
  end

  assign merge_forward = merge(
      wb_q, entry.cand, entry.bounds, s1_q.slot, s1_q.kind, s1_q.length, s1_q.nexthop
  );
  assign merge_fresh = merge(
      fresh_state, entry.cand, entry.bounds, s1_q.slot, s1_q.kind, s1_q.length, s1_q.nexthop
  );
  assign merge_read = merge(
      state_rdata, entry.cand, entry.bounds, s1_q.slot, s1_q.kind, s1_q.length, s1_q.nexthop
  );

  always_comb begin
    if (s1_forward_q) begin
      merged = merge_forward;
    end else if (s1_fresh_q) begin
      merged = merge_fresh;
    end else begin
      merged = merge_read;
    end
  end

  assign state_next = merged.state;
  assign emit = s1_valid_q && merged.emit;
  assign trigger = merged.trigger;
  assign idle = merged.idle;
  assign next_slots = merged.next_slots;

  // Decision
  always_comb begin
    s1_decision = '0;
    s1_decision.ctx = s1_q.ctx;
    if (!state_next.best_valid) begin
      s1_decision.status = StatusDefault;
    end else if (state_next.best_error) begin
      s1_decision.status = StatusError;
    end else begin
      s1_decision.status  = StatusHit;
      s1_decision.length  = state_next.best_length;
      s1_decision.nexthop = state_next.best_nexthop;
    end
  end

  swl_prio_select_decisions #(
      .Cfg(Cfg)
  ) u_decisions (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .outcome_valid_i(emit),
      .outcome_i(s1_decision),
      .arrival_valid_i(arrival_decide),
      .arrival_ctx_i(cand_i.ctx),
      .arrival_error_i(!cand_i.enabled),
      .decision_valid_o(decision_valid_o),
      .decision_o(decision_o),
      .skip_beat_o(skip_beat_o)
  );

  // Next round, registered before it meets the arrivals
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= s1_valid_q && trigger;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && trigger) begin
      next_q.ctx <= s1_q.ctx;
      next_q.tenant <= s1_q.tenant;
      next_q.family <= entry.family;
      next_q.bank <= entry.bank;
      next_q.slots <= slot_vec_t'(next_slots);
    end
  end

  swl_prio_select_rounds #(
      .Cfg(Cfg),
      .Depth(RoundQueueDepth),
      .FrontCycles(FrontCycles)
  ) u_rounds (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .arrival_valid_i(round_arrival_valid),
      .arrival_i(round_arrival),
      .next_valid_i(next_valid_q),
      .next_i(next_q),
      .round_valid_o(round_valid_o),
      .round_ready_i(round_ready_i),
      .round_o(round_o),
      .hold_req_o(hold_req_o)
  );

  // Flags. Every write lands one cycle late from a registered row and column
  // decode, so that no flop drives all the flags, and the three reads bypass
  // the write still on its way. Arrival, stage 1 and the sent pulse never name
  // the same context in one cycle.
  logic [Rows-1:0] arrival_reads_row_q;
  logic [Rows-1:0] arrival_none_row_q;
  logic [Columns-1:0] arrival_column_q;
  logic [Rows-1:0] s1_idle_row_q;
  logic [Rows-1:0] s1_busy_row_q;
  logic [Columns-1:0] s1_column_q;
  logic [Rows-1:0] sent_row_q;
  logic [Columns-1:0] sent_column_q;
  logic s1_write_q;
  ctx_idx_t s1_write_idx_q;
  logic s1_write_idle_q;
  logic sent_write_q;
  ctx_idx_t sent_write_idx_q;

  assign sent_idx = sent_ctx_i[CtxIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_reads_row_q <= '0;
      arrival_none_row_q <= '0;
      arrival_column_q <= '0;
      s1_idle_row_q <= '0;
      s1_busy_row_q <= '0;
      s1_column_q <= '0;
      sent_row_q <= '0;
      sent_column_q <= '0;
      s1_write_q <= 1'b0;
      s1_write_idx_q <= '0;
      s1_write_idle_q <= 1'b0;
      sent_write_q <= 1'b0;
      sent_write_idx_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        arrival_reads_row_q[r] <= arrival_reads && (arrival_idx[CtxIdxW-1:ColumnW] == RowW'(r));
        arrival_none_row_q[r] <= arrival_decide && (arrival_idx[CtxIdxW-1:ColumnW] == RowW'(r));
        s1_idle_row_q[r] <= s1_valid_q && idle && (s1_idx[CtxIdxW-1:ColumnW] == RowW'(r));
        s1_busy_row_q[r] <= s1_valid_q && !idle && (s1_idx[CtxIdxW-1:ColumnW] == RowW'(r));
        sent_row_q[r] <= sent_valid_i && (sent_idx[CtxIdxW-1:ColumnW] == RowW'(r));
      end
      for (int unsigned c = 0; c < Columns; c++) begin
        arrival_column_q[c] <= (arrival_idx[ColumnW-1:0] == ColumnW'(c));
        s1_column_q[c] <= (s1_idx[ColumnW-1:0] == ColumnW'(c));
        sent_column_q[c] <= (sent_idx[ColumnW-1:0] == ColumnW'(c));
      end
      s1_write_q <= s1_valid_q;
      s1_write_idx_q <= s1_idx;
      s1_write_idle_q <= idle;
      sent_write_q <= sent_valid_i;
      sent_write_idx_q <= sent_idx;
    end
  end

  always_comb begin
    fresh_d = fresh_q;
    idle_d  = idle_q;
    sent_d  = sent_q;
    for (int unsigned r = 0; r < Rows; r++) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        if (arrival_column_q[c] && arrival_reads_row_q[r]) begin
          fresh_d[r*Columns+c] = 1'b1;
          idle_d[r*Columns+c]  = 1'b0;
          sent_d[r*Columns+c]  = 1'b0;
        end
        if (arrival_column_q[c] && arrival_none_row_q[r]) begin
          fresh_d[r*Columns+c] = 1'b0;
          idle_d[r*Columns+c]  = 1'b1;
          sent_d[r*Columns+c]  = 1'b0;
        end
        if (s1_column_q[c] && s1_idle_row_q[r]) begin
          fresh_d[r*Columns+c] = 1'b0;
          idle_d[r*Columns+c]  = 1'b1;
        end
        if (s1_column_q[c] && s1_busy_row_q[r]) begin
          fresh_d[r*Columns+c] = 1'b0;
          idle_d[r*Columns+c]  = 1'b0;
        end
        if (sent_column_q[c] && sent_row_q[r]) begin
          sent_d[r*Columns+c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      idle_q  <= '0;
      sent_q  <= '0;
    end else begin
      fresh_q <= fresh_d;
      idle_q  <= idle_d;
      sent_q  <= sent_d;
    end
  end

  // Reads with the write still on its way. An arrival is never followed by
  // an outcome or a sent pulse of its context in the next cycle.
  assign fresh_now = ctx_flag_read(
      MaxCtx'(fresh_q), ctx_t'(outcome_idx)
  ) && !(s1_write_q && (s1_write_idx_q == outcome_idx));
  assign idle_now = (s1_write_q && (s1_write_idx_q == sent_idx)) ? s1_write_idle_q : ctx_flag_read(
      MaxCtx'(idle_q), ctx_t'(sent_idx)
  );

  // Releases. A sent pulse in the same cycle as the last outcome is seen by
  // stage 1 only, so port 1 releases that context and port 0 does not.
  assign sent_seen = ctx_flag_read(
      MaxCtx'(sent_q), ctx_t'(s1_idx)
  ) || (sent_write_q && (sent_write_idx_q == s1_idx)) || (sent_valid_i && (sent_ctx_i == s1_q.ctx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
    end else begin
      release_valid_q[0] <= sent_valid_i && idle_now;
      release_valid_q[1] <= s1_valid_q && idle && sent_seen;
    end
  end

  always_ff @(posedge clk_i) begin
    release_ctx_q[0] <= sent_ctx_i;
    release_ctx_q[1] <= s1_q.ctx;
  end

  assign release_valid_o = release_valid_q;
  assign release_ctx_o   = release_ctx_q;

  // Port checks
  `SWL_ASSERT_KNOWN(ReleaseValidKnown, release_valid_o)
  `SWL_ASSERT_KNOWN(ReleaseCtx0Known, release_valid_o[0] ? release_ctx_o[0] : '0)
  `SWL_ASSERT_KNOWN(ReleaseCtx1Known, release_valid_o[1] ? release_ctx_o[1] : '0)
  `SWL_ASSERT_KNOWN(CandValidKnown, cand_valid_i)
  `SWL_ASSERT_KNOWN(CandKnown, cand_valid_i ? cand_i : '0)
  `SWL_ASSERT_KNOWN(OutcomeValidKnown, outcome_valid_i)
  `SWL_ASSERT_KNOWN(OutcomeKnown, outcome_valid_i ? outcome_i : '0)
  `SWL_ASSERT_KNOWN(SentValidKnown, sent_valid_i)
  `SWL_ASSERT_KNOWN(SentCtxKnown, sent_valid_i ? sent_ctx_i : '0)
  `SWL_ASSERT(ReleasesDiffer, &release_valid_o |-> release_ctx_o[0] != release_ctx_o[1])
  `SWL_ASSERT(DisabledNoCand, cand_valid_i && !cand_i.enabled |-> cand_i.cand == '0)
  `SWL_ASSERT(ArrivalNotOutcome, cand_valid_i && outcome_valid_i |-> cand_i.ctx != outcome_i.ctx)
  `SWL_ASSERT(ArrivalNotStage1, cand_valid_i && s1_valid_q |-> cand_i.ctx != s1_q.ctx)
  `SWL_ASSERT(ArrivalNotSent, cand_valid_i && sent_valid_i |-> cand_i.ctx != sent_ctx_i)

  // Pipeline invariants
  `SWL_ASSERT(TriggerHasSlots, s1_valid_q && trigger |-> next_slots != '0)

`ifndef SYNTHESIS
  // State merged by stage 1
  vec_t sim_region;
  vec_t sim_resolved;
  logic sim_decided;

  always_comb begin
    if (s1_forward_q) begin
      sim_region   = wb_q.region;
      sim_resolved = wb_q.resolved;
      sim_decided  = wb_q.decided;
    end else if (s1_fresh_q) begin
      sim_region   = entry.first;
      sim_resolved = '0;
      sim_decided  = 1'b0;
    end else begin
      sim_region   = state_rdata.region;
      sim_resolved = state_rdata.resolved;
      sim_decided  = state_rdata.decided;
    end
  end

  `SWL_ASSERT(OutcomeRequested, s1_valid_q |-> (entry.cand & sim_region & ~sim_resolved & slot_mask(
                                s1_q.slot)) != '0)
  `SWL_ASSERT(NoRoundAfterDecision, s1_valid_q && sim_decided |-> !trigger)
  `SWL_ASSERT(SentOnlyWhenDecided, s1_valid_q && sent_seen |-> sim_decided)
`endif

  if (NB < MaxBanks) begin : gen_cand_width
    `SWL_ASSERT(CandUpperZero, cand_valid_i |-> cand_i.cand[MaxBanks-1:NB] == '0)
    `SWL_ASSERT(OutcomeSlotInRange, outcome_valid_i |-> outcome_i.slot < SlotW'(NB))
  end

  if (CtxIdxW < CtxW) begin : gen_ctx_width
    `SWL_ASSERT(CandCtxInRange, cand_valid_i |-> cand_i.ctx[CtxW-1:CtxIdxW] == '0)
    `SWL_ASSERT(OutcomeCtxInRange, outcome_valid_i |-> outcome_i.ctx[CtxW-1:CtxIdxW] == '0)
    `SWL_ASSERT(SentCtxInRange, sent_valid_i |-> sent_ctx_i[CtxW-1:CtxIdxW] == '0)
  end

  if (TenantIdxW < TenantW) begin : gen_tenant_width
    `SWL_ASSERT(CandTenantInRange, cand_valid_i |-> cand_i.tenant[TenantW-1:TenantIdxW] == '0)
  end

`ifndef SYNTHESIS
  // Bookkeeping of every context for the protocol checks below
  logic [C-1:0] sim_active_q;
  logic [C-1:0] sim_decided_q;
  logic [C-1:0] sim_sent_q;
  vec_t sim_requested_q[C];
  vec_t sim_issued_q[C];
  vec_t sim_resolved_q[C];
  tenant_t sim_tenant_q[C];
  ctx_idx_t sim_round_idx;
  ctx_idx_t sim_issue_idx;
  ctx_idx_t sim_decision_idx;
  ctx_idx_t [1:0] sim_release_idx;
  vec_t sim_issue_slot;
  vec_t sim_outcome_slot;
  logic [1:0] sim_release_done;

  assign sim_round_idx = round_o.ctx[CtxIdxW-1:0];
  assign sim_issue_idx = issue_i.ctx[CtxIdxW-1:0];
  assign sim_decision_idx = decision_o.ctx[CtxIdxW-1:0];
  assign sim_issue_slot = slot_mask(issue_i.slot);
  assign sim_outcome_slot = slot_mask(outcome_i.slot);

  for (genvar p = 0; p < 2; p++) begin : gen_sim_release
    assign sim_release_idx[p] = release_ctx_o[p][CtxIdxW-1:0];
    assign sim_release_done[p] = sim_active_q[sim_release_idx[p]]
        && sim_sent_q[sim_release_idx[p]]
        && (sim_issued_q[sim_release_idx[p]] == sim_requested_q[sim_release_idx[p]])
        && (sim_resolved_q[sim_release_idx[p]] == sim_requested_q[sim_release_idx[p]]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_active_q <= '0;
      sim_decided_q <= '0;
      sim_sent_q <= '0;
    end else begin
      if (cand_valid_i) begin
        sim_active_q[arrival_idx] <= 1'b1;
        sim_decided_q[arrival_idx] <= 1'b0;
        sim_sent_q[arrival_idx] <= 1'b0;
      end
      if (decision_valid_o) begin
        sim_decided_q[sim_decision_idx] <= 1'b1;
      end
      if (sent_valid_i) begin
        sim_sent_q[sent_idx] <= 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (release_valid_o[p]) begin
          sim_active_q[sim_release_idx[p]] <= 1'b0;
        end
      end
    end
  end

  // Cleared at arrival, read only for active contexts
  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      sim_requested_q[arrival_idx] <= '0;
      sim_issued_q[arrival_idx] <= '0;
      sim_resolved_q[arrival_idx] <= '0;
      sim_tenant_q[arrival_idx] <= cand_i.tenant;
    end
    if (round_valid_o && round_ready_i) begin
      sim_requested_q[sim_round_idx] <= sim_requested_q[sim_round_idx] | round_o.slots[NB-1:0];
    end
    if (issue_valid_i && !issue_i.overflow) begin
      sim_issued_q[sim_issue_idx] <= sim_issued_q[sim_issue_idx] | sim_issue_slot;
    end
    if (outcome_valid_i) begin
      sim_resolved_q[outcome_idx] <= sim_resolved_q[outcome_idx] | sim_outcome_slot;
    end
  end

  // Protocol terms
  logic sim_round_new;
  logic sim_issue_requested;
  logic sim_issue_first;
  logic sim_issue_hop;
  logic sim_outcome_open;

  assign sim_round_new = (sim_requested_q[sim_round_idx] & round_o.slots[NB-1:0]) == '0;
  assign sim_issue_requested = (sim_requested_q[sim_issue_idx] & sim_issue_slot) != '0;
  assign sim_issue_first = (sim_issued_q[sim_issue_idx] & sim_issue_slot) == '0;
  assign sim_issue_hop = !sim_issue_first && (sim_resolved_q[sim_issue_idx] & sim_issue_slot) == '0;
  assign sim_outcome_open = (sim_issued_q[outcome_idx] & ~sim_resolved_q[outcome_idx]
      & sim_outcome_slot) != '0;

  `SWL_ASSERT(ArrivalCtxFree, cand_valid_i |-> !sim_active_q[arrival_idx])
  `SWL_ASSERT(RoundActive, round_valid_o |-> sim_active_q[sim_round_idx] && sim_round_new)
  `SWL_ASSERT(IssueActive, issue_valid_i |-> sim_active_q[sim_issue_idx] && sim_issue_requested)
  `SWL_ASSERT(IssueTenant, issue_valid_i |-> issue_i.tenant == sim_tenant_q[sim_issue_idx])
  `SWL_ASSERT(IssuePrimaryOnce, issue_valid_i && !issue_i.overflow |-> sim_issue_first)
  `SWL_ASSERT(IssueHopAfterPrimary, issue_valid_i && issue_i.overflow |-> sim_issue_hop)
  `SWL_ASSERT(OutcomeIssued, outcome_valid_i |-> sim_active_q[outcome_idx] && sim_outcome_open)
  `SWL_ASSERT(OutcomeTenant, outcome_valid_i |-> outcome_i.tenant == sim_tenant_q[outcome_idx])
  `SWL_ASSERT(DecisionOnce, decision_valid_o |-> !sim_decided_q[sim_decision_idx])
  `SWL_ASSERT(DecisionActive, decision_valid_o |-> sim_active_q[sim_decision_idx])
  `SWL_ASSERT(SentDecided, sent_valid_i |-> sim_decided_q[sent_idx] && !sim_sent_q[sent_idx])
  `SWL_ASSERT(Release0Done, release_valid_o[0] |-> sim_release_done[0])
  `SWL_ASSERT(Release1Done, release_valid_o[1] |-> sim_release_done[1])
`endif

endmodule
