const
  NUM_READ: 2;
  NUM_WRITE: 3;
  NUM_ENTRY: 2;
  NUM_HALF: 2;
  MAX_INJECTED_UE: 0;       -- uncorrectable fills are checked at two writes
  NUM_EVENT: 2 * NUM_WRITE;
  NUM_SUBSET: 64;          -- 2 ^ NUM_EVENT
  BAD: NUM_WRITE + 1;
  NO_ENTRY: NUM_ENTRY;
  FIFO_DEPTH: NUM_ENTRY;

  -- Same-cycle hazards. Each one set false shows the failure it prevents.
  WAIT_FROM_LOOKUP_Q: true;    -- allocation also waits on last cycle's missed lookup
  WAIT_SKIPS_RD_EVENT: true;   -- allocation does not wait on a read whose RD event is seen now
  PRED_SKIPS_WR_EVENT: true;   -- allocation takes no predecessor whose WR event is seen now
  FREE_SEES_LOOKUP: true;      -- an entry matched by this cycle's lookup is not freed
  EXPORT_FROM_NEXT: true;      -- scheduler exports are computed from the next state
  S1B_SKIPS_OWN_PICK: true;    -- S1b never picks what its output register holds

  FWD_WAITS_FOR_PENDING: false;

type
  read_t: 0..NUM_READ-1;
  read_cnt_t: 0..NUM_READ;
  write_cnt_t: 0..NUM_WRITE;
  entry_t: 0..NUM_ENTRY-1;
  entry_opt_t: 0..NUM_ENTRY;
  half_t: 0..NUM_HALF-1;
  value_t: 0..BAD;
  event_t: 0..NUM_EVENT-1;
  event_cnt_t: 0..NUM_EVENT;
  subset_t: 0..NUM_SUBSET-1;
  mask_code_t: 0..3;       -- 0 no write presented
  mask_t: array [half_t] of boolean;
  data_t: array [half_t] of value_t;
  fifo_idx_t: 0..FIFO_DEPTH-1;
  fifo_cnt_t: 0..FIFO_DEPTH;

  -- column pick targets: host reads, the fill index, write entries
  pick_kind_t: enum { P_NONE, P_READ, P_FILL, P_WRITE };
  pick_t: record
    kind: pick_kind_t;
    read: read_t;
    entry: entry_t;
  end;
  pick_code_t: 0..NUM_READ + 1 + NUM_ENTRY;  -- 0 none, then reads, fill, entries
  port_t: 0..NUM_ENTRY + 1;  -- 0 idle, 1 WR read, 2.. forward from entry port - 2

  entry_state_t: enum { E_FREE, E_MERGE, E_LOCK, E_SENT, E_DRAINED };
  fill_state_t: enum { F_IDLE, F_REQ, F_OUT, F_DONE };
  read_state_t: enum { R_IDLE, R_LOOKED, R_PEND, R_ISSUED, R_FWD, R_DONE };

  wq_entry_t: record
    state: entry_state_t;
    newest: boolean;
    mask: mask_t;
    data: data_t;
    filled: boolean;
    poison: boolean;
    fill: fill_state_t;
    has_pred: boolean;
    pred: entry_t;
    wait: array [read_t] of boolean;
    sent_data: data_t;     -- WR data as DRAM took it at the WR command
    sent_poison: boolean;
  end;

  read_rec_t: record
    state: read_state_t;
    entry: entry_t;
    base: event_cnt_t;
    res: data_t;
    err: boolean;
  end;

  event_rec_t: record
    mask: mask_t;
    val: value_t;
  end;

  fill_ret_t: record
    entry: entry_t;
    data: data_t;
    ue: boolean;
  end;

  wdb_req_t: record
    entry: entry_t;
    ripe: boolean;         -- one cycle old, the PHY may name it now
  end;

var
  -- write queue
  wq: array [entry_t] of wq_entry_t;
  fm_valid: boolean;       -- fill merge register, WDB write next cycle
  fm: fill_ret_t;
  lq_miss_valid: boolean;  -- wq_rq_lookup_q of a read that missed
  lq_miss_read: read_t;
  wq_export_q: array [entry_t] of boolean;

  -- read queue
  rd: array [read_t] of read_rec_t;
  rq_pending_q: array [read_t] of boolean;
  rq_export_q: array [read_t] of boolean;
  fill_idx_valid: boolean;
  fill_idx_entry: entry_t;
  fill_idx_issued: boolean;
  fill_export_q: boolean;

  -- scheduler and timing checker
  cand_q: array [pick_code_t] of boolean;
  col_pick_q: pick_t;
  prev_pick_q: pick_t;
  issue_q: pick_t;

  -- PHY side
  fill_fifo: array [fifo_idx_t] of fill_ret_t;
  fill_cnt: fifo_cnt_t;
  wdb_fifo: array [fifo_idx_t] of wdb_req_t;
  wdb_cnt: fifo_cnt_t;

  -- front end
  next_read: read_cnt_t;
  next_write: write_cnt_t;
  wr_hold: mask_code_t;    -- write held in the install stage
  credit: 0..NUM_ENTRY;    -- free entries as the front end counts them
  release_q: 0..NUM_ENTRY; -- wq_fe_release of last cycle

  -- memory and history
  dram: data_t;
  dram_poison: boolean;
  ue_left: 0..MAX_INJECTED_UE;
  ev: array [event_t] of event_rec_t;
  nev: event_cnt_t;
  tick: boolean;

-- HELPERS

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
  return (wq[e].state = E_MERGE | wq[e].state = E_LOCK)
       & !wq[e].has_pred
       & wq[e].fill != F_REQ & wq[e].fill != F_OUT
       & complete(e)
       & wait_empty(e);
end;

-- the read queue learns of an RD only from its issue event
function rq_waiting(r: read_t): boolean;
begin
  return rd[r].state = R_PEND | rd[r].state = R_ISSUED;
end;

function find_newest(): entry_opt_t;
begin
  for e: entry_t do
    if wq[e].state != E_FREE & wq[e].newest then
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

function pick_code(p: pick_t): pick_code_t;
begin
  switch p.kind
  case P_READ: return 1 + p.read;
  case P_FILL: return 1 + NUM_READ;
  case P_WRITE: return 2 + NUM_READ + p.entry;
  else return 0;
  endswitch;
end;

procedure clear_pick(var p: pick_t);
begin
  p.kind := P_NONE;
  undefine p.read;
  undefine p.entry;
end;

procedure free_entry(e: entry_t);
begin
  wq[e].state := E_FREE;
  undefine wq[e].newest;
  undefine wq[e].mask;
  undefine wq[e].data;
  undefine wq[e].filled;
  undefine wq[e].poison;
  undefine wq[e].fill;
  undefine wq[e].has_pred;
  undefine wq[e].pred;
  undefine wq[e].wait;
  undefine wq[e].sent_data;
  undefine wq[e].sent_poison;
end;

procedure add_event(m: mask_t; v: value_t);
begin
  assert nev < NUM_EVENT "history overflow";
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

function explains(r: read_t; k: subset_t): boolean;
var d: data_t;
begin
  for i: event_t do
    if has_bit(k, i) & (i < rd[r].base | i >= nev) then
      return false;
    endif;
  end;
  for h: half_t do
    d[h] := 0;
  end;
  for i: event_t do
    if i < nev & (i < rd[r].base | has_bit(k, i)) then
      for h: half_t do
        if ev[i].mask[h] then
          d[h] := ev[i].val;
        endif;
      end;
    endif;
  end;
  return d = rd[r].res;
end;

function final_line_is(x: data_t): boolean;
var d: data_t;
begin
  for h: half_t do
    d[h] := 0;
  end;
  for i: event_t do
    if i < nev then
      for h: half_t do
        if ev[i].mask[h] then
          d[h] := ev[i].val;
        endif;
      end;
    endif;
  end;
  return d = x;
end;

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

procedure check_read(r: read_t);
begin
  assert exists k: subset_t do explains(r, k) end "read returned a line no write order allows";
  assert rd[r].err = (exists h: half_t do rd[r].res[h] = BAD end) "poison flag does not match lost bytes";
  for o: read_t do
    if o != r & (rd[o].state = R_DONE | rd[o].state = R_ISSUED) then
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
  return next_read = NUM_READ & next_write = NUM_WRITE & wr_hold = 0
       & (forall r: read_t do rd[r].state = R_DONE end)
       & (forall e: entry_t do wq[e].state = E_FREE end)
       & !fm_valid & fill_cnt = 0 & wdb_cnt = 0 & !fill_idx_valid & release_q = 0;
end;

-- START

startstate
begin
  for e: entry_t do
    free_entry(e);
    wq_export_q[e] := false;
  end;
  fm_valid := false;
  undefine fm;
  lq_miss_valid := false;
  undefine lq_miss_read;
  for r: read_t do
    rd[r].state := R_IDLE;
    undefine rd[r].entry;
    undefine rd[r].base;
    undefine rd[r].res;
    undefine rd[r].err;
    rq_pending_q[r] := false;
    rq_export_q[r] := false;
  end;
  fill_idx_valid := false;
  undefine fill_idx_entry;
  undefine fill_idx_issued;
  fill_export_q := false;
  for c: pick_code_t do
    cand_q[c] := false;
  end;
  clear_pick(col_pick_q);
  clear_pick(prev_pick_q);
  clear_pick(issue_q);
  undefine fill_fifo;
  fill_cnt := 0;
  undefine wdb_fifo;
  wdb_cnt := 0;
  next_read := 0;
  next_write := 0;
  wr_hold := 0;
  credit := NUM_ENTRY;
  release_q := 0;
  for h: half_t do
    dram[h] := 0;
  end;
  dram_poison := false;
  ue_left := MAX_INJECTED_UE;
  undefine ev;
  nev := 0;
  tick := false;
end;

-- ONE CLOCK CYCLE
-- Inputs: a read install, a new write for the install stage, the S1b pick, S2 issue or
-- drop, a fill burst out of the decoder (with or without an injected error), and the WDB
-- read port use (WR read named by the PHY, or a forward with the return buffer ready).

ruleset new_read: boolean; new_write: mask_code_t; pick: pick_code_t; s2_issue: boolean;
        fill_out: 0..2; port: port_t do
  rule "cycle"
    (new_read -> next_read < NUM_READ)
    & (new_write != 0 -> (next_write < NUM_WRITE & wr_hold = 0 & credit > 0))
    & (pick != 0 -> (cand_q[pick] & !(S1B_SKIPS_OWN_PICK & pick = pick_code(col_pick_q))))
    & (s2_issue -> col_pick_q.kind != P_NONE)
    & (fill_out != 0 -> fill_cnt > 0)
    & (fill_out = 2 -> (ue_left > 0 & !fill_fifo[0].ue))
    & (port = 1 -> (wdb_cnt > 0 & wdb_fifo[0].ripe))
    & (port >= 2 -> wq[port - 2].state != E_FREE)
    & !quiescent()
  ==>
  var nwq: array [entry_t] of wq_entry_t;
      nrd: array [read_t] of read_rec_t;
      r: read_t;
      e: entry_opt_t;
      f: entry_opt_t;
      hit_entry: entry_opt_t;
      lookup_read: boolean;
      lookup_missed: boolean;
      wr_code: mask_code_t;
      wm: mask_t;
      v: value_t;
      rd_event: array [read_t] of boolean;
      wr_event: entry_opt_t;
      lost: mask_t;
      fr: fill_ret_t;
      fwd_read: read_t;
      fwd_entry: entry_t;
      fwd_found: boolean;
      wr_sent: entry_opt_t;
      new_fm_valid: boolean;
      new_fm: fill_ret_t;
      nfill_valid: boolean;
      nfill_entry: entry_t;
      nfill_issued: boolean;
      req_entry: entry_opt_t;
      base_now: event_cnt_t;
      released: 0..NUM_ENTRY;
      p: pick_t;
      done_now: array [read_t] of boolean;
      lag_rq_export: array [read_t] of boolean;
      lag_wq_export: array [entry_t] of boolean;
  begin
    nwq := wq;
    nrd := rd;
    released := 0;
    credit := credit + release_q;
    if new_write != 0 then
      credit := credit - 1;
    endif;
    base_now := nev;
    nfill_valid := fill_idx_valid;
    if fill_idx_valid then
      nfill_entry := fill_idx_entry;
      nfill_issued := fill_idx_issued;
    else
      undefine nfill_entry;
      undefine nfill_issued;
    endif;
    wr_sent := NO_ENTRY;
    for x: read_t do
      done_now[x] := false;
      lag_rq_export[x] := rq_waiting(x);
    end;
    for x: entry_t do
      lag_wq_export[x] := eligible(x);
    end;
    new_fm_valid := false;
    undefine new_fm;

    -- ISSUE EVENTS SEEN BY THE QUEUES (tc_issue, one cycle after S2)
    for x: read_t do
      rd_event[x] := false;
    end;
    wr_event := NO_ENTRY;
    switch issue_q.kind
    case P_READ:
      rd_event[issue_q.read] := true;
      assert rd[issue_q.read].state = R_ISSUED "RD event for a read not issued";
      nrd[issue_q.read].state := R_DONE;
      for x: entry_t do
        if wq[x].state != E_FREE then
          nwq[x].wait[issue_q.read] := false;
        endif;
      end;
    case P_FILL:
      assert fill_idx_valid & fill_idx_issued "fill RD event without a fill";
      nfill_valid := false;
      undefine nfill_entry;
      undefine nfill_issued;
    case P_WRITE:
      wr_event := issue_q.entry;
      assert wq[issue_q.entry].state = E_LOCK "WR event for an entry that is not locked";
      nwq[issue_q.entry].state := E_SENT;
      for s: entry_t do
        if wq[s].state != E_FREE then
          if wq[s].has_pred then
            if wq[s].pred = issue_q.entry then
              nwq[s].has_pred := false;
              undefine nwq[s].pred;
              if !mask_full(wq[s].mask) & wq[s].fill = F_IDLE then
                nwq[s].fill := F_REQ;
              endif;
            endif;
          endif;
        endif;
      end;
      assert wdb_cnt < FIFO_DEPTH "WDB request FIFO overflow";
      wdb_fifo[wdb_cnt].entry := issue_q.entry;
      wdb_fifo[wdb_cnt].ripe := false;
      wdb_cnt := wdb_cnt + 1;
    else
    endswitch;

    -- READ QUEUE TAKES LAST CYCLE'S LOOKUP RESULT
    for x: read_t do
      if rd[x].state = R_LOOKED then
        nrd[x].state := R_PEND;
      endif;
    end;

    -- LOOKUP IN THE INSTALL STAGE
    lookup_read := new_read;
    lookup_missed := false;
    hit_entry := NO_ENTRY;
    if new_read then
      r := next_read;
      hit_entry := find_newest();
      nrd[r].base := base_now;
      if hit_entry != NO_ENTRY then
        nrd[r].state := R_FWD;
        nrd[r].entry := hit_entry;
      else
        nrd[r].state := R_LOOKED;
        lookup_missed := true;
      endif;
      next_read := next_read + 1;
    endif;

    -- S2: ISSUE OR DROP THE REGISTERED PICK
    clear_pick(p);
    if s2_issue then
      p := col_pick_q;
      switch col_pick_q.kind
      case P_READ:
        assert rd[col_pick_q.read].state = R_PEND "RD issued for a read that is not a candidate";
        nrd[col_pick_q.read].state := R_ISSUED;
        nrd[col_pick_q.read].res := dram;
        nrd[col_pick_q.read].err := dram_poison;
        done_now[col_pick_q.read] := true;
      case P_FILL:
        assert fill_idx_valid & !fill_idx_issued "fill RD issued twice";
        assert wq[fill_idx_entry].fill = F_OUT "fill RD for an entry without an outstanding fill";
        nfill_issued := true;
        assert fill_cnt < FIFO_DEPTH "fill FIFO overflow";
        fill_fifo[fill_cnt].entry := fill_idx_entry;
        fill_fifo[fill_cnt].data := dram;
        fill_fifo[fill_cnt].ue := dram_poison;
        fill_cnt := fill_cnt + 1;
      case P_WRITE:
        assert eligible(col_pick_q.entry) "WR issued for an entry that may not issue";
        wr_sent := col_pick_q.entry;
      else
      endswitch;
    endif;

    -- LOCK FROM THE REGISTERED PICK
    if col_pick_q.kind = P_WRITE then
      switch wq[col_pick_q.entry].state
      case E_MERGE:
        nwq[col_pick_q.entry].state := E_LOCK;
      case E_LOCK:
      else
        error "write pick for an entry that cannot be picked";
      endswitch;
    endif;

    -- FILL MERGE TAKES THE WDB WRITE PORT
    if fm_valid then
      e := fm.entry;
      if wq[e].state != E_MERGE | wq[e].fill != F_OUT then
        error "fill merge into an entry that does not expect it";
      endif;
      if !mask_full(wq[e].mask) then
        for h: half_t do
          lost[h] := !wq[e].mask[h];
          if lost[h] then
            if fm.ue then
              nwq[e].data[h] := BAD;
            else
              nwq[e].data[h] := fm.data[h];
            endif;
          endif;
        end;
        nwq[e].filled := true;
        if fm.ue then
          nwq[e].poison := true;
          add_event(lost, BAD);
        endif;
      endif;
      nwq[e].fill := F_DONE;
    endif;

    -- WRITE INSTALL (held while the fill merge has the write port)
    wr_code := wr_hold;
    if new_write != 0 then
      wr_code := new_write;
      next_write := next_write + 1;
    endif;
    if wr_code != 0 & !fm_valid then
      v := next_write;
      wm[0] := wr_code % 2 = 1;
      wm[1] := wr_code / 2 = 1;
      e := find_newest();
      if e != NO_ENTRY & wq[e].state = E_MERGE then
        for h: half_t do
          if wm[h] then
            nwq[e].data[h] := v;
            nwq[e].mask[h] := true;
          endif;
        end;
        if mask_full(nwq[e].mask) then
          nwq[e].poison := false;
        endif;
        released := released + 1;
      else
        f := find_free();
        assert f != NO_ENTRY "install without a free entry";
        nwq[f].state := E_MERGE;
        nwq[f].newest := true;
        nwq[f].mask := wm;
        undefine nwq[f].data;
        for h: half_t do
          if wm[h] then
            nwq[f].data[h] := v;
          endif;
        end;
        nwq[f].filled := false;
        nwq[f].poison := false;
        nwq[f].has_pred := false;
        undefine nwq[f].pred;
        undefine nwq[f].sent_data;
        undefine nwq[f].sent_poison;
        if e != NO_ENTRY then
          nwq[e].newest := false;
          if wq[e].state = E_LOCK & !(PRED_SKIPS_WR_EVENT & wr_event = e) then
            nwq[f].has_pred := true;
            nwq[f].pred := e;
          endif;
        endif;
        if !nwq[f].has_pred & !mask_full(wm) then
          nwq[f].fill := F_REQ;
        else
          nwq[f].fill := F_IDLE;
        endif;
        for x: read_t do
          nwq[f].wait[x] :=
            (rq_pending_q[x] & !(WAIT_SKIPS_RD_EVENT & rd_event[x]))
            | (lookup_missed & x = r)
            | (WAIT_FROM_LOOKUP_Q & lq_miss_valid & x = lq_miss_read);
        end;
      endif;
      add_event(wm, v);
      wr_hold := 0;
    else
      wr_hold := wr_code;
    endif;

    -- WR DATA AS DRAM TAKES IT (the WDB read later must return the same)
    if wr_sent != NO_ENTRY then
      dram := nwq[wr_sent].data;
      dram_poison := nwq[wr_sent].poison;
      nwq[wr_sent].sent_data := nwq[wr_sent].data;
      nwq[wr_sent].sent_poison := nwq[wr_sent].poison;
    endif;

    -- FILL REQUEST HANDSHAKE (one internal index)
    if !fill_idx_valid then
      req_entry := NO_ENTRY;
      for x: entry_t do
        if req_entry = NO_ENTRY & wq[x].state != E_FREE then
          if wq[x].fill = F_REQ then
            req_entry := x;
          endif;
        endif;
      end;
      if req_entry != NO_ENTRY then
        nwq[req_entry].fill := F_OUT;
        nfill_valid := true;
        nfill_entry := req_entry;
        nfill_issued := false;
      endif;
    endif;

    -- DECODER OUTPUT FOR A FILL
    if fill_out != 0 then
      fr := fill_fifo[0];
      if fill_out = 2 then
        fr.ue := true;
        ue_left := ue_left - 1;
      endif;
      for i: fifo_idx_t do
        if i + 1 < fill_cnt then
          fill_fifo[i] := fill_fifo[i + 1];
        endif;
      end;
      undefine fill_fifo[fill_cnt - 1];
      fill_cnt := fill_cnt - 1;
      if wq[fr.entry].state = E_FREE then
        error "fill return for a free entry";
      endif;
      if wq[fr.entry].fill != F_OUT then
        error "fill return for an entry without an outstanding fill";
      endif;
      new_fm_valid := true;
      new_fm := fr;
    endif;

    -- WDB READ PORT
    if port = 1 then
      e := wdb_fifo[0].entry;
      for i: fifo_idx_t do
        if i + 1 < wdb_cnt then
          wdb_fifo[i] := wdb_fifo[i + 1];
        endif;
      end;
      undefine wdb_fifo[wdb_cnt - 1];
      wdb_cnt := wdb_cnt - 1;
      if wq[e].state != E_SENT then
        error "WDB read for WR of an entry that has not sent it";
      endif;
      assert wq[e].data = wq[e].sent_data & wq[e].poison = wq[e].sent_poison
        "WR data changed between the WR command and the WDB read";
      nwq[e].state := E_DRAINED;
    elsif port >= 2 then
      fwd_entry := port - 2;
      fwd_found := false;
      for x: read_t do
        if !fwd_found & rd[x].state = R_FWD then
          if rd[x].entry = fwd_entry then
            fwd_found := true;
            fwd_read := x;
          endif;
        endif;
      end;
      if fwd_found & complete(fwd_entry)
         & (FWD_WAITS_FOR_PENDING -> wait_empty(fwd_entry)) then
        nrd[fwd_read].state := R_DONE;
        nrd[fwd_read].res := wq[fwd_entry].data;
        nrd[fwd_read].err := wq[fwd_entry].poison;
        done_now[fwd_read] := true;
        undefine nrd[fwd_read].entry;
      endif;
    endif;

    -- COMMIT
    wq := nwq;
    rd := nrd;
    fill_idx_valid := nfill_valid;
    if nfill_valid then
      fill_idx_entry := nfill_entry;
      fill_idx_issued := nfill_issued;
    else
      undefine fill_idx_entry;
      undefine fill_idx_issued;
    endif;
    fm_valid := new_fm_valid;
    fm := new_fm;

    -- FREE AFTER THE WR READ AND THE LAST FORWARD
    -- (pins as registered before this cycle's lookup)
    for x: entry_t do
      if wq[x].state = E_DRAINED
         & !(exists y: read_t do
               rd[y].state = R_FWD & rd[y].entry = x & !(lookup_read & !lookup_missed & y = r)
             end)
         & !(FREE_SEES_LOOKUP & hit_entry = x) then
        free_entry(x);
        released := released + 1;
      endif;
    end;

    for x: read_t do
      if done_now[x] then
        check_read(x);
      endif;
    end;

    release_q := released;

    -- LOOKUP REGISTER TO THE READ QUEUE
    lq_miss_valid := lookup_missed;
    if lookup_missed then
      lq_miss_read := r;
    else
      undefine lq_miss_read;
    endif;

    -- S1A CANDIDATES AND S1B PICK
    for c: pick_code_t do
      cand_q[c] := false;
    end;
    for x: read_t do
      cand_q[1 + x] := rq_export_q[x];
    end;
    cand_q[1 + NUM_READ] := fill_export_q;
    for x: entry_t do
      cand_q[2 + NUM_READ + x] := wq_export_q[x];
    end;
    cand_q[pick_code(col_pick_q)] := false;
    cand_q[pick_code(prev_pick_q)] := false;
    cand_q[0] := false;

    -- EXPORTS FROM THE QUEUES
    for x: read_t do
      rq_pending_q[x] := rq_waiting(x);
      if EXPORT_FROM_NEXT then
        rq_export_q[x] := rq_waiting(x);
      else
        rq_export_q[x] := lag_rq_export[x];
      endif;
    end;
    fill_export_q := fill_idx_valid;
    for x: entry_t do
      if EXPORT_FROM_NEXT then
        wq_export_q[x] := eligible(x);
      else
        wq_export_q[x] := lag_wq_export[x];
      endif;
    end;

    prev_pick_q := col_pick_q;
    clear_pick(col_pick_q);
    if pick != 0 then
      if pick <= NUM_READ then
        col_pick_q.kind := P_READ;
        col_pick_q.read := pick - 1;
      elsif pick = NUM_READ + 1 then
        col_pick_q.kind := P_FILL;
      else
        col_pick_q.kind := P_WRITE;
        col_pick_q.entry := pick - NUM_READ - 2;
      endif;
    endif;
    issue_q := p;

    -- the PHY names a WR read at least one cycle after the queues saw its WR
    for i: fifo_idx_t do
      if i < wdb_cnt then
        wdb_fifo[i].ripe := true;
      endif;
    end;
  end;
end;

rule "done"
  quiescent()
==>
begin
  tick := !tick;
end;

-- PROPERTIES

invariant "one mergeable entry"
  forall a: entry_t do forall b: entry_t do
    (a != b & wq[a].state = E_MERGE) -> wq[b].state != E_MERGE
  end end;

invariant "one newest entry"
  forall a: entry_t do forall b: entry_t do
    (a != b & wq[a].state != E_FREE & wq[b].state != E_FREE) -> !(wq[a].newest & wq[b].newest)
  end end;

invariant "a forward-waiting read points at a live entry"
  forall r: read_t do rd[r].state = R_FWD -> wq[rd[r].entry].state != E_FREE end;

invariant "nothing lost or duplicated in DRAM"
  quiescent() ->
    (final_line_is(dram) & dram_poison = (exists h: half_t do dram[h] = BAD end));
