-- Cycle model of the tag pipeline with its ordering, join and retry rules.

const
  FIX_DR1: true;      -- P3 join rechecks that the MSHR still holds the line
  FIX_DR2: true;      -- joins stop the cycle after the R beat's push, before its claim
  FIX_STARVE: true;   -- next freed entry of a class is kept for the oldest retry

  NUM_LINES: 3;       -- lines 0 and 1 share set 0, the last line sits in set 1
  NUM_SETS: 2;
  NUM_WAYS: 1;
  NUM_MSHRS: 2;
  NUM_TARGETS: 2;
  NUM_WB: 1;
  NUM_TRACKERS: 2;
  NUM_ENTRIES: 2;
  NUM_VALUES: 2;      -- data values, NUM_VALUES itself encodes poison
  MAX_RETRIES: 6;     -- bound on retries of the oldest entry

  EV_ARRIVAL: 1;      -- reads of every line, then writes of all but the last
  EV_PUSH: EV_ARRIVAL + 2 * NUM_LINES - 1;
  EV_WDONE: EV_PUSH + NUM_MSHRS;
  EV_BRESP: EV_WDONE + NUM_TRACKERS;
  EVENTS: EV_BRESP + NUM_TRACKERS;

type
  line_t: 0..NUM_LINES-1;
  set_t: 0..NUM_SETS-1;
  way_t: 0..NUM_WAYS-1;
  way_count_t: 0..NUM_WAYS;
  mshr_t: 0..NUM_MSHRS-1;
  mshr_count_t: 0..NUM_MSHRS;
  target_t: 0..NUM_TARGETS-1;
  target_count_t: 0..NUM_TARGETS;
  tracker_t: 0..NUM_TRACKERS-1;
  tracker_count_t: 0..NUM_TRACKERS;
  wb_count_t: 0..NUM_WB;
  entry_t: 0..NUM_ENTRIES-1;
  entry_count_t: 0..NUM_ENTRIES;
  value_t: 0..NUM_VALUES;
  retry_count_t: 0..MAX_RETRIES+1;

  op_t: enum { READ, WRITE };
  wait_t: enum { NO_WAIT, WAIT_MSHR, WAIT_TRACKER, WAIT_ANY_MSHR, WAIT_ANY_WB };
  mshr_state_t: enum { M_FREE, M_PENDING, M_DRAINING };
  tracker_state_t: enum { T_FREE, T_DATA, T_RESP };
  outcome_t: enum { NONE, DONE, RETRY };
  mshr_flags_t: array [mshr_t] of boolean;
  tracker_flags_t: array [tracker_t] of boolean;

  entry_rec: record
    op: op_t;
    line: line_t;
    data: value_t;            -- write data
    in_pipe: boolean;
    wait: wait_t;
    wait_mshr: mshr_t;
    wait_tracker: tracker_t;
  end;

  stage_rec: record
    valid: boolean;
    entry: entry_t;
    mshr_hit: boolean;        -- captured at P1
    mshr: mshr_t;
    tracker_hit: boolean;
    tracker: tracker_t;
    tag_hit: boolean;
    way: way_t;
    reserved: array [way_t] of boolean;
  end;

  late_rec: record
    valid: boolean;
    entry: entry_t;
    retry: boolean;
    seen: boolean;            -- wait event came in the P3 cycle
    wait: wait_t;
    wait_mshr: mshr_t;
    wait_tracker: tracker_t;
  end;

  way_rec: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    data: value_t;
  end;

  target_rec: record
    op: op_t;
    data: value_t;            -- write data or expected read data
  end;

  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    bypass: boolean;
    closed: boolean;          -- R beat pushed into the R FIFO
    way: way_t;
    count: target_count_t;
    targets: array [target_t] of target_rec;
  end;

  tracker_rec: record
    state: tracker_state_t;
    line: line_t;
    data: value_t;
  end;

  claim_rec: record
    valid: boolean;
    mshr: mshr_t;
    resp_error: boolean;
    data: value_t;
    count: target_count_t;    -- used only without the DR-2 fix
  end;

  walk_rec: record
    valid: boolean;
    mshr: mshr_t;
    resp_error: boolean;
    data: value_t;            -- merged line
    wrote: boolean;
    next: target_t;
    count: target_count_t;
  end;

  slice_t: record
    entries: array [entry_t] of entry_rec;
    entry_count: entry_count_t;
    pick: stage_rec;
    p0: stage_rec;
    p1: stage_rec;
    p2: stage_rec;
    p3: stage_rec;
    late: late_rec;           -- P3 outcome on its way to the request table
    ways: array [set_t] of array [way_t] of way_rec;
    mshrs: array [mshr_t] of mshr_rec;
    trackers: array [tracker_t] of tracker_rec;
    claim: claim_rec;
    walk: walk_rec;
    hold_mshr: boolean;
    hold_wb: boolean;
    oldest_retries: retry_count_t;
    memory: array [line_t] of value_t;
    latest: array [line_t] of value_t;   -- last write in commit order
  end;

var
  s: slice_t;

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

function mshr_of(c: slice_t; l: line_t; var m: mshr_t): boolean;
begin
  for i: mshr_t do
    if c.mshrs[i].state != M_FREE & c.mshrs[i].line = l then
      m := i;
      return true;
    end;
  end;
  return false;
end;

function tracker_of(c: slice_t; l: line_t; var t: tracker_t): boolean;
begin
  for i: tracker_t do
    if c.trackers[i].state != T_FREE & c.trackers[i].line = l then
      t := i;
      return true;
    end;
  end;
  return false;
end;

function way_of(c: slice_t; l: line_t; var w: way_t): boolean;
begin
  for i: way_t do
    if c.ways[set_of(l)][i].valid & c.ways[set_of(l)][i].line = l then
      w := i;
      return true;
    end;
  end;
  return false;
end;

function way_reserved(c: slice_t; st: set_t; w: way_t): boolean;
begin
  return exists m: mshr_t do
    c.mshrs[m].state != M_FREE & !c.mshrs[m].bypass
      & set_of(c.mshrs[m].line) = st & c.mshrs[m].way = w
  end;
end;

function free_mshrs(c: slice_t; oldest: boolean): mshr_count_t;
var n: mshr_count_t;
begin
  n := 0;
  for i: mshr_t do
    if c.mshrs[i].state = M_FREE then n := n + 1; end;
  end;
  if c.hold_mshr & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

function free_wb(c: slice_t; oldest: boolean): wb_count_t;
var n: 0..NUM_TRACKERS;
begin
  n := 0;
  for i: tracker_t do
    if c.trackers[i].state = T_DATA then n := n + 1; end;
  end;
  assert n <= NUM_WB "write-back buffer overflow";
  n := NUM_WB - n;
  if c.hold_wb & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

function free_trackers(c: slice_t; oldest: boolean): tracker_count_t;
var n: tracker_count_t;
begin
  n := 0;
  for i: tracker_t do
    if c.trackers[i].state = T_FREE then n := n + 1; end;
  end;
  if c.hold_wb & !oldest & n > 0 then n := n - 1; end;
  return n;
end;

-- Eligible ways of the P3 operation, from the reserved mask read at P1.
function eligible(c: slice_t; w: way_t): boolean;
begin
  return !c.p3.reserved[w];
end;

-- Invalid eligible ways first, lowest way, else any eligible way.
function victim_legal(c: slice_t; w: way_t): boolean;
var st: set_t;
begin
  st := set_of(c.entries[c.p3.entry].line);
  if !eligible(c, w) then return false; end;
  if c.ways[st][w].valid then
    return !exists i: way_t do eligible(c, i) & !c.ways[st][i].valid end;
  end;
  return !exists i: way_t do i < w & eligible(c, i) & !c.ways[st][i].valid end;
end;

function p3_miss(c: slice_t): boolean;
begin
  return c.p3.valid & !c.p3.mshr_hit & !c.p3.tracker_hit & !c.p3.tag_hit;
end;

function walk_finishing(c: slice_t): boolean;
begin
  return c.walk.valid & c.walk.next + 1 = c.walk.count;
end;

function claim_moving(c: slice_t): boolean;
begin
  return c.claim.valid & (!c.walk.valid | walk_finishing(c));
end;

function event_legal(c: slice_t; ev: 0..EVENTS-1): boolean;
begin
  if ev = 0 then
    return true;
  elsif ev < EV_PUSH then
    return c.entry_count < NUM_ENTRIES;
  elsif ev < EV_WDONE then
    return c.mshrs[ev - EV_PUSH].state = M_PENDING & !c.mshrs[ev - EV_PUSH].closed;
  elsif ev < EV_BRESP then
    return c.trackers[ev - EV_WDONE].state = T_DATA;
  end;
  return c.trackers[ev - EV_BRESP].state = T_RESP;
end;

function in_window(c: slice_t; st: set_t): boolean;
begin
  return (c.pick.valid & set_of(c.entries[c.pick.entry].line) = st)
       | (c.p0.valid & set_of(c.entries[c.p0.entry].line) = st)
       | (c.p1.valid & set_of(c.entries[c.p1.entry].line) = st)
       | (c.p2.valid & set_of(c.entries[c.p2.entry].line) = st)
       | (c.p3.valid & set_of(c.entries[c.p3.entry].line) = st)
       | (c.late.valid & set_of(c.entries[c.late.entry].line) = st);
end;

function ready(c: slice_t; e: entry_t): boolean;
begin
  return e < c.entry_count
       & !c.entries[e].in_pipe
       & c.entries[e].wait = NO_WAIT
       & !(exists j: entry_t do j < e & c.entries[j].line = c.entries[e].line end)
       & !in_window(c, set_of(c.entries[e].line));
end;

procedure clear_stage(var st: stage_rec);
begin
  undefine st;
  st.valid := false;
end;

-- Wait of r, for table entry e, satisfied against the current resource state.
function wait_over(c: slice_t; e: entry_t; r: entry_rec): boolean;
begin
  switch r.wait
  case NO_WAIT:
    return true;
  case WAIT_MSHR:
    return c.mshrs[r.wait_mshr].state = M_FREE | c.mshrs[r.wait_mshr].line != r.line;
  case WAIT_TRACKER:
    return c.trackers[r.wait_tracker].state = T_FREE;
  case WAIT_ANY_MSHR:
    return free_mshrs(c, e = 0) > 0;
  case WAIT_ANY_WB:
    return free_wb(c, e = 0) > 0 & free_trackers(c, e = 0) > 0;
  end;
  return false;
end;

function wait_met(c: slice_t; e: entry_t): boolean;
begin
  return wait_over(c, e, c.entries[e]);
end;

procedure take_wait(var r: entry_rec; late: late_rec);
begin
  r.wait := late.wait;
  if late.wait = WAIT_MSHR then r.wait_mshr := late.wait_mshr; end;
  if late.wait = WAIT_TRACKER then r.wait_tracker := late.wait_tracker; end;
end;

-- Wait event of r in this cycle.
function woken_by(r: entry_rec; mshr_freed: mshr_flags_t; tracker_freed: tracker_flags_t;
                  wb_freed: boolean; hold_cleared: boolean): boolean;
begin
  switch r.wait
  case WAIT_MSHR:
    return mshr_freed[r.wait_mshr];
  case WAIT_TRACKER:
    return tracker_freed[r.wait_tracker];
  case WAIT_ANY_MSHR:
    return hold_cleared | exists j: mshr_t do mshr_freed[j] end;
  case WAIT_ANY_WB:
    return hold_cleared | wb_freed | exists j: tracker_t do tracker_freed[j] end;
  end;
  return true;
end;

-- ONE CLOCK CYCLE

-- One environment event per cycle: a mesh request, an R beat pushed into the
-- R FIFO, a W accept or a B response. Line NUM_LINES-1 is only read.
ruleset event: 0..EVENTS-1; victim: way_t do
rule "cycle"
  event_legal(s, event)
  & (p3_miss(s) & exists w: way_t do eligible(s, w) end
       -> victim_legal(s, victim))
  & (!(p3_miss(s) & exists w: way_t do eligible(s, w) end) -> victim = 0)
==>
var
  arrival: 0..2*NUM_LINES;
  push: 0..NUM_MSHRS;
  beat: 0..NUM_MSHRS;
  wdone: 0..NUM_TRACKERS;
  bresp: 0..NUM_TRACKERS;
  c: slice_t;
  mshr_freed: mshr_flags_t;
  tracker_freed: tracker_flags_t;
  wb_freed: boolean;
  hold_cleared: boolean;
  finishing: boolean;
  outcome: outcome_t;
  e: entry_t;
  le: entry_t;
  r: entry_rec;
  l: line_t;
  st: set_t;
  oldest: boolean;
  m: mshr_t;
  t: tracker_t;
  w: way_t;
  k: target_t;
  hit: boolean;
  found: boolean;
  pe: entry_t;
  picked: boolean;
  v: value_t;
  tg: target_rec;
begin
  c := s;
  arrival := 0;
  push := 0;
  beat := 0;
  wdone := 0;
  bresp := 0;
  if event >= EV_ARRIVAL & event < EV_PUSH then
    arrival := event - EV_ARRIVAL + 1;
  elsif event >= EV_PUSH & event < EV_WDONE then
    push := event - EV_PUSH + 1;
  elsif event >= EV_WDONE & event < EV_BRESP then
    wdone := event - EV_WDONE + 1;
  elsif event >= EV_BRESP then
    bresp := event - EV_BRESP + 1;
  end;
  for i: mshr_t do
    mshr_freed[i] := false;
  end;
  for i: tracker_t do
    tracker_freed[i] := false;
  end;
  wb_freed := false;
  hold_cleared := false;
  outcome := NONE;

  -- FILL WALK, ONE TARGET PER CYCLE
  finishing := walk_finishing(c);
  if c.walk.valid then
    m := c.walk.mshr;
    k := c.walk.next;
    tg := c.mshrs[m].targets[k];
    v := c.walk.data;
    if tg.op = READ then
      if !c.walk.resp_error then
        assert v = tg.data "fill returns stale data to a read target";
      end;
    else
      v := tg.data;
      s.walk.wrote := true;
    end;
    s.walk.data := v;
    if finishing then
      assert c.walk.count = c.mshrs[m].count "MSHR freed with a target not answered";
      l := c.mshrs[m].line;
      if !c.mshrs[m].bypass then
        s.ways[set_of(l)][c.mshrs[m].way].data := v;
      end;
      if c.walk.resp_error & !(c.walk.wrote | tg.op = WRITE) then
        s.latest[l] := NUM_VALUES;
      end;
      undefine s.mshrs[m];
      s.mshrs[m].state := M_FREE;
      mshr_freed[m] := true;
      undefine s.walk;
      s.walk.valid := false;
    else
      s.walk.next := k + 1;
    end;
  end;

  -- CLAIM TO WALK
  if claim_moving(c) then
    m := c.claim.mshr;
    s.walk.valid := true;
    s.walk.mshr := m;
    s.walk.resp_error := c.claim.resp_error;
    s.walk.data := c.claim.data;
    s.walk.wrote := false;
    s.walk.next := 0;
    if FIX_DR2 then
      s.walk.count := c.mshrs[m].count;
    else
      s.walk.count := c.claim.count;
    end;
    undefine s.claim;
    s.claim.valid := false;
  end;

  -- R BEAT PUSHED INTO THE R FIFO CLOSES ITS MSHR
  if push != 0 then
    s.mshrs[push - 1].closed := true;
  end;

  -- R BEAT AT THE HEAD CLAIMS ITS MSHR
  -- The beat pushed in the cycle before is at the head. With two MSHRs and no
  -- fill-response stall the claim register is free or moving by then.
  for i: mshr_t do
    if c.mshrs[i].state = M_PENDING & c.mshrs[i].closed then
      assert beat = 0 "two R beats at the head";
      assert !c.claim.valid | claim_moving(c) "R beat at the head waits for the claim register";
      beat := i + 1;
    end;
  end;
  if beat != 0 then
    m := beat - 1;
    l := c.mshrs[m].line;
    s.claim.valid := true;
    s.claim.mshr := m;
    s.claim.resp_error := false;
    s.claim.count := c.mshrs[m].count;
    s.mshrs[m].state := M_DRAINING;
    s.claim.data := c.memory[l];
  end;

  -- W ACCEPTED AND B RESPONSE
  if wdone != 0 then
    s.trackers[wdone - 1].state := T_RESP;
    wb_freed := true;
  end;
  if bresp != 0 then
    t := bresp - 1;
    s.memory[c.trackers[t].line] := c.trackers[t].data;
    undefine s.trackers[t];
    s.trackers[t].state := T_FREE;
    tracker_freed[t] := true;
  end;

  -- P3 COMMIT OR RETRY
  undefine s.late;
  s.late.valid := false;
  if c.p3.valid then
    e := c.p3.entry;
    r := c.entries[e];
    l := r.line;
    st := set_of(l);
    oldest := e = 0;
    hit := way_of(c, l, w);
    assert hit = c.p3.tag_hit "tags changed between P1 and P3";

    if c.p3.mshr_hit then
      m := c.p3.mshr;
      if c.mshrs[m].state = M_PENDING
         & !(FIX_DR2 & c.mshrs[m].closed)
         & c.mshrs[m].count < NUM_TARGETS
         & !(c.mshrs[m].bypass & r.op = WRITE)
         & (!FIX_DR1 | c.mshrs[m].line = l) then
        -- join
        k := c.mshrs[m].count;
        s.mshrs[m].targets[k].op := r.op;
        if r.op = WRITE then
          s.mshrs[m].targets[k].data := r.data;
          s.latest[l] := r.data;
          if !c.mshrs[m].bypass then
            s.ways[set_of(c.mshrs[m].line)][c.mshrs[m].way].dirty := true;
          end;
        else
          s.mshrs[m].targets[k].data := c.latest[l];
        end;
        s.mshrs[m].count := k + 1;
        outcome := DONE;
      else
        outcome := RETRY;
        s.late.wait := WAIT_MSHR;
        s.late.wait_mshr := m;
      end;

    elsif c.p3.tracker_hit then
      outcome := RETRY;
      s.late.wait := WAIT_TRACKER;
      s.late.wait_tracker := c.p3.tracker;

    elsif c.p3.tag_hit then
      w := c.p3.way;
      assert !way_reserved(c, st, w) "hit on a reserved way";
      if r.op = READ then
        assert c.ways[st][w].data = c.latest[l] "hit returns stale data";
      else
        s.ways[st][w].data := r.data;
        s.ways[st][w].dirty := true;
        s.latest[l] := r.data;
      end;
      outcome := DONE;

    elsif exists i: way_t do eligible(c, i) end then
      -- miss with a victim
      assert !way_reserved(c, st, victim) "reserved way chosen as victim";
      found := c.ways[st][victim].valid & c.ways[st][victim].dirty;
      if free_mshrs(c, oldest) = 0 then
        outcome := RETRY;
        s.late.wait := WAIT_ANY_MSHR;
        if oldest & FIX_STARVE then s.hold_mshr := true; end;
      elsif found & (free_wb(c, oldest) = 0 | free_trackers(c, oldest) = 0) then
        outcome := RETRY;
        s.late.wait := WAIT_ANY_WB;
        if oldest & FIX_STARVE then s.hold_wb := true; end;
      else
        if found then
          t := 0;
          while c.trackers[t].state != T_FREE do t := t + 1; end;
          s.trackers[t].state := T_DATA;
          s.trackers[t].line := c.ways[st][victim].line;
          s.trackers[t].data := c.ways[st][victim].data;
        end;
        m := 0;
        while c.mshrs[m].state != M_FREE do m := m + 1; end;
        s.ways[st][victim].valid := true;
        s.ways[st][victim].line := l;
        s.ways[st][victim].dirty := r.op = WRITE;
        undefine s.ways[st][victim].data;
        s.mshrs[m].state := M_PENDING;
        s.mshrs[m].line := l;
        s.mshrs[m].bypass := false;
        s.mshrs[m].closed := false;
        s.mshrs[m].way := victim;
        s.mshrs[m].count := 1;
        s.mshrs[m].targets[0].op := r.op;
        if r.op = WRITE then
          s.mshrs[m].targets[0].data := r.data;
          s.latest[l] := r.data;
        else
          s.mshrs[m].targets[0].data := c.latest[l];
        end;
        outcome := DONE;
      end;

    elsif r.op = READ then
      -- bypass read
      if free_mshrs(c, oldest) = 0 then
        outcome := RETRY;
        s.late.wait := WAIT_ANY_MSHR;
        if oldest & FIX_STARVE then s.hold_mshr := true; end;
      else
        m := 0;
        while c.mshrs[m].state != M_FREE do m := m + 1; end;
        s.mshrs[m].state := M_PENDING;
        s.mshrs[m].line := l;
        s.mshrs[m].bypass := true;
        s.mshrs[m].closed := false;
        s.mshrs[m].count := 1;
        s.mshrs[m].targets[0].op := READ;
        s.mshrs[m].targets[0].data := c.latest[l];
        outcome := DONE;
      end;

    else
      -- write-through
      if free_wb(c, oldest) = 0 | free_trackers(c, oldest) = 0 then
        outcome := RETRY;
        s.late.wait := WAIT_ANY_WB;
        if oldest & FIX_STARVE then s.hold_wb := true; end;
      else
        t := 0;
        while c.trackers[t].state != T_FREE do t := t + 1; end;
        s.trackers[t].state := T_DATA;
        s.trackers[t].line := l;
        s.trackers[t].data := r.data;
        s.latest[l] := r.data;
        outcome := DONE;
      end;
    end;

    if outcome = DONE then
      assert !exists j: entry_t do j < e & c.entries[j].line = l end
        "commit overtakes an older entry of the same line";
      if oldest then
        hold_cleared := c.hold_mshr | c.hold_wb;
        s.hold_mshr := false;
        s.hold_wb := false;
        s.oldest_retries := 0;
      end;
    else
      if oldest then
        s.oldest_retries := c.oldest_retries + 1;
        assert s.oldest_retries <= MAX_RETRIES "oldest entry starves";
      end;
    end;
    s.late.valid := true;
    s.late.entry := e;
    s.late.retry := outcome = RETRY;
  end;

  -- P1 CAMS AND PIPELINE ADVANCE
  s.p3 := c.p2;
  s.p2 := c.p1;
  if c.p1.valid then
    l := c.entries[c.p1.entry].line;
    st := set_of(l);
    s.p2.mshr_hit := mshr_of(c, l, m);
    if s.p2.mshr_hit then s.p2.mshr := m; end;
    s.p2.tracker_hit := tracker_of(c, l, t);
    if s.p2.tracker_hit then s.p2.tracker := t; end;
    s.p2.tag_hit := way_of(c, l, w);
    if s.p2.tag_hit then s.p2.way := w; end;
    for i: way_t do
      s.p2.reserved[i] := way_reserved(c, st, i);
    end;
  end;
  s.p1 := c.p0;
  s.p0 := c.pick;

  clear_stage(s.pick);

  -- LATE OUTCOME INTO THE TABLE
  -- The outcome of the previous cycle's P3 is applied now. Its entry stays in
  -- flight until then, and a retry sleeps only if its event came neither in
  -- the P3 cycle nor in this one.
  if c.late.valid & c.late.retry then
    le := c.late.entry;
    s.entries[le].in_pipe := false;
    if !c.late.seen then
      r := s.entries[le];
      take_wait(r, c.late);
      if !woken_by(r, mshr_freed, tracker_freed, wb_freed, hold_cleared) then
        s.entries[le] := r;
      end;
    end;
  end;

  -- WAKE-UP
  for i: entry_t do
    if i < c.entry_count & c.entries[i].wait != NO_WAIT then
      if woken_by(c.entries[i], mshr_freed, tracker_freed, wb_freed, hold_cleared) then
        s.entries[i].wait := NO_WAIT;
        undefine s.entries[i].wait_mshr;
        undefine s.entries[i].wait_tracker;
      end;
    end;
  end;

  -- REQUEST TABLE REMOVAL
  if c.late.valid & !c.late.retry then
    le := c.late.entry;
    for i: entry_t do
      if i >= le & i + 1 < NUM_ENTRIES then
        s.entries[i] := s.entries[i + 1];
      end;
    end;
    undefine s.entries[NUM_ENTRIES - 1];
    s.entry_count := c.entry_count - 1;
    if s.p0.valid & s.p0.entry > le then s.p0.entry := s.p0.entry - 1; end;
    if s.p1.valid & s.p1.entry > le then s.p1.entry := s.p1.entry - 1; end;
    if s.p2.valid & s.p2.entry > le then s.p2.entry := s.p2.entry - 1; end;
    if s.p3.valid & s.p3.entry > le then s.p3.entry := s.p3.entry - 1; end;
    if s.late.valid & s.late.entry > le then s.late.entry := s.late.entry - 1; end;
  end;

  -- PICK OLDEST READY
  -- The ready vector is registered from the table as this cycle leaves it, so
  -- the pick sees this cycle's outcome, wake-ups and removal.
  picked := false;
  for i: entry_t do
    if !picked & ready(s, i) then
      picked := true;
      pe := i;
    end;
  end;
  if picked then
    s.pick.valid := true;
    s.pick.entry := pe;
    s.entries[pe].in_pipe := true;
  end;

  -- EVENT SEEN IN THE P3 CYCLE
  -- The retry is judged against the resource state at the end of its P3
  -- cycle, so a resource freed between P1 and P3 is not missed either.
  if s.late.valid & s.late.retry then
    r := s.entries[s.late.entry];
    take_wait(r, s.late);
    s.late.seen := wait_over(s, s.late.entry, r);
    if s.late.seen then
      undefine s.late.wait;
      undefine s.late.wait_mshr;
      undefine s.late.wait_tracker;
    end;
  end;

  -- MESH ARRIVAL
  if arrival != 0 then
    e := s.entry_count;
    l := (arrival - 1) % NUM_LINES;
    s.entries[e].line := l;
    s.entries[e].in_pipe := false;
    s.entries[e].wait := NO_WAIT;
    undefine s.entries[e].wait_mshr;
    undefine s.entries[e].wait_tracker;
    if arrival > NUM_LINES then
      -- each write takes the value after the latest one accepted for its line
      v := c.latest[l];
      for i: entry_t do
        if i < c.entry_count & c.entries[i].line = l & c.entries[i].op = WRITE then
          v := c.entries[i].data;
        end;
      end;
      s.entries[e].op := WRITE;
      s.entries[e].data := next_value(v);
    else
      s.entries[e].op := READ;
      undefine s.entries[e].data;
    end;
    s.entry_count := e + 1;
  end;
end;
end;

-- INITIAL STATE

startstate "reset"
begin
  undefine s;
  s.entry_count := 0;
  clear_stage(s.pick);
  clear_stage(s.p0);
  clear_stage(s.p1);
  clear_stage(s.p2);
  clear_stage(s.p3);
  s.late.valid := false;
  for i: set_t do
    for j: way_t do
      s.ways[i][j].valid := false;
    end;
  end;
  for i: mshr_t do
    s.mshrs[i].state := M_FREE;
  end;
  for i: tracker_t do
    s.trackers[i].state := T_FREE;
  end;
  s.claim.valid := false;
  s.walk.valid := false;
  s.hold_mshr := false;
  s.hold_wb := false;
  s.oldest_retries := 0;
  for i: line_t do
    s.memory[i] := 0;
    s.latest[i] := 0;
  end;
end;

-- OWNERSHIP

invariant "at most one MSHR per line"
  forall i: mshr_t do forall j: mshr_t do
    (i < j & s.mshrs[i].state != M_FREE & s.mshrs[j].state != M_FREE)
      -> s.mshrs[i].line != s.mshrs[j].line
  end end;

invariant "at most one write tracker entry per line"
  forall i: tracker_t do forall j: tracker_t do
    (i < j & s.trackers[i].state != T_FREE & s.trackers[j].state != T_FREE)
      -> s.trackers[i].line != s.trackers[j].line
  end end;

invariant "AXI read and write of one line never in flight together"
  forall i: mshr_t do forall j: tracker_t do
    (s.mshrs[i].state != M_FREE & s.trackers[j].state != T_FREE)
      -> s.mshrs[i].line != s.trackers[j].line
  end end;

invariant "reserved way holds its MSHR line"
  forall i: mshr_t do
    (s.mshrs[i].state != M_FREE & !s.mshrs[i].bypass)
      -> (s.ways[set_of(s.mshrs[i].line)][s.mshrs[i].way].valid
          & s.ways[set_of(s.mshrs[i].line)][s.mshrs[i].way].line = s.mshrs[i].line)
  end;

invariant "set interlock"
  forall i: set_t do
    (  (s.pick.valid & set_of(s.entries[s.pick.entry].line) = i ? 1 : 0)
     + (s.p0.valid & set_of(s.entries[s.p0.entry].line) = i ? 1 : 0)
     + (s.p1.valid & set_of(s.entries[s.p1.entry].line) = i ? 1 : 0)
     + (s.p2.valid & set_of(s.entries[s.p2.entry].line) = i ? 1 : 0)
     + (s.p3.valid & set_of(s.entries[s.p3.entry].line) = i ? 1 : 0)
     + (s.late.valid & set_of(s.entries[s.late.entry].line) = i ? 1 : 0)) <= 1
  end;

-- DATA

-- With no MSHR on a line, its latest value is in exactly one place: the
-- resident way, the write tracker on its way to memory, or memory.
invariant "dirty data resident or written back"
  forall l: line_t do
    (!exists i: mshr_t do s.mshrs[i].state != M_FREE & s.mshrs[i].line = l end)
      -> ((exists st: set_t do exists w: way_t do
             st = set_of(l) & s.ways[st][w].valid & s.ways[st][w].line = l
             & s.ways[st][w].data = s.latest[l]
             & (!s.ways[st][w].dirty -> s.memory[l] = s.latest[l])
             & !exists t: tracker_t do s.trackers[t].state != T_FREE & s.trackers[t].line = l end
           end end)
          | ((!exists w: way_t do s.ways[set_of(l)][w].valid & s.ways[set_of(l)][w].line = l end)
             & ((exists t: tracker_t do
                   s.trackers[t].state != T_FREE & s.trackers[t].line = l
                   & s.trackers[t].data = s.latest[l]
                 end)
                | ((!exists t: tracker_t do s.trackers[t].state != T_FREE & s.trackers[t].line = l end)
                   & s.memory[l] = s.latest[l]))))
  end;

-- PROGRESS

invariant "no entry waits for a resource it could use"
  forall i: entry_t do
    (i < s.entry_count & s.entries[i].wait != NO_WAIT) -> !wait_met(s, i)
  end;

-- Every wait is on a busy MSHR or tracker entry, each of which frees once
-- AXI answers, and the oldest entry retries a bounded number of times.
invariant "no deadlock"
  s.entry_count > 0
    -> (s.pick.valid | s.p0.valid | s.p1.valid | s.p2.valid | s.p3.valid | s.late.valid
        | s.claim.valid | s.walk.valid
        | (exists i: entry_t do ready(s, i) end)
        | (exists i: mshr_t do s.mshrs[i].state != M_FREE end)
        | (exists i: tracker_t do s.trackers[i].state != T_FREE end));
