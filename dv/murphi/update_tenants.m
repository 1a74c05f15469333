-- Update ordering of two tenants, each with its own lookup, against one memory

const
  NumCmds: 4;
  NumScenarios: 6;
  FirstScenario: 1;
  LastScenario: 6;

  -- Entry contents: a deleted entry (length 255) and the routes of each
  -- tenant, route r of tenant t at FirstRoute + RoutesPerTenant t + r
  Dead: 0;
  FirstRoute: 1;
  RoutesPerTenant: 7;
  NumContents: 15;
  RouteX: 0;
  RouteX2: 1;
  RouteY: 2;
  RouteO1: 3;
  RouteO2: 4;
  RouteO3: 5;
  RouteV: 6;

  -- Tenant t owns buckets 3t (long primary), 3t + 1 (short primary) and
  -- 3t + 2 (spare)
  BucketsPerTenant: 3;
  LongBucket: 0;
  ShortBucket: 1;
  SpareBucket: 2;

  -- Whose earlier commands each wait covers: the filter step, the DELETE
  -- turn and the spare write. The fence covers the lookups of the tenants
  -- named by FenceOwn and FenceOther.
  FilterWaitsOwn: true;
  FilterWaitsOther: false;
  TurnWaitsOwn: true;
  TurnWaitsOther: false;
  SpareWaitsOwn: true;
  SpareWaitsOther: false;
  FenceOwn: true;
  FenceOther: false;

  -- The reference set of a DELETE brings every earlier command of its
  -- tenant along. The engine keeps a DELETE's order only with the earlier
  -- ADDs of nesting routes, but the others do not touch the lookup's key.
  -- A DELETE starts only after the last write response of an earlier DELETE
  -- whose shorter route covers its own.
  StrictDeletes: true;
  CoverWait: true;

  -- Isolation removed: a filter word holds the bit of the same length of
  -- both tenants, or each tenant's spare is the other tenant's overflow
  -- bucket
  SharedWord: false;
  SharedSpare: false;

type
  tenant_t: 0..1;
  bucket_t: 0..5;
  entry_t: 0..1;
  half_t: 0..1;
  content_t: 0..NumContents-1;
  route_t: 0..RoutesPerTenant-1;
  cmd_t: 1..NumCmds;
  mask_t: 0..15;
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
  op_t: enum { OpNone, OpAdd, OpDelete };
  status_t: enum { StatusOk, StatusFull, StatusNotFound };

  spec_t: record
    op: op_t;
    tenant: tenant_t;
    route: content_t;
    bucket: bucket_t;
    spare_valid: boolean;
    spare: bucket_t;
    filter_valid: boolean;
    filter_cand: cand_t;
    filter_bit: boolean;
    other_bit: boolean;
    expect: status_t;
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
    fence_wait: array [tenant_t] of boolean;
    filter_done: boolean;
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

  filter_t: array [tenant_t] of array [cand_t] of boolean;

var
  spec: array [cmd_t] of spec_t;
  initial: array [bucket_t] of bucket_data_t;
  mem: array [bucket_t] of bucket_data_t;
  filter: filter_t;
  ctx: array [cmd_t] of ctx_t;
  wr: array [cmd_t] of write_t;
  bresp: array [cmd_t] of boolean;
  lookup: array [tenant_t] of lookup_t;

-- Routes and buckets

function route_of(t: tenant_t; r: route_t): content_t;
begin
  return FirstRoute + t * RoutesPerTenant + r;
end;

function owner_of(c: content_t): tenant_t;
begin
  return (c - FirstRoute) / RoutesPerTenant;
end;

function class_of(c: content_t): class_t;
var r: route_t;
begin
  if c = Dead then return ClassOther; end;
  r := (c - FirstRoute) % RoutesPerTenant;
  if r = RouteX | r = RouteX2 then return ClassLong; end;
  if r = RouteY then return ClassShort; end;
  return ClassOther;
end;

-- Routes with one tenant, key and length share an identity
function key_of(c: content_t): content_t;
begin
  if c != Dead then
    if (c - FirstRoute) % RoutesPerTenant = RouteX2 then return c - 1; end;
  end;
  return c;
end;

function bucket_of(t: tenant_t; b: 0..BucketsPerTenant-1): bucket_t;
begin
  return t * BucketsPerTenant + b;
end;

function bucket_owner(b: bucket_t): tenant_t;
begin
  return b / BucketsPerTenant;
end;

function cand_class(k: cand_t): class_t;
begin
  if k = 0 then return ClassLong; end;
  return ClassShort;
end;

-- A lookup of tenant t with candidate k matches only t's routes of that length
function matches(c: content_t; t: tenant_t; k: cand_t): boolean;
begin
  if c = Dead then return false; end;
  return owner_of(c) = t & class_of(c) = cand_class(k);
end;

-- Reference table of each tenant for the lookup's key

type
  table_t: array [cand_t] of content_t;

function initial_table(t: tenant_t): table_t;
var tab: table_t;
begin
  tab[0] := Dead;
  tab[1] := Dead;
  for b: bucket_t do
    for e: entry_t do
      if initial[b].header.valid[e] then
        for k: cand_t do
          if matches(initial[b].entry[e], t, k) then tab[k] := initial[b].entry[e]; end;
        end;
      end;
    end;
  end;
  return tab;
end;

procedure apply_cmd(var tab: table_t; i: cmd_t);
begin
  if spec[i].expect != StatusOk then return; end;
  for k: cand_t do
    if class_of(spec[i].route) = cand_class(k) then
      if spec[i].op = OpAdd then tab[k] := spec[i].route; end;
      if spec[i].op = OpDelete then tab[k] := Dead; end;
    end;
  end;
end;

function final_table(t: tenant_t): table_t;
var tab: table_t;
begin
  tab := initial_table(t);
  for i: cmd_t do
    if spec[i].op != OpNone & spec[i].tenant = t then apply_cmd(tab, i); end;
  end;
  return tab;
end;

function best(tab: table_t): content_t;
begin
  if tab[0] != Dead then return tab[0]; end;
  return tab[1];
end;

function mask_has(mask: mask_t; i: cmd_t): boolean;
begin
  return ((mask >> (i - 1)) & 1) = 1;
end;

-- A result of tenant t is allowed when some set of t's commands explains
-- it: every one that responded before admission is in it, none that had not
-- started at the decision is, and a DELETE in it brings every earlier
-- command of t along. Commands of the other tenant do not change t's table,
-- so their bits stay clear.
function allowed(t: tenant_t; result: content_t): boolean;
var tab: table_t;
var closed: boolean;
begin
  for mask: mask_t do
    tab := initial_table(t);
    closed := true;
    for i: cmd_t do
      if spec[i].op = OpNone | spec[i].tenant != t then
        if mask_has(mask, i) then closed := false; end;
      else
        if lookup[t].responded[i] & !mask_has(mask, i) then closed := false; end;
        if ctx[i].phase = PhaseWait & mask_has(mask, i) then closed := false; end;
        if mask_has(mask, i) & spec[i].op = OpDelete then
          for j: cmd_t do
            if j < i & (spec[j].op = OpAdd | StrictDeletes) & spec[j].op != OpNone
               & spec[j].tenant = t & !mask_has(mask, j) then
              closed := false;
            end;
          end;
        end;
        if mask_has(mask, i) then apply_cmd(tab, i); end;
      end;
    end;
    if closed & best(tab) = result then return true; end;
  end;
  return false;
end;

-- Engine helpers

function covers(i: cmd_t; j: cmd_t; own: boolean; other: boolean): boolean;
begin
  if spec[j].op = OpNone then return false; end;
  if spec[j].tenant = spec[i].tenant then return own; end;
  return other;
end;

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

function earlier_filters_done(i: cmd_t; own: boolean; other: boolean): boolean;
begin
  for j: cmd_t do
    if j < i & covers(i, j, own, other) & !ctx[j].filter_done then return false; end;
  end;
  return true;
end;

-- Routes of the lookup key nest, whatever the tenant, and other routes nest
-- with none of them
function nests(j: cmd_t; i: cmd_t): boolean;
begin
  return class_of(spec[j].route) != ClassOther & class_of(spec[i].route) != ClassOther;
end;

-- Turn: the filter steps of the earlier ADDs of nesting routes
function earlier_turn_done(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & spec[j].op = OpAdd & nests(j, i) & covers(i, j, TurnWaitsOwn, TurnWaitsOther)
       & !ctx[j].filter_done then
      return false;
    end;
  end;
  return true;
end;

function earlier_writes_done(i: cmd_t): boolean;
begin
  for j: cmd_t do
    if j < i & covers(i, j, SpareWaitsOwn, SpareWaitsOther)
       & ctx[j].phase != PhaseFree & ctx[j].phase != PhaseRetired then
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

-- A short route of a tenant covers the long routes of the same tenant
function route_covers(j: cmd_t; i: cmd_t): boolean;
begin
  return spec[j].op = OpDelete & spec[i].op = OpDelete & spec[j].tenant = spec[i].tenant
         & class_of(spec[j].route) = ClassShort & class_of(spec[i].route) = ClassLong;
end;

function fenced(i: cmd_t; t: tenant_t): boolean;
begin
  if t = spec[i].tenant then return FenceOwn; end;
  return FenceOther;
end;

-- The route of an ADD is valid in the chain of its primary
function in_chain(i: cmd_t): boolean;
var p: bucket_t;
begin
  p := spec[i].bucket;
  for e: entry_t do
    if mem[p].header.valid[e] & mem[p].entry[e] = spec[i].route then return true; end;
    if mem[p].header.overflow then
      if mem[mem[p].header.pointer].header.valid[e]
         & mem[mem[p].header.pointer].entry[e] = spec[i].route then
        return true;
      end;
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
      if !found & !ctx[i].primary.header.valid[e] & ctx[i].primary.entry[e] = Dead then
        found := true; ctx[i].target := spec[i].bucket; ctx[i].slot := e;
        ctx[i].step := StepEntry;
      end;
    end;
    if ctx[i].primary.header.overflow then
      for e: entry_t do
        if !found & !ctx[i].overflow.header.valid[e] & ctx[i].overflow.entry[e] = Dead then
          found := true; ctx[i].target := ctx[i].primary.header.pointer;
          ctx[i].slot := e; ctx[i].step := StepEntry;
        end;
      end;
    end;

    -- Spare overflow bucket
    if !found & !ctx[i].primary.header.overflow & spec[i].spare_valid then
      found := true; ctx[i].target := spec[i].spare; ctx[i].slot := 0;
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

function resolved(t: tenant_t; k: cand_t): boolean;
begin
  return lookup[t].cand[k].phase = CandNone | lookup[t].cand[k].phase = CandHit
         | lookup[t].cand[k].phase = CandMiss;
end;

function is_hit(t: tenant_t; k: cand_t): boolean;
begin
  return lookup[t].cand[k].phase = CandHit;
end;

-- Start states, one per scenario

procedure empty_bucket(var b: bucket_data_t);
begin
  b.header.valid[0] := false;
  b.header.valid[1] := false;
  b.header.overflow := false;
  undefine b.header.pointer;
  b.entry[0] := Dead;
  b.entry[1] := Dead;
end;

procedure place(t: tenant_t; b: 0..BucketsPerTenant-1; e: entry_t; r: route_t);
begin
  initial[bucket_of(t, b)].header.valid[e] := true;
  initial[bucket_of(t, b)].entry[e] := route_of(t, r);
end;

procedure link(t: tenant_t; b: 0..BucketsPerTenant-1; over: bucket_t);
begin
  initial[bucket_of(t, b)].header.overflow := true;
  initial[bucket_of(t, b)].header.pointer := over;
end;

procedure no_cmd(var s: spec_t);
begin
  s.op := OpNone;
  undefine s.tenant;
  undefine s.route;
  undefine s.bucket;
  s.spare_valid := false;
  undefine s.spare;
  s.filter_valid := false;
  undefine s.filter_cand;
  undefine s.filter_bit;
  undefine s.other_bit;
  undefine s.expect;
end;

procedure cmd(var s: spec_t; op: op_t; t: tenant_t; r: route_t;
              b: 0..BucketsPerTenant-1; fv: boolean; fk: cand_t; fb: boolean);
begin
  s.op := op;
  s.tenant := t;
  s.route := route_of(t, r);
  s.bucket := bucket_of(t, b);
  s.spare_valid := false;
  undefine s.spare;
  s.filter_valid := fv;
  if fv then
    s.filter_cand := fk;
    s.filter_bit := fb;
  else
    undefine s.filter_cand;
    undefine s.filter_bit;
  end;
  undefine s.other_bit;
  s.expect := StatusOk;
end;

-- A tenant with a long route O1 and the short route Y, and no long route
-- in its filter
procedure replacement_table(t: tenant_t);
begin
  place(t, LongBucket, 0, RouteO1);
  place(t, ShortBucket, 1, RouteY);
  filter[t][0] := false;
  filter[t][1] := true;
end;

-- A tenant whose full long primary links its spare, which holds X, and
-- whose short primary is full
procedure overflow_table(t: tenant_t);
begin
  place(t, LongBucket, 0, RouteO1);
  place(t, LongBucket, 1, RouteO2);
  link(t, LongBucket, bucket_of(t, SpareBucket));
  place(t, SpareBucket, 0, RouteX);
  place(t, ShortBucket, 0, RouteO3);
  place(t, ShortBucket, 1, RouteV);
  filter[t][0] := true;
  filter[t][1] := false;
end;

-- Words as software computes them from its counting filters in command
-- order. With a shared word, the other tenant's bit is written as well.
procedure software_words();
var view: filter_t;
var t: tenant_t;
var k: cand_t;
begin
  view := filter;
  for i: cmd_t do
    if spec[i].op != OpNone & spec[i].filter_valid then
      t := spec[i].tenant;
      k := spec[i].filter_cand;
      view[t][k] := spec[i].filter_bit;
      spec[i].other_bit := view[1 - t][k];
    end;
  end;
end;

ruleset sc: FirstScenario..LastScenario do
startstate "scenario"
  for b: bucket_t do empty_bucket(initial[b]); end;
  for i: cmd_t do no_cmd(spec[i]); end;

  switch sc
  case 1:
    -- Each tenant replaces its short route by a longer one, the two
    -- replacements interleaved
    replacement_table(0);
    replacement_table(1);
    cmd(spec[1], OpAdd, 1, RouteX, LongBucket, true, 0, true);
    cmd(spec[2], OpAdd, 0, RouteX, LongBucket, true, 0, true);
    cmd(spec[3], OpDelete, 0, RouteY, ShortBucket, true, 1, false);
    cmd(spec[4], OpDelete, 1, RouteY, ShortBucket, true, 1, false);
  case 2:
    -- Each tenant empties its overflow bucket and reuses it as the spare of
    -- its short primary, the two tenants interleaved
    overflow_table(0);
    overflow_table(1);
    cmd(spec[1], OpDelete, 0, RouteX, LongBucket, true, 0, false);
    cmd(spec[2], OpDelete, 1, RouteX, LongBucket, true, 0, false);
    cmd(spec[3], OpAdd, 0, RouteY, ShortBucket, true, 1, true);
    cmd(spec[4], OpAdd, 1, RouteY, ShortBucket, true, 1, true);
    for i: 3..4 do
      spec[i].spare_valid := true;
      if SharedSpare then
        spec[i].spare := bucket_of(1 - spec[i].tenant, SpareBucket);
      else
        spec[i].spare := bucket_of(spec[i].tenant, SpareBucket);
      end;
    end;
  case 3:
    -- ADD, DELETE and ADD again of one key of tenant 0, all on one filter
    -- word, with an ADD of tenant 1 in flight
    replacement_table(0);
    replacement_table(1);
    cmd(spec[1], OpAdd, 0, RouteX, LongBucket, true, 0, true);
    cmd(spec[2], OpAdd, 1, RouteX, LongBucket, true, 0, true);
    cmd(spec[3], OpDelete, 0, RouteX, LongBucket, true, 0, false);
    cmd(spec[4], OpAdd, 0, RouteX2, LongBucket, true, 0, true);
  case 4:
    -- Tenant 0 deletes its short route and then the longer one above it,
    -- around a replacement of tenant 1
    place(0, LongBucket, 0, RouteX);
    place(0, ShortBucket, 1, RouteY);
    filter[0][0] := true;
    filter[0][1] := true;
    replacement_table(1);
    cmd(spec[1], OpDelete, 0, RouteY, ShortBucket, true, 1, false);
    cmd(spec[2], OpAdd, 1, RouteX, LongBucket, true, 0, true);
    cmd(spec[3], OpDelete, 0, RouteX, LongBucket, true, 0, false);
    cmd(spec[4], OpDelete, 1, RouteY, ShortBucket, true, 1, false);
  case 5:
    -- Tenant 0 replaces its long route by the short one above it, and
    -- tenant 1 its short route by the long one below it
    place(0, LongBucket, 0, RouteX);
    place(0, ShortBucket, 0, RouteO3);
    filter[0][0] := true;
    filter[0][1] := false;
    replacement_table(1);
    cmd(spec[1], OpAdd, 0, RouteY, ShortBucket, true, 1, true);
    cmd(spec[2], OpAdd, 1, RouteX, LongBucket, true, 0, true);
    cmd(spec[3], OpDelete, 0, RouteX, LongBucket, true, 0, false);
    cmd(spec[4], OpDelete, 1, RouteY, ShortBucket, true, 1, false);
  case 6:
    -- Tenant 0 adds a route that nests with none of its key and deletes
    -- its short route without waiting for it, around a replacement of
    -- tenant 1
    replacement_table(0);
    replacement_table(1);
    cmd(spec[1], OpAdd, 0, RouteO2, LongBucket, false, 0, false);
    cmd(spec[2], OpAdd, 1, RouteX, LongBucket, true, 0, true);
    cmd(spec[3], OpDelete, 0, RouteY, ShortBucket, true, 1, false);
    cmd(spec[4], OpDelete, 1, RouteY, ShortBucket, true, 1, false);
  end;
  software_words();

  mem := initial;
  for i: cmd_t do
    ctx[i].phase := PhaseWait;
    undefine ctx[i].step;
    undefine ctx[i].primary;
    undefine ctx[i].overflow;
    undefine ctx[i].target;
    undefine ctx[i].slot;
    ctx[i].status := StatusOk;
    ctx[i].fence_armed := false;
    for t: tenant_t do ctx[i].fence_wait[t] := false; end;
    ctx[i].filter_done := false;
    clear_write(i);
    bresp[i] := false;
  end;
  for t: tenant_t do
    lookup[t].phase := LookupIdle;
    for k: cand_t do clear_read(lookup[t].cand[k]); end;
    for i: cmd_t do lookup[t].responded[i] := false; end;
  end;
endstartstate;
end;

-- Engine

ruleset i: cmd_t do

  -- Start in command order, once no earlier command of any tenant holds
  -- the primary
  rule "start"
    spec[i].op != OpNone & ctx[i].phase = PhaseWait
    & (i = 1 | ctx[i-1].phase != PhaseWait)
    & !exists j: cmd_t do j < i & holds_lock(j) & spec[j].bucket = spec[i].bucket end
    & !exists j: cmd_t do j < i & holds_lock(j) & CoverWait & route_covers(j, i) end
  ==>
  begin
    ctx[i].phase := PhaseReadPrimary;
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
    ctx[i].overflow := mem[ctx[i].primary.header.pointer];
    decide(i);
  end;

  -- The DELETE turn. Admission and the filter test are one step here, so
  -- the empty admission cycle after the last filter write is implied.
  rule "delete turn"
    ctx[i].phase = PhaseWrite & ctx[i].step = StepClear & !ctx[i].fence_armed
    & earlier_turn_done(i)
  ==>
  begin
    ctx[i].fence_armed := true;
    for t: tenant_t do
      ctx[i].fence_wait[t] := fenced(i, t) & lookup[t].phase = LookupActive;
    end;
  end;

  rule "issue write"
    ctx[i].phase = PhaseWrite
    & (ctx[i].step != StepSpare | earlier_writes_done(i))
    & (ctx[i].step != StepClear
       | (ctx[i].fence_armed & !ctx[i].fence_wait[0] & !ctx[i].fence_wait[1]))
  ==>
  var t: bucket_t;
  var e: entry_t;
  begin
    assert !wr[i].active "second write of one context";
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
      start_write(i, spec[i].spare);
      wr[i].header_valid := true;
      wr[i].header.valid[0] := true;
      wr[i].header.valid[1] := false;
      wr[i].header.overflow := false;
      undefine wr[i].header.pointer;
      wr[i].entry_valid[0] := true;
      wr[i].entry[0] := spec[i].route;
      wr[i].entry_valid[1] := true;
      wr[i].entry[1] := Dead;
    case StepLink:
      start_write(i, spec[i].bucket);
      wr[i].header_valid := true;
      wr[i].header := ctx[i].primary.header;
      wr[i].header.overflow := true;
      wr[i].header.pointer := spec[i].spare;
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
    assert SharedSpare | bucket_owner(wr[i].bucket) = spec[i].tenant
      "command writes a bucket of another tenant";
    wr[i].pending[0] := wr[i].header_valid | wr[i].entry_valid[0];
    wr[i].pending[1] := wr[i].entry_valid[1];
    ctx[i].phase := PhaseWaitB;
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

  -- Filter step, after the last write response and the earlier steps
  rule "filter step"
    ctx[i].phase = PhaseFree & !ctx[i].filter_done
    & earlier_filters_done(i, FilterWaitsOwn, FilterWaitsOther)
  ==>
  var t: tenant_t;
  var k: cand_t;
  begin
    if ctx[i].status = StatusOk & spec[i].filter_valid then
      t := spec[i].tenant;
      k := spec[i].filter_cand;
      filter[t][k] := spec[i].filter_bit;
      if SharedWord then filter[1 - t][k] := spec[i].other_bit; end;
      if spec[i].op = OpAdd & spec[i].filter_bit then
        assert in_chain(i) "filter bit set before its route is in the bucket";
      end;
    end;
    ctx[i].filter_done := true;
  end;

  -- Responses in command order over both tenants
  rule "retire"
    ctx[i].phase = PhaseFree & ctx[i].filter_done & earlier_retired(i)
  ==>
  begin
    assert ctx[i].status = spec[i].expect "unexpected command status";
    ctx[i].phase := PhaseRetired;
    ctx[i].fence_armed := false;
    for t: tenant_t do ctx[i].fence_wait[t] := false; end;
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

-- Lookups, one of each tenant

ruleset t: tenant_t do
  rule "admit lookup"
    lookup[t].phase = LookupIdle
  ==>
  begin
    lookup[t].phase := LookupActive;
    for i: cmd_t do
      lookup[t].responded[i] := spec[i].op != OpNone & ctx[i].phase = PhaseRetired;
    end;
    for k: cand_t do
      if filter[t][k] then
        lookup[t].cand[k].phase := CandPrimary;
        start_read(lookup[t].cand[k], bucket_of(t, k));
      end;
    end;
  end;

  ruleset k: cand_t; h: half_t do
    rule "memory serves half"
      (lookup[t].cand[k].phase = CandPrimary | lookup[t].cand[k].phase = CandOverflow)
      & !lookup[t].cand[k].served[h]
    ==>
    var b: bucket_t;
    begin
      b := lookup[t].cand[k].bucket;
      if h = 0 then
        lookup[t].cand[k].data.header := mem[b].header;
        lookup[t].cand[k].data.entry[0] := mem[b].entry[0];
      else
        lookup[t].cand[k].data.entry[1] := mem[b].entry[1];
      end;
      lookup[t].cand[k].served[h] := true;
    end;
  end;

  ruleset k: cand_t do
    rule "lookup read returns"
      (lookup[t].cand[k].phase = CandPrimary | lookup[t].cand[k].phase = CandOverflow)
      & lookup[t].cand[k].served[0] & lookup[t].cand[k].served[1]
    ==>
    var found: boolean;
    var d: bucket_data_t;
    begin
      d := lookup[t].cand[k].data;
      found := false;
      for e: entry_t do
        if !found & d.header.valid[e] & matches(d.entry[e], t, k) then
          found := true;
          lookup[t].cand[k].hit := d.entry[e];
        end;
      end;
      if found then
        lookup[t].cand[k].phase := CandHit;
        undefine lookup[t].cand[k].bucket;
        undefine lookup[t].cand[k].served;
        undefine lookup[t].cand[k].data;
      elsif lookup[t].cand[k].phase = CandPrimary & d.header.overflow then
        assert SharedSpare | bucket_owner(d.header.pointer) = t
          "lookup follows a pointer to a bucket of another tenant";
        lookup[t].cand[k].phase := CandOverflow;
        start_read(lookup[t].cand[k], d.header.pointer);
      else
        clear_read(lookup[t].cand[k]);
        lookup[t].cand[k].phase := CandMiss;
      end;
    end;
  end;

  -- Decision: the longest candidate that did not miss, once every longer
  -- one has missed
  rule "decide lookup"
    lookup[t].phase = LookupActive
    & (is_hit(t, 0) | (resolved(t, 0) & resolved(t, 1)))
  ==>
  var result: content_t;
  begin
    if is_hit(t, 0) then
      result := lookup[t].cand[0].hit;
    elsif is_hit(t, 1) then
      result := lookup[t].cand[1].hit;
    else
      result := Dead;
    end;

    for i: cmd_t do
      if spec[i].op = OpDelete & lookup[t].responded[i] & result != Dead
         & key_of(result) = key_of(spec[i].route) then
        assert exists j: cmd_t do
            j > i & spec[j].op = OpAdd & key_of(spec[j].route) = key_of(result)
            & ctx[j].phase != PhaseWait
          end "lookup returned an entry deleted before it was admitted";
      end;
    end;
    assert allowed(t, result) "lookup result is not the route from before or after each update";

    lookup[t].phase := LookupDone;
    for c: cand_t do clear_read(lookup[t].cand[c]); end;
    undefine lookup[t].responded;
    for i: cmd_t do
      ctx[i].fence_wait[t] := false;
    end;
  end;
end;

-- Both sides finished
function finished(): boolean;
begin
  for t: tenant_t do
    if lookup[t].phase != LookupDone then return false; end;
  end;
  for i: cmd_t do
    if !cmd_idle(i) then return false; end;
  end;
  return true;
end;

-- Every other rule moves the state forward, so a run cannot cycle, and the
-- stuck check stands in for a liveness property: every command retires and
-- every lookup is decided. Liveness itself takes longer than the run limit.
rule "finished"
  finished()
==>
begin
end;

-- Final memory holds exactly the routes of the script, each once and under
-- its own primary

type
  count_t: array [bucket_t] of array [content_t] of 0..3;

function chain_counts(var m: array [bucket_t] of bucket_data_t): count_t;
var n: count_t;
begin
  for p: bucket_t do
    for c: content_t do n[p][c] := 0; end;
  end;
  for p: bucket_t do
    -- Spare buckets head no chain
    if p % BucketsPerTenant != SpareBucket then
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
    if spec[i].op != OpNone & spec[i].expect = StatusOk then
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

function filters_cover(): boolean;
var tab: table_t;
begin
  for t: tenant_t do
    tab := final_table(t);
    for k: cand_t do
      if tab[k] != Dead & !filter[t][k] then return false; end;
    end;
  end;
  return true;
end;

invariant "final buckets hold the routes of the script"
  finished() -> final_ok();

invariant "every route of the final tables has its filter bit"
  finished() -> filters_cover();
