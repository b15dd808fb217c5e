-- ===========================================================================
-- ksl_messages.m
-- Rollback and I/O-log message protocol
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Size
-- ---------------------------------------------------------------------------

-- Left out to stay under five minutes: non-memory instructions, interrupts
-- and the replay mask, the fetch port, the sequence window, write and
-- normal-read error responses, a full hold buffer (three accesses, four
-- entries), sequence wrap, and the third rollback that escalates. Repeated
-- differences of one upset, cycle timing and the order of the data-port
-- valids are in the pipeline model, and so is a load that retires before
-- its data. A store's W is never taken before its AW.

const
  NACC     : 3;      -- data accesses before the closing WFI
  HOLD     : 4;      -- hold-buffer entries
  LOGN     : 3;      -- I/O-log entries
  LOG_BP   : true;   -- release waits while the log is full
  NOUT     : 4;      -- outstanding data requests per core
  MAXF     : 2;      -- single-copy upsets, so at most two rollbacks
  MAXDEP   : 1;      -- common-mode departures on re-execution
  QN       : 7;      -- realignment depth in events
  GARBAGE  : 7;

  -- Rule switches, true is the corrected rule set.
  FIX_ANS_ORDER  : true;   -- read answers reach the core in acceptance order
  FIX_WRITE_CMC  : true;   -- uncommitted write leaves only as the oldest uncommitted access
  FIX_COMMIT_RP  : true;   -- an access at a replay entry commits after its match
  FIX_NRD_HOLD   : true;   -- a normal read at a replay entry waits for compare
  KEEP_COMMITTED : true;   -- committed held stores survive a freeze
  LOAD_BEHIND_ST : true;   -- no load while a store's entry is incomplete

type
  Acc   : 0..NACC-1;
  Rec   : 0..NACC;
  Cnt   : 0..NACC+1;
  Val   : 0..GARBAGE;
  Kind  : enum { NRD, NWR, DRD, DWR, BRD };
  Id    : 0..1;
  Sts   : enum { OKAY, SLVERR };
  Gst   : enum { IDLE, HELD, SENT, ANSWER, DONE };
  Part  : enum { P_AW, P_W, P_BOTH };
  Phase : enum { RUN, FROZEN, RESTORE, FAILSAFE };
  EvTyp : enum { E_REQ, E_RET };
  QIx   : 0..QN-1;
  QCnt  : 0..QN;
  LIx   : 0..LOGN-1;
  LCnt  : 0..LOGN;
  SIx   : 0..NACC-1;
  SCnt  : 0..NACC;

  Instr : record
    kind : Kind;
    id   : Id;
  end;

  Event : record
    typ  : EvTyp;
    rec  : Rec;
    bad  : boolean;
    trap : boolean;
  end;

  LogEntry : record
    seq  : Acc;
    kind : Kind;
    resp : boolean;
    sts  : Sts;
    data : Val;
  end;

  Fifo : record
    item  : array [SIx] of Acc;
    count : SCnt;
  end;

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  prog      : array [Acc] of Instr;

  -- core 0 (core 1 is the realignment queue plus its own upsets)
  c0_req    : Cnt;
  c0_ret    : Cnt;
  c0_have   : array [Acc] of boolean;
  c0_sts    : array [Acc] of Sts;
  c0_div    : boolean;

  -- compare
  cq        : array [QIx] of Event;
  cq_count  : QCnt;
  cdiff     : boolean;
  mm_events : 0..2;

  -- commit gate, indexed by sequence number
  g_next    : Cnt;
  g_st      : array [Acc] of Gst;
  g_kind    : array [Acc] of Kind;
  g_bad     : array [Acc] of boolean;
  g_dep     : array [Acc] of boolean;
  g_cmp     : array [Acc] of boolean;
  g_ret     : array [Acc] of boolean;
  g_fwd     : array [Acc] of Val;
  g_ans_sts : array [Acc] of Sts;
  g_ans_dat : array [Acc] of Val;
  g_lix     : array [Acc] of LIx;
  g_err     : array [Acc] of boolean;
  g_part    : array [Acc] of Part;    -- store halves taken

  -- I/O log
  lg        : array [LIx] of LogEntry;
  l_head    : LIx;
  l_count   : LCnt;
  r_ptr     : LIx;
  r_left    : LCnt;

  -- shadow state
  chk       : array [Rec] of boolean;
  trap      : array [Rec] of boolean;
  cpc       : Cnt;
  cmc       : SCnt;

  -- sequencer
  phase     : Phase;
  restored  : boolean;
  rollbacks : 0..3;
  faults    : 0..MAXF;
  departs   : 0..MAXDEP;

  -- system side
  sys_w     : Fifo;
  sys_r     : array [Id] of Fifo;
  mem       : Val;
  dev_ops   : Val;
  sent      : array [Acc] of 0..2;
  wdone     : array [Acc] of boolean;
  dev_sts   : array [Acc] of Sts;
  dev_dat   : array [Acc] of Val;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------

function is_write(k : Kind) : boolean;
begin
  return k = NWR | k = DWR;
end;

function is_read(k : Kind) : boolean;
begin
  return k = NRD | k = DRD | k = BRD;
end;

function is_held(k : Kind) : boolean;
begin
  return k != NRD;
end;

function expect_mem(s : Acc) : Val;
var v : Val;
begin
  v := 0;
  for j : Acc do
    if j < s & prog[j].kind = NWR then v := j + 1; endif;
  endfor;
  return v;
end;

function expect_final() : Val;
var v : Val;
begin
  v := 0;
  for j : Acc do
    if prog[j].kind = NWR then v := j + 1; endif;
  endfor;
  return v;
end;

function log_pos(l : LIx) : LIx;
begin
  return (l + LOGN - l_head) % LOGN;
end;

function logged_for_replay(s : Acc) : boolean;
begin
  return r_left > 0 & exists l : LIx do
    log_pos(l) >= log_pos(r_ptr) & log_pos(l) < l_count & lg[l].seq = s
  endexists;
end;

-- an older or equal replay entry is still unmatched
function replay_blocks(s : Acc) : boolean;
begin
  return r_left > 0 & s >= lg[r_ptr].seq;
end;

function replay_seq_is(s : Acc) : boolean;
begin
  return r_left > 0 & lg[r_ptr].seq = s;
end;

function complete(s : Acc) : boolean;
begin
  return !is_write(prog[s].kind) | g_part[s] = P_BOTH;
end;

function entry_incomplete() : boolean;
begin
  return exists j : Acc do g_st[j] = HELD & !complete(j) endexists;
end;

function hold_count() : 0..NACC;
var n : 0..NACC;
begin
  n := 0;
  for j : Acc do
    if (g_st[j] = HELD | g_st[j] = SENT) & is_held(g_kind[j]) &
       (g_st[j] = HELD | is_write(g_kind[j])) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function older_held(s : Acc) : boolean;
begin
  return exists j : Acc do j < s & g_st[j] = HELD & is_held(g_kind[j]) endexists;
end;

function older_write_open(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | g_st[j] = SENT) & is_write(g_kind[j])
  endexists;
end;

function older_same_id_held(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & g_st[j] = HELD & is_read(g_kind[j]) & prog[j].id = prog[s].id
  endexists;
end;

-- the read tracker answers in acceptance order
function older_read_open(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | g_st[j] = SENT | g_st[j] = ANSWER) & is_read(g_kind[j])
  endexists;
end;

-- A later upset only lands in restore or replay, to bound the run.
function may_upset() : boolean;
begin
  return faults < MAXF & !cdiff & (faults = 0 | r_left > 0);
end;

procedure fifo_push(var f : Fifo; s : Acc);
begin
  if f.count = NACC then error "system queue overflow"; endif;
  f.item[f.count] := s;
  f.count := f.count + 1;
end;

procedure fifo_pop(var f : Fifo);
begin
  for j : SIx do
    if j + 1 < f.count then f.item[j] := f.item[j + 1]; endif;
  endfor;
  f.count := f.count - 1;
  undefine f.item[f.count];
end;

procedure push_event(t : EvTyp; r : Rec; b : boolean; tr : boolean);
begin
  if cq_count = QN then error "realignment overflow"; endif;
  cq[cq_count].typ  := t;
  cq[cq_count].rec  := r;
  cq[cq_count].bad  := b;
  cq[cq_count].trap := tr;
  cq_count := cq_count + 1;
end;

procedure go_failsafe();
begin
  phase := FAILSAFE;
end;

-- Responses reach core 0 in per-ID order or the core pairs them wrongly.
procedure to_core(s : Acc);
var oldest : Cnt; st : Sts; d : Val;
begin
  st := g_ans_sts[s];
  d  := g_ans_dat[s];
  undefine g_ans_sts[s];
  undefine g_ans_dat[s];
  oldest := NACC;
  for j : Acc do
    if oldest = NACC & j < c0_req & is_read(prog[j].kind) &
       prog[j].id = prog[s].id & !c0_have[j] then
      oldest := j;
    endif;
  endfor;
  assert oldest = s "same-ID response order broken";
  assert !c0_have[s] "read answered twice";

  c0_have[s] := true;
  c0_sts[s]  := st;
  g_err[s]   := st = SLVERR;
  g_st[s]    := DONE;

  if prog[s].kind = NRD & !c0_div then
    assert d = expect_mem(s) "normal read returned wrong data";
  endif;
  undefine g_fwd[s];
  if prog[s].kind = DRD & !c0_div then
    assert st = dev_sts[s] & d = dev_dat[s] "device read answer differs from the device";
  endif;
end;

procedure log_push(s : Acc);
var t : LIx;
begin
  if l_count = LOGN then error "I/O log overflow"; endif;
  t := (l_head + l_count) % LOGN;
  lg[t].seq  := s;
  lg[t].kind := g_kind[s];
  lg[t].resp := false;
  undefine lg[t].sts;
  undefine lg[t].data;
  g_lix[s]   := t;
  l_count    := l_count + 1;
end;

procedure release(s : Acc);
begin
  assert g_cmp[s] & !g_bad[s] "access left before both copies agreed";
  assert !g_dep[s] "departed access released";
  assert sent[s] = 0 "access released twice";
  if g_kind[s] = DRD | g_kind[s] = DWR then
    assert forall j : Acc do
      (j < s & is_write(prog[j].kind)) -> wdone[j]
    endforall "device access passed an older write";
  endif;

  sent[s]  := sent[s] + 1;
  g_st[s]  := SENT;
  if s >= cmc then log_push(s); endif;

  if is_write(g_kind[s]) then
    fifo_push(sys_w, s);
  else
    fifo_push(sys_r[prog[s].id], s);
  endif;
end;

procedure issue_normal(s : Acc);
begin
  g_st[s] := SENT;
  undefine g_fwd[s];
  for j : Acc do
    if j < s & (g_st[j] = HELD | g_st[j] = SENT) & g_kind[j] = NWR & complete(j) then
      g_fwd[s] := (g_bad[j] ? GARBAGE : j + 1);
    endif;
  endfor;
  fifo_push(sys_r[prog[s].id], s);
end;

procedure clear_access(s : Acc);
begin
  g_st[s] := IDLE;
  undefine g_kind[s];
  g_bad[s] := false;
  g_dep[s] := false;
  g_cmp[s] := false;
  g_ret[s] := false;
  undefine g_fwd[s];
  undefine g_ans_sts[s];
  undefine g_ans_dat[s];
  undefine g_lix[s];
  undefine g_part[s];
end;

procedure freeze();
begin
  phase := FROZEN;
  rollbacks := rollbacks + 1;

  -- uncommitted unreleased work is discarded, answers to cores dropped
  for s : Acc do
    if (g_st[s] = HELD & (s >= cmc | !KEEP_COMMITTED)) | g_st[s] = ANSWER then
      clear_access(s);
    endif;
  endfor;

  -- compare reporting suppressed from here
  for q : QIx do undefine cq[q]; endfor;
  cq_count := 0;

  if rollbacks = 3 then go_failsafe(); endif;
end;

procedure reset_cores();
begin
  phase    := RESTORE;
  restored := false;
  cdiff    := false;
  mm_events := 0;
  c0_div   := false;
  undefine c0_req;
  undefine c0_ret;
  -- committed work is never asked for again
  for a : Acc do
    c0_have[a] := a < cpc;
    undefine c0_sts[a];
  endfor;
  for r : Rec do
    chk[r] := false;
    undefine trap[r];
  endfor;
end;

function drained() : boolean;
begin
  return forall s : Acc do
    g_st[s] != SENT & !(g_st[s] = HELD & s < cmc)
  endforall;
end;

function finished() : boolean;
begin
  return phase = RUN & cpc = NACC + 1 & l_count = 0 &
    forall s : Acc do g_st[s] = IDLE | g_st[s] = DONE endforall;
end;

-- ---------------------------------------------------------------------------
-- Start: every program of NACC accesses and IDs
-- ---------------------------------------------------------------------------

ruleset k0 : Kind; k1 : Kind; k2 : Kind; i1 : Id; i2 : Id do
startstate "program"
  prog[0].kind := k0;  prog[0].id := 0;
  prog[1].kind := k1;  prog[1].id := (is_read(k1) ? i1 : 0);
  prog[2].kind := k2;  prog[2].id := (is_read(k2) ? i2 : 0);

  c0_req := 0;
  c0_ret := 0;
  c0_div := false;
  for a : Acc do
    c0_have[a] := false;
    undefine c0_sts[a];
    clear_access(a);
    g_err[a] := false;
    sent[a]  := 0;
    wdone[a] := false;
    undefine dev_sts[a];
    undefine dev_dat[a];
  endfor;

  for q : QIx do undefine cq[q]; endfor;
  cq_count := 0;
  cdiff := false;
  mm_events := 0;

  g_next := 0;
  for l : LIx do undefine lg[l]; endfor;
  l_head := 0;
  l_count := 0;
  undefine r_ptr;
  r_left := 0;

  for r : Rec do
    chk[r] := false;
    undefine trap[r];
  endfor;
  cpc := 0;
  cmc := 0;

  phase := RUN;
  restored := false;
  rollbacks := 0;
  faults := 0;
  departs := 0;

  for j : SIx do undefine sys_w.item[j]; endfor;
  sys_w.count := 0;
  for i : Id do
    for j : SIx do undefine sys_r[i].item[j]; endfor;
    sys_r[i].count := 0;
  endfor;
  mem := 0;
  dev_ops := 0;
endstartstate;
endruleset;

-- Writes carry AXI ID 0 and the first read uses ID 0, by symmetry.
-- At most one illegal-shape read.
assume "canonical program"
  (forall a : Acc do forall b : Acc do
     (a < b & prog[a].kind = BRD) -> prog[b].kind != BRD
   endforall endforall) &
  (forall a : Acc do is_write(prog[a].kind) -> prog[a].id = 0 endforall) &
  (forall a : Acc do
     (is_read(prog[a].kind) &
      !(exists b : Acc do b < a & is_read(prog[b].kind) endexists))
     -> prog[a].id = 0
   endforall);

-- ---------------------------------------------------------------------------
-- Core 0 and gate acceptance
-- ---------------------------------------------------------------------------

-- upset: 0 none, 1 request fields, 2 device access turned into a normal read;
-- part: the halves of a store taken first
ruleset upset : 0..2; dep : boolean; part : Part do
rule "accept request"
  phase = RUN & c0_req < NACC & c0_req < c0_ret + NOUT &
  part != P_W &
  (part != P_BOTH -> is_write(prog[c0_req].kind) &
     forall j : Acc do (g_st[j] = HELD & !complete(j)) -> g_part[j] = part endforall) &
  (is_held(prog[c0_req].kind) -> hold_count() < HOLD) &
  (is_read(prog[c0_req].kind) -> (LOAD_BEHIND_ST -> !entry_incomplete())) &
  (prog[c0_req].kind = NRD & r_left = 0 -> !older_same_id_held(c0_req)) &
  (upset > 0 -> may_upset()) &
  (upset = 2 -> prog[c0_req].kind = DRD & logged_for_replay(c0_req)) &
  (dep -> departs < MAXDEP & is_held(prog[c0_req].kind) & logged_for_replay(c0_req))
==>
var s : Acc;
begin
  assert g_next = c0_req "sequence number out of step with program order";
  s := g_next;
  if upset > 0 then faults := faults + 1; c0_div := true; endif;
  if dep then departs := departs + 1; endif;

  g_kind[s] := (upset = 2 ? NRD : prog[s].kind);
  g_bad[s]  := upset > 0;
  g_dep[s]  := dep;
  g_cmp[s]  := false;
  g_err[s]  := false;
  if is_write(prog[s].kind) then g_part[s] := part; endif;

  if g_kind[s] = NRD then
    if r_left > 0 then
      if FIX_NRD_HOLD then
        g_st[s] := HELD;
      elsif replay_seq_is(s) then
        go_failsafe();
      else
        issue_normal(s);
      endif;
    else
      issue_normal(s);
    endif;
  else
    g_st[s] := HELD;
  endif;

  -- posted write response and compare once both halves are in
  if part = P_BOTH then
    if is_write(prog[s].kind) then c0_have[s] := true; endif;
    push_event(E_REQ, s, upset > 0, false);
  endif;
  g_next := g_next + 1;
  c0_req := c0_req + 1;
endrule;
endruleset;

-- The second half of a taken store is always taken.
ruleset s : Acc do
rule "accept second store half"
  phase = RUN & s < c0_req & is_write(prog[s].kind) & !c0_have[s] &
  !exists j : Acc do j < s & g_st[j] = HELD & !complete(j) endexists
==>
begin
  if g_st[s] != HELD | complete(s) then
    error "store half without an incomplete entry";
  endif;
  g_part[s] := P_BOTH;
  c0_have[s] := true;
  push_event(E_REQ, s, g_bad[s], false);
endrule;
endruleset;

-- An upset of a record is modelled on core 1, at the compare.
rule "retire record"
  phase = RUN & c0_ret <= NACC & c0_ret <= c0_req &
  (c0_ret < NACC -> c0_ret < c0_req &
     (is_write(prog[c0_ret].kind) -> c0_have[c0_ret]) &
     (is_read(prog[c0_ret].kind) -> c0_have[c0_ret]))
==>
var tr : boolean;
begin
  tr := false;
  if c0_ret < NACC then
    if is_read(prog[c0_ret].kind) then tr := c0_sts[c0_ret] = SLVERR; endif;
  endif;
  push_event(E_RET, c0_ret, false, tr);
  c0_ret := c0_ret + 1;
endrule;

-- ---------------------------------------------------------------------------
-- Compare: core 1 reproduces core 0's events, possibly upset
-- ---------------------------------------------------------------------------

-- Later differences of the same upset are left to the pipeline model.
ruleset upset : boolean do
rule "compare"
  phase = RUN & cq_count > 0 &
  (upset -> may_upset())
==>
var e : Event;
begin
  e := cq[0];
  for q : QIx do
    if q + 1 < cq_count then cq[q] := cq[q + 1]; endif;
  endfor;
  cq_count := cq_count - 1;
  undefine cq[cq_count];

  if upset & !cdiff then faults := faults + 1; endif;

  if e.bad | upset then
    if !cdiff then cdiff := true; endif;
    if mm_events < 2 then mm_events := mm_events + 1; endif;
  elsif e.typ = E_REQ then
    if g_st[e.rec] = IDLE then error "compare result for an unknown request"; endif;
    g_cmp[e.rec] := true;
  else
    chk[e.rec]  := true;
    trap[e.rec] := e.trap;
    if e.rec < NACC then
      if is_write(prog[e.rec].kind) & !e.trap then g_ret[e.rec] := true; endif;
    endif;
  endif;
endrule;
endruleset;

-- ---------------------------------------------------------------------------
-- Shadow commit
-- ---------------------------------------------------------------------------

rule "commit record"
  phase = RUN & !cdiff & cpc <= NACC & chk[cpc] &
  (cpc < NACC & !trap[cpc] -> chk[cpc + 1] &
     (is_write(prog[cpc].kind) -> cpc < g_next) &
     (FIX_COMMIT_RP -> !replay_blocks(cpc)))
==>
begin
  if cpc < NACC then
    if trap[cpc] then
      -- load access fault counts when the gate answered that load with an error
      if g_err[cmc] then cmc := cmc + 1; endif;
    else
      cmc := cmc + 1;
    endif;
  endif;
  cpc := cpc + 1;
endrule;

invariant "committed memory count matches committed records"
  cmc = (cpc > NACC ? NACC : cpc);

-- ---------------------------------------------------------------------------
-- Gate release
-- ---------------------------------------------------------------------------

ruleset s : Acc do
rule "release held access"
  g_st[s] = HELD & is_held(g_kind[s]) & g_kind[s] != BRD &
  !older_held(s) & !replay_blocks(s) &
  (s < cmc
    -> phase != FAILSAFE & is_write(g_kind[s])
    & (g_kind[s] != NWR -> !older_write_open(s))) &
  (s >= cmc
    -> phase = RUN & g_cmp[s]
    & (FIX_WRITE_CMC & is_write(g_kind[s]) -> s = cmc)
    & (LOG_BP -> l_count < LOGN)
    & (is_write(g_kind[s]) -> g_ret[s])
    & (g_kind[s] != NWR -> !older_write_open(s))
    & (g_kind[s] = DRD -> !older_same_id_held(s)))
==>
begin
  release(s);
endrule;

rule "answer illegal read locally"
  phase = RUN & g_st[s] = HELD & g_kind[s] = BRD & g_cmp[s] &
  !older_held(s) & !replay_blocks(s)
==>
begin
  g_st[s] := ANSWER;
  g_ans_sts[s] := SLVERR;
  g_ans_dat[s] := 0;
endrule;

rule "release held normal read"
  phase = RUN & g_st[s] = HELD & g_kind[s] = NRD & g_cmp[s] &
  !older_held(s) & !replay_blocks(s) & !older_same_id_held(s)
==>
begin
  issue_normal(s);
endrule;

-- replay: compare with the entry at the replay pointer
rule "replay match"
  phase = RUN & g_st[s] = HELD & g_cmp[s] & replay_seq_is(s) &
  (g_kind[s] = DRD & lg[r_ptr].kind = DRD & !g_dep[s] -> lg[r_ptr].resp)
==>
var e : LogEntry;
begin
  e := lg[r_ptr];
  if e.kind != g_kind[s] | g_dep[s] | g_kind[s] = NRD | g_kind[s] = BRD then
    assert departs > 0 | rollbacks = 3 "single upset escalated as a departure";
    go_failsafe();
  else
    if e.kind = DRD then
      g_st[s] := ANSWER;
      g_ans_sts[s] := e.sts;
      g_ans_dat[s] := e.data;
    else
      g_st[s] := DONE;
    endif;
    r_ptr  := (r_ptr + 1) % LOGN;
    r_left := r_left - 1;
    if r_left = 0 then undefine r_ptr; endif;
  endif;
endrule;

rule "deliver answer"
  phase = RUN & g_st[s] = ANSWER & (FIX_ANS_ORDER -> !older_read_open(s))
==>
begin
  to_core(s);
endrule;
endruleset;

-- ---------------------------------------------------------------------------
-- I/O log retirement
-- ---------------------------------------------------------------------------

rule "pop committed log entry"
  l_count > 0 & lg[l_head].seq < cmc
==>
begin
  if r_left > 0 & r_ptr = l_head then error "committed entry not yet replayed"; endif;
  undefine lg[l_head];
  l_head  := (l_head + 1) % LOGN;
  l_count := l_count - 1;
endrule;

-- ---------------------------------------------------------------------------
-- Memory and device
-- ---------------------------------------------------------------------------

rule "write response"
  sys_w.count > 0 & phase != FAILSAFE
==>
var s : Acc;
begin
  s := sys_w.item[0];
  fifo_pop(sys_w);
  if g_kind[s] = NWR then
    mem := s + 1;
  else
    dev_ops := dev_ops + 1;
  endif;
  wdone[s] := true;
  g_st[s]  := DONE;
endrule;

ruleset i : Id; st : Sts do
rule "read response"
  sys_r[i].count > 0 & phase != FAILSAFE &
  (st = SLVERR -> g_kind[sys_r[i].item[0]] = DRD)
==>
var s : Acc; d : Val;
begin
  s := sys_r[i].item[0];
  fifo_pop(sys_r[i]);

  if g_kind[s] = DRD then
    d := dev_ops;
    dev_ops := dev_ops + 1;
    dev_sts[s] := st;
    dev_dat[s] := d;
    if !isundefined(g_lix[s]) then
      lg[g_lix[s]].resp := true;
      lg[g_lix[s]].sts  := st;
      lg[g_lix[s]].data := d;
    endif;
  elsif isundefined(g_fwd[s]) then
    d := mem;
  else
    d := g_fwd[s];
  endif;

  -- a beat for the head of the tracker goes to the core at once
  if phase = RUN then
    g_st[s] := ANSWER;
    g_ans_sts[s] := st;
    g_ans_dat[s] := d;
    if !FIX_ANS_ORDER | !older_read_open(s) then to_core(s); endif;
  else
    g_st[s] := DONE;
    undefine g_fwd[s];
  endif;
endrule;
endruleset;

-- ---------------------------------------------------------------------------
-- Rollback sequencer
-- ---------------------------------------------------------------------------

rule "mismatch event"
  mm_events > 0 & (phase = RUN | phase = FROZEN)
==>
begin
  mm_events := mm_events - 1;
  if phase = RUN then freeze(); endif;
endrule;

rule "cores held in reset"
  phase = FROZEN
==>
begin
  reset_cores();
endrule;

rule "restore read-out"
  phase = RESTORE & !restored
==>
begin
  restored := true;
endrule;

rule "mismatch during restore"
  phase = RESTORE & faults < MAXF
==>
begin
  faults := faults + 1;
  rollbacks := rollbacks + 1;
  restored := false;
  if rollbacks = 3 then go_failsafe(); endif;
endrule;

rule "resume"
  phase = RESTORE & restored & drained() &
  (l_count > 0 -> lg[l_head].seq >= cmc)
==>
begin
  assert cpc = cmc "resume pc and sequence restart disagree";
  for s : Acc do
    if s >= cmc then
      if g_st[s] != IDLE & g_st[s] != DONE then error "live access at resume"; endif;
      clear_access(s);
    endif;
  endfor;
  g_next := cmc;
  c0_req := cpc;
  c0_ret := cpc;
  r_left := l_count;
  if l_count > 0 then r_ptr := l_head; else undefine r_ptr; endif;
  phase  := RUN;
endrule;

rule "finished"
  finished() | phase = FAILSAFE
==>
begin
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "exactly once at the end"
  finished() ->
    (mem = expect_final() &
     forall a : Acc do
       (is_held(prog[a].kind) & prog[a].kind != BRD) -> sent[a] = 1
     endforall);

invariant "failsafe only for departure or escalation"
  phase = FAILSAFE -> departs > 0 | rollbacks = 3;

invariant "log in sequence order"
  forall l : LIx do
    forall m : LIx do
      (log_pos(l) < log_pos(m) & log_pos(m) < l_count) -> lg[l].seq < lg[m].seq
    endforall
  endforall;

liveness "program completes or fails safe"
  finished() | phase = FAILSAFE;

cover "replay under way"          r_left > 0;
cover "second rollback"           rollbacks = 2;
cover "departure fails safe"      phase = FAILSAFE;
cover "log full"                  l_count = LOGN;
cover "committed store held at a freeze"
  phase != RUN & exists s : Acc do g_st[s] = HELD & s < cmc endexists;
cover "logged device read open at a freeze"
  phase != RUN & exists s : Acc do
    g_st[s] = SENT & g_kind[s] = DRD & !isundefined(g_lix[s])
  endexists;
cover "load access fault committed"
  cpc > 0 & cpc <= NACC & exists s : Acc do g_err[s] & s < cmc endexists;
