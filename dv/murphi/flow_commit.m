-- Flow table command engine: prefetch, in-order commit, replay and removals

const
  NumCmds: 3;
  NumRemovals: 1;
  NumKeys: 3;
  NumWays: 2;
  NumSlots: 2;
  QueueDepth: 2;
  LogDepth: 2;
  PipeDepth: 2;
  AgeDepth: 2;
  MaxMoves: 2;
  MaxNodes: 4;
  MaxWrites: 3;

  -- Starting tables: 0 empty, 1 keys 1 and 2 in key 3's candidates
  FirstTable: 0;
  LastTable: 1;

  -- Keys of the first command, so that a run can be split
  FirstKey: 1;
  LastKey: 3;

  -- Commands available to the scripts
  WithUpdate: true;

  -- A commit checks its pass against the write log and replays a stale one
  Replay: true;

  -- A pass older than the log window counts as stale
  WindowCheck: true;

  -- A removal checks for writes since the sweeper's read, not only since its
  -- own pass
  RemovalSinceSweep: true;

  -- The next commit waits until the writes of the one before are issued
  CommitWaitsWrites: true;

  -- A command or removal that waits for its own stream does not hold the
  -- turn, so the other one commits meanwhile
  TurnSkipsBlocked: true;

  -- A stream that holds an earlier response or event from the start and
  -- never takes it
  ResponsesHeld: false;
  EventsHeld: false;

type
  key_t: 0..NumKeys;
  real_key_t: 1..NumKeys;
  way_t: 0..NumWays-1;
  slot_t: 0..NumSlots-1;
  cmd_t: 1..NumCmds;
  cmd_count_t: 0..NumCmds;
  node_t: 1..MaxNodes;
  node_count_t: 0..MaxNodes;
  parent_t: 0..MaxNodes;
  level_t: 0..MaxMoves;
  since_t: 0..LogDepth+1;
  rem_count_t: 0..NumRemovals;

  op_t: enum { OpInsert, OpUpdate, OpDelete };
  pass_state_t: enum { PassNone, PassIssued, PassHave };
  kind_t: enum { KindPassKey, KindPassLoc, KindWrite };
  owner_t: enum { OwnCmd, OwnNode, OwnRemoval };
  age_op_t: enum { AgeFresh, AgeCopy, AgeClear };

  contents_t: array [way_t] of key_t;

  cmd_rec_t: record
    op: op_t;
    key: real_key_t;
    accepted: boolean;
    committed: boolean;
    pass: pass_state_t;
    since: since_t;
    seen: contents_t;
  end;

  node_rec_t: record
    way: way_t;
    slot: slot_t;
    key: real_key_t;
    parent: parent_t;
    level: level_t;
    pass: pass_state_t;
    since: since_t;
    seen: contents_t;
  end;

  write_rec_t: record
    way: way_t;
    slot: slot_t;
    key: key_t;
    op: age_op_t;
    src_way: way_t;
    src_slot: slot_t;
    -- Ghost: the key that becomes present or absent when this write lands
    lands: key_t;
    lands_present: boolean;
  end;

  pipe_rec_t: record
    kind: kind_t;
    owner: owner_t;
    id: cmd_t;
    node: node_t;
    epoch: boolean;
    key: real_key_t;
    write: write_rec_t;
  end;

  log_rec_t: record
    valid: boolean;
    way: way_t;
    slot: slot_t;
  end;

  -- Age entry with a ghost copy of the key it was written for
  age_rec_t: record
    valid: boolean;
    key: key_t;
  end;

var
  cmd: array [cmd_t] of cmd_rec_t;
  next_accept: cmd_count_t;
  last_commit: cmd_count_t;
  rr_removal: boolean;

  table: array [way_t] of array [slot_t] of key_t;
  age: array [way_t] of array [slot_t] of age_rec_t;
  present: array [real_key_t] of boolean;
  spec: array [real_key_t] of boolean;

  pipe: array [0..PipeDepth-1] of pipe_rec_t;
  pipe_count: 0..PipeDepth;
  age_queue: array [0..AgeDepth-1] of write_rec_t;
  age_count: 0..AgeDepth;
  write_log: array [0..LogDepth-1] of log_rec_t;

  outbox: array [0..MaxWrites-1] of write_rec_t;
  outbox_count: 0..MaxWrites;

  search_active: boolean;
  search_id: cmd_t;
  search_epoch: boolean;
  node: array [node_t] of node_rec_t;
  node_count: node_count_t;
  node_next: node_count_t;

  rem_valid: boolean;
  rem_way: way_t;
  rem_slot: slot_t;
  rem_since: since_t;
  rem_ghost: real_key_t;
  rem_pass: pass_state_t;
  rem_pass_since: since_t;
  rem_seen: key_t;
  removals_made: rem_count_t;
  removals_done: rem_count_t;

  rsp_full: boolean;
  event_full: boolean;

-- Candidates: keys 1 and 2 share both slot 0s, keys 2 and 3 share both
-- candidates, so two inserts fill key 3's candidates and a third needs a move
function cand(k: real_key_t; w: way_t): slot_t;
begin
  if w = 0 then return 0; end;
  if k = 1 then return 0; end;
  return 1;
end;

function is_free_to_commit(): boolean;
begin
  return !CommitWaitsWrites | outbox_count = 0;
end;

function count_of(k: real_key_t): 0..NumWays*NumSlots;
var n: 0..NumWays*NumSlots;
begin
  n := 0;
  for w: way_t do
    for s: slot_t do
      if table[w][s] = k then n := n + 1; end;
    end;
  end;
  return n;
end;

function writes_in_flight(): boolean;
begin
  if outbox_count > 0 | age_count > 0 then return true; end;
  for p: 0..PipeDepth-1 do
    if p < pipe_count & pipe[p].kind = KindWrite then return true; end;
  end;
  return false;
end;

function queued(): cmd_count_t;
var n: cmd_count_t;
begin
  n := 0;
  for c: cmd_t do
    if cmd[c].accepted & !cmd[c].committed then n := n + 1; end;
  end;
  return n;
end;

function head(): cmd_count_t;
begin
  for c: cmd_t do
    if cmd[c].accepted & !cmd[c].committed then return c; end;
  end;
  return 0;
end;

-- A pass is stale when a write issued after it hit one of the slots it read
function stale_key(k: real_key_t; since: since_t): boolean;
begin
  if !Replay then return false; end;
  if since > LogDepth then return WindowCheck; end;
  for e: 0..LogDepth-1 do
    if e < since & write_log[e].valid & write_log[e].slot = cand(k, write_log[e].way) then
      return true;
    end;
  end;
  return false;
end;

function written_since(w: way_t; s: slot_t; since: since_t): boolean;
begin
  if since > LogDepth then return WindowCheck; end;
  for e: 0..LogDepth-1 do
    if e < since & write_log[e].valid & write_log[e].way = w & write_log[e].slot = s then
      return true;
    end;
  end;
  return false;
end;

function sat(n: since_t): since_t;
begin
  if n > LogDepth then return n; end;
  return n + 1;
end;

procedure push_pipe(r: pipe_rec_t);
begin
  pipe[pipe_count] := r;
  pipe_count := pipe_count + 1;
end;

procedure push_write(w: write_rec_t);
begin
  outbox[outbox_count] := w;
  outbox_count := outbox_count + 1;
end;

procedure commit_cmd(c: cmd_t);
begin
  assert c = last_commit + 1 "command commits out of order";
  assert !cmd[c].committed "command commits twice";
  assert !rsp_full "commit without room for its response";
  cmd[c].committed := true;
  undefine cmd[c].pass;
  undefine cmd[c].since;
  undefine cmd[c].seen;
  last_commit := c;
  rsp_full := true;
  rr_removal := true;
end;

procedure new_write(way: way_t; slot: slot_t; k: key_t; op: age_op_t;
                    src_way: way_t; src_slot: slot_t; lands: key_t;
                    lands_present: boolean);
var w: write_rec_t;
begin
  w.way := way;
  w.slot := slot;
  w.key := k;
  w.op := op;
  w.src_way := src_way;
  w.src_slot := src_slot;
  w.lands := lands;
  w.lands_present := lands_present;
  push_write(w);
end;

procedure add_node(way: way_t; slot: slot_t; k: real_key_t; parent: parent_t; level: level_t);
begin
  node_count := node_count + 1;
  node[node_count].way := way;
  node[node_count].slot := slot;
  node[node_count].key := k;
  node[node_count].parent := parent;
  node[node_count].level := level;
  node[node_count].pass := PassNone;
  node[node_count].since := 0;
  undefine node[node_count].seen;
end;

-- Passes of a finished search may still be in the pipe. Their results are
-- recognised by the search epoch in the pass tag and dropped.
procedure end_search();
begin
  search_active := false;
  search_epoch := !search_epoch;
  undefine search_id;
  for n: node_t do undefine node[n]; end;
  node_count := 0;
  node_next := 0;
end;

-- Node n, its own slot or an ancestor's slot
function on_chain(n: node_t; w: way_t; s: slot_t): boolean;
var p: parent_t;
begin
  p := n;
  while p != 0 do
    if node[p].way = w & node[p].slot = s then return true; end;
    p := node[p].parent;
  end;
  return false;
end;

ruleset o1: op_t; o2: op_t; o3: op_t; k1: FirstKey..LastKey; k2: real_key_t; k3: real_key_t;
        start_table: FirstTable..LastTable do
startstate "script"
  for c: cmd_t do
    cmd[c].accepted := false;
    cmd[c].committed := false;
    undefine cmd[c].pass;
    undefine cmd[c].since;
    undefine cmd[c].seen;
  end;
  cmd[1].op := o1;
  cmd[1].key := k1;
  cmd[2].op := o2;
  cmd[2].key := k2;
  cmd[3].op := o3;
  cmd[3].key := k3;
  next_accept := 1;
  last_commit := 0;
  rr_removal := false;

  -- Empty, or keys 1 and 2 already in key 3's candidates
  for w: way_t do
    for s: slot_t do
      table[w][s] := 0;
      age[w][s].valid := false;
      undefine age[w][s].key;
    end;
  end;
  for k: real_key_t do
    present[k] := false;
    spec[k] := false;
  end;
  if start_table = 1 then
    table[0][0] := 1;
    table[1][1] := 2;
    age[0][0].valid := true;
    age[0][0].key := 1;
    age[1][1].valid := true;
    age[1][1].key := 2;
    present[1] := true;
    present[2] := true;
    spec[1] := true;
    spec[2] := true;
  end;

  for p: 0..PipeDepth-1 do undefine pipe[p]; end;
  pipe_count := 0;
  for a: 0..AgeDepth-1 do undefine age_queue[a]; end;
  age_count := 0;
  for e: 0..LogDepth-1 do
    write_log[e].valid := false;
    undefine write_log[e].way;
    undefine write_log[e].slot;
  end;
  for b: 0..MaxWrites-1 do undefine outbox[b]; end;
  outbox_count := 0;

  search_active := false;
  undefine search_id;
  search_epoch := false;
  for n: node_t do undefine node[n]; end;
  node_count := 0;
  node_next := 0;

  rem_valid := false;
  undefine rem_way;
  undefine rem_slot;
  undefine rem_since;
  undefine rem_ghost;
  undefine rem_pass;
  undefine rem_pass_since;
  undefine rem_seen;
  removals_made := 0;
  removals_done := 0;

  rsp_full := ResponsesHeld;
  event_full := EventsHeld;
endstartstate;
end;

-- Intake
rule "accept command"
  next_accept != 0 & queued() < QueueDepth
  & (WithUpdate | cmd[next_accept].op != OpUpdate)
==>
begin
  cmd[next_accept].accepted := true;
  cmd[next_accept].pass := PassNone;
  cmd[next_accept].since := 0;
  if next_accept = NumCmds then
    next_accept := 0;
  else
    next_accept := next_accept + 1;
  end;
end;

-- Slot issue: prefetch and replay passes, search passes, removal passes and
-- writes, in any order admission lets them through
ruleset c: cmd_t do
rule "issue command pass"
  cmd[c].accepted & !cmd[c].committed & cmd[c].pass = PassNone & pipe_count < PipeDepth
==>
var r: pipe_rec_t;
begin
  undefine r;
  r.kind := KindPassKey;
  r.owner := OwnCmd;
  r.id := c;
  r.key := cmd[c].key;
  push_pipe(r);
  cmd[c].pass := PassIssued;
  cmd[c].since := 0;
end;
end;

ruleset n: node_t do
rule "issue search pass"
  search_active & n <= node_count & node[n].pass = PassNone & pipe_count < PipeDepth
==>
var r: pipe_rec_t;
begin
  undefine r;
  r.kind := KindPassKey;
  r.owner := OwnNode;
  r.node := n;
  r.epoch := search_epoch;
  r.key := node[n].key;
  push_pipe(r);
  node[n].pass := PassIssued;
  node[n].since := 0;
end;
end;

rule "issue removal pass"
  rem_valid & rem_pass = PassNone & pipe_count < PipeDepth
==>
var r: pipe_rec_t;
begin
  undefine r;
  r.kind := KindPassLoc;
  r.owner := OwnRemoval;
  push_pipe(r);
  rem_pass := PassIssued;
  if !RemovalSinceSweep then
    rem_pass_since := 0;
  end;
end;

-- Writes leave in order; each one enters the log and ages every pass and
-- removal in flight
rule "issue write"
  outbox_count > 0 & pipe_count < PipeDepth
==>
var r: pipe_rec_t;
begin
  undefine r;
  r.kind := KindWrite;
  r.write := outbox[0];
  push_pipe(r);
  for b: 0..MaxWrites-2 do
    outbox[b] := outbox[b + 1];
  end;
  undefine outbox[MaxWrites - 1];
  outbox_count := outbox_count - 1;

  for e: 0..LogDepth-2 do
    write_log[LogDepth - 1 - e] := write_log[LogDepth - 2 - e];
  end;
  write_log[0].valid := true;
  write_log[0].way := r.write.way;
  write_log[0].slot := r.write.slot;

  for c: cmd_t do
    if cmd[c].accepted & !cmd[c].committed & cmd[c].pass != PassNone then
      cmd[c].since := sat(cmd[c].since);
    end;
  end;
  for n: node_t do
    if n <= node_count & node[n].pass != PassNone then
      node[n].since := sat(node[n].since);
    end;
  end;
  if rem_valid then
    rem_since := sat(rem_since);
    if !RemovalSinceSweep & rem_pass != PassNone then
      rem_pass_since := sat(rem_pass_since);
    end;
  end;
end;

-- RAM stage: the head slot reads or writes all ways at once. A pass result
-- goes straight to its owner, which must be waiting for it.
rule "table"
  pipe_count > 0 & (pipe[0].kind != KindWrite | age_count < AgeDepth)
==>
var r: pipe_rec_t;
var seen: contents_t;
begin
  r := pipe[0];
  for p: 0..PipeDepth-2 do
    pipe[p] := pipe[p + 1];
  end;
  undefine pipe[PipeDepth - 1];
  pipe_count := pipe_count - 1;

  switch r.kind
  case KindPassKey:
    for w: way_t do
      seen[w] := table[w][cand(r.key, w)];
    end;
    if r.owner = OwnCmd then
      assert cmd[r.id].accepted & !cmd[r.id].committed & cmd[r.id].pass = PassIssued
        "pass result the command does not expect";
      cmd[r.id].pass := PassHave;
      cmd[r.id].seen := seen;
    elsif r.epoch = search_epoch then
      assert search_active & r.node <= node_count & node[r.node].pass = PassIssued
        "pass result the search does not expect";
      node[r.node].pass := PassHave;
      node[r.node].seen := seen;
    end;
  case KindPassLoc:
    assert rem_valid & rem_pass = PassIssued "location pass the removal does not expect";
    rem_pass := PassHave;
    rem_seen := table[rem_way][rem_slot];
  case KindWrite:
    table[r.write.way][r.write.slot] := r.write.key;
    if r.write.lands != 0 then
      present[r.write.lands] := r.write.lands_present;
    end;
    age_queue[age_count] := r.write;
    age_count := age_count + 1;
  end;
end;

-- Age stage, behind the RAM stage in the same order
rule "age"
  age_count > 0
==>
var a: write_rec_t;
begin
  a := age_queue[0];
  for q: 0..AgeDepth-2 do
    age_queue[q] := age_queue[q + 1];
  end;
  undefine age_queue[AgeDepth - 1];
  age_count := age_count - 1;
  switch a.op
  case AgeFresh:
    age[a.way][a.slot].valid := true;
    age[a.way][a.slot].key := a.key;
  case AgeCopy:
    age[a.way][a.slot] := age[a.src_way][a.src_slot];
  case AgeClear:
    age[a.way][a.slot].valid := false;
    undefine age[a.way][a.slot].key;
  end;
end;

-- Sweeper: any valid age entry may reach its limit. Its write_seq covers the
-- writes applied to the age RAM, so every write still in the pipe or the age
-- stage counts as later.
ruleset w: way_t; s: slot_t do
rule "sweeper removal"
  age[w][s].valid & !rem_valid & removals_made < NumRemovals
==>
var since: 0..PipeDepth+AgeDepth;
begin
  since := age_count;
  for p: 0..PipeDepth-1 do
    if p < pipe_count & pipe[p].kind = KindWrite then since := since + 1; end;
  end;
  rem_valid := true;
  rem_way := w;
  rem_slot := s;
  if since > LogDepth then
    rem_since := LogDepth + 1;
  else
    rem_since := since;
  end;
  rem_ghost := age[w][s].key;
  rem_pass := PassNone;
  removals_made := removals_made + 1;
end;
end;

-- Commits that could be made now
function command_can(): boolean;
begin
  return head() != 0 & !search_active & is_free_to_commit() & !rsp_full
    & cmd[head()].pass = PassHave;
end;

function removal_dropped(): boolean;
begin
  if rem_seen = 0 then return true; end;
  if RemovalSinceSweep then
    return written_since(rem_way, rem_slot, rem_since);
  end;
  return written_since(rem_way, rem_slot, rem_pass_since);
end;

function removal_can(): boolean;
begin
  return rem_valid & rem_pass = PassHave & is_free_to_commit() & !search_active
    & (removal_dropped() | !event_full);
end;

-- Turns when both can commit. A removal that will be dropped leaves without
-- the turn. Without TurnSkipsBlocked a waiting removal holds the turn while
-- it waits for event space, and the head command while it waits for
-- response space.
function command_turn(): boolean;
begin
  if TurnSkipsBlocked then
    return !removal_can() | removal_dropped() | !rr_removal;
  end;
  return !rem_valid | !rr_removal;
end;

function removal_turn(): boolean;
begin
  if TurnSkipsBlocked then
    return removal_dropped() | !command_can() | rr_removal;
  end;
  return head() = 0 | rr_removal;
end;

-- Commit of the head command, taking its turn against the removal
rule "commit command"
  command_can() & command_turn()
==>
var c: cmd_t;
var k: real_key_t;
var hit: boolean;
var hit_way: way_t;
var free: boolean;
var free_way: way_t;
begin
  c := head();
  k := cmd[c].key;

  if stale_key(k, cmd[c].since) then
    cmd[c].pass := PassNone;
    cmd[c].since := 0;
  else
    hit := false;
    free := false;
    undefine hit_way;
    undefine free_way;
    for w: way_t do
      if !hit & cmd[c].seen[w] = k then
        hit := true;
        hit_way := w;
      end;
    end;
    for w: way_t do
      if !free & cmd[c].seen[w] = 0 then
        free := true;
        free_way := w;
      end;
    end;

    switch cmd[c].op
    case OpInsert:
      if hit then
        assert spec[k] "INSERT answered EXISTS for an absent key";
        commit_cmd(c);
      else
        assert !spec[k] "INSERT of a present key went ahead";
        if free then
          new_write(free_way, cand(k, free_way), k, AgeFresh, free_way, cand(k, free_way),
                    k, true);
          spec[k] := true;
          commit_cmd(c);
        else
          -- Level 1: the candidates' occupants in way order
          search_active := true;
          search_id := c;
          for w: way_t do
            add_node(w, cand(k, w), cmd[c].seen[w], 0, 1);
          end;
          node_next := 1;
        end;
      end;
    case OpUpdate:
      if hit then
        assert spec[k] "UPDATE found an absent key";
        new_write(hit_way, cand(k, hit_way), k, AgeCopy, hit_way, cand(k, hit_way), 0, true);
      else
        assert !spec[k] "UPDATE missed a present key";
      end;
      commit_cmd(c);
    case OpDelete:
      if hit then
        assert spec[k] "DELETE found an absent key";
        new_write(hit_way, cand(k, hit_way), 0, AgeClear, hit_way, cand(k, hit_way), k, false);
        spec[k] := false;
      else
        assert !spec[k] "DELETE missed a present key";
      end;
      commit_cmd(c);
    end;
  end;
end;

-- Search: nodes are processed in order as their pass results arrive
rule "search step"
  search_active & node_next <= node_count & node[node_next].pass = PassHave
==>
var n: node_t;
var k: real_key_t;
var found: boolean;
var free_way: way_t;
var free_slot: slot_t;
var p: parent_t;
var src_way: way_t;
var src_slot: slot_t;
var c: cmd_t;
var occupant: key_t;
begin
  n := node_next;
  k := node[n].key;
  found := false;
  undefine free_way;
  undefine free_slot;
  assert node[n].since = 0 "search pass saw a write during the search";
  assert node[n].seen[node[n].way] = k "search node no longer holds its key";

  for w: way_t do
    if !found & w != node[n].way & !on_chain(n, w, cand(k, w)) then
      occupant := node[n].seen[w];
      if occupant = 0 then
        found := true;
        free_way := w;
        free_slot := cand(k, w);
      elsif node[n].level < MaxMoves then
        add_node(w, cand(k, w), occupant, n, node[n].level + 1);
      end;
    end;
  end;

  c := search_id;
  if found then
    -- Moves from the free end: each occupant into the slot ahead, then the
    -- new key into the level-1 slot
    p := n;
    src_way := free_way;
    src_slot := free_slot;
    while p != 0 do
      new_write(src_way, src_slot, node[p].key, AgeCopy, node[p].way, node[p].slot, 0, true);
      src_way := node[p].way;
      src_slot := node[p].slot;
      p := node[p].parent;
    end;
    new_write(src_way, src_slot, cmd[c].key, AgeFresh, src_way, src_slot, cmd[c].key, true);
    spec[cmd[c].key] := true;
    end_search();
    commit_cmd(c);
  elsif n = node_count then
    end_search();
    commit_cmd(c);
  else
    node_next := node_next + 1;
  end;
end;

-- Commit of a removal: dropped when its slot was written after the
-- sweeper's read, otherwise cleared and reported
rule "commit removal"
  removal_can() & removal_turn()
==>
begin
  if !removal_dropped() then
    assert rem_seen = rem_ghost "removal of an entry the sweeper did not see";
    assert spec[rem_ghost] "removal of an absent key";
    new_write(rem_way, rem_slot, 0, AgeClear, rem_way, rem_slot, rem_ghost, false);
    spec[rem_ghost] := false;
    event_full := true;
    rr_removal := false;
  end;
  rem_valid := false;
  undefine rem_way;
  undefine rem_slot;
  undefine rem_since;
  undefine rem_ghost;
  undefine rem_pass;
  undefine rem_pass_since;
  undefine rem_seen;
  removals_done := removals_done + 1;
end;

-- Streams drained by the environment
rule "response taken"
  rsp_full & !ResponsesHeld
==>
begin
  rsp_full := false;
end;

rule "event taken"
  event_full & !EventsHeld
==>
begin
  event_full := false;
end;

rule "finished"
  (ResponsesHeld | (next_accept = 0 & head() = 0 & !rsp_full))
  & (EventsHeld | (!rem_valid & !event_full))
  & pipe_count = 0 & age_count = 0 & outbox_count = 0
==>
begin
end;

liveness "every command commits"
  ResponsesHeld | EventsHeld | (next_accept = 0 & head() = 0 & !rem_valid & outbox_count = 0);

-- A held stream stops only its own side
liveness "commands commit while events are held"
  !EventsHeld | (next_accept = 0 & head() = 0 & outbox_count = 0);

liveness "the removal commits while responses are held"
  !ResponsesHeld | !rem_valid;

-- A lookup reads every way in one RAM-stage cycle, so it misses a present
-- key only if some state lacks the key
invariant "a present key is in the table"
  forall k: real_key_t do present[k] -> count_of(k) >= 1 end;

invariant "a key sits in two slots only during a move"
  forall k: real_key_t do count_of(k) <= 2 & (count_of(k) = 2 -> writes_in_flight()) end;

invariant "quiet table matches the committed keys"
  writes_in_flight() | search_active
  | forall k: real_key_t do (spec[k] -> count_of(k) = 1) & (!spec[k] -> count_of(k) = 0) end;

invariant "commits in order"
  forall c: cmd_t do cmd[c].committed -> c <= last_commit end;
