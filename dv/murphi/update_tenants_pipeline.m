-- Update engine pipeline with two tenants, one rule per clock cycle

const
  NumCmds: 3;
  NumCtx: 2;
  QueueDepth: 3;
  NumTenants: 2;
  BucketsPerTenant: 2;

  -- Order of the tenants in the scripts: 0 for tenants 0 0 1, 1 for 0 1 0
  -- and 2 for 0 1 1
  FirstPattern: 0;
  LastPattern: 2;

  -- The routes of a tenant's two buckets nest, the short one in the first
  -- bucket, or they do not nest. Commands on one bucket share a route.
  NestedRoutes: true;

  -- Bucket of tenant A's second command, or of tenant B's second command in
  -- the order ABB, as a range that splits a run
  FirstSecondBucket: 0;
  LastSecondBucket: 1;

  -- A turn and a filter word wait for the earlier commands of their own
  -- tenant, a DELETE's turn only for those without writes and the ADDs of
  -- nesting routes
  TurnWaitsOwn: true;
  FilterWaitsOwn: true;

  -- A DELETE's turn also needs the filter register empty and an empty
  -- admission cycle since the last filter write
  TurnNeedsLanded: true;

  -- A DELETE's fence ends when the old generation of its own tenant's
  -- lookups has drained
  FenceOwnTenant: true;

  -- A flip waits until the drain of the tenant's previous flip has ended
  FlipAfterDrain: true;

  -- The registered lock compare of the next command also compares with the
  -- command started in the cycle of the compare
  LockBypass: true;

  -- A DELETE waits in its context for an earlier DELETE of its tenant whose
  -- route covers its own, through the same registered vector and bypass
  CoverWait: true;
  CoverBypass: true;

type
  seq_t: 0..NumCmds;
  cmd_t: 1..NumCmds;
  uctx_t: 0..NumCtx-1;
  tenant_t: 0..NumTenants-1;
  bucket_t: 0..NumTenants*BucketsPerTenant-1;
  gen_t: 0..1;
  count_t: 0..2;
  kind_t: enum { KindAdd, KindDelete, KindSpare, KindNoWrite };
  phase_t: enum { PhaseLockWait, PhaseRead, PhaseTurn, PhaseWriteReq, PhaseWriteWait };

  -- Word of a command: none, in the filter register, taken by the filter
  -- banks, or taken and followed by a cycle without admission
  word_t: enum { WordNone, WordHeld, WordTaken, WordLanded };

  -- A tenant's first bucket holds its short route and its second bucket
  -- the long one below it. A DELETE's turn target is one more than the rank
  -- of the last earlier command of its tenant that its turn needs.
  script_t: record
    kind: kind_t;
    tenant: tenant_t;
    bucket: bucket_t;
    rank: seq_t;
    turn_target: seq_t;
  end;

  lock_t: array [0..NumCtx-1] of boolean;

  ctx_t: record
    busy: boolean;
    seq: cmd_t;
    phase: phase_t;
    writes_left: 0..2;
    wait: lock_t;
  end;

  mem_event_t: enum { MemNone, MemData, MemB };
  lk_event_t: enum { LkNone, LkAdmit, LkDecide };

var
  script: array [cmd_t] of script_t;

  -- Start stage: the next command, with the contexts that hold its bucket
  intake_valid: boolean;
  intake_seq: cmd_t;
  lock_q: lock_t;

  ctx: array [uctx_t] of ctx_t;

  -- Retirement queue: entries taken at start, done, past the filter step,
  -- registered ready flags, and per tenant the commands past the step
  started: seq_t;
  retired: seq_t;
  done: array [cmd_t] of boolean;
  filtered: array [cmd_t] of boolean;
  ready_q: array [cmd_t] of boolean;
  filtered_count: array [tenant_t] of seq_t;

  -- Filter register and the landed flag
  fw_valid: boolean;
  fw_seq: cmd_t;
  fw_landed: boolean;

  -- Turns: registered order compare, flipped contexts, one fence per tenant
  in_order_q: array [uctx_t] of boolean;
  fenced_q: array [uctx_t] of boolean;
  fence_busy: array [tenant_t] of boolean;

  -- Lookup counts per tenant and generation, decisions counted a cycle late
  generation: array [tenant_t] of gen_t;
  count: array [tenant_t] of array [gen_t] of count_t;
  dec_valid: boolean;
  dec_tenant: tenant_t;
  dec_gen: gen_t;

  -- Environment: one lookup of each tenant, with its generation
  lk_busy: array [tenant_t] of boolean;
  lk_gen: array [tenant_t] of gen_t;

  -- Ghosts: lookups admitted before the current turn of their tenant, last
  -- write responses and filter words per command
  before_turn: array [tenant_t] of boolean;
  last_b: array [cmd_t] of boolean;
  word: array [cmd_t] of word_t;

function head(): seq_t;
begin
  if retired < started then return retired + 1; end;
  return 0;
end;

function has_word(s: cmd_t): boolean;
begin
  return script[s].kind != KindNoWrite;
end;

function nests(r: cmd_t; s: cmd_t): boolean;
begin
  return script[r].tenant = script[s].tenant
         & (NestedRoutes | script[r].bucket = script[s].bucket);
end;

function covers(r: cmd_t; s: cmd_t): boolean;
begin
  return nests(r, s)
         & script[r].bucket % BucketsPerTenant = 0 & script[s].bucket % BucketsPerTenant = 1;
end;

-- Commands whose filter step a DELETE's turn waits for
function turn_needs(r: cmd_t; s: cmd_t): boolean;
begin
  return script[r].tenant = script[s].tenant
         & (script[r].kind = KindNoWrite
            | ((script[r].kind = KindAdd | script[r].kind = KindSpare) & nests(r, s)));
end;

-- Start compare of a DELETE against an earlier DELETE of a covering route
function cover_hit(r: cmd_t; s: cmd_t): boolean;
begin
  return CoverWait & script[r].kind = KindDelete & script[s].kind = KindDelete
         & covers(r, s);
end;

function free_ctx(): boolean;
begin
  for c: uctx_t do
    if !ctx[c].busy then return true; end;
  end;
  return false;
end;

function waiting(c: uctx_t): boolean;
begin
  return ctx[c].busy & ctx[c].phase = PhaseTurn;
end;

-- Oldest entry of its tenant not past the filter step
function tenant_in_order(s: cmd_t; own: boolean): boolean;
begin
  return !own | script[s].rank = filtered_count[script[s].tenant];
end;

function drained(t: tenant_t): boolean;
begin
  return count[t][1 - generation[t]] = 0;
end;

-- Entry that the filter pick may take
function pick_request(s: cmd_t): boolean;
begin
  return ready_q[s] & !filtered[s] & (!has_word(s) | !fw_valid);
end;

function tenant_request(t: tenant_t): boolean;
begin
  for s: cmd_t do
    if pick_request(s) & script[s].tenant = t then return true; end;
  end;
  return false;
end;

-- Scripts in which both tenants have a command. The first command of each
-- tenant takes that tenant's first bucket without loss of generality, and
-- tenant t owns buckets 2t and 2t + 1.
ruleset k1: kind_t; k2: kind_t; k3: kind_t; pattern: FirstPattern..LastPattern;
        b: FirstSecondBucket..LastSecondBucket do
startstate "script"
  script[1].kind := k1;
  script[2].kind := k2;
  script[3].kind := k3;
  script[1].tenant := 0;
  script[1].bucket := 0;
  switch pattern
  case 0:
    script[2].tenant := 0;
    script[2].bucket := b;
    script[3].tenant := 1;
    script[3].bucket := BucketsPerTenant;
  case 1:
    script[2].tenant := 1;
    script[2].bucket := BucketsPerTenant;
    script[3].tenant := 0;
    script[3].bucket := b;
  case 2:
    script[2].tenant := 1;
    script[2].bucket := BucketsPerTenant;
    script[3].tenant := 1;
    script[3].bucket := BucketsPerTenant + b;
  end;
  for s: cmd_t do
    script[s].rank := 0;
    script[s].turn_target := 0;
    for r: cmd_t do
      if r < s & script[r].tenant = script[s].tenant then
        script[s].rank := script[s].rank + 1;
        if turn_needs(r, s) then script[s].turn_target := script[s].rank; end;
      end;
    end;
  end;

  intake_valid := true;
  intake_seq := 1;
  for c: uctx_t do
    lock_q[c] := false;
    ctx[c].busy := false;
    undefine ctx[c].seq;
    undefine ctx[c].phase;
    undefine ctx[c].writes_left;
    undefine ctx[c].wait;
    in_order_q[c] := false;
    fenced_q[c] := false;
  end;
  started := 0;
  retired := 0;
  for s: cmd_t do
    done[s] := false;
    filtered[s] := false;
    ready_q[s] := false;
    last_b[s] := false;
    word[s] := WordNone;
  end;
  fw_valid := false;
  undefine fw_seq;
  fw_landed := true;
  for t: tenant_t do
    filtered_count[t] := 0;
    fence_busy[t] := false;
    generation[t] := 0;
    count[t][0] := 0;
    count[t][1] := 0;
    lk_busy[t] := false;
    undefine lk_gen[t];
    before_turn[t] := false;
  end;
  dec_valid := false;
  undefine dec_tenant;
  undefine dec_gen;
endstartstate;
end;

-- One clock cycle. The environment picks at most one memory event, at most
-- one lookup event, whether the response leaves, whether the filter banks
-- take the word, and which tenant the filter pick serves when both ask.
ruleset mem_ev: mem_event_t; mem_ctx: uctx_t; lk_ev: lk_event_t; lk: tenant_t;
        leave: boolean; fw_ready: boolean; pick_tenant: tenant_t do
rule "cycle"
  -- Legal environment choices only
  (mem_ev = MemNone & mem_ctx = 0
   | mem_ev = MemData & ctx[mem_ctx].busy & ctx[mem_ctx].phase = PhaseRead
   | mem_ev = MemB & ctx[mem_ctx].busy & ctx[mem_ctx].phase = PhaseWriteWait)
  & (lk_ev = LkNone & lk = 0
     | lk_ev = LkAdmit & !lk_busy[lk]
     | lk_ev = LkDecide & lk_busy[lk])
  & (leave | head() != 0)
  & (fw_ready | fw_valid)
  & (tenant_request(pick_tenant) | (pick_tenant = 0 & !tenant_request(1)))
  & retired < NumCmds
==>
var alloc: boolean;
var alloc_ctx: uctx_t;
var alloc_seq: cmd_t;
var next_intake: boolean;
var next_seq: cmd_t;
var release: lock_t;
var h: seq_t;
var retire: boolean;
var pick: boolean;
var pick_seq: cmd_t;
var flip: array [tenant_t] of boolean;
var flip_ctx: array [uctx_t] of boolean;
var go: array [uctx_t] of boolean;
var fence_clear: array [tenant_t] of boolean;
var aw: boolean;
var aw_ctx: uctx_t;
var s: cmd_t;
var t: tenant_t;
var in_order_d: array [uctx_t] of boolean;
var ready_d: array [cmd_t] of boolean;
var ctx_q: array [uctx_t] of ctx_t;
var filtered_count_q: array [tenant_t] of seq_t;
var count_up: array [tenant_t] of boolean;
begin
  ctx_q := ctx;
  filtered_count_q := filtered_count;

  -- Ready flags on this cycle's queue, registered for the next pick
  for r: cmd_t do
    ready_d[r] := r > retired & r <= started & done[r] & !filtered[r]
                  & tenant_in_order(r, FilterWaitsOwn);
  end;

  -- Start: a context when the command writes and a queue entry. A locked
  -- command waits in its context.
  alloc := false;
  if intake_valid then
    if (script[intake_seq].kind = KindNoWrite | free_ctx())
       & started - retired < QueueDepth then
      alloc := true;
      alloc_seq := intake_seq;
    end;
  end;

  -- Lock waits end on the registered vector
  for c: uctx_t do
    release[c] := false;
    if ctx[c].busy then
      if ctx[c].phase = PhaseLockWait
         & !exists d: uctx_t do ctx[c].wait[d] end then
        ctx[c].phase := PhaseRead;
        undefine ctx[c].wait;
      end;
    end;
  end;

  -- Head of the queue: the response leaves once the word has been taken
  h := head();
  retire := false;
  if h != 0 & leave then
    retire := filtered[h] & !(fw_valid & fw_seq = h);
  end;

  -- Filter pick of the tenant chosen above
  pick := false;
  for r: cmd_t do
    if pick_request(r) & script[r].tenant = pick_tenant then
      pick := true;
      pick_seq := r;
    end;
  end;

  -- Turns: spares go when in order. Every DELETE of a tenant that has its
  -- turn flips the tenant's generation in one cycle once the previous drain
  -- has ended, and the DELETEs of that flip go once the old generation has
  -- drained.
  for c: uctx_t do
    go[c] := in_order_q[c] & waiting(c) & script[ctx[c].seq].kind = KindSpare;
    flip_ctx[c] := in_order_q[c] & waiting(c) & script[ctx[c].seq].kind = KindDelete
                   & !fenced_q[c] & (!TurnNeedsLanded | (!fw_valid & fw_landed));
  end;
  for u: tenant_t do
    flip[u] := (!FlipAfterDrain | !fence_busy[u])
               & exists c: uctx_t do flip_ctx[c] & script[ctx[c].seq].tenant = u end;
    if FenceOwnTenant then
      fence_clear[u] := fence_busy[u] & drained(u);
    else
      fence_clear[u] := fence_busy[u] & drained(1 - u);
    end;
  end;
  for c: uctx_t do
    if flip_ctx[c] then
      flip_ctx[c] := flip[script[ctx[c].seq].tenant];
    end;
    if fenced_q[c] then
      if fence_clear[script[ctx[c].seq].tenant] then go[c] := true; end;
    end;
  end;

  for c: uctx_t do
    if flip_ctx[c] then
      s := ctx[c].seq;
      for r: cmd_t do
        assert !(r < s & turn_needs(r, s)
                 & (!filtered[r] | (word[r] != WordNone & word[r] != WordLanded)))
          "DELETE turn before an earlier word that it needs has landed";
      end;
    end;
  end;

  -- Memory event
  if mem_ev = MemData then
    s := ctx[mem_ctx].seq;
    ctx[mem_ctx].writes_left := 2;
    if script[s].kind = KindDelete | script[s].kind = KindSpare then
      ctx[mem_ctx].phase := PhaseTurn;
    else
      ctx[mem_ctx].phase := PhaseWriteReq;
    end;
  elsif mem_ev = MemB then
    s := ctx[mem_ctx].seq;
    ctx[mem_ctx].writes_left := ctx[mem_ctx].writes_left - 1;
    if ctx[mem_ctx].writes_left = 0 then
      last_b[s] := true;
      done[s] := true;
      release[mem_ctx] := true;
      ctx[mem_ctx].busy := false;
      undefine ctx[mem_ctx].seq;
      undefine ctx[mem_ctx].phase;
      undefine ctx[mem_ctx].writes_left;
    else
      ctx[mem_ctx].phase := PhaseWriteReq;
    end;
  end;

  -- Write address, oldest context first, one per cycle
  aw := false;
  for c: uctx_t do
    if ctx[c].busy & ctx[c].phase = PhaseWriteReq then
      if !aw then
        aw := true;
        aw_ctx := c;
      elsif ctx[c].seq < ctx[aw_ctx].seq then
        aw_ctx := c;
      end;
    end;
  end;
  if aw then
    s := ctx[aw_ctx].seq;
    for c: uctx_t do
      assert !(c != aw_ctx & ctx[c].busy & ctx[c].phase != PhaseLockWait
               & script[ctx[c].seq].bucket = script[s].bucket)
        "two contexts write one bucket";
    end;
    if script[s].kind = KindSpare & ctx[aw_ctx].writes_left = 2 then
      for r: cmd_t do
        assert !(r < s & script[r].tenant = script[s].tenant & has_word(r) & !last_b[r])
          "spare written before an earlier write response of its tenant";
      end;
    end;
    if script[s].kind = KindDelete & ctx[aw_ctx].writes_left = 2 then
      assert !before_turn[script[s].tenant]
        "DELETE written while a lookup of its tenant admitted before its turn is undecided";
    end;
    ctx[aw_ctx].phase := PhaseWriteWait;
  end;

  -- Contexts given their turn
  for c: uctx_t do
    if go[c] then
      ctx[c].phase := PhaseWriteReq;
      fenced_q[c] := false;
    end;
    if flip_ctx[c] then fenced_q[c] := true; end;
  end;

  -- Retirement
  if retire then
    for r: cmd_t do
      assert !(r <= h & !filtered[r]) "response before a filter step";
    end;
    retired := retired + 1;
  end;

  -- Filter step and register
  if pick then
    s := pick_seq;
    t := script[s].tenant;
    assert !has_word(s) | last_b[s] "filter word before its own last write response";
    for r: cmd_t do
      assert !(r < s & script[r].tenant = t & !filtered[r])
        "filter step out of command order within the tenant";
    end;
    filtered[s] := true;
    filtered_count[t] := filtered_count[t] + 1;
    ready_d[s] := false;
  end;
  for r: cmd_t do
    if word[r] = WordTaken & lk_ev != LkAdmit then word[r] := WordLanded; end;
  end;
  if fw_valid & fw_ready then
    word[fw_seq] := WordTaken;
    fw_landed := false;
  elsif lk_ev != LkAdmit then
    fw_landed := true;
  end;
  if pick & has_word(pick_seq) then
    fw_valid := true;
    fw_seq := pick_seq;
    word[pick_seq] := WordHeld;
  elsif fw_valid & fw_ready then
    fw_valid := false;
    undefine fw_seq;
  end;
  ready_q := ready_d;

  -- Allocation
  if alloc then
    if script[alloc_seq].kind = KindNoWrite then
      done[alloc_seq] := true;
    else
      alloc_ctx := NumCtx - 1;
      for c: uctx_t do
        if !ctx_q[c].busy & c < alloc_ctx then alloc_ctx := c; end;
      end;
      assert !ctx[alloc_ctx].busy "no free context";
      ctx[alloc_ctx].busy := true;
      ctx[alloc_ctx].seq := alloc_seq;
      ctx[alloc_ctx].phase := PhaseRead;
      undefine ctx[alloc_ctx].writes_left;
      undefine ctx[alloc_ctx].wait;
      for c: uctx_t do
        if lock_q[c] & !release[c] then
          ctx[alloc_ctx].phase := PhaseLockWait;
          for d: uctx_t do ctx[alloc_ctx].wait[d] := lock_q[d] & !release[d]; end;
        end;
      end;
    end;
    started := started + 1;
  end;

  -- Lock waits lose the contexts freed in this cycle
  for c: uctx_t do
    if ctx[c].busy then
      if ctx[c].phase = PhaseLockWait then
        for d: uctx_t do
          if release[d] then ctx[c].wait[d] := false; end;
        end;
      end;
    end;
  end;

  -- Next command and its registered lock compare, which only loses
  -- contexts while the command waits to start
  if alloc then
    next_intake := alloc_seq < NumCmds;
    if next_intake then next_seq := alloc_seq + 1; end;
  else
    next_intake := intake_valid;
    if intake_valid then next_seq := intake_seq; end;
  end;
  intake_valid := next_intake;
  if next_intake & alloc then
    intake_seq := next_seq;
    for c: uctx_t do
      lock_q[c] := false;
      if ctx_q[c].busy then
        lock_q[c] := script[ctx_q[c].seq].bucket = script[next_seq].bucket
                     | cover_hit(ctx_q[c].seq, next_seq);
      end;
      if LockBypass & script[alloc_seq].kind != KindNoWrite then
        if c = alloc_ctx & script[alloc_seq].bucket = script[next_seq].bucket then
          lock_q[c] := true;
        end;
      end;
      if CoverBypass & script[alloc_seq].kind != KindNoWrite then
        if c = alloc_ctx & cover_hit(alloc_seq, next_seq) then lock_q[c] := true; end;
      end;
      lock_q[c] := lock_q[c] & !release[c];
    end;
  elsif next_intake then
    for c: uctx_t do
      lock_q[c] := lock_q[c] & !release[c];
    end;
  else
    undefine intake_seq;
    for c: uctx_t do lock_q[c] := false; end;
  end;

  -- Registered order compare of the waiting contexts, on this cycle's counts
  for c: uctx_t do
    in_order_d[c] := false;
    if ctx_q[c].busy then
      if ctx_q[c].phase = PhaseTurn then
        s := ctx_q[c].seq;
        if script[s].kind = KindDelete then
          in_order_d[c] := !TurnWaitsOwn
                           | script[s].turn_target <= filtered_count_q[script[s].tenant];
        else
          in_order_d[c] := !TurnWaitsOwn
                           | script[s].rank = filtered_count_q[script[s].tenant];
        end;
      end;
    end;
  end;
  in_order_q := in_order_d;

  -- Fences and lookup counts
  for u: tenant_t do
    count_up[u] := lk_ev = LkAdmit & lk = u;
  end;
  for u: tenant_t do
    for g: gen_t do
      if count_up[u] & generation[u] = g then count[u][g] := count[u][g] + 1; end;
      if dec_valid & dec_tenant = u & dec_gen = g then count[u][g] := count[u][g] - 1; end;
    end;
  end;
  if lk_ev = LkDecide then
    dec_valid := true;
    dec_tenant := lk;
    dec_gen := lk_gen[lk];
  else
    dec_valid := false;
    undefine dec_tenant;
    undefine dec_gen;
  end;
  for u: tenant_t do
    if fence_clear[u] then fence_busy[u] := false; end;
    if flip[u] then
      fence_busy[u] := true;
      before_turn[u] := lk_busy[u];
    end;
  end;

  -- Lookups, admitted with the generation before any flip of this cycle
  if lk_ev = LkAdmit then
    lk_busy[lk] := true;
    lk_gen[lk] := generation[lk];
  end;
  if lk_ev = LkDecide then
    lk_busy[lk] := false;
    undefine lk_gen[lk];
    before_turn[lk] := false;
  end;
  for u: tenant_t do
    if flip[u] then generation[u] := 1 - generation[u]; end;
  end;
end;
end;

rule "finished"
  retired = NumCmds
==>
begin
end;

liveness "every command retires"
  retired = NumCmds;

invariant "one context per bucket"
  forall c: uctx_t do forall d: uctx_t do
    (c != d & ctx[c].busy & ctx[d].busy
     & ctx[c].phase != PhaseLockWait & ctx[d].phase != PhaseLockWait)
    -> script[ctx[c].seq].bucket != script[ctx[d].seq].bucket
  end end;

invariant "a busy fence belongs to waiting DELETEs of its tenant"
  forall u: tenant_t do
    fence_busy[u] -> exists c: uctx_t do
      fenced_q[c] & waiting(c) & script[ctx[c].seq].kind = KindDelete
      & script[ctx[c].seq].tenant = u
    end
  end;

invariant "a flipped DELETE waits on its tenant's busy fence"
  forall c: uctx_t do
    fenced_q[c] -> (waiting(c) & fence_busy[script[ctx[c].seq].tenant])
  end;

invariant "a DELETE reads after an earlier covering DELETE's last write response"
  forall c: uctx_t do forall r: cmd_t do
    (ctx[c].busy & ctx[c].phase != PhaseLockWait & script[ctx[c].seq].kind = KindDelete
     & r < ctx[c].seq & script[r].kind = KindDelete & covers(r, ctx[c].seq))
    -> last_b[r]
  end end;
