-- Update ordering between the update engine, one lookup and the memory

const
  NumCmds: 3;
  NumScenarios: 17;
  FirstScenario: 1;
  LastScenario: 17;

  -- Entry contents: a deleted entry (length 255), never written bytes (all
  -- zero, which reads as tenant 0, length 0) and routes
  Dead: 0;
  Zero: 1;
  RouteX: 2;
  RouteX2: 3;
  RouteY: 4;
  RouteO1: 5;
  RouteO2: 6;
  RouteO3: 7;
  RouteW: 8;
  RouteV: 9;
  NumContents: 10;

  -- Buckets: primaries of the long and short candidate, and a spare
  LongBucket: 0;
  ShortBucket: 1;
  SpareBucket: 2;

  -- Unused entries of a spare bucket written by an ADD, and entries of a
  -- table that no command has written yet
  SpareRest: Dead;
  TableFill: Dead;

  -- A command starts only once no earlier command holds its primary
  BucketLock: true;

  -- Spare write waits for every earlier command's last write response
  SpareWait: true;

  -- DELETE waits for its turn and the lookups admitted before it
  DeleteFence: true;

  -- The turn waits for the filter step of an earlier ADD whose route nests
  -- with the DELETE's: a longer one under it, a shorter one above it
  TurnWaitsCovered: true;
  TurnWaitsCovering: true;

  -- The turn waits for the filter step of an earlier FILTER_WRITE
  TurnWaitsFilter: true;

  -- The turn counts only the nesting ADDs that still held a context when
  -- the DELETE started
  TurnLiveOnly: false;

  -- A DELETE brings every earlier command along, not only the earlier ADDs
  StrictDeletes: true;

  -- A DELETE starts only after the last write response of an earlier
  -- DELETE of a shorter route that covers its own. The engine's compare may
  -- also hold it for an earlier DELETE of a longer route under it, or an ADD
  -- of either, which the rule does not need.
  CoverWait: true;
  CoveredWait: false;
  NestAddWait: false;

  -- An ADD that needs its spare is refused when an earlier command failed
  -- and had not responded in the first cycle in which the ADD was presented.
  -- Every failure counts, not only a failed write, and the sample is not
  -- taken again at the handshake.
  SpareRefusal: true;
  RefuseAnyFailure: true;
  SampleAtPresent: true;

  -- An ADD takes a free entry only when its length is already 255
  FreeNeedsDead: true;

  -- Filter words leave in command order apart from the responses: an ADD's
  -- after its last write response, a DELETE's once it has found its entry,
  -- before its bucket writes. The DELETE fence then starts at its own filter
  -- turn.
  PipelinedFence: false;

type
  bucket_t: 0..2;

  -- Entry 0 shares half 0 with the header and entry 1 fills half 1, as in
  -- the IPv6 layout
  entry_t: 0..1;
  half_t: 0..1;
  content_t: 0..NumContents-1;
  cmd_t: 1..NumCmds;
  class_t: enum { ClassLong, ClassShort, ClassOther };
  cand_t: 0..1;

  header_t: record
    valid: array [entry_t] of boolean;
    overflow: boolean;
    pointer: bucket_t;
  end;

  bucket_data_t: record
    header: header_t;
    entry: array [entry_t] of content_t;
  end;

  step_t: enum { StepNextHop, StepEntry, StepSetValid, StepSpare, StepLink,
                 StepClear, StepLength, StepUnlink };
  op_t: enum { OpNone, OpAdd, OpDelete, OpFilter };
  status_t: enum { StatusOk, StatusFull, StatusNotFound, StatusWriteResp,
                   StatusSpare, StatusReadResp, StatusFilterRegion };

  spec_t: record
    op: op_t;
    route: content_t;
    bucket: bucket_t;
    spare_valid: boolean;
    filter_valid: boolean;
    filter_cand: cand_t;
    filter_bit: boolean;
    deferred: boolean;
    expect: status_t;
    fail_step: boolean;
    fail_at: step_t;
    fail_read: boolean;
    fail_check: boolean;
    accept_after: 0..NumCmds;
  end;

  phase_t: enum { PhaseWait, PhaseReadPrimary, PhaseReadOverflow, PhaseWrite,
                  PhaseWaitB, PhaseFree, PhaseRetired };

  ctx_t: record
    phase: phase_t;
    step: step_t;
    primary: bucket_data_t;
    overflow: bucket_data_t;
    target: bucket_t;
    slot: entry_t;
    status: status_t;
    fence_armed: boolean;
    fence_wait: boolean;
    filter_done: boolean;
    snapped: boolean;
    live_add: array [cmd_t] of boolean;
    presented: boolean;
    accepted: boolean;
    unanswered: array [cmd_t] of boolean;
  end;

  write_t: record
    active: boolean;
    bucket: bucket_t;
    pending: array [half_t] of boolean;
    header_valid: boolean;
    header: header_t;
    entry_valid: array [entry_t] of boolean;
    entry: array [entry_t] of content_t;
  end;

  cand_phase_t: enum { CandNone, CandPrimary, CandOverflow, CandHit, CandMiss };

  read_t: record
    phase: cand_phase_t;
    bucket: bucket_t;
    served: array [half_t] of boolean;
    data: bucket_data_t;
    hit: content_t;
  end;

  lookup_phase_t: enum { LookupIdle, LookupActive, LookupDone };

  lookup_t: record
    phase: lookup_phase_t;
    cand: array [cand_t] of read_t;
    responded: array [cmd_t] of boolean;
  end;

var
  scenario: 1..NumScenarios;
  short_is_zero: boolean;
  spare_is_primary: boolean;
  spec: array [cmd_t] of spec_t;
  initial: array [bucket_t] of bucket_data_t;
  initial_filter: array [cand_t] of boolean;
  mem: array [bucket_t] of bucket_data_t;
  filter: array [cand_t] of boolean;
  ctx: array [cmd_t] of ctx_t;
  wr: array [cmd_t] of write_t;
  bresp: array [cmd_t] of boolean;
  berror: array [cmd_t] of boolean;
  lookup: lookup_t;

-- Route properties

function class_of(c: content_t): class_t;
begin
  if c = RouteX | c = RouteX2 then return ClassLong; end;
  if c = RouteY then return ClassShort; end;
  if c = Zero & short_is_zero then return ClassShort; end;
  return ClassOther;
end;

-- Routes with one key and length share an identity
function key_of(c: content_t): content_t;
begin
  if c = RouteX2 then return RouteX; end;
  return c;
end;

function cand_bucket(k: cand_t): bucket_t;
begin
  if k = 0 then return LongBucket; end;
  return ShortBucket;
end;

function cand_class(k: cand_t): class_t;
begin
  if k = 0 then return ClassLong; end;
  return ClassShort;
end;

-- Reference table for the lookup's key

type
  table_t: array [cand_t] of content_t;

function initial_table(): table_t;
var t: table_t;
var n: bucket_t;
begin
  t[0] := Dead;
  t[1] := Dead;
  for b: bucket_t do
    for e: entry_t do
      if initial[b].header.valid[e] then
        if class_of(initial[b].entry[e]) = ClassLong & initial[b].entry[e] != Zero then
          t[0] := initial[b].entry[e];
        end;
        if class_of(initial[b].entry[e]) = ClassShort & initial[b].entry[e] != Zero then
          t[1] := initial[b].entry[e];
        end;
      end;
    end;
  end;
  return t;
end;

-- A command changes the table when it succeeds, or fails after its first
-- write
function changes_table(i: cmd_t): boolean;
begin
  if spec[i].op = OpNone then return false; end;
  if spec[i].expect = StatusOk then return true; end;
  return spec[i].expect = StatusWriteResp & spec[i].fail_step & spec[i].fail_at != StepClear;
end;

-- An ADD whose filter bit is deferred puts its route in the table only with
-- the FILTER_WRITE that sets the bit
procedure apply_cmd(var t: table_t; i: cmd_t);
begin
  if !changes_table(i) then return; end;
  for k: cand_t do
    if class_of(spec[i].route) = cand_class(k) then
      if spec[i].op = OpAdd & !spec[i].deferred then t[k] := spec[i].route; end;
      if spec[i].op = OpFilter & spec[i].filter_bit then t[k] := spec[i].route; end;
      if spec[i].op = OpDelete then t[k] := Dead; end;
    end;
  end;
end;

function best(t: table_t): content_t;
begin
  if t[0] != Dead then return t[0]; end;
  return t[1];
end;

-- A result is allowed when some set of commands explains it: every command
-- that responded before admission is in it, none that had not started at the
-- decision is, and a DELETE in it brings every earlier command along (only
-- the earlier ADDs without StrictDeletes). The engine keeps the order of a
-- DELETE only with nesting routes, but the commands it overtakes do not
-- touch the lookup's key, so this stricter set must still explain the
-- result.
function allowed(result: content_t): boolean;
var t: table_t;
var member: boolean;
var closed: boolean;
begin
  for mask: 0..7 do
    t := initial_table();
    closed := true;
    for i: cmd_t do
      member := ((mask >> (i - 1)) & 1) = 1;
      if lookup.responded[i] & !member then closed := false; end;
      if ctx[i].phase = PhaseWait & member then closed := false; end;
      if member & spec[i].op = OpDelete then
        for j: cmd_t do
          if j < i & ((mask >> (j - 1)) & 1) = 0
             & (spec[j].op = OpAdd | StrictDeletes) then
            closed := false;
          end;
        end;
      end;
      if member then apply_cmd(t, i); end;
    end;
    if closed & best(t) = result then return true; end;
  end;
  return false;
end;

-- Engine helpers

function cmd_idle(i: cmd_t): boolean;
begin
  return spec[i].op = OpNone | ctx[i].phase = PhaseRetired;
end;

function earlier_retired(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & !cmd_idle(j) then return false; end;
  end;
  return true;
end;

function earlier_filters_done(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & spec[j].op != OpNone & !ctx[j].filter_done then return false; end;
  end;
  return true;
end;

-- Routes of the lookup's key nest, and other routes nest with none of them
function nests(j: cmd_t; i: cmd_t): boolean;
begin
  return class_of(spec[j].route) != ClassOther & class_of(spec[i].route) != ClassOther;
end;

-- The short route of the lookup's key covers the long one
function covers(j: cmd_t; i: cmd_t): boolean;
begin
  return class_of(spec[j].route) = ClassShort & class_of(spec[i].route) = ClassLong;
end;

-- Turn: every earlier FILTER_WRITE and every earlier ADD of a nesting route
-- has passed its filter step, which these models take at retirement
function earlier_turn_done(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & !cmd_idle(j) then
      if spec[j].op = OpFilter & TurnWaitsFilter then return false; end;
      if spec[j].op = OpAdd & nests(j, i) & (!TurnLiveOnly | ctx[i].live_add[j]) then
        if covers(j, i) & TurnWaitsCovering then return false; end;
        if !covers(j, i) & TurnWaitsCovered then return false; end;
      end;
    end;
  end;
  return true;
end;

function earlier_writes_done(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & spec[j].op != OpNone & ctx[j].phase != PhaseFree
       & ctx[j].phase != PhaseRetired then
      return false;
    end;
  end;
  return true;
end;

function holds_lock(j: cmd_t): boolean;
begin
  return ctx[j].phase = PhaseReadPrimary | ctx[j].phase = PhaseReadOverflow
         | ctx[j].phase = PhaseWrite | ctx[j].phase = PhaseWaitB;
end;

-- The masked compare of a DELETE against an earlier command
function nest_lock(j: cmd_t; i: cmd_t): boolean;
begin
  if spec[i].op != OpDelete | !nests(j, i) then return false; end;
  if spec[j].op = OpDelete & covers(j, i) then return CoverWait; end;
  if spec[j].op = OpDelete & covers(i, j) then return CoveredWait; end;
  if spec[j].op = OpAdd then return NestAddWait; end;
  return false;
end;

-- Command port. Only an ADD with a spare is presented and taken at a time
-- of its own. The other commands count as accepted at the start of the
-- script, which matters only for the spare refusal.
function accepted(j: cmd_t): boolean;
begin
  return !spec[j].spare_valid | ctx[j].accepted;
end;

function earlier_accepted(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & !accepted(j) then return false; end;
  end;
  return true;
end;

function hold_released(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j = spec[i].accept_after & ctx[j].phase != PhaseRetired then return false; end;
  end;
  return true;
end;

-- Software names a spare from the responses it has seen, so in these
-- scripts a failure responds only after every later spare ADD is presented
function later_spares_presented(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j > i & spec[j].spare_valid & !ctx[j].presented then return false; end;
  end;
  return true;
end;

procedure sample_answers(i: cmd_t);
begin
  for j: cmd_t do
    ctx[i].unanswered[j] := j < i & spec[j].op != OpNone & ctx[j].phase != PhaseRetired;
  end;
end;

-- Spare refusal: an earlier command that failed and had not responded at
-- the sample
function earlier_failed(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if ctx[i].unanswered[j] & ctx[j].status != StatusOk
       & (RefuseAnyFailure | ctx[j].status = StatusWriteResp) then
      return true;
    end;
  end;
  return false;
end;

procedure clear_write(i: cmd_t);
begin
  wr[i].active := false;
  undefine wr[i].bucket;
  undefine wr[i].pending;
  undefine wr[i].header_valid;
  undefine wr[i].header;
  undefine wr[i].entry_valid;
  undefine wr[i].entry;
end;

procedure start_write(i: cmd_t; b: bucket_t);
begin
  wr[i].active := true;
  wr[i].bucket := b;
  wr[i].header_valid := false;
  for e: entry_t do
    wr[i].entry_valid[e] := false;
  end;
end;

procedure free_ctx(i: cmd_t);
begin
  ctx[i].phase := PhaseFree;
  undefine ctx[i].step;
  undefine ctx[i].primary;
  undefine ctx[i].overflow;
  undefine ctx[i].target;
  undefine ctx[i].slot;
end;

-- Command decision on the buckets read
procedure decide(i: cmd_t);
var found: boolean;
begin
  found := false;
  if spec[i].op = OpAdd then
    -- Same key: next-hop rewrite
    for e: entry_t do
      if !found & ctx[i].primary.header.valid[e]
         & key_of(ctx[i].primary.entry[e]) = key_of(spec[i].route) then
        found := true; ctx[i].target := spec[i].bucket; ctx[i].slot := e;
        ctx[i].step := StepNextHop;
      end;
    end;
    if ctx[i].primary.header.overflow then
      for e: entry_t do
        if !found & ctx[i].overflow.header.valid[e]
           & key_of(ctx[i].overflow.entry[e]) = key_of(spec[i].route) then
          found := true; ctx[i].target := ctx[i].primary.header.pointer;
          ctx[i].slot := e; ctx[i].step := StepNextHop;
        end;
      end;
    end;

    -- Lowest free entry, primary first
    for e: entry_t do
      if !found & !ctx[i].primary.header.valid[e]
         & (!FreeNeedsDead | ctx[i].primary.entry[e] = Dead) then
        found := true; ctx[i].target := spec[i].bucket; ctx[i].slot := e;
        ctx[i].step := StepEntry;
      end;
    end;
    if ctx[i].primary.header.overflow then
      for e: entry_t do
        if !found & !ctx[i].overflow.header.valid[e]
           & (!FreeNeedsDead | ctx[i].overflow.entry[e] = Dead) then
          found := true; ctx[i].target := ctx[i].primary.header.pointer;
          ctx[i].slot := e; ctx[i].step := StepEntry;
        end;
      end;
    end;

    -- Spare overflow bucket
    if !found & !ctx[i].primary.header.overflow & spec[i].spare_valid then
      found := true; ctx[i].target := SpareBucket; ctx[i].slot := 0;
      ctx[i].step := StepSpare;
    end;
    if !found then ctx[i].status := StatusFull; end;
  else
    for e: entry_t do
      if !found & ctx[i].primary.header.valid[e]
         & key_of(ctx[i].primary.entry[e]) = key_of(spec[i].route) then
        found := true; ctx[i].target := spec[i].bucket; ctx[i].slot := e;
      end;
    end;
    if ctx[i].primary.header.overflow then
      for e: entry_t do
        if !found & ctx[i].overflow.header.valid[e]
           & key_of(ctx[i].overflow.entry[e]) = key_of(spec[i].route) then
          found := true; ctx[i].target := ctx[i].primary.header.pointer;
          ctx[i].slot := e;
        end;
      end;
    end;
    if found then ctx[i].step := StepClear; else ctx[i].status := StatusNotFound; end;
  end;
  if found then
    ctx[i].phase := PhaseWrite;
  else
    free_ctx(i);
  end;
end;

-- Lookup helpers

procedure clear_read(var r: read_t);
begin
  r.phase := CandNone;
  undefine r.bucket;
  undefine r.served;
  undefine r.data;
  undefine r.hit;
end;

procedure start_read(var r: read_t; b: bucket_t);
begin
  r.bucket := b;
  r.served[0] := false;
  r.served[1] := false;
  undefine r.data;
end;

function resolved(k: cand_t): boolean;
begin
  return lookup.cand[k].phase = CandNone | lookup.cand[k].phase = CandHit
         | lookup.cand[k].phase = CandMiss;
end;

function is_hit(k: cand_t): boolean;
begin
  return lookup.cand[k].phase = CandHit;
end;

-- Start states, one per scenario

procedure empty_bucket(var b: bucket_data_t; fill: content_t);
begin
  b.header.valid[0] := false;
  b.header.valid[1] := false;
  b.header.overflow := false;
  undefine b.header.pointer;
  b.entry[0] := fill;
  b.entry[1] := fill;
end;

procedure no_cmd(var s: spec_t);
begin
  s.op := OpNone;
  undefine s.route;
  undefine s.bucket;
  s.spare_valid := false;
  s.filter_valid := false;
  undefine s.filter_cand;
  undefine s.filter_bit;
  s.deferred := false;
  undefine s.expect;
  s.fail_step := false;
  undefine s.fail_at;
  s.fail_read := false;
  s.fail_check := false;
  s.accept_after := 0;
end;

procedure cmd(var s: spec_t; op: op_t; route: content_t; b: bucket_t;
              spare: boolean; fv: boolean; fk: cand_t; fb: boolean; ex: status_t);
begin
  s.op := op;
  s.route := route;
  s.bucket := b;
  s.spare_valid := spare;
  s.filter_valid := fv;
  s.filter_cand := fk;
  s.filter_bit := fb;
  s.deferred := false;
  s.expect := ex;
  s.fail_step := false;
  undefine s.fail_at;
  s.fail_read := false;
  s.fail_check := false;
  s.accept_after := 0;
end;

ruleset sc: FirstScenario..LastScenario do
startstate "scenario"
  scenario := sc;
  short_is_zero := false;
  spare_is_primary := false;
  for b: bucket_t do empty_bucket(initial[b], Dead); end;
  for i: cmd_t do no_cmd(spec[i]); end;
  initial_filter[0] := false;
  initial_filter[1] := true;

  switch sc
  case 1:
    -- ADD of a longer route, then DELETE of the shorter one it replaces
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    cmd(spec[1], OpAdd, RouteX, LongBucket, false, true, 0, true, StatusOk);
    cmd(spec[2], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
  case 2:
    -- DELETE, then ADD of another key into the same entry
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteX;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteX, LongBucket, false, false, 0, false, StatusOk);
    cmd(spec[2], OpAdd, RouteO2, LongBucket, false, false, 0, false, StatusOk);
    cmd(spec[3], OpAdd, RouteX2, LongBucket, false, false, 0, false, StatusFull);
  case 3:
    -- ADD, DELETE and ADD again of one key in one entry
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    cmd(spec[1], OpAdd, RouteX, LongBucket, false, true, 0, true, StatusOk);
    cmd(spec[2], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
    cmd(spec[3], OpAdd, RouteX2, LongBucket, false, true, 0, true, StatusOk);
  case 4:
    -- Overflow linked by a spare, emptied by a DELETE, linked again
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteO2;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    initial[SpareBucket].entry[0] := TableFill;
    initial[SpareBucket].entry[1] := TableFill;
    cmd(spec[1], OpAdd, RouteX, LongBucket, true, true, 0, true, StatusOk);
    cmd(spec[2], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
    cmd(spec[3], OpAdd, RouteX2, LongBucket, true, true, 0, true, StatusOk);
  case 5:
    -- Emptied overflow reused as the spare of another primary, then filled
    -- further; the short length is /0 of tenant 0
    short_is_zero := true;
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].header.overflow := true;
    initial[LongBucket].header.pointer := SpareBucket;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteO2;
    initial[SpareBucket].header.valid[0] := true;
    initial[SpareBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[0] := true;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[0] := RouteO3;
    initial[ShortBucket].entry[1] := RouteV;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
    cmd(spec[2], OpAdd, RouteW, ShortBucket, true, false, 0, false, StatusOk);
    cmd(spec[3], OpAdd, RouteY, ShortBucket, false, false, 0, false, StatusOk);
  case 6:
    -- ADD of the /0 route of tenant 0 into an entry never written
    short_is_zero := true;
    initial[ShortBucket].header.valid[0] := true;
    initial[ShortBucket].entry[0] := RouteO3;
    initial[ShortBucket].entry[1] := TableFill;
    cmd(spec[1], OpAdd, RouteY, ShortBucket, false, false, 0, false, StatusOk);
  case 7:
    -- DELETE whose length write fails, then ADD of another key
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteX;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteX, LongBucket, false, false, 0, false, StatusWriteResp);
    spec[1].fail_step := true;
    spec[1].fail_at := StepLength;
    if FreeNeedsDead then
      cmd(spec[2], OpAdd, RouteO2, LongBucket, false, false, 0, false, StatusFull);
    else
      cmd(spec[2], OpAdd, RouteO2, LongBucket, false, false, 0, false, StatusOk);
    end;
  case 8:
    -- DELETE elsewhere, then the longer route replacing the shorter one
    spare_is_primary := true;
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    initial[SpareBucket].header.valid[0] := true;
    initial[SpareBucket].entry[0] := RouteO3;
    cmd(spec[1], OpDelete, RouteO3, SpareBucket, false, false, 0, false, StatusOk);
    cmd(spec[2], OpAdd, RouteX, LongBucket, false, true, 0, true, StatusOk);
    cmd(spec[3], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
  case 9:
    -- DELETE of the short route, then of the longer one above it
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
    cmd(spec[2], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
  case 10:
    -- ADD of a shorter route, then DELETE of the longer one it replaces
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[0] := true;
    initial[ShortBucket].entry[0] := RouteO3;
    initial_filter[0] := true;
    initial_filter[1] := false;
    cmd(spec[1], OpAdd, RouteY, ShortBucket, false, true, 1, true, StatusOk);
    cmd(spec[2], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
  case 11:
    -- DELETE of the long route, then of the shorter one above it
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusOk);
    cmd(spec[2], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
  case 12:
    -- ADD of a route elsewhere, DELETE of the short route, ADD of the long
    spare_is_primary := true;
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    cmd(spec[1], OpAdd, RouteO2, SpareBucket, false, false, 0, false, StatusOk);
    cmd(spec[2], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
    cmd(spec[3], OpAdd, RouteX, LongBucket, false, true, 0, true, StatusOk);
  case 13:
    -- ADD of the long route without its bit, the bit by FILTER_WRITE, then
    -- DELETE of the short route
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].entry[0] := RouteO1;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[1] := RouteY;
    cmd(spec[1], OpAdd, RouteX, LongBucket, false, false, 0, false, StatusOk);
    spec[1].deferred := true;
    cmd(spec[2], OpFilter, RouteX, LongBucket, false, true, 0, true, StatusOk);
    cmd(spec[3], OpDelete, RouteY, ShortBucket, false, true, 1, false, StatusOk);
  case 14:
    -- DELETE of the last route of an overflow bucket fails its header
    -- write, and an ADD of another primary names that bucket as its spare
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].header.overflow := true;
    initial[LongBucket].header.pointer := SpareBucket;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteO2;
    initial[SpareBucket].header.valid[0] := true;
    initial[SpareBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[0] := true;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[0] := RouteO3;
    initial[ShortBucket].entry[1] := RouteV;
    initial_filter[0] := true;
    cmd(spec[1], OpDelete, RouteX, LongBucket, false, false, 0, false, StatusWriteResp);
    spec[1].fail_step := true;
    spec[1].fail_at := StepClear;
    if SpareRefusal then
      cmd(spec[2], OpAdd, RouteW, ShortBucket, true, false, 0, false, StatusSpare);
    else
      cmd(spec[2], OpAdd, RouteW, ShortBucket, true, false, 0, false, StatusOk);
    end;
  case 15, 16, 17:
    -- The bucket of script 14 named as a spare after a DELETE that fails
    -- its overflow read, is refused at its check, or fails its length write
    -- with the ADD presented before that response and taken after it
    initial[LongBucket].header.valid[0] := true;
    initial[LongBucket].header.valid[1] := true;
    initial[LongBucket].header.overflow := true;
    initial[LongBucket].header.pointer := SpareBucket;
    initial[LongBucket].entry[0] := RouteO1;
    initial[LongBucket].entry[1] := RouteO2;
    initial[SpareBucket].header.valid[0] := true;
    initial[SpareBucket].entry[0] := RouteX;
    initial[ShortBucket].header.valid[0] := true;
    initial[ShortBucket].header.valid[1] := true;
    initial[ShortBucket].entry[0] := RouteO3;
    initial[ShortBucket].entry[1] := RouteV;
    initial_filter[0] := true;
    if sc = 15 then
      cmd(spec[1], OpDelete, RouteX, LongBucket, false, false, 0, false, StatusReadResp);
      spec[1].fail_read := true;
    elsif sc = 16 then
      cmd(spec[1], OpDelete, RouteX, LongBucket, false, true, 0, false, StatusFilterRegion);
      spec[1].fail_check := true;
    else
      cmd(spec[1], OpDelete, RouteX, LongBucket, false, false, 0, false, StatusWriteResp);
      spec[1].fail_step := true;
      spec[1].fail_at := StepLength;
    end;
    if SpareRefusal & (sc = 17 ? SampleAtPresent : RefuseAnyFailure) then
      cmd(spec[2], OpAdd, RouteW, ShortBucket, true, false, 0, false, StatusSpare);
    else
      cmd(spec[2], OpAdd, RouteW, ShortBucket, true, false, 0, false, StatusOk);
    end;
    if sc = 17 then spec[2].accept_after := 1; end;
  end;

  mem := initial;
  filter := initial_filter;
  for i: cmd_t do
    ctx[i].phase := PhaseWait;
    undefine ctx[i].step;
    undefine ctx[i].primary;
    undefine ctx[i].overflow;
    undefine ctx[i].target;
    undefine ctx[i].slot;
    ctx[i].status := StatusOk;
    ctx[i].fence_armed := false;
    ctx[i].fence_wait := false;
    ctx[i].filter_done := false;
    ctx[i].snapped := false;
    for j: cmd_t do ctx[i].live_add[j] := false; end;
    ctx[i].presented := false;
    ctx[i].accepted := false;
    for j: cmd_t do ctx[i].unanswered[j] := false; end;
    clear_write(i);
    bresp[i] := false;
    berror[i] := false;
  end;
  lookup.phase := LookupIdle;
  for k: cand_t do clear_read(lookup.cand[k]); end;
  for i: cmd_t do lookup.responded[i] := false; end;
endstartstate;
end;

-- Engine

ruleset i: cmd_t do

  -- TVALID of a spare ADD, with the sample of the unanswered commands
  rule "present"
    spec[i].spare_valid & !ctx[i].presented & earlier_accepted(i)
  ==>
  begin
    ctx[i].presented := true;
    sample_answers(i);
  end;

  -- Handshake, held while the script keeps TREADY low
  rule "accept"
    ctx[i].presented & !ctx[i].accepted & hold_released(i)
  ==>
  begin
    ctx[i].accepted := true;
    if !SampleAtPresent then sample_answers(i); end;
  end;

  -- Start in command order; wait while an earlier command holds the bucket
  rule "start"
    spec[i].op != OpNone & ctx[i].phase = PhaseWait & accepted(i)
    & (i = 1 | ctx[i-1].phase != PhaseWait)
  ==>
  var locked: boolean;
  begin
    -- A FILTER_WRITE takes no context, and a refused check none either
    if spec[i].op = OpFilter then
      free_ctx(i);
      return;
    end;
    if spec[i].fail_check then
      ctx[i].status := StatusFilterRegion;
      free_ctx(i);
      return;
    end;

    -- Nesting ADDs still holding a context at the first attempt
    if TurnLiveOnly & !ctx[i].snapped then
      ctx[i].snapped := true;
      for j: cmd_t do
        ctx[i].live_add[j] := j < i & spec[j].op = OpAdd & holds_lock(j);
      end;
    end;

    locked := false;
    for j: cmd_t do
      if j < i & holds_lock(j) & BucketLock & spec[j].bucket = spec[i].bucket then
        locked := true;
      end;
      if j < i & holds_lock(j) & nest_lock(j, i) then locked := true; end;
    end;
    if !locked then ctx[i].phase := PhaseReadPrimary; end;
  end;

  -- Engine reads are served whole: no other command writes a locked bucket
  rule "read primary"
    ctx[i].phase = PhaseReadPrimary
  ==>
  begin
    ctx[i].primary := mem[spec[i].bucket];
    if ctx[i].primary.header.overflow then
      ctx[i].phase := PhaseReadOverflow;
    else
      decide(i);
    end;
  end;

  rule "read overflow"
    ctx[i].phase = PhaseReadOverflow
  ==>
  begin
    if spec[i].fail_read then
      ctx[i].status := StatusReadResp;
      free_ctx(i);
      return;
    end;
    ctx[i].overflow := mem[ctx[i].primary.header.pointer];
    decide(i);
  end;

  -- The DELETE turn: the filter words of every earlier ADD written
  rule "delete turn"
    ctx[i].phase = PhaseWrite & ctx[i].step = StepClear & !ctx[i].fence_armed
    & (PipelinedFence ? ctx[i].filter_done : earlier_turn_done(i))
  ==>
  begin
    ctx[i].fence_armed := true;
    ctx[i].fence_wait := lookup.phase = LookupActive;
  end;

  rule "issue write"
    ctx[i].phase = PhaseWrite
    & (ctx[i].step != StepSpare | !SpareWait | earlier_writes_done(i))
    & (ctx[i].step != StepClear | !DeleteFence
       | (ctx[i].fence_armed & !ctx[i].fence_wait))
  ==>
  var t: bucket_t;
  var e: entry_t;
  begin
    assert !wr[i].active "second write of one context";
    if ctx[i].step = StepSpare & SpareRefusal & earlier_failed(i) then
      ctx[i].status := StatusSpare;
      free_ctx(i);
      return;
    end;
    t := ctx[i].target;
    e := ctx[i].slot;
    switch ctx[i].step
    case StepNextHop:
      start_write(i, t);
      wr[i].entry_valid[e] := true;
      wr[i].entry[e] := spec[i].route;
    case StepEntry:
      start_write(i, t);
      wr[i].entry_valid[e] := true;
      wr[i].entry[e] := spec[i].route;
    case StepSetValid:
      start_write(i, t);
      wr[i].header_valid := true;
      if t = spec[i].bucket then
        wr[i].header := ctx[i].primary.header;
      else
        wr[i].header := ctx[i].overflow.header;
      end;
      wr[i].header.valid[e] := true;
    case StepSpare:
      start_write(i, SpareBucket);
      wr[i].header_valid := true;
      wr[i].header.valid[0] := true;
      wr[i].header.valid[1] := false;
      wr[i].header.overflow := false;
      undefine wr[i].header.pointer;
      wr[i].entry_valid[0] := true;
      wr[i].entry[0] := spec[i].route;
      wr[i].entry_valid[1] := true;
      wr[i].entry[1] := SpareRest;
    case StepLink:
      start_write(i, spec[i].bucket);
      wr[i].header_valid := true;
      wr[i].header := ctx[i].primary.header;
      wr[i].header.overflow := true;
      wr[i].header.pointer := SpareBucket;
    case StepClear:
      start_write(i, t);
      wr[i].header_valid := true;
      if t = spec[i].bucket then
        wr[i].header := ctx[i].primary.header;
      else
        wr[i].header := ctx[i].overflow.header;
      end;
      wr[i].header.valid[e] := false;
    case StepLength:
      start_write(i, t);
      wr[i].entry_valid[e] := true;
      wr[i].entry[e] := Dead;
    case StepUnlink:
      start_write(i, spec[i].bucket);
      wr[i].header_valid := true;
      wr[i].header := ctx[i].primary.header;
      wr[i].header.overflow := false;
      undefine wr[i].header.pointer;
    end;
    wr[i].pending[0] := wr[i].header_valid | wr[i].entry_valid[0];
    wr[i].pending[1] := wr[i].entry_valid[1];
    ctx[i].phase := PhaseWaitB;

    -- A failing write changes nothing and answers SLVERR
    if spec[i].fail_step & spec[i].fail_at = ctx[i].step then
      clear_write(i);
      bresp[i] := true;
      berror[i] := true;
    end;
  end;

  -- Write response: next step, or the context is freed
  rule "write response"
    bresp[i]
  ==>
  var e: entry_t;
  var left: boolean;
  begin
    assert ctx[i].phase = PhaseWaitB "write response the context does not expect";
    bresp[i] := false;
    e := ctx[i].slot;
    if berror[i] then
      berror[i] := false;
      ctx[i].status := StatusWriteResp;
      free_ctx(i);
      return;
    end;
    switch ctx[i].step
    case StepEntry:
      ctx[i].step := StepSetValid;
      ctx[i].phase := PhaseWrite;
    case StepSpare:
      ctx[i].step := StepLink;
      ctx[i].phase := PhaseWrite;
    case StepClear:
      ctx[i].step := StepLength;
      ctx[i].phase := PhaseWrite;
    case StepLength:
      left := false;
      if ctx[i].target != spec[i].bucket then
        for f: entry_t do
          if f != e & ctx[i].overflow.header.valid[f] then left := true; end;
        end;
        if !left then
          ctx[i].step := StepUnlink;
          ctx[i].phase := PhaseWrite;
        else
          free_ctx(i);
        end;
      else
        free_ctx(i);
      end;
    else
      free_ctx(i);
    end;
  end;

  -- Filter word in command order, ahead of the response
  rule "filter turn"
    PipelinedFence & spec[i].op != OpNone & !ctx[i].filter_done & earlier_filters_done(i)
    & (ctx[i].phase = PhaseFree
       | (ctx[i].phase = PhaseWrite & ctx[i].step = StepClear))
  ==>
  begin
    if ctx[i].status = StatusOk & spec[i].filter_valid then
      filter[spec[i].filter_cand] := spec[i].filter_bit;
    end;
    ctx[i].filter_done := true;
  end;

  -- In-order retirement with the filter word and the response
  rule "retire"
    ctx[i].phase = PhaseFree & earlier_retired(i) & (!PipelinedFence | ctx[i].filter_done)
    & (ctx[i].status = StatusOk | later_spares_presented(i))
  ==>
  begin
    assert ctx[i].status = spec[i].expect "unexpected command status";
    if !PipelinedFence & ctx[i].status = StatusOk & spec[i].filter_valid then
      filter[spec[i].filter_cand] := spec[i].filter_bit;
    end;
    ctx[i].phase := PhaseRetired;
    ctx[i].fence_armed := false;
    ctx[i].fence_wait := false;
  end;

  -- Memory: each half of a write lands on its own, then the response
  ruleset h: half_t do
    rule "memory writes half"
      wr[i].active & wr[i].pending[h]
    ==>
    var b: bucket_t;
    begin
      b := wr[i].bucket;
      if h = 0 then
        if wr[i].header_valid then mem[b].header := wr[i].header; end;
        if wr[i].entry_valid[0] then mem[b].entry[0] := wr[i].entry[0]; end;
      else
        mem[b].entry[1] := wr[i].entry[1];
      end;
      wr[i].pending[h] := false;
      if !wr[i].pending[0] & !wr[i].pending[1] then
        assert !bresp[i] "two write responses outstanding";
        clear_write(i);
        bresp[i] := true;
      end;
    end;
  end;
end;

-- Lookup

-- Admission and the filter read of every length happen together: a lookup
-- admitted after a filter write reads the new word.
rule "admit lookup"
  lookup.phase = LookupIdle
==>
begin
  lookup.phase := LookupActive;
  for i: cmd_t do
    lookup.responded[i] := spec[i].op != OpNone & ctx[i].phase = PhaseRetired;
  end;
  for k: cand_t do
    if filter[k] then
      lookup.cand[k].phase := CandPrimary;
      start_read(lookup.cand[k], cand_bucket(k));
    end;
  end;
end;

ruleset k: cand_t; h: half_t do
  rule "memory serves half"
    (lookup.cand[k].phase = CandPrimary | lookup.cand[k].phase = CandOverflow)
    & !lookup.cand[k].served[h]
  ==>
  var b: bucket_t;
  begin
    b := lookup.cand[k].bucket;
    if h = 0 then
      lookup.cand[k].data.header := mem[b].header;
      lookup.cand[k].data.entry[0] := mem[b].entry[0];
    else
      lookup.cand[k].data.entry[1] := mem[b].entry[1];
    end;
    lookup.cand[k].served[h] := true;
  end;
end;

ruleset k: cand_t do
  rule "lookup read returns"
    (lookup.cand[k].phase = CandPrimary | lookup.cand[k].phase = CandOverflow)
    & lookup.cand[k].served[0] & lookup.cand[k].served[1]
  ==>
  var found: boolean;
  var d: bucket_data_t;
  begin
    d := lookup.cand[k].data;
    found := false;
    for e: entry_t do
      if !found & d.header.valid[e] & class_of(d.entry[e]) = cand_class(k) then
        found := true;
        lookup.cand[k].hit := d.entry[e];
      end;
    end;
    if found then
      lookup.cand[k].phase := CandHit;
      undefine lookup.cand[k].bucket;
      undefine lookup.cand[k].served;
      undefine lookup.cand[k].data;
    elsif lookup.cand[k].phase = CandPrimary & d.header.overflow then
      lookup.cand[k].phase := CandOverflow;
      start_read(lookup.cand[k], d.header.pointer);
    else
      clear_read(lookup.cand[k]);
      lookup.cand[k].phase := CandMiss;
    end;
  end;
end;

-- Decision: the longest candidate that did not miss, once every longer one
-- has missed
rule "decide lookup"
  lookup.phase = LookupActive
  & (is_hit(0) | (resolved(0) & resolved(1)))
==>
var result: content_t;
begin
  if is_hit(0) then
    result := lookup.cand[0].hit;
  elsif is_hit(1) then
    result := lookup.cand[1].hit;
  else
    result := Dead;
  end;

  for i: cmd_t do
    if spec[i].op = OpDelete & changes_table(i) & lookup.responded[i] & result != Dead
       & key_of(result) = key_of(spec[i].route) then
      assert exists j: cmd_t do
          j > i & spec[j].op = OpAdd & key_of(spec[j].route) = key_of(result)
          & ctx[j].phase != PhaseWait
        end "lookup returned an entry deleted before it was admitted";
    end;
  end;
  assert result != Zero "lookup matched bytes that were never written";
  assert allowed(result) "lookup result is not the route from before or after each update";

  lookup.phase := LookupDone;
  for c: cand_t do clear_read(lookup.cand[c]); end;
  for i: cmd_t do
    ctx[i].fence_wait := false;
  end;
end;

-- Both sides finished
function finished(): boolean;
begin
  if lookup.phase != LookupDone then return false; end;
  for i: cmd_t do
    if !cmd_idle(i) then return false; end;
  end;
  return true;
end;

rule "finished"
  finished()
==>
begin
end;

liveness "every command retires and the lookup is decided"
  finished();

-- Final memory holds exactly the routes of the final script, each once and
-- under its own primary

type
  count_t: array [bucket_t] of array [content_t] of 0..3;

function chain_counts(var m: array [bucket_t] of bucket_data_t): count_t;
var n: count_t;
begin
  for p: bucket_t do
    for c: content_t do n[p][c] := 0; end;
  end;
  for p: bucket_t do
    -- The spare bucket heads a chain only where a script uses it as a primary
    if p != SpareBucket | spare_is_primary then
    for e: entry_t do
      if m[p].header.valid[e] then n[p][m[p].entry[e]] := n[p][m[p].entry[e]] + 1; end;
      if m[p].header.overflow then
        if m[m[p].header.pointer].header.valid[e] then
          n[p][m[m[p].header.pointer].entry[e]] := n[p][m[m[p].header.pointer].entry[e]] + 1;
        end;
      end;
    end;
    end;
  end;
  return n;
end;

function expected_counts(): count_t;
var n: count_t;
var m: array [bucket_t] of bucket_data_t;
var p: bucket_t;
begin
  m := initial;
  n := chain_counts(m);
  for i: cmd_t do
    if (spec[i].op = OpAdd | spec[i].op = OpDelete) & changes_table(i) then
      p := spec[i].bucket;
      for c: content_t do
        if c != Dead & key_of(c) = key_of(spec[i].route) then n[p][c] := 0; end;
      end;
      if spec[i].op = OpAdd then n[p][spec[i].route] := 1; end;
    end;
  end;
  return n;
end;

-- Compared in a function, because the generated C cannot compare two
-- returned arrays inside an invariant
function final_ok(): boolean;
var found: count_t;
var wanted: count_t;
begin
  found := chain_counts(mem);
  wanted := expected_counts();
  return found = wanted;
end;

invariant "final buckets hold the routes of the script"
  finished() -> final_ok();
