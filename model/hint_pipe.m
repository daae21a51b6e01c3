-- One bank of the nh_cache lookup pipeline with the planned prefetch hints.
-- A hint enters only in a cycle in which nothing else enters, is decided
-- once and never goes round again: a miss that cannot allocate is dropped.
-- A hint miss allocates an MSHR without waiters, which later demand lookups
-- may merge into while its fill frees it.

const
  NWAY: 2;
  NMASK: 4;     -- way masks, 2 ^ NWAY
  NMSHR: 2;
  RESERVE: 1;   -- MSHRs a hint must leave free (64 of 256 in the design)
  NSECT: 2;
  MAXW: 2;      -- waiter limit per MSHR (16 in the design)
  MAXREQ: 1;    -- requests in the bank at once
  NSTAGE: 1;    -- cycles from the tag read to the decision (3 in the design)
  NFWD: NSTAGE + 1; -- decisions made after the read and not yet written
  FILLQ: 1;     -- fill write buffer entries
  REPLAYQ: 2;   -- lookups waiting to enter again

type
  way_t: scalarset(NWAY);
  mask_code_t: 0..NMASK-1;
  way_set_t: array [way_t] of boolean;
  sect_t: scalarset(NSECT);
  mshr_t: 0..NMSHR-1;
  cnt_t: 0..MAXW;
  req_cnt_t: 0..MAXREQ;

  tag_t: record
    valid: boolean;
    tag: sect_t;
    mshr: mshr_t;
  end;

  set_t: record
    way: array [way_t] of tag_t;
    lru: way_t;         -- the whole age matrix, for two ways
  end;

  op_kind_t: enum { OP_NONE, OP_LOOKUP, OP_HINT, OP_ERRTAG, OP_INV };

  op_t: record
    kind: op_kind_t;
    sect: sect_t;       -- lookup or hint
    mshr: mshr_t;       -- error-fill tag op
    snap: set_t;        -- tag and LRU words as read
  end;

  dec_kind_t: enum { D_NONE, D_HIT, D_MERGE, D_ALLOC, D_BYPASS, D_REPLAY, D_ERRTAG, D_INV,
                     D_HINT_HIT, D_HINT_ALLOC, D_HINT_DROP };

  dec_t: record
    kind: dec_kind_t;
    sect: sect_t;
    way: way_t;
    mshr: mshr_t;
  end;

  fwd_t: record
    valid: boolean;
    state: set_t;
  end;

  mshr_state_t: enum { M_FREE, M_RSV, M_WAIT, M_FILL, M_LAND, M_ERR };

  input_t: enum { IN_NONE, IN_REQ, IN_HINT, IN_INV };
  resp_t: 0..2 * NMSHR;

  mshr_rec_t: record
    st: mshr_state_t;
    sect: sect_t;
    bypass: boolean;
    hint: boolean;       -- allocated by a hint
    way: way_t;
    waiters: cnt_t;
    landed: boolean;     -- fill data written, line left filling
    tag_req: boolean;    -- error-fill tag op still to enter the pipeline
    tag_done: boolean;   -- error-fill tag write visible to lookups
  end;

  fillq_t: record
    valid: boolean;
    mshr: mshr_t;
    way: way_t;
    sect: sect_t;
  end;

var
  ram: set_t;                                -- tag and LRU RAM contents
  filling: way_set_t;                        -- flops
  data_ram: array [way_t] of sect_t;         -- sector whose data each way holds
  stage: array [1..NSTAGE] of op_t;          -- the last one decides
  dec4: dec_t;                               -- write stage
  fwd: array [1..NFWD] of fwd_t;             -- 1 is the newest decision
  mshr: array [mshr_t] of mshr_rec_t;
  alloc_ptr: mshr_t;
  fillq: array [1..FILLQ] of fillq_t;
  replay_sect: array [1..REPLAYQ] of sect_t;
  replay_len: 0..REPLAYQ;
  busy: req_cnt_t;                           -- requests accepted, not yet answered

-- helpers

procedure clear_op(var op: op_t);
begin
  op.kind := OP_NONE;
  undefine op.sect;
  undefine op.mshr;
  undefine op.snap;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].sect;
  undefine mshr[m].bypass;
  undefine mshr[m].hint;
  undefine mshr[m].way;
  undefine mshr[m].waiters;
  undefine mshr[m].landed;
  undefine mshr[m].tag_req;
  undefine mshr[m].tag_done;
end;

procedure touch(var s: set_t; w: way_t);
begin
  for v: way_t do
    if v != w then
      s.lru := v;
    end;
  end;
end;

-- a used after b; with two ways the age matrix is the LRU way
function used_after(s: set_t; a: way_t; b: way_t): boolean;
begin
  return s.lru = b;
end;

-- the RTL's lru_oldest: no other candidate was used before w
function oldest(s: set_t; candidates: way_set_t; w: way_t): boolean;
begin
  return forall v: way_t do
    v = w | !candidates[v] | !used_after(s, w, v)
  end;
end;

function decode_mask(k: mask_code_t): way_set_t;
var
  mask: way_set_t;
  rest: 0..NMASK;
begin
  -- the set of masks is the same in any way order, so the loop order does
  -- not break the symmetry of the ways
  rest := k;
  for w: way_t do
    mask[w] := (rest % 2 = 1);
    rest := rest / 2;
  end;
  return mask;
end;

function mask_zero(mask: way_set_t): boolean;
begin
  return forall w: way_t do !mask[w] end;
end;

-- The victim rule as specified, kept apart from the choice in the decide
-- stage so that a fault in one is caught by the other.
procedure check_victim(view: set_t; fill: way_set_t; mask: way_set_t; v: way_t);
begin
  assert mask[v] "victim outside the lookup's mask";
  assert !fill[v] "victim is filling";
  if exists w: way_t do mask[w] & !fill[w] & !view.way[w].valid end then
    assert !view.way[v].valid "valid victim while an allowed way is free";
  else
    assert forall w: way_t do w = v | !mask[w] | fill[w] | used_after(view, w, v) end
      "victim is not the least recently used allowed way";
  end;
end;

procedure check_bypass(fill: way_set_t; mask: way_set_t);
begin
  assert forall w: way_t do !mask[w] | fill[w] end
    "miss bypassed while an allowed way is not filling";
end;

procedure invalidate_way(var s: set_t; w: way_t);
begin
  s.way[w].valid := false;
  undefine s.way[w].tag;
  undefine s.way[w].mshr;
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
    if mshr[m].st != M_FREE & mshr[m].st != M_RSV & mshr[m].hint
       | dec4.kind = D_HINT_ALLOC & dec4.mshr = m then
      n := n + 1;
    end;
  end;
  return n;
end;

function has_free(): boolean;
begin
  return exists m: mshr_t do mshr[m].st = M_FREE end;
end;

function next_free(): mshr_t;
var m: mshr_t;
begin
  m := alloc_ptr;
  while mshr[m].st != M_FREE do
    m := (m + 1) % NMSHR;
  end;
  return m;
end;

function fillq_full(): boolean;
begin
  return forall i: 1..FILLQ do fillq[i].valid end;
end;

procedure replay_push(x: sect_t);
begin
  assert replay_len < REPLAYQ "replay queue overflow";
  replay_len := replay_len + 1;
  replay_sect[replay_len] := x;
end;

procedure replay_pop();
begin
  for i: 1..REPLAYQ - 1 do
    if i < replay_len then
      replay_sect[i] := replay_sect[i + 1];
    end;
  end;
  undefine replay_sect[replay_len];
  replay_len := replay_len - 1;
end;

startstate
begin
  for w: way_t do
    invalidate_way(ram, w);
    filling[w] := false;
    undefine data_ram[w];
  end;
  for w: way_t do
    ram.lru := w;
  end;
  for i: 1..NSTAGE do
    clear_op(stage[i]);
  end;
  dec4.kind := D_NONE;
  undefine dec4.sect;
  undefine dec4.way;
  undefine dec4.mshr;
  for i: 1..NFWD do
    fwd[i].valid := false;
    undefine fwd[i].state;
  end;
  for m: mshr_t do
    clear_mshr(m);
  end;
  alloc_ptr := 0;
  for i: 1..FILLQ do
    fillq[i].valid := false;
    undefine fillq[i].mshr;
    undefine fillq[i].way;
    undefine fillq[i].sect;
  end;
  for i: 1..REPLAYQ do
    undefine replay_sect[i];
  end;
  replay_len := 0;
  busy := 0;
end;

-- One clock. The input of the cycle is a new request or a hint for req_sect,
-- an invalidate op or nothing, and the way mask of the lookup decided in the
-- cycle. rk is a read response: 0 none, 1 + k data for MSHR k,
-- 1 + NMSHR + k an error for MSHR k.
procedure clock(input: input_t; var req_sect: sect_t; mask: way_set_t; rk: resp_t);
  var
    req: boolean;
    hint_in: boolean;
    inv: boolean;
    resp: 0..2;
    resp_mshr: mshr_t;
    view: set_t;
    next: set_t;
    found: boolean;
    hw: way_t;
    candidates: way_set_t;
    victim_found: boolean;
    victim: way_t;
    m: mshr_t;
    d: dec_t;
    old_ram: set_t;
    old_filling: way_set_t;
    merged: array [mshr_t] of boolean;
    hit_read: boolean;
    entered: op_t;
    lookup_in: boolean;
    i: 0..FILLQ;
    st: 0..NSTAGE;
  begin
    req := (input = IN_REQ);
    hint_in := (input = IN_HINT);
    inv := (input = IN_INV);
    if rk = 0 then
      resp := 0;
      resp_mshr := 0;
    elsif rk <= NMSHR then
      resp := 1;
      resp_mshr := rk - 1;
    else
      resp := 2;
      resp_mshr := rk - 1 - NMSHR;
    end;
    old_ram := ram;
    old_filling := filling;
    for k: mshr_t do
      merged[k] := false;
    end;

    ---- write stage: RAM writes land at the clock edge, MSHR messages
    hit_read := false;
    if dec4.kind != D_NONE & dec4.kind != D_REPLAY & dec4.kind != D_HINT_DROP then
      ram := fwd[1].state;
    end;
    switch dec4.kind
    case D_HIT:
      hit_read := true;
      assert data_ram[dec4.way] = dec4.sect "hit returns data of another sector";
      busy := busy - 1;
    case D_MERGE:
      m := dec4.mshr;
      if (mshr[m].st = M_WAIT | mshr[m].st = M_FILL | mshr[m].st = M_ERR & !mshr[m].tag_done)
         & !mshr[m].bypass & mshr[m].way = dec4.way & mshr[m].waiters < MAXW then
        assert mshr[m].sect = dec4.sect "merge into an MSHR of another sector";
        mshr[m].waiters := mshr[m].waiters + 1;
        merged[m] := true;
      else
        replay_push(dec4.sect);
      end;
    case D_ALLOC, D_BYPASS, D_HINT_ALLOC:
      m := dec4.mshr;
      assert mshr[m].st = M_RSV "allocation of an MSHR not reserved";
      mshr[m].st := M_WAIT;
      mshr[m].sect := dec4.sect;
      mshr[m].bypass := (dec4.kind = D_BYPASS);
      mshr[m].hint := (dec4.kind = D_HINT_ALLOC);
      if dec4.kind != D_BYPASS then
        mshr[m].way := dec4.way;
      end;
      if dec4.kind = D_HINT_ALLOC then
        mshr[m].waiters := 0;
      else
        mshr[m].waiters := 1;
      end;
    case D_REPLAY:
      replay_push(dec4.sect);
    case D_ERRTAG:
      mshr[dec4.mshr].tag_done := true;
    endswitch;

    ---- fill write buffer drains when no hit reads the data RAM
    if fillq[1].valid & !hit_read then
      m := fillq[1].mshr;
      assert old_filling[fillq[1].way] "fill lands on a line not filling";
      data_ram[fillq[1].way] := fillq[1].sect;
      filling[fillq[1].way] := false;
      mshr[m].landed := true;
      i := 1;
      while i < FILLQ do
        if fillq[i + 1].valid then
          fillq[i] := fillq[i + 1];
        else
          fillq[i].valid := false;
          undefine fillq[i].mshr;
          undefine fillq[i].way;
          undefine fillq[i].sect;
        end;
        i := i + 1;
      end;
      fillq[FILLQ].valid := false;
      undefine fillq[FILLQ].mshr;
      undefine fillq[FILLQ].way;
      undefine fillq[FILLQ].sect;
    end;

    ---- decide stage: RAM words, then newer decisions forwarded over them
    d.kind := D_NONE;
    undefine d.sect;
    undefine d.way;
    undefine d.mshr;
    if stage[NSTAGE].kind != OP_NONE then
      view := stage[NSTAGE].snap;
      for i := NFWD to 1 by -1 do
        if fwd[i].valid then
          view := fwd[i].state;
        end;
      end;
      next := view;

      switch stage[NSTAGE].kind
      case OP_LOOKUP:
        d.sect := stage[NSTAGE].sect;
        found := false;
        for w: way_t do
          if view.way[w].valid & view.way[w].tag = stage[NSTAGE].sect then
            assert !found "two valid ways hold one sector";
            found := true;
            hw := w;
          end;
        end;
        if found & !old_filling[hw] then
          if fillq_full() then
            d.kind := D_REPLAY;
          else
            d.kind := D_HIT;
            d.way := hw;
            touch(next, hw);
          end;
        elsif found then
          d.kind := D_MERGE;
          d.way := hw;
          d.mshr := view.way[hw].mshr;
          touch(next, hw);
          cover "demand merge into a hint's MSHR" mshr[d.mshr].hint;
        elsif !has_free() then
          d.kind := D_REPLAY;
        else
          -- victim: a free candidate, else the oldest valid one
          for w: way_t do
            candidates[w] := mask[w] & !old_filling[w];
          end;
          victim_found := false;
          for w: way_t do
            if candidates[w] & !view.way[w].valid then
              victim_found := true;
              victim := w;
            end;
          end;
          if !victim_found then
            for w: way_t do
              if candidates[w] & oldest(view, candidates, w) then
                assert !victim_found "two oldest candidates";
                victim_found := true;
                victim := w;
              end;
            end;
          end;
          if victim_found then
            check_victim(view, old_filling, mask, victim);
          else
            check_bypass(old_filling, mask);
          end;

          -- the cases that masks add
          cover "miss next to an allocation of another sector outside its mask"
            (dec4.kind = D_ALLOC | dec4.kind = D_HINT_ALLOC)
            & dec4.sect != d.sect & !mask[dec4.way] & victim_found
            & !(stage[NSTAGE].snap.way[dec4.way].valid
                & stage[NSTAGE].snap.way[dec4.way].tag = dec4.sect);
          cover "miss bypasses next to an allocation that took its only allowed way"
            (dec4.kind = D_ALLOC | dec4.kind = D_HINT_ALLOC)
            & dec4.sect != d.sect & mask[dec4.way] & !victim_found
            & !mask_zero(mask)
            & !(stage[NSTAGE].snap.way[dec4.way].valid
                & stage[NSTAGE].snap.way[dec4.way].tag = dec4.sect);
          cover "miss with mask zero bypasses beside a free way"
            mask_zero(mask) & exists w: way_t do !view.way[w].valid & !old_filling[w] end;

          m := next_free();
          alloc_ptr := (m + 1) % NMSHR;
          mshr[m].st := M_RSV;
          d.mshr := m;
          if victim_found then
            d.kind := D_ALLOC;
            d.way := victim;
            next.way[victim].valid := true;
            next.way[victim].tag := stage[NSTAGE].sect;
            next.way[victim].mshr := m;
            filling[victim] := true;
            touch(next, victim);
          else
            d.kind := D_BYPASS;
          end;
        end;
      case OP_HINT:
        d.sect := stage[NSTAGE].sect;
        found := false;
        for w: way_t do
          if view.way[w].valid & view.way[w].tag = stage[NSTAGE].sect then
            assert !found "two valid ways hold one sector";
            found := true;
            hw := w;
          end;
        end;
        if found then
          -- present or filling: only the LRU update, no data RAM read
          d.kind := D_HINT_HIT;
          d.way := hw;
          touch(next, hw);
          cover "hint finds the line filling for a demand miss"
            old_filling[hw] & !mshr[view.way[hw].mshr].hint;
        else
          for w: way_t do
            candidates[w] := mask[w] & !old_filling[w];
          end;
          victim_found := false;
          for w: way_t do
            if candidates[w] & !view.way[w].valid then
              victim_found := true;
              victim := w;
            end;
          end;
          if !victim_found then
            for w: way_t do
              if candidates[w] & oldest(view, candidates, w) then
                assert !victim_found "two oldest candidates";
                victim_found := true;
                victim := w;
              end;
            end;
          end;
          cover "hint dropped by the reserve with a way free"
            free_count() > 0 & free_count() <= RESERVE
            & exists w: way_t do !old_filling[w] & !view.way[w].valid end;
          if victim_found & free_count() > RESERVE then
            check_victim(view, old_filling, mask, victim);
            m := next_free();
            alloc_ptr := (m + 1) % NMSHR;
            mshr[m].st := M_RSV;
            d.kind := D_HINT_ALLOC;
            d.mshr := m;
            d.way := victim;
            next.way[victim].valid := true;
            next.way[victim].tag := stage[NSTAGE].sect;
            next.way[victim].mshr := m;
            filling[victim] := true;
            touch(next, victim);
          else
            d.kind := D_HINT_DROP;
          end;
        end;
      case OP_ERRTAG:
        d.kind := D_ERRTAG;
        d.mshr := stage[NSTAGE].mshr;
        m := stage[NSTAGE].mshr;
        assert old_filling[mshr[m].way] "error fill of a line not filling";
        if view.way[mshr[m].way].valid & view.way[mshr[m].way].mshr = m then
          invalidate_way(next, mshr[m].way);
        end;
        filling[mshr[m].way] := false;
      case OP_INV:
        d.kind := D_INV;
        for w: way_t do
          if view.way[w].valid then
            invalidate_way(next, w);
          end;
        end;
      endswitch;
    end;

    ---- forward history shifts every cycle, bubbles included
    for i := NFWD to 2 by -1 do
      fwd[i] := fwd[i - 1];
    end;
    if d.kind != D_NONE & d.kind != D_REPLAY & d.kind != D_HINT_DROP then
      fwd[1].valid := true;
      fwd[1].state := next;
    else
      fwd[1].valid := false;
      undefine fwd[1].state;
    end;
    dec4 := d;

    ---- pipeline advances; a new op reads the RAM words of the cycle start
    st := NSTAGE;
    while st > 1 do
      stage[st] := stage[st - 1];
      st := st - 1;
    end;
    clear_op(entered);
    lookup_in := false;
    if inv then
      entered.kind := OP_INV;
    else
      for k: mshr_t do
        if entered.kind = OP_NONE & mshr[k].st = M_ERR & mshr[k].tag_req then
          entered.kind := OP_ERRTAG;
          entered.mshr := k;
          mshr[k].tag_req := false;
        end;
      end;
      if entered.kind = OP_NONE & replay_len > 0 then
        entered.kind := OP_LOOKUP;
        entered.sect := replay_sect[1];
        replay_pop();
      elsif entered.kind = OP_NONE & req & busy < MAXREQ then
        entered.kind := OP_LOOKUP;
        entered.sect := req_sect;
        lookup_in := true;
      elsif entered.kind = OP_NONE & hint_in then
        entered.kind := OP_HINT;
        entered.sect := req_sect;
      end;
    end;
    if entered.kind != OP_NONE then
      entered.snap := old_ram;
    end;
    stage[1] := entered;
    if lookup_in then
      busy := busy + 1;
    end;

    ---- read response: data goes to the fill buffer and the replay engine
    cover "fill of a waiterless MSHR while a merge into it is in the pipeline"
      resp = 1 & mshr[resp_mshr].st = M_WAIT & mshr[resp_mshr].hint
      & mshr[resp_mshr].waiters = 0 & !merged[resp_mshr]
      & (stage[NSTAGE].kind = OP_LOOKUP & stage[NSTAGE].sect = mshr[resp_mshr].sect
         | d.kind = D_MERGE & d.mshr = resp_mshr);
    m := resp_mshr;
    if resp != 0 & mshr[m].st = M_WAIT then
      if resp = 2 then
        mshr[m].st := M_ERR;
        mshr[m].tag_req := !mshr[m].bypass;
        mshr[m].tag_done := mshr[m].bypass;
      elsif mshr[m].bypass then
        mshr[m].st := M_FILL;
        mshr[m].landed := true;
      elsif !fillq[FILLQ].valid then
        mshr[m].st := M_FILL;
        mshr[m].landed := false;
        for j := FILLQ to 1 by -1 do
          if !fillq[j].valid & (j = 1 | fillq[j - 1].valid) then
            fillq[j].valid := true;
            fillq[j].mshr := m;
            fillq[j].way := mshr[m].way;
            fillq[j].sect := mshr[m].sect;
          end;
        end;
      end;
    end;

    ---- replay engine: one waiter a cycle, then the MSHR is released
    for k: mshr_t do
      if (mshr[k].st = M_FILL | mshr[k].st = M_ERR) & mshr[k].waiters > 0 then
        mshr[k].waiters := mshr[k].waiters - 1;
        busy := busy - 1;
      end;
    end;
    for k: mshr_t do
      if mshr[k].st = M_FILL & mshr[k].waiters = 0 & !merged[k] then
        mshr[k].st := M_LAND;
      end;
      if mshr[k].st = M_LAND & mshr[k].landed & !merged[k] then
        clear_mshr(k);
      elsif mshr[k].st = M_ERR & mshr[k].tag_done & mshr[k].waiters = 0 & !merged[k] then
        clear_mshr(k);
      end;
    end;
  end;

-- The mask matters only for a miss in the decide stage that finds a free
-- MSHR (for a hint, one above the reserve). Other cycles take mask 0 alone,
-- to avoid firing four copies of them.
function mask_used(k: mask_code_t): boolean;
var view: set_t;
begin
  if k = 0 then
    return true;
  end;
  if !(stage[NSTAGE].kind = OP_LOOKUP & has_free()
       | stage[NSTAGE].kind = OP_HINT & free_count() > RESERVE) then
    return false;
  end;
  view := stage[NSTAGE].snap;
  for i := NFWD to 1 by -1 do
    if fwd[i].valid then
      view := fwd[i].state;
    end;
  end;
  return forall w: way_t do
    !view.way[w].valid | view.way[w].tag != stage[NSTAGE].sect
  end;
end;

ruleset x: sect_t; k: mask_code_t; rk: resp_t do
  rule "clock, request"
    mask_used(k)
  ==>
  var sect: sect_t;
  begin
    sect := x;
    clock(IN_REQ, sect, decode_mask(k), rk);
  end;

  rule "clock, hint"
    mask_used(k)
  ==>
  var sect: sect_t;
  begin
    sect := x;
    clock(IN_HINT, sect, decode_mask(k), rk);
  end;
endruleset;

ruleset k: mask_code_t; rk: resp_t do
  rule "clock, invalidate"
    mask_used(k)
  ==>
  var sect: sect_t;
  begin
    clock(IN_INV, sect, decode_mask(k), rk);
  end;

  rule "clock, idle"
    mask_used(k)
  ==>
  var sect: sect_t;
  begin
    clock(IN_NONE, sect, decode_mask(k), rk);
  end;
endruleset;

-- checks

-- tag state as lookups will see it: the decision not yet written, else the RAM
function cur_valid(w: way_t): boolean;
begin
  if fwd[1].valid then
    return fwd[1].state.way[w].valid;
  end;
  return ram.way[w].valid;
end;

function cur_tag(w: way_t): sect_t;
begin
  if fwd[1].valid then
    return fwd[1].state.way[w].tag;
  end;
  return ram.way[w].tag;
end;

function in_flight(): 0..8 * MAXREQ;
var n: 0..8 * MAXREQ;
begin
  n := replay_len;
  for i: 1..NSTAGE do
    if stage[i].kind = OP_LOOKUP then
      n := n + 1;
    end;
  end;
  if dec4.kind = D_HIT | dec4.kind = D_MERGE | dec4.kind = D_ALLOC | dec4.kind = D_BYPASS
     | dec4.kind = D_REPLAY then
    n := n + 1;
  end;
  for k: mshr_t do
    if mshr[k].st != M_FREE & mshr[k].st != M_RSV then
      n := n + mshr[k].waiters;
    end;
  end;
  return n;
end;

invariant "no request lost or answered twice"
  in_flight() = busy;

invariant "one valid way per sector"
  forall v: way_t do forall w: way_t do
    v = w | !cur_valid(v) | !cur_valid(w) | cur_tag(v) != cur_tag(w)
  end end;

invariant "a filling way is owned by a live MSHR"
  forall w: way_t do
    !filling[w]
    | exists k: mshr_t do
        (mshr[k].st = M_WAIT | mshr[k].st = M_FILL & !mshr[k].landed
         | mshr[k].st = M_LAND & !mshr[k].landed | mshr[k].st = M_ERR & !mshr[k].tag_done)
        & !mshr[k].bypass & mshr[k].way = w
      end
    | (dec4.kind = D_ALLOC | dec4.kind = D_HINT_ALLOC) & dec4.way = w
  end;

invariant "an MSHR that has not finished keeps its way filling"
  forall k: mshr_t do
    mshr[k].st = M_FREE | mshr[k].st = M_RSV | mshr[k].bypass
    | mshr[k].st = M_FILL & mshr[k].landed | mshr[k].st = M_LAND & mshr[k].landed
    | mshr[k].st = M_ERR & (mshr[k].tag_done | dec4.kind = D_ERRTAG & dec4.mshr = k)
    | filling[mshr[k].way]
  end;

invariant "a valid settled way holds its own data"
  forall w: way_t do
    !cur_valid(w) | filling[w] | data_ram[w] = cur_tag(w)
  end;

invariant "hints never hold the reserve"
  hint_count() <= NMSHR - RESERVE;

liveness "every request answered and every MSHR free"
  busy = 0 & forall k: mshr_t do mshr[k].st = M_FREE end;
