const
  NUM_LINE: 1;
  NUM_READ: 3;
  NUM_WRITE: 3;
  NUM_ENTRY: 3;
  NUM_HALF: 2;             -- a line is abstracted to two byte halves
  MAX_INJECTED_UE: 1;
  NUM_EVENT: 2 * NUM_WRITE; -- host writes plus fill losses
  NUM_SUBSET: 64;          -- 2 ^ NUM_EVENT
  BAD: NUM_WRITE + 1;      -- value lost to an uncorrectable fill
  NO_ENTRY: NUM_ENTRY;

  -- A read that matches an entry still holding older pending reads waits
  -- until they have sent their RD. Set false to check whether that rule is needed.
  FWD_WAITS_FOR_PENDING: false;

  -- Poison that only reached a line through a fill of an already poisoned
  -- line is counted as a failure at the end. Set true to see such a case.
  STRICT_POISON: false;

type
  line_t: 0..NUM_LINE-1;
  read_t: 0..NUM_READ-1;
  read_cnt_t: 0..NUM_READ;
  write_cnt_t: 0..NUM_WRITE;
  entry_t: 0..NUM_ENTRY-1;
  entry_opt_t: 0..NUM_ENTRY;
  half_t: 0..NUM_HALF-1;
  value_t: 0..BAD;         -- 0 initial contents, 1..NUM_WRITE write id
  event_t: 0..NUM_EVENT-1;
  event_cnt_t: 0..NUM_EVENT;
  subset_t: 0..NUM_SUBSET-1;
  mask_code_t: 1..3;       -- bit h set: half h written
  mask_t: array [half_t] of boolean;
  data_t: array [half_t] of value_t;

  entry_state_t: enum { E_FREE, E_MERGE, E_LOCK, E_SENT, E_DRAINED };
  fill_state_t: enum { F_IDLE, F_QUEUED, F_INFLIGHT, F_DONE };
  read_state_t: enum { R_IDLE, R_PEND, R_RDSENT, R_FWD, R_DONE };

  wq_entry_t: record
    state: entry_state_t;
    line: line_t;
    newest: boolean;
    mask: mask_t;
    data: data_t;          -- defined where mask is set or after the fill merged
    filled: boolean;
    poison: boolean;
    fill: fill_state_t;
    fill_data: data_t;     -- fill response in flight
    fill_ue: boolean;
    fill_carry: boolean;   -- error came from a poisoned line
    has_pred: boolean;     -- predecessor WR not sent yet
    pred: entry_t;
    wait: array [read_t] of boolean;
  end;

  read_rec_t: record
    state: read_state_t;
    line: line_t;
    entry: entry_t;
    base: event_cnt_t;     -- history events before the lookup
    res: data_t;
    err: boolean;
  end;

  -- history of the line as the host sees it, in install order
  event_kind_t: enum { EV_WRITE, EV_LOSS, EV_CARRY };

  event_rec_t: record
    kind: event_kind_t;   -- host write, lost to a fill error, lost to a poisoned line
    line: line_t;
    mask: mask_t;
    val: value_t;
  end;

var
  wq: array [entry_t] of wq_entry_t;
  rd: array [read_t] of read_rec_t;
  dram: array [line_t] of data_t;
  dram_poison: array [line_t] of boolean;
  next_read: read_cnt_t;
  next_write: write_cnt_t;
  ue_left: 0..MAX_INJECTED_UE;
  ev: array [event_t] of event_rec_t;
  nev: event_cnt_t;

-- ENTRY HELPERS

function mask_full(m: mask_t): boolean;
begin
  return forall h: half_t do m[h] end;
end;

function complete(e: entry_t): boolean;
begin
  return mask_full(wq[e].mask) | wq[e].filled;
end;

function pinned(e: entry_t): boolean;
begin
  return exists r: read_t do rd[r].state = R_FWD & rd[r].entry = e end;
end;

function wait_empty(e: entry_t): boolean;
begin
  return forall r: read_t do !wq[e].wait[r] end;
end;

function eligible(e: entry_t): boolean;
begin
  return !wq[e].has_pred
       & wq[e].fill != F_QUEUED & wq[e].fill != F_INFLIGHT
       & complete(e)
       & wait_empty(e);
end;

function find_newest(l: line_t): entry_opt_t;
begin
  for e: entry_t do
    if wq[e].state != E_FREE & wq[e].line = l & wq[e].newest then
      return e;
    endif;
  end;
  return NO_ENTRY;
end;

function find_free(): entry_opt_t;
begin
  for e: entry_t do
    if wq[e].state = E_FREE then
      return e;
    endif;
  end;
  return NO_ENTRY;
end;

function can_install(l: line_t): boolean;
var e: entry_opt_t;
begin
  e := find_newest(l);
  if e != NO_ENTRY then
    if wq[e].state = E_MERGE then
      return true;
    endif;
  endif;
  return find_free() != NO_ENTRY;
end;

procedure free_entry(e: entry_t);
begin
  wq[e].state := E_FREE;
  undefine wq[e].line;
  undefine wq[e].newest;
  undefine wq[e].mask;
  undefine wq[e].data;
  undefine wq[e].filled;
  undefine wq[e].poison;
  undefine wq[e].fill;
  undefine wq[e].fill_data;
  undefine wq[e].fill_ue;
  undefine wq[e].fill_carry;
  undefine wq[e].has_pred;
  undefine wq[e].pred;
  undefine wq[e].wait;
end;

procedure add_event(kind: event_kind_t; l: line_t; m: mask_t; v: value_t);
begin
  assert nev < NUM_EVENT "history overflow";
  ev[nev].kind := kind;
  ev[nev].line := l;
  ev[nev].mask := m;
  ev[nev].val := v;
  nev := nev + 1;
end;

-- OUTCOME CHECKS

function has_bit(k: subset_t; i: event_t): boolean;
var t: 0..NUM_SUBSET;
begin
  t := k;
  for j: event_t do
    if j < i then
      t := t / 2;
    endif;
  end;
  return t % 2 = 1;
end;

-- k selects later events of line l only
function canonical(l: line_t; base: event_cnt_t; k: subset_t): boolean;
begin
  return forall i: event_t do
    has_bit(k, i) -> (i >= base & i < nev & ev[i].line = l)
  end;
end;

-- line l after the events before base and the later events in k equals x
function line_after_is(l: line_t; base: event_cnt_t; k: subset_t; x: data_t; carry: boolean): boolean;
var d: data_t;
begin
  for h: half_t do
    d[h] := 0;
  end;
  for i: event_t do
    if i < nev & ev[i].line = l & (i < base | has_bit(k, i)) & (carry | ev[i].kind != EV_CARRY) then
      for h: half_t do
        if ev[i].mask[h] then
          d[h] := ev[i].val;
        endif;
      end;
    endif;
  end;
  return d = x;
end;

function explains(r: read_t; k: subset_t): boolean;
begin
  return canonical(rd[r].line, rd[r].base, k)
       & line_after_is(rd[r].line, rd[r].base, k, rd[r].res, true);
end;

function outcome_ok(r: read_t): boolean;
begin
  return exists k: subset_t do explains(r, k) end;
end;

function poison_ok(r: read_t): boolean;
begin
  return rd[r].err = (exists h: half_t do rd[r].res[h] = BAD end);
end;

-- the younger read saw every event the older one saw
function monotonic(older: read_t; younger: read_t): boolean;
begin
  return exists k1: subset_t do
    explains(older, k1)
    & exists k2: subset_t do
        explains(younger, k2)
        & forall i: event_t do
            (has_bit(k1, i) & i >= rd[younger].base) -> has_bit(k2, i)
          end
      end
  end;
end;

procedure finish_read(r: read_t);
begin
  rd[r].state := R_DONE;
  assert outcome_ok(r) "read returned a line no write order allows";
  assert poison_ok(r) "poison flag does not match lost bytes";
  for o: read_t do
    if o != r & rd[o].state = R_DONE & rd[o].line = rd[r].line then
      if o < r then
        assert monotonic(o, r) "younger read went back in time";
      else
        assert monotonic(r, o) "younger read went back in time";
      endif;
    endif;
  end;
end;

function quiescent(): boolean;
begin
  return next_read = NUM_READ & next_write = NUM_WRITE
       & (forall r: read_t do rd[r].state = R_DONE end)
       & (forall e: entry_t do wq[e].state = E_FREE end);
end;

-- START

startstate
begin
  for e: entry_t do
    free_entry(e);
  end;
  for r: read_t do
    rd[r].state := R_IDLE;
    undefine rd[r].line;
    undefine rd[r].entry;
    undefine rd[r].base;
    undefine rd[r].res;
    undefine rd[r].err;
  end;
  for l: line_t do
    for h: half_t do
      dram[l][h] := 0;
    end;
    dram_poison[l] := false;
  end;
  next_read := 0;
  next_write := 0;
  ue_left := MAX_INJECTED_UE;
  for i: event_t do
    undefine ev[i];
  end;
  nev := 0;
end;

-- HOST WRITE INSTALL

ruleset l: line_t; mc: mask_code_t do
  rule "write install"
    next_write < NUM_WRITE & can_install(l)
  ==>
  var e: entry_opt_t;
      f: entry_opt_t;
      m: mask_t;
      v: value_t;
  begin
    v := next_write + 1;
    m[0] := mc % 2 = 1;
    m[1] := mc / 2 = 1;
    e := find_newest(l);

    if e != NO_ENTRY & wq[e].state = E_MERGE then
      -- merge
      for h: half_t do
        if m[h] then
          wq[e].data[h] := v;
          wq[e].mask[h] := true;
        endif;
      end;
      if mask_full(wq[e].mask) then
        wq[e].poison := false;
      endif;
    else
      -- allocate behind a locked or sent entry
      f := find_free();
      wq[f].state := E_MERGE;
      wq[f].line := l;
      wq[f].newest := true;
      wq[f].mask := m;
      for h: half_t do
        if m[h] then
          wq[f].data[h] := v;
        endif;
      end;
      wq[f].filled := false;
      wq[f].poison := false;
      wq[f].fill := F_IDLE;
      wq[f].has_pred := false;
      if e != NO_ENTRY then
        wq[e].newest := false;
        if wq[e].state = E_LOCK then
          wq[f].has_pred := true;
          wq[f].pred := e;
        endif;
      endif;
      for r: read_t do
        wq[f].wait[r] := (rd[r].state = R_PEND | rd[r].state = R_RDSENT) & rd[r].line = l;
      end;
    endif;

    add_event(EV_WRITE, l, m, v);
    next_write := next_write + 1;
  end;
end;

-- FILL

ruleset e: entry_t do
  rule "fill request"
    wq[e].state = E_MERGE & !mask_full(wq[e].mask) & !wq[e].filled
    & wq[e].fill = F_IDLE & !wq[e].has_pred
  ==>
  begin
    wq[e].fill := F_QUEUED;
  end;
end;

ruleset e: entry_t; inject: boolean do
  rule "fill RD issue"
    wq[e].state != E_FREE & wq[e].fill = F_QUEUED
    & (inject -> (ue_left > 0 & !dram_poison[wq[e].line]))
  ==>
  begin
    wq[e].fill_data := dram[wq[e].line];
    wq[e].fill_ue := dram_poison[wq[e].line] | inject;
    wq[e].fill_carry := dram_poison[wq[e].line];
    if inject then
      ue_left := ue_left - 1;
    endif;
    wq[e].fill := F_INFLIGHT;
  end;
end;

ruleset e: entry_t do
  rule "fill return"
    wq[e].state != E_FREE & wq[e].fill = F_INFLIGHT
  ==>
  var lost: mask_t;
  begin
    switch wq[e].state
    case E_MERGE:
      if !mask_full(wq[e].mask) then
        for h: half_t do
          lost[h] := !wq[e].mask[h];
          if lost[h] then
            if wq[e].fill_ue then
              wq[e].data[h] := BAD;
            else
              wq[e].data[h] := wq[e].fill_data[h];
            endif;
          endif;
        end;
        wq[e].filled := true;
        if wq[e].fill_ue then
          wq[e].poison := true;
          if wq[e].fill_carry then
            add_event(EV_CARRY, wq[e].line, lost, BAD);
          else
            add_event(EV_LOSS, wq[e].line, lost, BAD);
          endif;
        endif;
      endif;
      wq[e].fill := F_DONE;
      undefine wq[e].fill_data;
      undefine wq[e].fill_ue;
      undefine wq[e].fill_carry;
    else
      error "fill return in an entry that does not expect it";
    endswitch;
  end;
end;

-- HOST READ

ruleset l: line_t do
  rule "read lookup"
    next_read < NUM_READ
  ==>
  var e: entry_opt_t;
      r: read_t;
  begin
    r := next_read;
    e := find_newest(l);
    rd[r].line := l;
    rd[r].base := nev;
    if e != NO_ENTRY then
      rd[r].state := R_FWD;
      rd[r].entry := e;
    else
      rd[r].state := R_PEND;
    endif;
    next_read := next_read + 1;
  end;
end;

ruleset r: read_t do
  rule "host RD issue"
    rd[r].state = R_PEND
  ==>
  begin
    rd[r].res := dram[rd[r].line];
    rd[r].err := dram_poison[rd[r].line];
    rd[r].state := R_RDSENT;
  end;
end;

-- the write queue sees the RD on the issue bus a cycle later
ruleset r: read_t do
  rule "RD issue seen by write queue"
    rd[r].state = R_RDSENT
  ==>
  begin
    for e: entry_t do
      if wq[e].state != E_FREE then
        wq[e].wait[r] := false;
      endif;
    end;
    finish_read(r);
  end;
end;

ruleset r: read_t do
  rule "forward"
    rd[r].state = R_FWD
    & complete(rd[r].entry)
    & (FWD_WAITS_FOR_PENDING -> wait_empty(rd[r].entry))
    & !(exists o: read_t do o < r & rd[o].state = R_FWD & rd[o].entry = rd[r].entry end)
  ==>
  var e: entry_t;
  begin
    e := rd[r].entry;
    rd[r].res := wq[e].data;
    rd[r].err := wq[e].poison;
    undefine rd[r].entry;
    finish_read(r);
    if wq[e].state = E_DRAINED & !pinned(e) then
      free_entry(e);
    endif;
  end;
end;

-- HOST WRITE DRAIN

ruleset e: entry_t do
  rule "WR pick locks entry"
    wq[e].state = E_MERGE & eligible(e)
  ==>
  begin
    wq[e].state := E_LOCK;
  end;
end;

ruleset e: entry_t do
  rule "WR issue"
    wq[e].state = E_LOCK
  ==>
  begin
    assert eligible(e) "locked entry lost its WR eligibility";
    dram[wq[e].line] := wq[e].data;
    dram_poison[wq[e].line] := wq[e].poison;
    wq[e].state := E_SENT;
    for s: entry_t do
      if wq[s].state != E_FREE then
        if wq[s].has_pred then
          if wq[s].pred = e then
            wq[s].has_pred := false;
            undefine wq[s].pred;
          endif;
        endif;
      endif;
    end;
  end;
end;

ruleset e: entry_t do
  rule "WDB read for WR"
    wq[e].state = E_SENT
  ==>
  begin
    wq[e].state := E_DRAINED;
    if !pinned(e) then
      free_entry(e);
    endif;
  end;
end;

-- Every rule but this one uses up a bounded amount of remaining work, so the
-- state graph has no other cycle and a state with no enabled rule is a deadlock.
rule "idle"
  quiescent()
==>
begin
end;

-- PROPERTIES

invariant "one mergeable entry per line"
  forall a: entry_t do forall b: entry_t do
    (a != b & wq[a].state = E_MERGE & wq[b].state = E_MERGE) -> wq[a].line != wq[b].line
  end end;

invariant "one newest entry per line"
  forall a: entry_t do forall b: entry_t do
    (a != b & wq[a].state != E_FREE & wq[b].state != E_FREE & wq[a].line = wq[b].line)
    -> !(wq[a].newest & wq[b].newest)
  end end;

invariant "a mergeable entry is the newest of its line"
  forall e: entry_t do wq[e].state = E_MERGE -> wq[e].newest end;

invariant "poison only on an entry holding lost bytes"
  forall e: entry_t do
    wq[e].state != E_FREE ->
      (wq[e].poison = (wq[e].filled & exists h: half_t do !wq[e].mask[h] & wq[e].data[h] = BAD end))
  end;

invariant "nothing lost or duplicated in DRAM"
  quiescent() ->
    forall l: line_t do
      line_after_is(l, nev, 0, dram[l], !STRICT_POISON)
      & dram_poison[l] = (exists h: half_t do dram[l][h] = BAD end)
    end;
