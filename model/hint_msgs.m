-- Message protocol of the planned prefetch hint command, one set. Hints
-- from one running command allocate MSHRs without waiters, which demand
-- lookups may merge into. The running command counts its hint reads and
-- ends only when the count is back at zero and every record is written.

const
  NWAY: 2;
  NMSHR: 2;
  RESERVE: 1;   -- MSHRs a hint must leave free (64 of 256 in the design)
  NSECT: 2;
  NSLOT: 1;
  NMEM: 2;      -- reads held by the memory system at once
  NGEN: 2;      -- generation of 1 bit (8 in the design)
  MAXW: 1;      -- waiter limit per MSHR (16 in the design)
  MAXVER: 1;    -- one host write in all

type
  way_t: scalarset(NWAY);
  sect_t: scalarset(NSECT);
  slot_t: scalarset(NSLOT);
  mem_t: scalarset(NMEM);
  mshr_t: scalarset(NMSHR);
  reads_t: 0..NMSHR;
  lag_t: 0..NGEN-1;   -- retirements of the MSHR since the read was presented
  ver_t: 0..MAXVER;
  cnt_t: 0..MAXW;

  data_t: record
    sect: sect_t;
    ver: ver_t;
  end;

  line_t: record
    valid: boolean;
    filling: boolean;
    tag: sect_t;
    mshr: mshr_t;
    data: data_t;
  end;

  mshr_state_t: enum { M_FREE, M_WAIT, M_FILL, M_ERR };
  issue_t: enum { I_QUEUED, I_PRESENTED, I_ISSUED };

  mshr_rec_t: record
    st: mshr_state_t;
    iss: issue_t;
    sect: sect_t;
    bypass: boolean;
    way: way_t;
    waiters: cnt_t;
    data: data_t;
    written: boolean;  -- fill data written, line left filling
    tag_done: boolean; -- error-fill tag update visible
    hint: boolean;     -- allocated by a hint
    owes: boolean;     -- hint error record still to write
  end;

  cmd_state_t: enum { C_IDLE, C_RUN, C_DRAIN };

  slot_state_t: enum { S_IDLE, S_LOOKUP, S_WAIT };

  slot_rec_t: record
    st: slot_state_t;
    sect: sect_t;
    min_ver: ver_t;
    mshr: mshr_t;
  end;

  ar_t: record
    valid: boolean;
    lag: lag_t;
    mshr: mshr_t;
    sect: sect_t;
  end;

  mem_rd_t: record
    valid: boolean;
    lag: lag_t;
    mshr: mshr_t;
    sect: sect_t;
    ver: ver_t;       -- memory value when the read was accepted
  end;

var
  line: array [way_t] of line_t;
  lru: way_t;
  mshr: array [mshr_t] of mshr_rec_t;
  slot: array [slot_t] of slot_rec_t;
  ar: ar_t;
  mem_rd: array [mem_t] of mem_rd_t;
  mem: array [sect_t] of ver_t;
  min_ver: array [sect_t] of ver_t;  -- memory value at the last invalidate
  cmd_st: cmd_state_t;      -- C_DRAIN: dropped or list done, reads outstanding
  cmd_reads: reads_t;       -- its hint reads not yet ended
  records_owed: reads_t;    -- its failed hint reads not yet recorded

-- helpers

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].iss;
  undefine mshr[m].sect;
  undefine mshr[m].bypass;
  undefine mshr[m].way;
  undefine mshr[m].waiters;
  undefine mshr[m].data;
  undefine mshr[m].written;
  undefine mshr[m].tag_done;
  undefine mshr[m].hint;
  undefine mshr[m].owes;
end;

procedure clear_line(w: way_t);
begin
  line[w].valid := false;
  line[w].filling := false;
  undefine line[w].tag;
  undefine line[w].mshr;
  undefine line[w].data;
end;

procedure clear_slot(s: slot_t);
begin
  slot[s].st := S_IDLE;
  undefine slot[s].sect;
  undefine slot[s].min_ver;
  undefine slot[s].mshr;
end;

procedure touch(w: way_t);
begin
  for v: way_t do
    if v != w then
      lru := v;
    end;
  end;
end;

procedure check_data(s: slot_t; d: data_t);
begin
  assert d.sect = slot[s].sect "data of another sector";
  assert d.ver >= slot[s].min_ver "data older than the last invalidate";
  assert d.ver <= mem[slot[s].sect] "data newer than memory";
end;

function waiting_on(m: mshr_t): 0..NSLOT;
var n: 0..NSLOT;
begin
  n := 0;
  for s: slot_t do
    if slot[s].st = S_WAIT & slot[s].mshr = m then
      n := n + 1;
    end;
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

function hint_count(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st != M_FREE & mshr[m].hint then
      n := n + 1;
    end;
  end;
  return n;
end;

function owing(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st != M_FREE & mshr[m].hint & mshr[m].owes then
      n := n + 1;
    end;
  end;
  return n;
end;

-- An ID carries the MSHR's generation when presented; the model keeps the
-- number of retirements since then instead, so a match is a lag of 0 mod NGEN.
-- The memory system answers every accepted read before that lag wraps.
function about_to_wrap(m: mshr_t): boolean;
begin
  for r: mem_t do
    if mem_rd[r].valid & mem_rd[r].mshr = m & mem_rd[r].lag = NGEN - 1 then
      return true;
    end;
  end;
  return false;
end;

procedure age_ids(m: mshr_t);
begin
  if ar.valid & ar.mshr = m then
    ar.lag := (ar.lag + 1) % NGEN;
  end;
  for r: mem_t do
    if mem_rd[r].valid & mem_rd[r].mshr = m then
      mem_rd[r].lag := (mem_rd[r].lag + 1) % NGEN;
    end;
  end;
end;

-- a failed hint read owes one record, naming the command that issued it
procedure owe_record(m: mshr_t);
begin
  if mshr[m].hint then
    assert cmd_st != C_IDLE "hint read of a command no longer running";
    assert !mshr[m].owes "second record for one hint read";
    mshr[m].owes := true;
    assert records_owed < NMSHR "records owed overflow";
    records_owed := records_owed + 1;
  end;
end;

procedure alloc(s: slot_t; m: mshr_t; bypass: boolean; w: way_t);
begin
  assert mshr[m].st = M_FREE "allocation of a busy MSHR";
  mshr[m].st := M_WAIT;
  mshr[m].iss := I_QUEUED;
  mshr[m].sect := slot[s].sect;
  mshr[m].bypass := bypass;
  mshr[m].waiters := 1;
  mshr[m].hint := false;
  mshr[m].owes := false;
  if !bypass then
    mshr[m].way := w;
    line[w].valid := true;
    line[w].filling := true;
    line[w].tag := slot[s].sect;
    line[w].mshr := m;
    undefine line[w].data;
    touch(w);
  end;
  slot[s].st := S_WAIT;
  slot[s].mshr := m;
end;

startstate
begin
  for w: way_t do
    clear_line(w);
  end;
  for w: way_t do
    lru := w;
  end;
  for m: mshr_t do
    clear_mshr(m);
  end;
  for s: slot_t do
    clear_slot(s);
  end;
  ar.valid := false;
  undefine ar.lag;
  undefine ar.mshr;
  undefine ar.sect;
  for r: mem_t do
    mem_rd[r].valid := false;
    undefine mem_rd[r].lag;
    undefine mem_rd[r].mshr;
    undefine mem_rd[r].sect;
    undefine mem_rd[r].ver;
  end;
  for x: sect_t do
    mem[x] := 0;
    min_ver[x] := 0;
  end;
  cmd_st := C_IDLE;
  cmd_reads := 0;
  records_owed := 0;
end;

-- request from the address generator into a free ROB slot
ruleset s: slot_t; x: sect_t do
  rule "request"
    slot[s].st = S_IDLE
  ==>
  begin
    slot[s].st := S_LOOKUP;
    slot[s].sect := x;
    slot[s].min_ver := min_ver[x];
  end;
endruleset;

-- lookup: hit, merge, allocate or bypass; waits when it cannot proceed.
-- A miss takes any free MSHR f (the design's rotation is one such order).
ruleset s: slot_t; f: mshr_t do
  rule "lookup"
    slot[s].st = S_LOOKUP
    & (mshr[f].st = M_FREE | free_count() = 0)
  ==>
  var
    hit: boolean;
    hw: way_t;
    victim_found: boolean;
    victim: way_t;
    m: mshr_t;
  begin
    hit := false;
    for w: way_t do
      if line[w].valid & line[w].tag = slot[s].sect then
        assert !hit "two valid lines hold one sector";
        hit := true;
        hw := w;
      end;
    end;

    if hit & !line[hw].filling then
      check_data(s, line[hw].data);
      touch(hw);
      clear_slot(s);
    elsif hit then
      m := line[hw].mshr;
      assert mshr[m].st != M_FREE & !mshr[m].bypass & mshr[m].way = hw
             & mshr[m].sect = slot[s].sect "merge into an MSHR that no longer holds the line";
      if mshr[m].waiters < MAXW then
        mshr[m].waiters := mshr[m].waiters + 1;
        slot[s].st := S_WAIT;
        slot[s].mshr := m;
        touch(hw);
      end;
    elsif free_count() > 0 then
      victim_found := false;
      for w: way_t do
        if !line[w].valid & !line[w].filling then
          victim_found := true;
          victim := w;
        end;
      end;
      if !victim_found & line[lru].valid & !line[lru].filling then
        victim_found := true;
        victim := lru;
      end;
      if !victim_found then
        for w: way_t do
          if line[w].valid & !line[w].filling then
            victim_found := true;
            victim := w;
          end;
        end;
      end;
      if victim_found then
        alloc(s, f, false, victim);
      else
        alloc(s, f, true, victim);
      end;
    end;
  end;
endruleset;

-- prefetch unit: the next command starts once the last one has ended
rule "command start"
  cmd_st = C_IDLE
==>
begin
  cmd_st := C_RUN;
end;

-- replaced, aborted, queue reset, mask write, descriptor commit, list error
-- or list done: the command issues nothing more
rule "command drop"
  cmd_st = C_RUN
==>
begin
  cmd_st := C_DRAIN;
end;

rule "command end"
  cmd_st = C_DRAIN & cmd_reads = 0
==>
begin
  assert records_owed = 0 "command ended with a record not written";
  cmd_st := C_IDLE;
end;

-- hint lookup: hit or filling updates LRU and ends; a miss allocates a
-- waiterless MSHR if the reserve stays free and a way qualifies, else drops
ruleset x: sect_t; f: mshr_t do
  rule "hint lookup"
    cmd_st = C_RUN
    & (mshr[f].st = M_FREE | free_count() = 0)
  ==>
  var
    hit: boolean;
    hw: way_t;
    victim_found: boolean;
    victim: way_t;
    m: mshr_t;
  begin
    hit := false;
    for w: way_t do
      if line[w].valid & line[w].tag = x then
        assert !hit "two valid lines hold one sector";
        hit := true;
        hw := w;
      end;
    end;

    if hit then
      touch(hw);
    elsif free_count() > RESERVE then
      victim_found := false;
      for w: way_t do
        if !line[w].valid & !line[w].filling then
          victim_found := true;
          victim := w;
        end;
      end;
      if !victim_found & line[lru].valid & !line[lru].filling then
        victim_found := true;
        victim := lru;
      end;
      if !victim_found then
        for w: way_t do
          if line[w].valid & !line[w].filling then
            victim_found := true;
            victim := w;
          end;
        end;
      end;
      if victim_found then
        assert free_count() - 1 >= RESERVE "hint allocation breaks the reserve";
        m := f;
        mshr[m].st := M_WAIT;
        mshr[m].iss := I_QUEUED;
        mshr[m].sect := x;
        mshr[m].bypass := false;
        mshr[m].way := victim;
        mshr[m].waiters := 0;
        mshr[m].hint := true;
        mshr[m].owes := false;
        line[victim].valid := true;
        line[victim].filling := true;
        line[victim].tag := x;
        line[victim].mshr := m;
        undefine line[victim].data;
        touch(victim);
        assert cmd_reads < NMSHR "outstanding hint reads overflow";
        cmd_reads := cmd_reads + 1;
      end;
    end;
  end;
endruleset;

-- read port: one read presented on AR at a time
ruleset m: mshr_t do
  rule "present AR"
    !ar.valid & mshr[m].st = M_WAIT & mshr[m].iss = I_QUEUED
  ==>
  begin
    ar.valid := true;
    ar.lag := 0;
    ar.mshr := m;
    ar.sect := mshr[m].sect;
    mshr[m].iss := I_PRESENTED;
  end;
endruleset;

-- AR accepted whenever the memory system has room; it may also stay blocked
ruleset r: mem_t do
  rule "accept AR"
    ar.valid & !mem_rd[r].valid
  ==>
  var m: mshr_t;
  begin
    m := ar.mshr;
    if ar.lag = 0 then
      assert mshr[m].st = M_WAIT & mshr[m].iss = I_PRESENTED "AR accepted for a read not presented";
      mshr[m].iss := I_ISSUED;
    end;
    mem_rd[r].valid := true;
    mem_rd[r].lag := ar.lag;
    mem_rd[r].mshr := m;
    mem_rd[r].sect := ar.sect;
    mem_rd[r].ver := mem[ar.sect];
    ar.valid := false;
    undefine ar.lag;
    undefine ar.mshr;
    undefine ar.sect;
  end;
endruleset;

-- R response: data (memory value when accepted) or an error
ruleset r: mem_t; kind: 0..1 do
  rule "R response"
    mem_rd[r].valid
  ==>
  var m: mshr_t;
  begin
    m := mem_rd[r].mshr;
    if mem_rd[r].lag = 0 & mshr[m].st = M_WAIT then
      assert mshr[m].iss = I_ISSUED "response to a read never issued";
      undefine mshr[m].iss;
      if kind = 0 then
        mshr[m].st := M_FILL;
        mshr[m].data.sect := mem_rd[r].sect;
        mshr[m].data.ver := mem_rd[r].ver;
        mshr[m].written := mshr[m].bypass;
      else
        mshr[m].st := M_ERR;
        mshr[m].tag_done := mshr[m].bypass;
        owe_record(m);
      end;
    else
      assert mem_rd[r].lag != 0 "response on a live ID to an MSHR not waiting";
    end;
    mem_rd[r].valid := false;
    undefine mem_rd[r].lag;
    undefine mem_rd[r].mshr;
    undefine mem_rd[r].sect;
    undefine mem_rd[r].ver;
  end;
endruleset;

ruleset r: mem_t do
  rule "drop response"
    mem_rd[r].valid
  ==>
  begin
    mem_rd[r].valid := false;
    undefine mem_rd[r].lag;
    undefine mem_rd[r].mshr;
    undefine mem_rd[r].sect;
    undefine mem_rd[r].ver;
  end;
endruleset;

-- watchdog: a read allocated but not answered, issued or not
ruleset m: mshr_t do
  rule "timeout retire"
    mshr[m].st = M_WAIT
    & !about_to_wrap(m)
  ==>
  begin
    age_ids(m);
    mshr[m].st := M_ERR;
    undefine mshr[m].iss;
    mshr[m].tag_done := mshr[m].bypass;
    owe_record(m);
  end;
endruleset;

-- error fill: one tag write clears valid and filling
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

-- fill write: data lands and the line leaves filling (no tag write)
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

-- replay to one waiter
ruleset m: mshr_t; s: slot_t do
  rule "replay"
    (mshr[m].st = M_FILL | mshr[m].st = M_ERR)
    & slot[s].st = S_WAIT & slot[s].mshr = m
  ==>
  begin
    assert mshr[m].waiters > 0 "answer from an MSHR without waiters";
    if mshr[m].st = M_FILL then
      check_data(s, mshr[m].data);
    end;
    mshr[m].waiters := mshr[m].waiters - 1;
    clear_slot(s);
  end;
endruleset;

-- the record of a failed hint read, written before the MSHR frees
ruleset m: mshr_t do
  rule "hint error record"
    mshr[m].st = M_ERR & mshr[m].hint & mshr[m].owes
  ==>
  begin
    assert cmd_st != C_IDLE "record of a command that is not running";
    assert records_owed > 0 "record written twice";
    records_owed := records_owed - 1;
    mshr[m].owes := false;
  end;
endruleset;

-- the free of a hint MSHR is its end notice to the prefetch unit
ruleset m: mshr_t do
  rule "free MSHR"
    (mshr[m].st = M_FILL & mshr[m].written | mshr[m].st = M_ERR & mshr[m].tag_done)
    & mshr[m].waiters = 0
    & !mshr[m].owes
    & !(ar.valid & ar.mshr = m)
  ==>
  begin
    if mshr[m].hint then
      assert cmd_st != C_IDLE "end notice for a command that is not running";
      assert cmd_reads > 0 "outstanding hint reads underflow";
      cmd_reads := cmd_reads - 1;
    end;
    clear_mshr(m);
  end;
endruleset;

-- host rewrites one sector in memory, then invalidates it
ruleset x: sect_t do
  rule "host write"
    forall y: sect_t do mem[y] = 0 end
  ==>
  begin
    mem[x] := mem[x] + 1;
  end;
endruleset;

-- invalidate walk: clears valid of matching lines, filling ones too
ruleset x: sect_t do
  rule "invalidate"
    true
  ==>
  begin
    for w: way_t do
      if line[w].valid & line[w].tag = x then
        if line[w].filling then
          line[w].valid := false;
        else
          clear_line(w);
        end;
      end;
    end;
    min_ver[x] := mem[x];
  end;
endruleset;

-- checks

invariant "waiter count matches the slots"
  forall m: mshr_t do
    mshr[m].st = M_FREE | mshr[m].waiters = waiting_on(m)
  end;

invariant "no slot waits on a free MSHR"
  forall s: slot_t do
    slot[s].st != S_WAIT | mshr[slot[s].mshr].st != M_FREE
  end;

invariant "a filling line belongs to its MSHR"
  forall w: way_t do
    !line[w].filling
    | (mshr[line[w].mshr].st != M_FREE & !mshr[line[w].mshr].bypass
       & mshr[line[w].mshr].way = w & mshr[line[w].mshr].sect = line[w].tag)
  end;

invariant "an MSHR that has not finished owns a filling line"
  forall m: mshr_t do
    mshr[m].st = M_FREE | mshr[m].bypass
    | mshr[m].st = M_FILL & mshr[m].written
    | mshr[m].st = M_ERR & mshr[m].tag_done
    | line[mshr[m].way].filling & line[mshr[m].way].mshr = m
  end;

invariant "one valid line per sector"
  forall v: way_t do forall w: way_t do
    v = w | !line[v].valid | !line[w].valid | line[v].tag != line[w].tag
  end end;

invariant "a valid settled line holds its own sector"
  forall w: way_t do
    !line[w].valid | line[w].filling
    | (line[w].data.sect = line[w].tag & line[w].data.ver >= min_ver[line[w].tag])
  end;

invariant "hints never hold the reserve"
  hint_count() <= NMSHR - RESERVE;

-- commands run one at a time, so every live hint read is the running
-- command's own, and its records name it
invariant "the command counts its own reads"
  cmd_reads = hint_count();

invariant "records owed match the failed hint reads"
  records_owed = owing();

invariant "an idle command has nothing outstanding"
  cmd_st != C_IDLE | cmd_reads = 0 & records_owed = 0;

liveness "everything returns to free"
  (forall s: slot_t do slot[s].st = S_IDLE end)
  & (forall m: mshr_t do mshr[m].st = M_FREE end)
  & cmd_st = C_IDLE;
