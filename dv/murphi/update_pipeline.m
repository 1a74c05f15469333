-- Update engine pipeline, one rule per clock cycle

const
  NumCmds: 4;
  NumCtx: 2;
  QueueDepth: 3;
  NumLookups: 2;
  NumBuckets: 2;

  -- Every route is of the lookup key, or each command picks one that nests
  -- with none (run with three commands to stay within the time limit)
  AllKeyed: true;

  -- The retirement queue entry is taken when a command starts
  QueueAtStart: true;

  -- The lock compare is registered, and the command allocated in the same
  -- cycle is compared too
  LockRegistered: true;
  LockBypass: true;

  -- A decision in the cycle of the flip's snapshot clears its fence bit
  FenceMergesDecision: true;

  -- A DELETE reads only after the last write response of an earlier DELETE
  -- of a covering route, found by a compare made like the lock compare
  CoverWait: true;
  CoverBypass: true;

  -- The turn waits for the filter steps of the earlier commands without
  -- writes and of the earlier ADDs of nesting routes
  TurnWaitsNoWrite: true;
  TurnWaitsNested: true;

  -- The turn counts only the nesting ADDs that held a context when the
  -- DELETE started
  TurnLiveOnly: false;

type
  seq_t: 0..NumCmds;
  cmd_t: 1..NumCmds;
  uctx_t: 0..NumCtx-1;
  lk_t: 0..NumLookups-1;
  bucket_t: 0..NumBuckets-1;
  kind_t: enum { KindAdd, KindDelete, KindSpare, KindNoWrite };
  phase_t: enum { PhaseRead, PhaseWriteReq, PhaseWriteWait, PhaseQueueWait };

  -- DELETE turn: not flipped, flipped and waiting for the drain, fenced
  turn_t: enum { TurnNone, TurnFlipped, TurnFenced };

  -- A route of the lookup key (short in bucket 0, long in bucket 1) or a
  -- route that nests with none of them
  script_t: record
    kind: kind_t;
    bucket: bucket_t;
    keyed: boolean;
  end;

  ctx_t: record
    busy: boolean;
    seq: cmd_t;
    phase: phase_t;
    writes_left: 0..2;
    turn: turn_t;
    live_add: array [cmd_t] of boolean;
  end;

  mem_event_t: enum { MemNone, MemData, MemB };
  lk_event_t: enum { LkNone, LkAdmit, LkDecide };

var
  script: array [cmd_t] of script_t;

  -- Intake stage: the next command to start, with its registered lock result
  intake_valid: boolean;
  intake_seq: cmd_t;
  lock_q: boolean;

  ctx: array [uctx_t] of ctx_t;

  -- Retirement queue, by sequence number: started and retired counts, done
  -- flags and queue membership
  started: seq_t;
  retired: seq_t;
  done: array [cmd_t] of boolean;
  queued: array [cmd_t] of boolean;

  -- DELETE fence: undecided lookups, the snapshot of the last flip and
  -- whether its drain is still running
  pending_q: array [lk_t] of boolean;
  fence_q: array [lk_t] of boolean;
  fence_busy: boolean;

  -- Environment: lookups in flight and, per context, the ghost set of those
  -- admitted before its DELETE's flip
  lk_busy: array [lk_t] of boolean;
  before_turn: array [uctx_t] of array [lk_t] of boolean;

  -- Ghost: write responses received per command, for the ordering checks
  last_b: array [cmd_t] of boolean;

function head(): seq_t;
begin
  if retired < started then return retired + 1; end;
  return 0;
end;

function queue_used(): seq_t;
var n: seq_t;
begin
  n := 0;
  for s: cmd_t do
    if queued[s] then n := n + 1; end;
  end;
  return n;
end;

function nests(r: cmd_t; s: cmd_t): boolean;
begin
  return script[r].keyed & script[s].keyed;
end;

function covers(r: cmd_t; s: cmd_t): boolean;
begin
  return nests(r, s) & script[r].bucket = 0 & script[s].bucket = 1;
end;

function is_add(r: cmd_t): boolean;
begin
  return script[r].kind = KindAdd | script[r].kind = KindSpare;
end;

-- Start compare of a DELETE against an earlier DELETE of a covering route
function cover_hit(r: cmd_t; s: cmd_t): boolean;
begin
  return CoverWait & script[r].kind = KindDelete & script[s].kind = KindDelete
         & covers(r, s);
end;

-- Commands whose filter step a DELETE's turn waits for
function turn_needs(r: cmd_t; s: cmd_t): boolean;
begin
  return script[r].kind = KindNoWrite | (is_add(r) & nests(r, s));
end;

function lock_match(s: cmd_t): boolean;
begin
  for c: uctx_t do
    if ctx[c].busy & script[ctx[c].seq].kind != KindNoWrite
       & script[ctx[c].seq].bucket = script[s].bucket then
      return true;
    end;
    if ctx[c].busy & cover_hit(ctx[c].seq, s) then return true; end;
  end;
  return false;
end;

function free_ctx(): boolean;
begin
  for c: uctx_t do
    if !ctx[c].busy then return true; end;
  end;
  return false;
end;

function older_busy(s: cmd_t): boolean;
begin
  for c: uctx_t do
    if ctx[c].busy & ctx[c].seq < s then return true; end;
  end;
  return false;
end;

-- Write gates: the spare waits for every earlier last write response, the
-- DELETE for the drain of its flip
function write_allowed(c: uctx_t): boolean;
var s: cmd_t;
begin
  s := ctx[c].seq;
  if ctx[c].writes_left < 2 then return true; end;
  switch script[s].kind
  case KindSpare:
    return !older_busy(s);
  case KindDelete:
    return ctx[c].turn = TurnFenced;
  else
    return true;
  end;
end;

-- A DELETE has its turn once every earlier command without writes and every
-- earlier ADD of a nesting route has retired, which is its filter step in
-- this model
function has_turn(c: uctx_t): boolean;
var s: cmd_t;
begin
  if !ctx[c].busy then return false; end;
  s := ctx[c].seq;
  if script[s].kind != KindDelete | ctx[c].phase != PhaseWriteReq
     | ctx[c].writes_left < 2 | ctx[c].turn != TurnNone then
    return false;
  end;
  for r: cmd_t do
    if r < s & r > retired then
      if script[r].kind = KindNoWrite & TurnWaitsNoWrite then return false; end;
      if is_add(r) & nests(r, s) & TurnWaitsNested
         & (!TurnLiveOnly | ctx[c].live_add[r]) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- The first command's bucket is 0 without loss of generality
ruleset k1: kind_t; k2: kind_t; k3: kind_t; k4: kind_t; b2: bucket_t; b3: bucket_t;
        b4: bucket_t; r1: boolean; r2: boolean; r3: boolean; r4: boolean do
startstate "script"
  script[1].kind := k1;
  script[1].bucket := 0;
  script[1].keyed := r1;
  script[2].kind := k2;
  script[2].bucket := b2;
  script[2].keyed := r2;
  script[3].kind := k3;
  script[3].bucket := b3;
  script[3].keyed := r3;
  if NumCmds >= 4 then
    script[4].kind := k4;
    script[4].bucket := b4;
    script[4].keyed := r4;
  end;

  -- A command without writes has no bucket or route
  for s: cmd_t do
    if AllKeyed then script[s].keyed := true; end;
    if script[s].kind = KindNoWrite then
      script[s].bucket := 0;
      script[s].keyed := false;
    end;
  end;
  intake_valid := true;
  intake_seq := 1;
  lock_q := false;
  for c: uctx_t do
    ctx[c].busy := false;
    undefine ctx[c].seq;
    undefine ctx[c].phase;
    undefine ctx[c].writes_left;
    undefine ctx[c].turn;
    for s: cmd_t do ctx[c].live_add[s] := false; end;
    for l: lk_t do before_turn[c][l] := false; end;
  end;
  started := 0;
  retired := 0;
  for s: cmd_t do
    done[s] := false;
    queued[s] := false;
    last_b[s] := false;
  end;
  for l: lk_t do
    pending_q[l] := false;
    fence_q[l] := false;
    lk_busy[l] := false;
  end;
  fence_busy := false;
endstartstate;
end;

-- One clock cycle. The environment picks at most one memory event, at most
-- one lookup event and whether the retirement head may leave (fw_ready and
-- the response TREADY together); commands arrive back to back.
ruleset mem_ev: mem_event_t; mem_ctx: uctx_t; lk_ev: lk_event_t; lk: lk_t;
        leave: boolean do
rule "cycle"
  -- Legal environment choices only
  (mem_ev = MemNone & mem_ctx = 0
   | mem_ev = MemData & ctx[mem_ctx].busy & ctx[mem_ctx].phase = PhaseRead
   | mem_ev = MemB & ctx[mem_ctx].busy & ctx[mem_ctx].phase = PhaseWriteWait)
  & (lk_ev = LkNone & lk = 0
     | lk_ev = LkAdmit & !lk_busy[lk]
     | lk_ev = LkDecide & lk_busy[lk])
  & (leave | head() != 0)
  & retired < NumCmds
==>
var alloc: boolean;
var alloc_ctx: uctx_t;
var alloc_seq: cmd_t;
var next_intake: boolean;
var next_seq: cmd_t;
var match: boolean;
var flip: boolean;
var flipping: array [uctx_t] of boolean;
var fence_clear: boolean;
var aw_ctx: uctx_t;
var aw: boolean;
var h: seq_t;
var free_now: boolean;
var pending_d: array [lk_t] of boolean;
var fence_d: array [lk_t] of boolean;
var ctx_q: array [uctx_t] of ctx_t;
begin
  ctx_q := ctx;

  -- Start: a context, a queue entry when taken at start, and no lock
  alloc := false;
  if intake_valid then
    if LockRegistered then match := lock_q; else match := lock_match(intake_seq); end;
    if script[intake_seq].kind = KindNoWrite then match := false; end;
    if !match
       & (script[intake_seq].kind = KindNoWrite | free_ctx())
       & (!QueueAtStart | started - retired < QueueDepth)
       & (QueueAtStart | script[intake_seq].kind != KindNoWrite
          | queue_used() < QueueDepth) then
      alloc := true;
      alloc_seq := intake_seq;
    end;
  end;

  -- Every DELETE that has its turn flips at once, when the previous drain
  -- has ended, and the fence snapshots the undecided lookups
  h := head();
  for c: uctx_t do flipping[c] := has_turn(c) & !fence_busy; end;
  flip := exists c: uctx_t do flipping[c] end;
  fence_clear := fence_busy & forall l: lk_t do !fence_q[l] end;
  for c: uctx_t do
    if ctx[c].busy then
      if fence_clear & ctx[c].turn = TurnFlipped then ctx[c].turn := TurnFenced; end;
      if flipping[c] then
        ctx[c].turn := TurnFlipped;
        for l: lk_t do before_turn[c][l] := lk_busy[l]; end;
      end;
    end;
  end;

  -- Memory event
  if mem_ev = MemData then
    assert ctx[mem_ctx].phase = PhaseRead "read data the context does not expect";
    if script[ctx[mem_ctx].seq].kind = KindDelete
       | script[ctx[mem_ctx].seq].kind = KindAdd
       | script[ctx[mem_ctx].seq].kind = KindSpare then
      ctx[mem_ctx].phase := PhaseWriteReq;
      ctx[mem_ctx].writes_left := 2;
    end;
  elsif mem_ev = MemB then
    assert ctx[mem_ctx].phase = PhaseWriteWait "write response the context does not expect";
    ctx[mem_ctx].writes_left := ctx[mem_ctx].writes_left - 1;
    if ctx[mem_ctx].writes_left = 0 then
      last_b[ctx[mem_ctx].seq] := true;
      ctx[mem_ctx].phase := PhaseQueueWait;
    else
      ctx[mem_ctx].phase := PhaseWriteReq;
    end;
  end;

  -- Write address, oldest context first, one per cycle
  aw := false;
  for c: uctx_t do
    if !aw & ctx[c].busy & ctx[c].phase = PhaseWriteReq & write_allowed(c) then
      aw := true;
      aw_ctx := c;
    end;
  end;
  for c: uctx_t do
    if aw & ctx[c].busy & ctx[c].phase = PhaseWriteReq & write_allowed(c)
       & ctx[c].seq < ctx[aw_ctx].seq then
      aw_ctx := c;
    end;
  end;
  if aw then
    -- Serialization: no other context holds the bucket
    for c: uctx_t do
      assert !(c != aw_ctx & ctx[c].busy & script[ctx[c].seq].kind != KindNoWrite
               & script[ctx[c].seq].bucket = script[ctx[aw_ctx].seq].bucket)
        "two contexts write one bucket";
    end;
    if script[ctx[aw_ctx].seq].kind = KindSpare & ctx[aw_ctx].writes_left = 2 then
      for s: cmd_t do
        assert !(s < ctx[aw_ctx].seq & !last_b[s] & script[s].kind != KindNoWrite)
          "spare written before an earlier command's last write response";
      end;
    end;
    if script[ctx[aw_ctx].seq].kind = KindDelete & ctx[aw_ctx].writes_left = 2 then
      for l: lk_t do
        assert !before_turn[aw_ctx][l]
          "DELETE written while a lookup admitted before its turn is undecided";
      end;
      for s: cmd_t do
        assert !(s < ctx[aw_ctx].seq & s > retired & turn_needs(s, ctx[aw_ctx].seq))
          "DELETE written before the filter step of a command its turn needs";
      end;
    end;
    ctx[aw_ctx].phase := PhaseWriteWait;
  end;

  -- Contexts whose last write response is in leave for the queue
  for c: uctx_t do
    if ctx[c].busy & ctx[c].phase = PhaseQueueWait then
      if QueueAtStart | queue_used() < QueueDepth then
        done[ctx[c].seq] := true;
        queued[ctx[c].seq] := true;
        ctx[c].busy := false;
        undefine ctx[c].seq;
        undefine ctx[c].phase;
        undefine ctx[c].writes_left;
        undefine ctx[c].turn;
        for s: cmd_t do ctx[c].live_add[s] := false; end;
        for l: lk_t do before_turn[c][l] := false; end;
      end;
    end;
  end;

  -- Retirement: filter word and response of the head
  if h != 0 & done[h] & leave then
    for s: cmd_t do
      assert !(s <= h & script[s].kind != KindNoWrite & !last_b[s])
        "filter word before an earlier write response";
    end;
    retired := retired + 1;
    queued[h] := false;
  end;

  -- Allocation
  if alloc then
    if script[alloc_seq].kind = KindNoWrite then
      done[alloc_seq] := true;
      queued[alloc_seq] := true;
    else
      free_now := false;
      for c: uctx_t do
        if !free_now & !ctx[c].busy then
          free_now := true;
          alloc_ctx := c;
        end;
      end;
      ctx[alloc_ctx].busy := true;
      ctx[alloc_ctx].seq := alloc_seq;
      ctx[alloc_ctx].phase := PhaseRead;
      undefine ctx[alloc_ctx].writes_left;
      ctx[alloc_ctx].turn := TurnNone;
      if TurnLiveOnly then
        for s: cmd_t do
          ctx[alloc_ctx].live_add[s] := false;
          for c: uctx_t do
            if ctx_q[c].busy & ctx_q[c].seq = s & is_add(s) then
              ctx[alloc_ctx].live_add[s] := true;
            end;
          end;
        end;
      end;
      if QueueAtStart then queued[alloc_seq] := true; end;

      -- Reads follow every earlier covering DELETE's last write response
      for s: cmd_t do
        assert !(s < alloc_seq & script[s].kind = KindDelete & script[alloc_seq].kind = KindDelete
                 & covers(s, alloc_seq) & !last_b[s])
          "DELETE read before an earlier covering DELETE's last write response";
      end;
    end;
    started := started + 1;
  end;

  -- Intake: next command and its registered lock compare
  if alloc then
    if alloc_seq < NumCmds then
      next_intake := true;
      next_seq := alloc_seq + 1;
    else
      next_intake := false;
    end;
  else
    next_intake := intake_valid;
    if intake_valid then next_seq := intake_seq; end;
  end;
  intake_valid := next_intake;
  if next_intake then
    intake_seq := next_seq;
    lock_q := false;
    for c: uctx_t do
      if ctx_q[c].busy & script[ctx_q[c].seq].kind != KindNoWrite
         & script[ctx_q[c].seq].bucket = script[next_seq].bucket then
        lock_q := true;
      end;
      if ctx_q[c].busy & cover_hit(ctx_q[c].seq, next_seq) then lock_q := true; end;
    end;
    if LockBypass & alloc & script[alloc_seq].kind != KindNoWrite
       & script[alloc_seq].bucket = script[next_seq].bucket then
      lock_q := true;
    end;
    if CoverBypass & alloc & cover_hit(alloc_seq, next_seq) then lock_q := true; end;
  else
    undefine intake_seq;
    lock_q := false;
  end;

  -- Fence registers
  for l: lk_t do
    pending_d[l] := (pending_q[l] | (lk_ev = LkAdmit & lk = l))
                    & !(lk_ev = LkDecide & lk = l);
    if flip then
      fence_d[l] := pending_q[l];
      if FenceMergesDecision & lk_ev = LkDecide & lk = l then fence_d[l] := false; end;
    else
      fence_d[l] := fence_q[l] & !(lk_ev = LkDecide & lk = l);
    end;
  end;
  if fence_clear then fence_busy := false; end;
  if flip then fence_busy := true; end;
  pending_q := pending_d;
  fence_q := fence_d;

  -- Lookups
  if lk_ev = LkAdmit then lk_busy[lk] := true; end;
  if lk_ev = LkDecide then
    lk_busy[lk] := false;
    for c: uctx_t do before_turn[c][lk] := false; end;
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
     & script[ctx[c].seq].kind != KindNoWrite & script[ctx[d].seq].kind != KindNoWrite)
    -> script[ctx[c].seq].bucket != script[ctx[d].seq].bucket
  end end;

invariant "the fence waits only for lookups admitted before a flip"
  forall l: lk_t do
    fence_q[l] -> exists c: uctx_t do ctx[c].busy & before_turn[c][l] end
  end;
