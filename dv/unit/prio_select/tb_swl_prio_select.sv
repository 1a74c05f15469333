// Unit testbench of swl_prio_select

module tb_swl_prio_select #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_lpm_pkg::*;

  localparam cfg_t Cfg = build_cfg(build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int NB = Cfg.num_banks;
  localparam int C = Cfg.num_ctx;
  localparam int BMax = Cfg.budget_max;
  localparam int AdmitDelay = 5;
  localparam int CycleLimit = 300000;
  localparam int DrainLimit = 20000;
  localparam int CandDecisionLimit = 16;
  // Under a flood of outcome decisions a decision without reads leaves 7
  // cycles after its cand when it asks for its skip on arrival, and within
  // 14 when it asks only after four blocked cycles in the queue. With two
  // beats a bucket it asks after two blocked cycles. Every other one
  // waiting with it adds at most 4.
  localparam int FloodAlone = (Cfg.beats_per_bucket == 1) ? 14 : 13;
  localparam int FloodEach = 4;
  // A decision without reads leaves within C + 6 cycles of its cand, plus one
  // cycle for every decision from an outcome in that time
  localparam int PendingBound = C + 6;
  // Context whose decision waits behind lower contexts in the overload phase
  localparam int Victim = 31;
  localparam int StallMax = 16;
  // Arrivals that meet a stalled round port wait inside the unit, at most this many
  localparam int WaitingMax = 16;
  // A skip asked in cycle n keeps RREADY low in n + 1, so the read tracker has
  // no outcome in n + 4
  localparam int SkipDelay = 4;
  // In any n consecutive cycles at most SkipBurst + ceil(n / SkipRefill) skips
  localparam int SkipBurst = 4;
  localparam int SkipRefill = 4;
  localparam int SkipHistory = 64;
  localparam string Name = "prio_select";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cand_valid;
  cand_t cand;
  budget_t [T-1:0][1:0] budget;
  logic round_valid;
  logic round_ready;
  round_req_t round;
  logic hold_req;
  logic issue_valid;
  issue_t issue;
  logic outcome_valid;
  outcome_t outcome;
  logic decision_valid;
  decision_t decision;
  logic skip_beat;
  logic sent_valid;
  ctx_t sent_ctx;
  logic [1:0] release_valid;
  ctx_t [1:0] release_ctx;

  swl_prio_select #(.Cfg(Cfg)) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .cand_valid_i(cand_valid),
    .cand_i(cand),
    .budget_i(budget),
    .round_valid_o(round_valid),
    .round_ready_i(round_ready),
    .round_o(round),
    .hold_req_o(hold_req),
    .issue_valid_i(issue_valid),
    .issue_i(issue),
    .outcome_valid_i(outcome_valid),
    .outcome_i(outcome),
    .decision_valid_o(decision_valid),
    .decision_o(decision),
    .skip_beat_o(skip_beat),
    .sent_valid_i(sent_valid),
    .sent_ctx_i(sent_ctx),
    .release_valid_o(release_valid),
    .release_ctx_o(release_ctx)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"


  // Lookup state, indexed by context while the context is held
  class Lookup;
    int ctx;
    int tenant;
    bit bank;
    bit family;
    bit enabled;
    logic [MaxBanks-1:0] cand;
    int budget;
    int slots[$];
    outcome_e kind[MaxBanks];
    len_t length[MaxBanks];
    nexthop_t nexthop[MaxBanks];
    bit hop[MaxBanks];
    int cand_cycle;
    int round_delay;
    bit at_cand;
    int rounds_done;
    bit round_due;
    logic [MaxBanks-1:0] resolved;
    int outstanding;
    bit decided;
    bit decided_at_cand;
    int others;
    int decided_cycle;
    int outcome_decisions_at_cand;
    status_e status;
    len_t dec_length;
    nexthop_t dec_nexthop;
    bit decision_seen;
    int seen_cycle;
    bit sent;
    bit released;
  endclass

  Lookup held[C];
  int free_ctx[$];

  typedef struct {
    int deadline;
    Lookup lookup;
  } deadline_t;
  deadline_t deadlines[$];
  deadline_t cand_deadlines[$];

  typedef struct {
    int due;
    int ctx;
    int slot;
    bit overflow_next;
  } read_t;

  // Phase settings
  typedef struct {
    int lookups;
    int admit_pct;
    int ready_pct;
    int issue_pct;
    int hop_pct;
    int lat_min;
    int lat_max;
    int outcome_pct;
    int sent_min;
    int sent_max;
    int sent_pct;
    int budget_min;
    int budget_max;
    bit single_cand;
    int all_miss_pct;
    int hit_pct;
    int error_pct;
    int disabled_pct;
    int empty_pct;
    int stall_pct;
    int stall_max;
    int max_cands;
    bit overload;
  } phase_t;

  phase_t ph;

  // Testbench agents
  Lookup admit_q[$];
  int bubbles;
  bit admitting;
  int admitted;
  int admit_stalls;
  read_t primary_q[$];
  read_t overflow_q[$];
  read_t returns[$];
  read_t outcome_pool[$];
  read_t sent_pool[$];
  int due_rounds;
  int strict_ctx = -1;
  int strict_wait;
  bit late_prev;
  bit late_arrival;
  bit arriving;
  int stall_left;

  // Coverage and accounting
  int hold_pulses;
  int rounds_needing_bubble;
  int stall_pulses;
  int waiting_arrivals;
  int most_waiting;
  int further_rounds;
  int dual_releases;
  int early_sent;
  int error_after_longer_pending;
  int max_decision_latency;
  int max_cand_decision_latency;
  int outcome_cycles;
  int sent_cycles;
  int cand_cycles;
  int outcome_decisions;
  int victims;
  int victims_decided;
  int worst_victim_wait;
  int worst_pending_wait;
  bit victim_due;
  int next_victim;
  int skip_due[$];
  int skip_cycles[$];
  int skips;
  int skips_wasted;
  int cand_decisions;
  int worst_alone_wait;
  int worst_flood_excess = -100;
  bit flood;
  int worst_cand_wait;

  // Previous cycle of the round port
  logic prev_round_valid;
  logic prev_round_ready;
  round_req_t prev_round;

  function automatic Lookup new_lookup(int ctx);
    Lookup l = new();
    int mode;
    l.ctx = ctx;
    l.tenant = urange(0, T - 1);
    l.bank = 1'(rand32());
    l.family = 1'(rand32());
    l.enabled = !chance(ph.disabled_pct);
    l.cand = '0;
    l.budget = int'(budget[l.tenant][l.bank]);
    if (l.enabled && !chance(ph.empty_pct)) begin
      if (ph.single_cand) begin
        l.cand[urange(0, NB - 1)] = 1'b1;
      end else if (ph.max_cands > 0) begin
        repeat (urange(1, ph.max_cands)) l.cand[urange(0, NB - 1)] = 1'b1;
      end else begin
        mode = urange(0, 3);
        for (int s = 0; s < NB; s++) begin
          case (mode)
            0: l.cand[s] = chance(10);
            1: l.cand[s] = chance(35);
            2: l.cand[s] = chance(75);
            default: l.cand[s] = 1'b1;
          endcase
        end
        if (l.cand == '0) l.cand[urange(0, NB - 1)] = 1'b1;
      end
    end
    for (int s = 0; s < NB; s++) begin
      if (l.cand[s]) l.slots.push_back(s);
    end
    mode = chance(ph.all_miss_pct) ? 1 : 0;
    for (int s = 0; s < MaxBanks; s++) begin
      int pick = urange(0, 99);
      if (mode == 1 || pick >= ph.hit_pct + ph.error_pct) l.kind[s] = OutcomeMiss;
      else if (pick < ph.hit_pct) l.kind[s] = OutcomeHit;
      else l.kind[s] = OutcomeError;
      l.length[s] = len_t'(128 - s * 3);
      l.nexthop[s] = nexthop_t'(rand32());
      l.hop[s] = chance(ph.hop_pct);
    end
    return l;
  endfunction

  function automatic void decide(Lookup l, status_e status, int slot);
    l.decided = 1'b1;
    l.decided_cycle = cycle;
    l.status = status;
    l.dec_length = (status == StatusHit) ? l.length[slot] : '0;
    l.dec_nexthop = (status == StatusHit) ? l.nexthop[slot] : '0;
    l.decided_at_cand = l.rounds_done == 0;
    l.outcome_decisions_at_cand = outcome_decisions;
    // A lookup without reads has no latency target, so it gets a loose bound only
    if (l.decided_at_cand) begin
      l.others = 0;
      foreach (held[c]) begin
        if (held[c] != null && held[c] != l && held[c].decided_at_cand && !held[c].decision_seen) begin
          l.others++;
          held[c].others++;
        end
      end
      if (!ph.overload && !flood) cand_deadlines.push_back('{deadline: cycle + CandDecisionLimit, lookup: l});
    end else begin
      deadlines.push_back('{deadline: cycle + 2, lookup: l});
    end
  endfunction

  // Decision and next round from the outcomes seen so far
  function automatic void evaluate(Lookup l);
    int n = l.slots.size();
    int i;
    int first;
    int last;
    bit all_missed;
    if (!l.decided) begin
      for (i = 0; i < n; i++) begin
        int s = l.slots[i];
        if (!l.resolved[s] || l.kind[s] != OutcomeMiss) break;
      end
      if (i == n) begin
        decide(l, StatusDefault, 0);
      end else if (l.resolved[l.slots[i]]) begin
        decide(l, (l.kind[l.slots[i]] == OutcomeHit) ? StatusHit : StatusError, l.slots[i]);
      end
    end
    if (l.rounds_done > 0 && !l.round_due && l.rounds_done * l.budget < n) begin
      first = (l.rounds_done - 1) * l.budget;
      last = l.rounds_done * l.budget;
      all_missed = 1'b1;
      for (i = first; i < last; i++) begin
        if (!l.resolved[l.slots[i]] || l.kind[l.slots[i]] != OutcomeMiss) all_missed = 1'b0;
      end
      if (all_missed) begin
        l.round_due = 1'b1;
        due_rounds++;
      end
    end
  endfunction

  function automatic logic [MaxBanks-1:0] round_slots(Lookup l, int index);
    logic [MaxBanks-1:0] v = '0;
    for (int i = index * l.budget; i < (index + 1) * l.budget && i < l.slots.size(); i++) begin
      v[l.slots[i]] = 1'b1;
    end
    return v;
  endfunction

  // Overload. Lookups with one read first take C / 2 contexts above the
  // victim, and their outcomes come back much later at one every second
  // cycle on average. From then on every free context below the victim takes a lookup
  // without reads, the lowest first, so that more of them arrive than leave
  // while the outcomes come in. The victim, a lookup without reads, is sent
  // in every 16 outcome decisions once it is free.
  task automatic admit_overload();
    int pick = -1;
    bit reads;
    Lookup l;
    reads = admitted < C / 2;
    if (outcome_decisions >= next_victim) begin
      victim_due = 1'b1;
      next_victim = outcome_decisions + 16;
    end
    if (!reads && victim_due && held[Victim] == null) begin
      foreach (free_ctx[i]) if (free_ctx[i] == Victim) pick = i;
      victim_due = 1'b0;
      victims++;
    end
    foreach (free_ctx[i]) begin
      if (pick >= 0 && free_ctx[pick] == Victim) break;
      if (reads && free_ctx[i] > Victim && (pick < 0 || free_ctx[i] > free_ctx[pick])) pick = i;
      if (!reads && free_ctx[i] < Victim && (pick < 0 || free_ctx[i] < free_ctx[pick])) pick = i;
    end
    if (pick < 0) begin
      admit_stalls++;
      return;
    end
    l = new_lookup(free_ctx[pick]);
    free_ctx.delete(pick);
    if (!reads) begin
      l.enabled = chance(70);
      l.cand = '0;
      l.slots.delete();
    end
    l.cand_cycle = cycle + AdmitDelay;
    held[l.ctx] = l;
    admit_q.push_back(l);
    admitted++;
  endtask

  // Drive: inputs of this cycle
  task automatic drive();
    int pick;
    read_t r;
    Lookup l;
    bit skip_now;

    cand_valid = 1'b0;
    cand = '0;
    issue_valid = 1'b0;
    issue = '0;
    outcome_valid = 1'b0;
    outcome = '0;
    sent_valid = 1'b0;
    sent_ctx = '0;

    // Admission and the front pipeline
    if (bubbles > 0) begin
      bubbles--;
    end else if (admitting && admitted < ph.lookups && ph.overload) begin
      admit_overload();
    end else if (admitting && admitted < ph.lookups && chance(ph.admit_pct)) begin
      if (free_ctx.size() == 0) begin
        admit_stalls++;
      end else begin
        pick = urange(0, free_ctx.size() - 1);
        l = new_lookup(free_ctx[pick]);
        free_ctx.delete(pick);
        l.cand_cycle = cycle + AdmitDelay;
        held[l.ctx] = l;
        admit_q.push_back(l);
        admitted++;
      end
    end
    if (admit_q.size() > 0 && admit_q[0].cand_cycle == cycle) begin
      l = admit_q.pop_front();
      cand_valid = 1'b1;
      cand.ctx = ctx_t'(l.ctx);
      cand.tenant = tenant_t'(l.tenant);
      cand.family = family_e'(l.family);
      cand.bank = l.bank;
      cand.enabled = l.enabled;
      cand.cand = l.cand;
    end

    if (stall_left > 0) stall_left--;
    else if (chance(ph.stall_pct)) stall_left = urange(1, ph.stall_max);
    round_ready = stall_left == 0 && chance(ph.ready_pct);

    // Probe scheduler: overflow hops ahead of primaries
    if (chance(ph.issue_pct) && (overflow_q.size() > 0 || primary_q.size() > 0)) begin
      if (overflow_q.size() > 0) r = overflow_q.pop_front();
      else r = primary_q.pop_front();
      l = held[r.ctx];
      issue_valid = 1'b1;
      issue.ctx = ctx_t'(r.ctx);
      issue.tenant = tenant_t'(l.tenant);
      issue.slot = slot_t'(r.slot);
      issue.overflow = r.overflow_next;
      r.due = cycle + urange(ph.lat_min, ph.lat_max);
      r.overflow_next = !r.overflow_next && l.hop[r.slot];
      returns.push_back(r);
    end

    // Read tracker
    for (int i = 0; i < returns.size(); i++) begin
      if (returns[i].due <= cycle) begin
        r = returns[i];
        returns.delete(i);
        i--;
        if (r.overflow_next) overflow_q.push_back(r);
        else outcome_pool.push_back(r);
      end
    end
    skip_now = skip_due.size() > 0 && skip_due[0] == cycle;
    if (skip_now) void'(skip_due.pop_front());
    if (skip_now && outcome_pool.size() > 0) skips_wasted--;
    if (skip_now) begin
      // No beat, so no outcome
    end else if (outcome_pool.size() > 0 && chance(ph.outcome_pct)) begin
      pick = urange(0, outcome_pool.size() - 1);
      r = outcome_pool[pick];
      outcome_pool.delete(pick);
      l = held[r.ctx];
      outcome_valid = 1'b1;
      outcome.ctx = ctx_t'(r.ctx);
      outcome.tenant = tenant_t'(l.tenant);
      outcome.slot = slot_t'(r.slot);
      outcome.kind = l.kind[r.slot];
      outcome.length = (l.kind[r.slot] == OutcomeHit) ? l.length[r.slot] : '0;
      outcome.nexthop = (l.kind[r.slot] == OutcomeHit) ? l.nexthop[r.slot] : '0;
    end

    // Completion
    if (chance(ph.sent_pct)) begin
      int due[$];
      foreach (sent_pool[i]) if (sent_pool[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        pick = due[urange(0, due.size() - 1)];
        sent_valid = 1'b1;
        sent_ctx = ctx_t'(sent_pool[pick].ctx);
        sent_pool.delete(pick);
      end
    end
  endtask

  // Sample: inputs and outputs of this cycle, in handshake order
  task automatic sample();
    Lookup l;

    if (outcome_valid) begin
      outcome_cycles++;
      l = held[outcome.ctx];
      l.resolved[outcome.slot] = 1'b1;
      l.outstanding--;
      if (outcome.kind == OutcomeError) begin
        foreach (l.slots[i]) begin
          if (l.slots[i] >= int'(outcome.slot)) break;
          if (!l.resolved[l.slots[i]]) begin
            error_after_longer_pending++;
            break;
          end
        end
      end
      evaluate(l);
    end

    if (cand_valid) begin
      cand_cycles++;
      l = held[cand.ctx];
      l.at_cand = 1'b1;
      if (!l.enabled) decide(l, StatusError, 0);
      else if (l.slots.size() == 0) decide(l, StatusDefault, 0);
      else begin
        l.round_due = 1'b1;
        due_rounds++;
      end
    end

    // Rounds
    if (prev_round_valid && !prev_round_ready) begin
      check(round_valid && round == prev_round, "round held until ready",
            $sformatf("ctx %0d round dropped or changed", prev_round.ctx));
    end
    if (strict_ctx >= 0 && --strict_wait == 0) begin
      check(round_valid && int'(round.ctx) == strict_ctx, "round latency",
            $sformatf("ctx %0d: cand in cycle %0d, no round %0d cycles later", strict_ctx,
                      cycle - held[strict_ctx].round_delay, held[strict_ctx].round_delay));
      strict_ctx = -1;
    end
    if (round_valid && !(prev_round_valid && !prev_round_ready) && ph.stall_pct == 0) begin
      l = held[round.ctx];
      if (!(l != null && l.rounds_done == 0 && cycle == l.cand_cycle + l.round_delay)) begin
        rounds_needing_bubble++;
      end
    end

    // A first round leaves one cycle after its cand, or two with a budget
    // below NB and behind such a lookup without a gap
    arriving = late_arrival;
    late_arrival = 1'b0;
    if (cand_valid) begin
      l = held[cand.ctx];
      l.round_delay = (l.round_due && (l.budget < NB || late_prev)) ? 2 : 1;
      late_prev = l.round_due && l.round_delay == 2;
      if (l.round_due && l.round_delay == 1) arriving = 1'b1;
      late_arrival = late_prev;
    end else begin
      late_prev = 1'b0;
    end

    // Waiting arrivals: a first round that reaches a stalled port waits, and
    // one leaves in each free cycle without a first round arriving
    if (arriving) begin
      if (round_valid && !round_ready) waiting_arrivals++;
    end else if (!(round_valid && !round_ready) && waiting_arrivals > 0) begin
      waiting_arrivals--;
    end
    if (waiting_arrivals > most_waiting) most_waiting = waiting_arrivals;
    if (arriving) begin
      check(waiting_arrivals <= WaitingMax, "admission held before the round queue fills",
            $sformatf("%0d arrivals waiting behind a stalled round port", waiting_arrivals));
    end
    if (round_valid && round_ready) accept_round();

    // Decisions
    if (decision_valid) check_decision();
    while (deadlines.size() > 0 && deadlines[0].deadline <= cycle) begin
      deadline_t d = deadlines.pop_front();
      check(d.lookup.decision_seen, "decision latency",
            $sformatf("ctx %0d decided in cycle %0d, no decision by cycle %0d",
                      d.lookup.ctx, d.lookup.decided_cycle, d.deadline));
    end
    while (cand_deadlines.size() > 0 && cand_deadlines[0].deadline <= cycle) begin
      deadline_t d = cand_deadlines.pop_front();
      check(d.lookup.decision_seen, "decision without reads",
            $sformatf("ctx %0d cand in cycle %0d, no decision by cycle %0d",
                      d.lookup.ctx, d.lookup.decided_cycle, d.deadline));
    end

    // Beat skips: spaced, and only while a lookup decided at its cand waits
    if (skip_beat) begin
      bit waiting = 1'b0;
      foreach (held[c]) begin
        // A skip asked as the decision leaves is seen with it
        if (held[c] != null && held[c].decided_at_cand &&
            (!held[c].decision_seen || held[c].seen_cycle == cycle)) begin
          waiting = 1'b1;
        end
      end
      skip_cycles.push_back(cycle);
      if (skip_cycles.size() > SkipHistory) void'(skip_cycles.pop_front());
      foreach (skip_cycles[i]) begin
        int span = cycle - skip_cycles[i] + 1;
        int count = skip_cycles.size() - i;
        check(count <= SkipBurst + (span + SkipRefill - 1) / SkipRefill, "skips within their rate",
              $sformatf("%0d skips in %0d cycles", count, span));
      end
      check(waiting, "skip only for a waiting decision", "skip with no decision without reads waiting");
      skips++;
      skips_wasted++;
      skip_due.push_back(cycle + SkipDelay);
    end

    if (sent_valid) begin
      sent_cycles++;
      l = held[sent_ctx];
      l.sent = 1'b1;
      if (l.outstanding > 0) early_sent++;
    end

    // Releases
    if (&release_valid) begin
      dual_releases++;
      check(release_ctx[0] != release_ctx[1], "two releases name two contexts",
            $sformatf("both releases name ctx %0d", release_ctx[0]));
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid[p]) check_release(int'(release_ctx[p]));
    end

    // Strict round latency applies only when no other round waits
    if (cand_valid) begin
      l = held[cand.ctx];
      if (l.round_due && due_rounds == 1) begin
        strict_ctx = l.ctx;
        strict_wait = l.round_delay;
      end
    end

    // Under long round stalls hold_req also keeps admission stopped, so those
    // pulses are counted apart from the ones for queued rounds
    if (hold_req) begin
      if (ph.stall_pct == 0) hold_pulses++;
      else stall_pulses++;
      bubbles++;
    end

    prev_round_valid = round_valid;
    prev_round_ready = round_ready;
    prev_round = round;
  endtask

  task automatic accept_round();
    Lookup l = held[round.ctx];
    logic [MaxBanks-1:0] expected;
    if (l == null || !l.at_cand) begin
      fail("round of a live lookup", $sformatf("round for ctx %0d, which holds no lookup", round.ctx));
      return;
    end
    if (!l.round_due) begin
      fail("round only after every candidate of the last round missed",
           $sformatf("ctx %0d round %0d requested early or extra", l.ctx, l.rounds_done));
      return;
    end
    expected = round_slots(l, l.rounds_done);
    check(round.slots == expected, "round slots",
          $sformatf("ctx %0d round %0d: slots %h, expected %h (cand %h, budget %0d)",
                    l.ctx, l.rounds_done, round.slots, expected, l.cand, l.budget));
    check(int'(round.tenant) == l.tenant && round.family == family_e'(l.family) &&
          round.bank == l.bank, "round tenant, family and bank",
          $sformatf("ctx %0d: round %p", l.ctx, round));
    for (int s = 0; s < MaxBanks; s++) begin
      if (expected[s]) begin
        primary_q.push_back('{due: 0, ctx: l.ctx, slot: s, overflow_next: 1'b0});
        l.outstanding++;
      end
    end
    if (l.rounds_done > 0) further_rounds++;
    l.rounds_done++;
    l.round_due = 1'b0;
    due_rounds--;
  endtask

  task automatic check_decision();
    Lookup l = held[decision.ctx];
    int latency;
    if (l == null || !l.at_cand) begin
      fail("decision of a live lookup",
           $sformatf("decision for ctx %0d, which holds no lookup", decision.ctx));
      return;
    end
    if (l.decision_seen) begin
      fail("one decision per lookup", $sformatf("second decision for ctx %0d", l.ctx));
      return;
    end
    l.decision_seen = 1'b1;
    l.seen_cycle = cycle;
    if (!l.decided) begin
      fail("decision only once every longer candidate missed",
           $sformatf("ctx %0d decided %s early (cand %h, resolved %h)",
                     l.ctx, decision.status.name(), l.cand, l.resolved));
      return;
    end
    latency = cycle - l.decided_cycle;
    if (l.decided_at_cand) begin
      int bound = PendingBound + outcome_decisions - l.outcome_decisions_at_cand;
      if (latency > max_cand_decision_latency) max_cand_decision_latency = latency;
      if (latency - (outcome_decisions - l.outcome_decisions_at_cand) > worst_pending_wait) begin
        worst_pending_wait = latency - (outcome_decisions - l.outcome_decisions_at_cand);
      end
      check(latency <= bound, "decision without reads within its bound",
            $sformatf("ctx %0d: cand in cycle %0d, decision %0d cycles later, bound %0d",
                      l.ctx, l.decided_cycle, latency, bound));
      cand_decisions++;
      if (latency > worst_cand_wait) worst_cand_wait = latency;
      if (l.others == 0 && latency > worst_alone_wait) worst_alone_wait = latency;
      if (flood) begin
        int allowed = FloodAlone + FloodEach * l.others;
        if (latency - allowed > worst_flood_excess) worst_flood_excess = latency - allowed;
        check(latency <= allowed, "decision without reads in a flood of outcomes",
              $sformatf("ctx %0d: cand in cycle %0d, decision %0d cycles later with %0d others, bound %0d",
                        l.ctx, l.decided_cycle, latency, l.others, allowed));
      end
      if (ph.overload && l.ctx == Victim) begin
        victims_decided++;
        if (latency > worst_victim_wait) worst_victim_wait = latency;
      end
    end else begin
      outcome_decisions++;
      if (latency > max_decision_latency) max_decision_latency = latency;
    end
    check(decision.status == l.status && decision.length == l.dec_length &&
          decision.nexthop == l.dec_nexthop, "decision contents",
          $sformatf("ctx %0d: %s len %0d nh %h, expected %s len %0d nh %h",
                    l.ctx, decision.status.name(), decision.length, decision.nexthop,
                    l.status.name(), l.dec_length, l.dec_nexthop));
    sent_pool.push_back('{due: cycle + urange(ph.sent_min, ph.sent_max), ctx: l.ctx, slot: 0,
                          overflow_next: 1'b0});
  endtask

  task automatic check_release(int ctx);
    Lookup l = held[ctx];
    bit early;
    if (l == null || !l.at_cand || l.released) begin
      fail("release of a held context", $sformatf("release of ctx %0d, which is free", ctx));
      return;
    end
    early = !l.sent || l.outstanding > 0 || l.round_due;
    check(l.sent, "release after the result was sent",
          $sformatf("ctx %0d released before its sent pulse", ctx));
    check(l.outstanding == 0 && !l.round_due, "release after every outcome",
          $sformatf("ctx %0d released with %0d outcomes to come", ctx, l.outstanding));
    // A context released early stays out of the pool, since its reads still arrive
    l.released = 1'b1;
    if (!early) begin
      held[ctx] = null;
      free_ctx.push_back(ctx);
    end
  endtask

  function automatic int held_count();
    int n = 0;
    foreach (held[c]) if (held[c] != null && !held[c].released) n++;
    return n;
  endfunction

  task automatic run_phase(string label, phase_t settings);
    int start = cycle;
    int last_activity;
    int last_admitted = 0;
    ph = settings;
    for (int t = 0; t < T; t++) begin
      for (int b = 0; b < 2; b++) begin
        budget[t][b] = budget_t'(urange(ph.budget_min, ph.budget_max));
      end
    end
    admitted = 0;
    admit_stalls = 0;
    admitting = 1'b1;
    last_activity = cycle;
    while (admitted < ph.lookups) begin
      step();
      if (admitted != last_admitted) begin
        last_admitted = admitted;
        last_activity = cycle;
      end else if (cycle - last_activity > DrainLimit) begin
        fail("progress watchdog", $sformatf("%s: no lookup admitted for %0d cycles", label, DrainLimit));
        break;
      end
    end
    admitting = 1'b0;
    last_activity = cycle;
    while (held_count() > 0 && cycle - last_activity < DrainLimit) begin
      step();
    end
    check(held_count() == 0, "every context released",
          $sformatf("%s: %0d contexts still held after the drain", label, held_count()));
    repeat (50) step();
    $display("%s: %0d lookups in %0d cycles, %0d admission stalls", label, ph.lookups,
             cycle - start, admit_stalls);
  endtask

  // +phase=NAME runs one phase only. Round backpressure runs only when named, since
  // the real scheduler keeps round_ready high.
  function automatic bit phase_on(string name);
    string only;
    if (!$value$plusargs("phase=%s", only)) return name != "backpressure";
    return only == name;
  endfunction

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("hold_req pulses %0d, rounds needing a free cycle %0d, further rounds %0d",
             hold_pulses, rounds_needing_bubble, further_rounds);
    $display("hold_req pulses under long round stalls %0d, most arrivals waiting %0d",
             stall_pulses, most_waiting);
    $display("dual releases %0d, sent before the last outcome %0d", dual_releases, early_sent);
    $display("errors with a longer candidate pending %0d", error_after_longer_pending);
    $display("largest decision latency %0d after an outcome, %0d after a cand without reads",
             max_decision_latency, max_cand_decision_latency);
    $display("decisions without reads: at most %0d cycles besides outcome decisions, bound %0d",
             worst_pending_wait, PendingBound);
    $display("beat skips %0d for %0d decisions without reads, %0d met no outcome to hold back",
             skips, cand_decisions, skips_wasted);
    close_checks(name);
  endtask

  initial begin
    int seed;
    phase_t p;
    int full_start;
    int full_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());
    for (int c = 0; c < C; c++) free_ctx.push_back(c);

    cand_valid = 1'b0;
    cand = '0;
    budget = '0;
    round_ready = 1'b0;
    issue_valid = 1'b0;
    issue = '0;
    outcome_valid = 1'b0;
    outcome = '0;
    sent_valid = 1'b0;
    sent_ctx = '0;
    prev_round_valid = 1'b0;
    prev_round_ready = 1'b0;
    prev_round = '0;

    // Reset
    repeat (5) @(negedge clk);
    check(!round_valid && !decision_valid && release_valid == '0 && !hold_req,
          "outputs low in reset", "a valid output is high during reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    running = 1'b1;

    // Mixed traffic
    p = '{lookups: 3000, admit_pct: 60, ready_pct: 90, issue_pct: 80, hop_pct: 20,
          lat_min: 1, lat_max: 60, outcome_pct: 80, sent_min: 1, sent_max: 40, sent_pct: 80,
          budget_min: 1, budget_max: BMax, single_cand: 1'b0, all_miss_pct: 25,
          hit_pct: 30, error_pct: 12, disabled_pct: 5, empty_pct: 8, stall_pct: 0, stall_max: 1,
          max_cands: 0, overload: 1'b0};
    if (phase_on("mixed")) run_phase("mixed", p);

    // Small budgets at full admission rate, so further rounds need free cycles
    p.lookups = 2000;
    p.admit_pct = 100;
    p.ready_pct = 100;
    p.issue_pct = 100;
    p.budget_min = 1;
    p.budget_max = 3;
    p.all_miss_pct = 50;
    if (phase_on("budgets")) run_phase("small budgets", p);

    // No gaps in the cand stream: every further round needs a hold_req bubble
    p = '{lookups: 3000, admit_pct: 100, ready_pct: 100, issue_pct: 100, hop_pct: 0,
          lat_min: 1, lat_max: 6, outcome_pct: 100, sent_min: 1, sent_max: 4, sent_pct: 100,
          budget_min: 1, budget_max: 1, single_cand: 1'b0, all_miss_pct: 60,
          hit_pct: 30, error_pct: 10, disabled_pct: 0, empty_pct: 0, stall_pct: 0, stall_max: 1,
          max_cands: 4, overload: 1'b0};
    if (phase_on("gapless")) begin
      int pulses_before;
      int further_before;
      pulses_before = hold_pulses;
      further_before = further_rounds;
      cand_cycles = 0;
      run_phase("gapless", p);
      check(admit_stalls == 0 && cand_cycles == p.lookups, "gapless cand stream",
            $sformatf("%0d admission stalls", admit_stalls));
      pulses_before = hold_pulses - pulses_before;
      further_before = further_rounds - further_before;
      $display("gapless: %0d hold_req pulses, %0d further rounds", pulses_before, further_before);
      // Only the drain at the end of the phase offers free cycles without a pulse
      check(pulses_before <= further_before && further_before - pulses_before <= 32,
            "one hold_req pulse per further round",
            $sformatf("%0d pulses for %0d further rounds", pulses_before, further_before));
    end

    // Error ordering: mostly errors and misses, returns in any order
    p = '{lookups: 1500, admit_pct: 70, ready_pct: 100, issue_pct: 100, hop_pct: 10,
          lat_min: 1, lat_max: 80, outcome_pct: 100, sent_min: 1, sent_max: 10, sent_pct: 100,
          budget_min: 2, budget_max: BMax, single_cand: 1'b0, all_miss_pct: 10,
          hit_pct: 15, error_pct: 45, disabled_pct: 2, empty_pct: 2, stall_pct: 0, stall_max: 1,
          max_cands: 0, overload: 1'b0};
    if (phase_on("errors")) run_phase("errors", p);

    // Outcome flood: reads return late enough that an outcome is ready in
    // every cycle, and a few lookups are decided at their cand. Only the beat
    // skips open cycles for those.
    p = '{lookups: 6000, admit_pct: 100, ready_pct: 100, issue_pct: 100, hop_pct: 0,
          lat_min: 200, lat_max: 400, outcome_pct: 100, sent_min: 1, sent_max: 3, sent_pct: 100,
          budget_min: 1, budget_max: BMax, single_cand: 1'b1, all_miss_pct: 0,
          hit_pct: 50, error_pct: 5, disabled_pct: 2, empty_pct: 3, stall_pct: 0, stall_max: 1,
          max_cands: 0, overload: 1'b0};
    if (phase_on("flood")) begin
      int skips_before = skips;
      int cand_before = cand_decisions;
      outcome_cycles = 0;
      worst_alone_wait = 0;
      worst_cand_wait = 0;
      full_start = cycle;
      flood = 1'b1;
      run_phase("outcome flood", p);
      flood = 1'b0;
      $display("outcome flood: %0d outcomes in %0d cycles, %0d decisions without reads, worst %0d cycles (%0d alone, %0d against the bound), %0d beat skips",
               outcome_cycles, cycle - full_start, cand_decisions - cand_before, worst_cand_wait,
               worst_alone_wait, worst_flood_excess, skips - skips_before);
      check(skips - skips_before <= cand_decisions - cand_before, "one skip per decision without reads",
            $sformatf("%0d skips for %0d decisions", skips - skips_before, cand_decisions - cand_before));
    end

    // Full rate: one cand, one outcome and one sent per cycle
    p = '{lookups: 4000, admit_pct: 100, ready_pct: 100, issue_pct: 100, hop_pct: 0,
          lat_min: 16, lat_max: 16, outcome_pct: 100, sent_min: 3, sent_max: 3, sent_pct: 100,
          budget_min: 1, budget_max: BMax, single_cand: 1'b1, all_miss_pct: 30,
          hit_pct: 50, error_pct: 10, disabled_pct: 0, empty_pct: 0, stall_pct: 0, stall_max: 1,
          max_cands: 0, overload: 1'b0};
    if (phase_on("full")) begin
      full_start = cycle;
      outcome_cycles = 0;
      sent_cycles = 0;
      cand_cycles = 0;
      run_phase("full rate", p);
      full_cycles = cycle - full_start;
      check(admit_stalls == 0, "full rate without context stalls",
            $sformatf("%0d admission cycles found no free context", admit_stalls));
      check(cand_cycles == p.lookups && outcome_cycles == p.lookups && sent_cycles == p.lookups &&
            full_cycles <= p.lookups + 150, "full rate sustained",
            $sformatf("%0d lookups took %0d cycles (%0d cand, %0d outcome, %0d sent cycles)",
                      p.lookups, full_cycles, cand_cycles, outcome_cycles, sent_cycles));
    end

    // Round backpressure: short bursts with slow returns, then long stalls at full rate
    p = '{lookups: 1500, admit_pct: 90, ready_pct: 90, issue_pct: 60, hop_pct: 40,
          lat_min: 20, lat_max: 300, outcome_pct: 60, sent_min: 1, sent_max: 200, sent_pct: 60,
          budget_min: 1, budget_max: 4, single_cand: 1'b0, all_miss_pct: 30,
          hit_pct: 25, error_pct: 20, disabled_pct: 5, empty_pct: 5, stall_pct: 2,
          stall_max: StallMax, max_cands: 0, overload: 1'b0};
    if (phase_on("backpressure")) begin
      run_phase("short stalls", p);
      p.admit_pct = 100;
      p.ready_pct = 100;
      p.stall_pct = 1;
      p.stall_max = 400;
      p.lat_max = 60;
      run_phase("long stalls", p);
    end

    // Overload: the victim's decision waits behind lower contexts that keep
    // arriving and behind decisions from outcomes
    p = '{lookups: C / 2 + 4000, admit_pct: 100, ready_pct: 100, issue_pct: 100, hop_pct: 0,
          lat_min: 1500, lat_max: 1500, outcome_pct: 50, sent_min: 1, sent_max: 3, sent_pct: 100,
          budget_min: BMax, budget_max: BMax, single_cand: 1'b1, all_miss_pct: 0,
          hit_pct: 70, error_pct: 10, disabled_pct: 0, empty_pct: 0, stall_pct: 0, stall_max: 1,
          max_cands: 0, overload: 1'b1};
    if (phase_on("overload")) begin
      victims = 0;
      victim_due = 1'b0;
      next_victim = outcome_decisions + 20;
      victims_decided = 0;
      worst_victim_wait = 0;
      run_phase("overload", p);
      $display("overload: %0d victims decided of %0d, longest wait %0d cycles", victims_decided,
               victims, worst_victim_wait);
      check(victims > 0 && victims_decided == victims, "every victim decided",
            $sformatf("%0d of %0d victims decided", victims_decided, victims));
    end

    check(hold_pulses <= rounds_needing_bubble, "hold_req pulses match queued rounds",
          $sformatf("%0d pulses for %0d rounds that needed a free cycle", hold_pulses,
                    rounds_needing_bubble));
    if (phase_on("mixed")) begin
      check(dual_releases > 0, "two releases in one cycle seen", "never two releases in one cycle");
    end
    finish();
  end

endmodule
