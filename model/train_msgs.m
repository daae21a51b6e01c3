-- Message protocol of the planned training path around one sector of the
-- trained table: the UPDATE's row read, row write and end walk, against
-- another queue's lookups and hints of the same sector through the cache.

const
  NWAY: 2;
  NMSHR: 2;
  NSLOT: 2;     -- another queue's lookups in flight at once
  MAXW: NSLOT + 1;  -- every lookup and the row bag may merge into one read

type
  way_t: scalarset(NWAY);
  mshr_t: scalarset(NMSHR);
  slot_t: scalarset(NSLOT);
  cnt_t: 0..MAXW;

  -- the sector's bytes of the trained row, before or after the update
  value_t: enum { OLD, NEW };

  -- how the row's bytes and the walk's range cover the sector
  overlap_t: enum { FULL, PART };

  line_t: record
    valid: boolean;
    filling: boolean;
    mshr: mshr_t;
    data: value_t;
  end;

  mshr_state_t: enum { M_FREE, M_WAIT, M_SERVED, M_FILL, M_ERR };

  mshr_rec_t: record
    st: mshr_state_t;
    bypass: boolean;
    way: way_t;
    waiters: cnt_t;
    data: value_t;     -- memory value when the read was served
    written: boolean;  -- fill data written, line left filling
    tag_done: boolean; -- error-fill tag update visible
  end;

  slot_state_t: enum { S_IDLE, S_LOOKUP, S_WAIT };

  slot_rec_t: record
    st: slot_state_t;
    after: boolean;    -- decided while the cache must match memory
    mshr: mshr_t;
  end;

  job_state_t: enum {
    J_LOOKUP,     -- row bag not looked up yet
    J_READ,       -- row bag waits for its read
    J_WRITE,      -- row in hand, write not issued
    J_OUT,        -- write issued, no response
    J_ENDED,      -- every write answered or retired
    J_WALKED,     -- end walk done
    J_DONE,       -- completion record written
    J_REWRITTEN,  -- bad table: software has rewritten the rows
    J_CLEARED,    -- and invalidated the table's region
    J_RELEASED    -- and rewritten the descriptor
  };

var
  line: array [way_t] of line_t;
  mshr: array [mshr_t] of mshr_rec_t;
  slot: array [slot_t] of slot_rec_t;
  job: job_state_t;
  row_mshr: mshr_t;    -- the row bag's read, in J_READ
  mem: value_t;
  in_flight: boolean;  -- the row write may still land
  bad: boolean;        -- the trained table is marked bad
  coherent: boolean;   -- from the end walk of a good job, or the repair
  overlap: overlap_t;

-- helpers

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].bypass;
  undefine mshr[m].way;
  undefine mshr[m].waiters;
  undefine mshr[m].data;
  undefine mshr[m].written;
  undefine mshr[m].tag_done;
end;

procedure clear_line(w: way_t);
begin
  line[w].valid := false;
  line[w].filling := false;
  undefine line[w].mshr;
  undefine line[w].data;
end;

procedure clear_slot(s: slot_t);
begin
  slot[s].st := S_IDLE;
  undefine slot[s].after;
  undefine slot[s].mshr;
end;

function waiting_on(m: mshr_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for s: slot_t do
    if slot[s].st = S_WAIT & slot[s].mshr = m then
      n := n + 1;
    end;
  end;
  if job = J_READ & row_mshr = m then
    n := n + 1;
  end;
  return n;
end;

function free_count(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st = M_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function valid_line_count(): 0..NWAY;
var n: 0..NWAY;
begin
  n := 0;
  for w: way_t do
    if line[w].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_way_count(): 0..NWAY;
var n: 0..NWAY;
begin
  n := 0;
  for w: way_t do
    if !line[w].valid & !line[w].filling then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure alloc(m: mshr_t; bypass: boolean; w: way_t; waiters: cnt_t);
begin
  assert mshr[m].st = M_FREE "allocation of a busy MSHR";
  mshr[m].st := M_WAIT;
  mshr[m].bypass := bypass;
  mshr[m].waiters := waiters;
  if !bypass then
    assert !line[w].valid & !line[w].filling "victim valid or filling";
    mshr[m].way := w;
    line[w].valid := true;
    line[w].filling := true;
    line[w].mshr := m;
    undefine line[w].data;
  end;
end;

procedure check_answer(s: slot_t; d: value_t);
begin
  if slot[s].after then
    assert d = mem "a lookup decided after the walk got data memory no longer has";
  end;
end;

-- The walk takes every sector that its range overlaps, fully or in part.
function walk_takes_sector(): boolean;
begin
  return overlap = FULL | overlap = PART;
end;

-- Clears every valid line of the sector, filling ones included. A filling
-- line stays filling, and its fill lands in the invalid line.
procedure invalidate_sector();
begin
  if walk_takes_sector() then
    for w: way_t do
      if line[w].valid & !line[w].filling then
        clear_line(w);
      end;
      if line[w].valid & line[w].filling then
        line[w].valid := false;
      end;
    end;
  end;
end;

ruleset o: overlap_t do
  startstate
  begin
    for w: way_t do
      clear_line(w);
    end;
    for m: mshr_t do
      clear_mshr(m);
    end;
    for s: slot_t do
      clear_slot(s);
    end;
    job := J_LOOKUP;
    undefine row_mshr;
    mem := OLD;
    in_flight := false;
    bad := false;
    coherent := false;
    overlap := o;
  end;
endruleset;

-- another queue's row read, at any point of the UPDATE
ruleset s: slot_t do
  rule "request"
    slot[s].st = S_IDLE
  ==>
  begin
    slot[s].st := S_LOOKUP;
  end;
endruleset;

-- its lookup: hit, merge, allocate or bypass. With way mask zero a miss
-- always bypasses. A miss without a free MSHR waits.
ruleset s: slot_t; f: mshr_t; zero_mask: boolean do
  rule "lookup"
    slot[s].st = S_LOOKUP
    & (mshr[f].st = M_FREE | free_count() = 0)
  ==>
  var victim: way_t;
  begin
    for w: way_t do
      if line[w].valid & !line[w].filling then
        slot[s].after := coherent;
        check_answer(s, line[w].data);
        clear_slot(s);
        return;
      elsif line[w].valid then
        assert mshr[line[w].mshr].st != M_FREE & !mshr[line[w].mshr].bypass
               & mshr[line[w].mshr].way = w "merge into an MSHR that no longer holds the line";
        mshr[line[w].mshr].waiters := mshr[line[w].mshr].waiters + 1;
        slot[s].st := S_WAIT;
        slot[s].after := coherent;
        slot[s].mshr := line[w].mshr;
        return;
      end;
    end;

    if free_count() > 0 then
      for w: way_t do
        if !line[w].valid & !line[w].filling then
          victim := w;
        end;
      end;
      alloc(f, zero_mask | free_way_count() = 0, victim, 1);
      slot[s].st := S_WAIT;
      slot[s].after := coherent;
      slot[s].mshr := f;
    end;
  end;
endruleset;

-- another queue's hint lookup: a valid line is present (an LRU update only,
-- so no step here), a miss allocates a waiterless MSHR in a free way, and
-- anything else is dropped
ruleset f: mshr_t do
  rule "hint lookup"
    mshr[f].st = M_FREE
    & valid_line_count() = 0
    & free_way_count() > 0
  ==>
  var victim: way_t;
  begin
    for w: way_t do
      if !line[w].valid & !line[w].filling then
        victim := w;
      end;
    end;
    alloc(f, false, victim, 0);
  end;
endruleset;

-- the row bag W(u): way mask zero, so a hit is read and a miss bypasses
ruleset f: mshr_t do
  rule "row bag lookup"
    job = J_LOOKUP
    & (mshr[f].st = M_FREE | free_count() = 0)
  ==>
  var unused_way: way_t;
  begin
    for w: way_t do
      if line[w].valid & !line[w].filling then
        assert line[w].data = OLD "row bag read the row after its write";
        job := J_WRITE;
        return;
      elsif line[w].valid then
        mshr[line[w].mshr].waiters := mshr[line[w].mshr].waiters + 1;
        job := J_READ;
        row_mshr := line[w].mshr;
        return;
      end;
    end;

    if free_count() > 0 then
      alloc(f, true, unused_way, 1);
      job := J_READ;
      row_mshr := f;
    end;
  end;
endruleset;

-- memory serves a read: its data is memory's value at this point
ruleset m: mshr_t do
  rule "read served"
    mshr[m].st = M_WAIT
  ==>
  begin
    mshr[m].st := M_SERVED;
    mshr[m].data := mem;
  end;
endruleset;

ruleset m: mshr_t do
  rule "read data"
    mshr[m].st = M_SERVED
  ==>
  begin
    mshr[m].st := M_FILL;
    mshr[m].written := mshr[m].bypass;
  end;
endruleset;

-- SLVERR, DECERR or the watchdog, before or after the read was served
ruleset m: mshr_t do
  rule "read error"
    mshr[m].st = M_WAIT | mshr[m].st = M_SERVED
  ==>
  begin
    mshr[m].st := M_ERR;
    undefine mshr[m].data;
    mshr[m].tag_done := mshr[m].bypass;
  end;
endruleset;

ruleset m: mshr_t do
  rule "error-fill tag write"
    mshr[m].st = M_ERR & !mshr[m].tag_done
  ==>
  begin
    assert line[mshr[m].way].filling & line[mshr[m].way].mshr = m "error fill of a line not filling for it";
    clear_line(mshr[m].way);
    mshr[m].tag_done := true;
  end;
endruleset;

ruleset m: mshr_t do
  rule "fill write"
    mshr[m].st = M_FILL & !mshr[m].written
  ==>
  begin
    assert line[mshr[m].way].filling & line[mshr[m].way].mshr = m "fill of a line not filling for it";
    line[mshr[m].way].filling := false;
    if line[mshr[m].way].valid then
      line[mshr[m].way].data := mshr[m].data;
      undefine line[mshr[m].way].mshr;
    else
      clear_line(mshr[m].way);
    end;
    mshr[m].written := true;
  end;
endruleset;

ruleset m: mshr_t; s: slot_t do
  rule "replay"
    (mshr[m].st = M_FILL | mshr[m].st = M_ERR)
    & slot[s].st = S_WAIT & slot[s].mshr = m
  ==>
  begin
    assert mshr[m].waiters > 0 "answer from an MSHR without waiters";
    if mshr[m].st = M_FILL then
      check_answer(s, mshr[m].data);
    end;
    mshr[m].waiters := mshr[m].waiters - 1;
    clear_slot(s);
  end;
endruleset;

-- the row bag's answer; a poisoned row is not written
ruleset m: mshr_t do
  rule "row bag replay"
    (mshr[m].st = M_FILL | mshr[m].st = M_ERR)
    & job = J_READ & row_mshr = m
  ==>
  begin
    assert mshr[m].waiters > 0 "answer from an MSHR without waiters";
    mshr[m].waiters := mshr[m].waiters - 1;
    undefine row_mshr;
    if mshr[m].st = M_FILL then
      assert mshr[m].data = OLD "row bag read the row after its write";
      job := J_WRITE;
    else
      job := J_ENDED;
    end;
  end;
endruleset;

ruleset m: mshr_t do
  rule "free MSHR"
    (mshr[m].st = M_FILL & mshr[m].written | mshr[m].st = M_ERR & mshr[m].tag_done)
    & mshr[m].waiters = 0
  ==>
  begin
    clear_mshr(m);
  end;
endruleset;

-- row write through nh_out, around the cache
rule "row write"
  job = J_WRITE
==>
begin
  job := J_OUT;
  in_flight := true;
end;

rule "row write lands"
  in_flight
==>
begin
  mem := NEW;
  in_flight := false;
end;

rule "row write OKAY"
  job = J_OUT & !in_flight
==>
begin
  job := J_ENDED;
end;

-- SLVERR or DECERR: the write has landed or never will
rule "row write error"
  job = J_OUT
==>
begin
  job := J_ENDED;
  in_flight := false;
  bad := true;
end;

-- watchdog: the write is ended for nh_out but may still land
rule "row write retired"
  job = J_OUT
==>
begin
  job := J_ENDED;
  bad := true;
end;

-- end walk over the table's region, after every write has ended
rule "end walk"
  job = J_ENDED
==>
begin
  invalidate_sector();
  coherent := !bad;
  job := J_WALKED;
end;

rule "completion record"
  job = J_WALKED
==>
begin
  job := J_DONE;
end;

-- Software's repair of a bad table. It starts once the memory system has
-- finished with the retired write, rewrites the rows, invalidates the
-- table's region and then rewrites the descriptor.
rule "rows rewritten"
  job = J_DONE & bad & !in_flight
==>
begin
  mem := NEW;
  job := J_REWRITTEN;
end;

rule "repair invalidate"
  job = J_REWRITTEN
==>
begin
  invalidate_sector();
  job := J_CLEARED;
end;

rule "descriptor rewritten"
  job = J_CLEARED
==>
begin
  bad := false;
  coherent := true;
  job := J_RELEASED;
end;

-- checks

invariant "waiter count matches the lookups"
  forall m: mshr_t do
    mshr[m].st = M_FREE | mshr[m].waiters = waiting_on(m)
  end;

invariant "no lookup waits on a free MSHR"
  (forall s: slot_t do
     slot[s].st != S_WAIT | mshr[slot[s].mshr].st != M_FREE
   end)
  & (job != J_READ | mshr[row_mshr].st != M_FREE);

invariant "a filling line belongs to its MSHR"
  forall w: way_t do
    !line[w].filling
    | (mshr[line[w].mshr].st != M_FREE & !mshr[line[w].mshr].bypass
       & mshr[line[w].mshr].way = w)
  end;

invariant "an MSHR that has not finished owns a filling line"
  forall m: mshr_t do
    mshr[m].st = M_FREE | mshr[m].bypass
    | mshr[m].st = M_FILL & mshr[m].written
    | mshr[m].st = M_ERR & mshr[m].tag_done
    | line[mshr[m].way].filling & line[mshr[m].way].mshr = m
  end;

invariant "one valid line per sector"
  valid_line_count() <= 1;

invariant "after the walk every settled valid line holds memory's value"
  !coherent
  | forall w: way_t do
      !line[w].valid | line[w].filling | line[w].data = mem
    end;

liveness "every read, write and walk ends"
  (forall s: slot_t do slot[s].st = S_IDLE end)
  & (forall m: mshr_t do mshr[m].st = M_FREE end)
  & !in_flight
  & (job = J_DONE & !bad | job = J_RELEASED);
