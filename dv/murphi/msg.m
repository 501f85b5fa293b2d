-- Message model of the mesh, slice tables and AXI, one message per step.

const
  FIX_DR1: true;      -- commit rechecks that the MSHR still holds the line
  FIX_DR2: true;      -- an R beat claims its MSHR before the targets are read

  NUM_LINES: 3;       -- lines 0 and 1 share set 0, the last line sits in set 1
  NUM_SETS: 2;
  NUM_WAYS: 1;
  NUM_MSHRS: 2;
  NUM_TARGETS: 2;
  NUM_WB: 1;
  NUM_TRACKERS: 2;
  NUM_ENTRIES: 2;
  NUM_TXNS: 2;        -- mesh transaction IDs in flight
  NUM_VALUES: 2;      -- data values, NUM_VALUES itself encodes poison

type
  line_t: 0..NUM_LINES-1;
  set_t: 0..NUM_SETS-1;
  way_t: 0..NUM_WAYS-1;
  mshr_t: 0..NUM_MSHRS-1;
  mshr_count_t: 0..NUM_MSHRS;
  target_t: 0..NUM_TARGETS-1;
  target_count_t: 0..NUM_TARGETS;
  tracker_t: 0..NUM_TRACKERS-1;
  tracker_count_t: 0..NUM_TRACKERS;
  wb_count_t: 0..NUM_WB;
  entry_t: 0..NUM_ENTRIES-1;
  entry_count_t: 0..NUM_ENTRIES;
  txn_t: scalarset(NUM_TXNS);
  value_t: 0..NUM_VALUES;

  op_t: enum { READ, WRITE };
  txn_state_t: enum { X_IDLE, X_SENT, X_ANSWERED };
  wait_t: enum { NO_WAIT, WAIT_MSHR, WAIT_TRACKER, WAIT_ANY_MSHR, WAIT_ANY_WB };
  mshr_state_t: enum { M_FREE, M_PENDING, M_DRAINING };
  tracker_state_t: enum { T_FREE, T_DATA, T_RESP };

  -- requester side of one transaction ID
  txn_rec: record
    state: txn_state_t;
    op: op_t;
    line: line_t;
    data: value_t;            -- write data, then expected read data
    data_sent: boolean;       -- write-data flit sent
    rsp_valid: boolean;       -- response flit in the channel
    rsp_error: boolean;
    rsp_data: value_t;
  end;

  entry_rec: record
    txn: txn_t;
    has_data: boolean;
    wait: wait_t;
    wait_mshr: mshr_t;
    wait_tracker: tracker_t;
    in_pipe: boolean;
  end;

  -- an operation between its P1 lookup and its P3 commit
  op_rec: record
    valid: boolean;
    txn: txn_t;
    mshr_hit: boolean;
    mshr: mshr_t;
    tracker_hit: boolean;
    tracker: tracker_t;
  end;

  way_rec: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    data: value_t;
  end;

  target_rec: record
    txn: txn_t;
    op: op_t;
    data: value_t;
  end;

  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    bypass: boolean;
    way: way_t;
    count: target_count_t;
    targets: array [target_t] of target_rec;
    r_error: boolean;
    walked: target_count_t;   -- targets answered so far
    snapshot: target_count_t; -- count read without the DR-2 fix
    data: value_t;            -- merged line
    wrote: boolean;
  end;

  tracker_rec: record
    state: tracker_state_t;
    line: line_t;
    data: value_t;
    b_valid: boolean;         -- B response in the channel
  end;

var
  txns: array [txn_t] of txn_rec;
  entries: array [entry_t] of entry_rec;
  entry_count: entry_count_t;
  ops: array [set_t] of op_rec;
  ways: array [set_t] of array [way_t] of way_rec;
  mshrs: array [mshr_t] of mshr_rec;
  trackers: array [tracker_t] of tracker_rec;
  hold_mshr: boolean;
  hold_wb: boolean;
  memory: array [line_t] of value_t;
  latest: array [line_t] of value_t;

-- HELPERS

function set_of(l: line_t): set_t;
begin
  if l = NUM_LINES - 1 then
    return 1;
  end;
  return 0;
end;

function next_value(v: value_t): value_t;
begin
  if v >= NUM_VALUES - 1 then
    return 0;
  end;
  return v + 1;
end;

function entry_of(x: txn_t): entry_t;
begin
  for i: entry_t do
    if i < entry_count & entries[i].txn = x then
      return i;
    end;
  end;
  error "transaction not in the request table";
end;

function mshr_busy(l: line_t): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != M_FREE & mshrs[m].line = l end;
end;

function tracker_busy(l: line_t): boolean;
begin
  return exists t: tracker_t do trackers[t].state != T_FREE & trackers[t].line = l end;
end;

function way_reserved(st: set_t; w: way_t): boolean;
begin
  return exists m: mshr_t do
    mshrs[m].state != M_FREE & !mshrs[m].bypass
      & set_of(mshrs[m].line) = st & mshrs[m].way = w
  end;
end;

function free_mshrs(oldest: boolean): mshr_count_t;
var n: mshr_count_t;
begin
  n := 0;
  for i: mshr_t do
    if mshrs[i].state = M_FREE then n := n + 1; end;
  end;
  if hold_mshr & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

function free_wb(oldest: boolean): wb_count_t;
var n: 0..NUM_TRACKERS;
begin
  n := 0;
  for i: tracker_t do
    if trackers[i].state = T_DATA then n := n + 1; end;
  end;
  assert n <= NUM_WB "write-back buffer overflow";
  n := NUM_WB - n;
  if hold_wb & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

function free_trackers(oldest: boolean): tracker_count_t;
var n: tracker_count_t;
begin
  n := 0;
  for i: tracker_t do
    if trackers[i].state = T_FREE then n := n + 1; end;
  end;
  if hold_wb & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

function wait_met(e: entry_t): boolean;
var r: entry_rec;
begin
  r := entries[e];
  switch r.wait
  case NO_WAIT:
    return true;
  case WAIT_MSHR:
    return mshrs[r.wait_mshr].state = M_FREE
         | mshrs[r.wait_mshr].line != txns[r.txn].line;
  case WAIT_TRACKER:
    return trackers[r.wait_tracker].state = T_FREE;
  case WAIT_ANY_MSHR:
    return free_mshrs(e = 0) > 0;
  case WAIT_ANY_WB:
    return free_wb(e = 0) > 0 & free_trackers(e = 0) > 0;
  end;
  return false;
end;

procedure send_response(x: txn_t; is_error: boolean; v: value_t);
begin
  assert txns[x].state = X_SENT & !txns[x].rsp_valid "second response to one request";
  txns[x].state := X_ANSWERED;
  txns[x].rsp_valid := true;
  txns[x].rsp_error := is_error;
  if txns[x].op = READ then
    txns[x].rsp_data := v;
  else
    txns[x].rsp_data := 0;
  end;
end;

procedure remove_entry(e: entry_t);
begin
  for i: entry_t do
    if i >= e & i + 1 < NUM_ENTRIES then
      entries[i] := entries[i + 1];
    end;
  end;
  undefine entries[NUM_ENTRIES - 1];
  entry_count := entry_count - 1;
end;

procedure retry(e: entry_t; w: wait_t);
begin
  entries[e].wait := w;
  entries[e].in_pipe := false;
  if w = WAIT_ANY_MSHR & e = 0 then hold_mshr := true; end;
  if w = WAIT_ANY_WB & e = 0 then hold_wb := true; end;
  if wait_met(e) then
    entries[e].wait := NO_WAIT;
  end;
  if entries[e].wait != WAIT_MSHR then undefine entries[e].wait_mshr; end;
  if entries[e].wait != WAIT_TRACKER then undefine entries[e].wait_tracker; end;
end;

procedure commit_done(e: entry_t);
var l: line_t;
begin
  l := txns[entries[e].txn].line;
  assert !exists j: entry_t do j < e & txns[entries[j].txn].line = l end
    "commit overtakes an older entry of the same line";
  if e = 0 then
    hold_mshr := false;
    hold_wb := false;
  end;
  remove_entry(e);
end;

function alloc_mshr(): mshr_t;
begin
  for i: mshr_t do
    if mshrs[i].state = M_FREE then return i; end;
  end;
  error "no free MSHR";
end;

function alloc_tracker(): tracker_t;
begin
  for i: tracker_t do
    if trackers[i].state = T_FREE then return i; end;
  end;
  error "no free tracker entry";
end;

procedure new_mshr(m: mshr_t; l: line_t; bypass: boolean; w: way_t; x: txn_t);
begin
  undefine mshrs[m];
  mshrs[m].state := M_PENDING;
  mshrs[m].line := l;
  mshrs[m].bypass := bypass;
  if !bypass then mshrs[m].way := w; end;
  mshrs[m].count := 1;
  mshrs[m].targets[0].txn := x;
  mshrs[m].targets[0].op := txns[x].op;
  mshrs[m].targets[0].data := txns[x].data;
end;

procedure new_tracker(t: tracker_t; l: line_t; v: value_t);
begin
  trackers[t].state := T_DATA;
  trackers[t].line := l;
  trackers[t].data := v;
  trackers[t].b_valid := false;
end;

-- MESH REQUESTER

ruleset x: txn_t; l: line_t; o: op_t do
rule "mesh sends a request"
  txns[x].state = X_IDLE & entry_count < NUM_ENTRIES
  & (o = WRITE -> l != NUM_LINES - 1)
==>
var v: value_t;
begin
  -- each write takes the value after the latest one accepted for its line
  v := latest[l];
  for i: entry_t do
    if i < entry_count & txns[entries[i].txn].line = l
       & txns[entries[i].txn].op = WRITE then
      v := txns[entries[i].txn].data;
    end;
  end;
  txns[x].state := X_SENT;
  txns[x].op := o;
  txns[x].line := l;
  txns[x].rsp_valid := false;
  if o = WRITE then
    txns[x].data := next_value(v);
    txns[x].data_sent := false;
  end;
  entries[entry_count].txn := x;
  entries[entry_count].has_data := o = READ;
  entries[entry_count].wait := NO_WAIT;
  entries[entry_count].in_pipe := false;
  entry_count := entry_count + 1;
end;
end;

-- Write-data flits go in request order.
ruleset x: txn_t do
rule "mesh sends write data"
  txns[x].state = X_SENT & txns[x].op = WRITE & !txns[x].data_sent
  & !exists y: txn_t do y != x & txns[y].state = X_SENT & txns[y].op = WRITE
        & !txns[y].data_sent & entry_of(y) < entry_of(x) end
==>
var e: entry_t;
begin
  txns[x].data_sent := true;
  e := entry_of(x);
  assert txns[entries[e].txn].op = WRITE & !entries[e].has_data
    "write-data flit with no write waiting for it";
  entries[e].has_data := true;
end;
end;

ruleset x: txn_t do
rule "mesh takes a response"
  txns[x].rsp_valid
==>
begin
  assert txns[x].state = X_ANSWERED "response to a transaction not in flight";
  if txns[x].op = READ & !txns[x].rsp_error then
    assert txns[x].rsp_data = txns[x].data "read returns stale data";
  end;
  undefine txns[x];
  txns[x].state := X_IDLE;
  txns[x].rsp_valid := false;
end;
end;

-- TAG PIPELINE, P1 LOOKUP
-- The set interlock allows one operation per set between lookup and commit.

ruleset e: entry_t do
rule "P1 lookup"
  e < entry_count & !entries[e].in_pipe & entries[e].has_data & wait_met(e)
  & !exists j: entry_t do j < e & txns[entries[j].txn].line = txns[entries[e].txn].line end
  & !ops[set_of(txns[entries[e].txn].line)].valid
==>
var l: line_t; st: set_t;
begin
  l := txns[entries[e].txn].line;
  st := set_of(l);
  entries[e].in_pipe := true;
  entries[e].wait := NO_WAIT;
  undefine entries[e].wait_mshr;
  undefine entries[e].wait_tracker;
  ops[st].valid := true;
  ops[st].txn := entries[e].txn;
  ops[st].mshr_hit := false;
  ops[st].tracker_hit := false;
  for m: mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      ops[st].mshr_hit := true;
      ops[st].mshr := m;
    end;
  end;
  for t: tracker_t do
    if trackers[t].state != T_FREE & trackers[t].line = l then
      ops[st].tracker_hit := true;
      ops[st].tracker := t;
    end;
  end;
end;
end;

-- TAG PIPELINE, P3 COMMIT OR RETRY

ruleset st: set_t; victim: way_t do
rule "P3 commit"
  ops[st].valid
==>
var
  p: op_rec; x: txn_t; e: entry_t; l: line_t; o: op_t; oldest: boolean;
  m: mshr_t; t: tracker_t; k: target_t; w: way_t; hit: boolean;
  dirty: boolean; done: boolean;
begin
  p := ops[st];
  undefine ops[st];
  ops[st].valid := false;
  x := p.txn;
  e := entry_of(x);
  l := txns[x].line;
  o := txns[x].op;
  oldest := e = 0;
  hit := false;
  for i: way_t do
    if ways[st][i].valid & ways[st][i].line = l then hit := true; w := i; end;
  end;
  done := false;

  if p.mshr_hit then
    m := p.mshr;
    if mshrs[m].state = M_PENDING
       & mshrs[m].count < NUM_TARGETS
       & !(mshrs[m].bypass & o = WRITE)
       & (!FIX_DR1 | mshrs[m].line = l) then
      -- join, and a write is acknowledged now
      k := mshrs[m].count;
      mshrs[m].targets[k].txn := x;
      mshrs[m].targets[k].op := o;
      if o = WRITE then
        mshrs[m].targets[k].data := txns[x].data;
        latest[l] := txns[x].data;
        if !mshrs[m].bypass then
          ways[set_of(mshrs[m].line)][mshrs[m].way].dirty := true;
        end;
        send_response(x, false, 0);
      else
        mshrs[m].targets[k].data := latest[l];
        txns[x].data := latest[l];
      end;
      mshrs[m].count := k + 1;
      done := true;
    else
      entries[e].wait_mshr := m;
      retry(e, WAIT_MSHR);
    end;

  elsif p.tracker_hit then
    entries[e].wait_tracker := p.tracker;
    retry(e, WAIT_TRACKER);

  elsif hit then
    assert !way_reserved(st, w) "hit on a reserved way";
    if o = READ then
      txns[x].data := latest[l];
      send_response(x, false, ways[st][w].data);
    else
      ways[st][w].data := txns[x].data;
      ways[st][w].dirty := true;
      latest[l] := txns[x].data;
      send_response(x, false, 0);
    end;
    done := true;

  elsif exists i: way_t do !way_reserved(st, i) end then
    -- miss with a victim, invalid ways first
    if way_reserved(st, victim)
       | (ways[st][victim].valid
          & exists i: way_t do !way_reserved(st, i) & !ways[st][i].valid end) then
      -- not a legal victim choice, same as another choice of this rule
      entries[e].in_pipe := true;
      ops[st] := p;
      return;
    end;
    dirty := ways[st][victim].valid & ways[st][victim].dirty;
    if free_mshrs(oldest) = 0 then
      retry(e, WAIT_ANY_MSHR);
    elsif dirty & (free_wb(oldest) = 0 | free_trackers(oldest) = 0) then
      retry(e, WAIT_ANY_WB);
    else
      if dirty then
        new_tracker(alloc_tracker(), ways[st][victim].line, ways[st][victim].data);
      end;
      m := alloc_mshr();
      txns[x].data := (o = WRITE) ? txns[x].data : latest[l];
      new_mshr(m, l, false, victim, x);
      ways[st][victim].valid := true;
      ways[st][victim].line := l;
      ways[st][victim].dirty := o = WRITE;
      undefine ways[st][victim].data;
      if o = WRITE then
        latest[l] := txns[x].data;
        send_response(x, false, 0);
      end;
      done := true;
    end;

  elsif o = READ then
    -- bypass read
    if free_mshrs(oldest) = 0 then
      retry(e, WAIT_ANY_MSHR);
    else
      txns[x].data := latest[l];
      new_mshr(alloc_mshr(), l, true, 0, x);
      done := true;
    end;

  else
    -- write-through
    if free_wb(oldest) = 0 | free_trackers(oldest) = 0 then
      retry(e, WAIT_ANY_WB);
    else
      new_tracker(alloc_tracker(), l, txns[x].data);
      latest[l] := txns[x].data;
      send_response(x, false, 0);
      done := true;
    end;
  end;

  if done then
    commit_done(e);
  end;
end;
end;

-- AXI MEMORY

ruleset t: tracker_t do
rule "memory takes W and returns B"
  trackers[t].state = T_DATA
==>
begin
  memory[trackers[t].line] := trackers[t].data;
  trackers[t].state := T_RESP;
  trackers[t].b_valid := true;
end;
end;

-- FILL ENGINE

-- Memory returns R in any order across IDs, OKAY or SLVERR.
ruleset m: mshr_t; bad: boolean do
rule "fill engine takes R"
  mshrs[m].state != M_FREE & isundefined(mshrs[m].walked)
==>
begin
  assert mshrs[m].state = M_PENDING "R beat for an MSHR not waiting for one";
  mshrs[m].r_error := bad;
  if bad then
    mshrs[m].data := NUM_VALUES;
  else
    mshrs[m].data := memory[mshrs[m].line];
  end;
  mshrs[m].walked := 0;
  mshrs[m].wrote := false;
  if mshrs[m].r_error then
    memory[mshrs[m].line] := NUM_VALUES;
  end;
  if FIX_DR2 then
    mshrs[m].state := M_DRAINING;
  else
    -- the target count is read while the MSHR still takes joins
    mshrs[m].snapshot := mshrs[m].count;
  end;
end;
end;

ruleset m: mshr_t do
rule "fill engine answers a target"
  !isundefined(mshrs[m].walked) & mshrs[m].state != M_FREE
  & mshrs[m].walked < (FIX_DR2 ? mshrs[m].count : mshrs[m].snapshot)
==>
var tg: target_rec; l: line_t; n: target_count_t;
begin
  mshrs[m].state := M_DRAINING;
  tg := mshrs[m].targets[mshrs[m].walked];
  if tg.op = READ then
    send_response(tg.txn, mshrs[m].r_error, mshrs[m].data);
  else
    mshrs[m].data := tg.data;
    mshrs[m].wrote := true;
  end;
  mshrs[m].walked := mshrs[m].walked + 1;
  n := FIX_DR2 ? mshrs[m].count : mshrs[m].snapshot;
  if mshrs[m].walked = n then
    assert n = mshrs[m].count "MSHR freed with a target not answered";
    l := mshrs[m].line;
    if !mshrs[m].bypass then
      ways[set_of(l)][mshrs[m].way].data := mshrs[m].data;
    end;
    if mshrs[m].r_error & !mshrs[m].wrote then
      latest[l] := NUM_VALUES;
    end;
    undefine mshrs[m];
    mshrs[m].state := M_FREE;
  end;
end;
end;

-- WRITE TRACKER

ruleset t: tracker_t do
rule "B response"
  trackers[t].state != T_FREE & trackers[t].b_valid
==>
begin
  assert trackers[t].state = T_RESP "B response for a tracker entry not waiting";
  undefine trackers[t];
  trackers[t].state := T_FREE;
end;
end;

-- INITIAL STATE

startstate "reset"
begin
  undefine txns;
  undefine entries;
  undefine ops;
  undefine ways;
  undefine mshrs;
  undefine trackers;
  for x: txn_t do
    txns[x].state := X_IDLE;
    txns[x].rsp_valid := false;
  end;
  entry_count := 0;
  for i: set_t do
    ops[i].valid := false;
    for j: way_t do
      ways[i][j].valid := false;
    end;
  end;
  for i: mshr_t do
    mshrs[i].state := M_FREE;
  end;
  for i: tracker_t do
    trackers[i].state := T_FREE;
  end;
  hold_mshr := false;
  hold_wb := false;
  for i: line_t do
    memory[i] := 0;
    latest[i] := 0;
  end;
end;

-- OWNERSHIP

invariant "at most one MSHR per line"
  forall i: mshr_t do forall j: mshr_t do
    (i < j & mshrs[i].state != M_FREE & mshrs[j].state != M_FREE)
      -> mshrs[i].line != mshrs[j].line
  end end;

invariant "at most one write tracker entry per line"
  forall i: tracker_t do forall j: tracker_t do
    (i < j & trackers[i].state != T_FREE & trackers[j].state != T_FREE)
      -> trackers[i].line != trackers[j].line
  end end;

invariant "AXI read and write of one line never in flight together"
  forall i: mshr_t do forall j: tracker_t do
    (mshrs[i].state != M_FREE & trackers[j].state != T_FREE)
      -> mshrs[i].line != trackers[j].line
  end end;

invariant "reserved way holds its MSHR line"
  forall i: mshr_t do
    (mshrs[i].state != M_FREE & !mshrs[i].bypass)
      -> (ways[set_of(mshrs[i].line)][mshrs[i].way].valid
          & ways[set_of(mshrs[i].line)][mshrs[i].way].line = mshrs[i].line)
  end;

-- DATA

invariant "dirty data resident or written back"
  forall l: line_t do
    !mshr_busy(l)
      -> ((exists w: way_t do
             ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l
             & ways[set_of(l)][w].data = latest[l]
             & (!ways[set_of(l)][w].dirty -> memory[l] = latest[l])
             & !tracker_busy(l)
           end)
          | ((!exists w: way_t do ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l end)
             & ((exists t: tracker_t do
                   trackers[t].state = T_DATA & trackers[t].line = l
                   & trackers[t].data = latest[l]
                 end)
                | ((!exists t: tracker_t do trackers[t].state = T_DATA & trackers[t].line = l end)
                   & memory[l] = latest[l]))))
  end;

-- PROGRESS

liveness "every request is answered"
  forall x: txn_t do txns[x].state = X_IDLE end;
