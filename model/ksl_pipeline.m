-- ===========================================================================
-- ksl_pipeline.m
-- Gate, log and shadow pipeline, cycle by cycle
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Size and timing
-- ---------------------------------------------------------------------------

-- Left out: core 0 request upsets and departures (in the message model), a
-- second AXI ID, the fetch port, interrupts, write errors, a full hold buffer
-- and the third rollback. Restore is cut to two cycles. Held normal reads and
-- device reads may leave in one cycle.

const
  NACC     : 3;      -- data accesses before the closing WFI
  HOLD     : 4;      -- hold-buffer entries
  LOGN     : 3;      -- I/O-log entries
  LOG_BP   : true;   -- release waits while the log is full
  NOUT     : 4;      -- outstanding data requests per core
  MAXF     : 2;      -- upsets, the second one in restore or replay
  RESET_CY : 2;      -- cores held in reset
  RESTO_CY : 2;      -- restore read-out, shortened

  -- Rule switches, true is the corrected rule set.
  FIX_ANS_ORDER  : true;   -- no read issued behind an undelivered gate answer
  FIX_WRITE_CMC  : true;   -- uncommitted write leaves only as the oldest uncommitted access
  FIX_COMMIT_RP  : true;   -- a store at a replay entry commits after its match
  KEEP_COMMITTED : true;   -- committed held stores survive a freeze

type
  Acc   : 0..NACC-1;
  Rec   : 0..NACC;
  Cnt   : 0..NACC+1;
  Val   : 0..7;
  Kind  : enum { NRD, NWR, DRD, DWR, BRD };
  Sts   : enum { OKAY, SLVERR };
  Gst   : enum { IDLE, HELD, SENT, ANSWER, DONE };
  Phase : enum { RUN, RESET, RESTORE, WAIT };
  SIx   : 0..NACC-1;
  SCnt  : 0..NACC;
  LIx   : 0..LOGN-1;
  LCnt  : 0..LOGN;

  -- one request and one record per cycle from each core
  Slot : record
    req : Cnt;       -- NACC+1 when empty
    ret : Cnt;
  end;

  Result : record
    req   : Cnt;
    ret   : Cnt;
    trap  : boolean;
    diff  : boolean;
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
  prog      : array [Acc] of Kind;

  -- core 0; core 1 is the realignment pipe two cycles behind
  c0_req    : Cnt;
  c0_ret    : Cnt;
  c0_have   : array [Acc] of boolean;
  c0_sts    : array [Acc] of Sts;

  -- compare: realignment stages, registered result, mismatch event
  stage     : array [0..1] of Slot;
  res       : Result;
  mm_event  : boolean;
  cdiff     : boolean;

  -- commit gate, indexed by sequence number
  g_next    : Cnt;
  g_st      : array [Acc] of Gst;
  g_cmp     : array [Acc] of boolean;
  g_ret     : array [Acc] of boolean;
  g_fwd     : array [Acc] of Val;
  g_ans_sts : array [Acc] of Sts;
  g_ans_dat : array [Acc] of Val;
  g_lix     : array [Acc] of LIx;
  g_err     : array [Acc] of boolean;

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
  timer     : 0..3;
  rollbacks : 0..2;
  faults    : 0..MAXF;

  -- memory and device
  sys_w     : Fifo;
  sys_r     : Fifo;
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

function expect_mem(s : Acc) : Val;
var v : Val;
begin
  v := 0;
  for j : Acc do
    if j < s & prog[j] = NWR then v := j + 1; endif;
  endfor;
  return v;
end;

function expect_final() : Val;
var v : Val;
begin
  v := 0;
  for j : Acc do
    if prog[j] = NWR then v := j + 1; endif;
  endfor;
  return v;
end;

function replay_blocks(s : Acc) : boolean;
begin
  return r_left > 0 & s >= lg[r_ptr].seq;
end;

function replay_seq_is(s : Acc) : boolean;
begin
  return r_left > 0 & lg[r_ptr].seq = s;
end;

function hold_count() : 0..NACC;
var n : 0..NACC;
begin
  n := 0;
  for j : Acc do
    if g_st[j] = HELD | (g_st[j] = SENT & is_write(prog[j])) then n := n + 1; endif;
  endfor;
  return n;
end;

function older_held(s : Acc) : boolean;
begin
  return exists j : Acc do j < s & g_st[j] = HELD & prog[j] != NRD endexists;
end;

function older_write_open(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | g_st[j] = SENT) & is_write(prog[j])
  endexists;
end;

-- one AXI ID: a read waits for older held reads and undelivered gate answers
function older_read_waiting(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | (FIX_ANS_ORDER & g_st[j] = ANSWER)) & is_read(prog[j])
  endexists;
end;

function older_read_open(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | g_st[j] = SENT | g_st[j] = ANSWER) & is_read(prog[j])
  endexists;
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

procedure to_core(s : Acc; st : Sts; d : Val);
begin
  assert !exists j : Acc do
    j < s & j < c0_req & is_read(prog[j]) & !c0_have[j]
  endexists "same-ID response order broken";
  c0_have[s] := true;
  c0_sts[s]  := st;
  g_err[s]   := st = SLVERR;
  g_st[s]    := DONE;
  if prog[s] = NRD then
    assert d = expect_mem(s) "normal read returned wrong data";
  elsif prog[s] = BRD then
    assert st = SLVERR "illegal read not answered with SLVERR";
  else
    assert st = dev_sts[s] & d = dev_dat[s] "device read answer differs from the device";
  endif;
end;

procedure clear_access(s : Acc);
begin
  g_st[s]  := IDLE;
  g_cmp[s] := false;
  g_ret[s] := false;
  undefine g_fwd[s];
  undefine g_ans_sts[s];
  undefine g_ans_dat[s];
  undefine g_lix[s];
end;

procedure issue_normal(s : Acc);
begin
  g_st[s] := SENT;
  undefine g_fwd[s];
  for j : Acc do
    if j < s & (g_st[j] = HELD | g_st[j] = SENT) & prog[j] = NWR then
      g_fwd[s] := j + 1;
    endif;
  endfor;
  fifo_push(sys_r, s);
end;

procedure release(s : Acc);
var t : LIx;
begin
  assert g_cmp[s] "access left before both copies agreed";
  assert sent[s] = 0 "access released twice";
  if prog[s] = DRD | prog[s] = DWR then
    assert forall j : Acc do (j < s & is_write(prog[j])) -> wdone[j] endforall
      "device access passed an older write";
  endif;

  sent[s] := sent[s] + 1;
  g_st[s] := SENT;
  if s >= cmc then
    if l_count = LOGN then error "I/O log overflow"; endif;
    t := (l_head + l_count) % LOGN;
    lg[t].seq  := s;
    lg[t].kind := prog[s];
    lg[t].resp := false;
    undefine lg[t].sts;
    undefine lg[t].data;
    g_lix[s] := t;
    l_count  := l_count + 1;
  endif;

  if is_write(prog[s]) then fifo_push(sys_w, s); else fifo_push(sys_r, s); endif;
end;

function can_release(s : Acc) : boolean;
begin
  return g_st[s] = HELD & prog[s] != NRD & prog[s] != BRD &
    !older_held(s) & !replay_blocks(s) &
    (s < cmc
      -> is_write(prog[s]) & g_ret[s] & (prog[s] = DWR -> !older_write_open(s))) &
    (s >= cmc
      -> phase = RUN & g_cmp[s] & (LOG_BP -> l_count < LOGN)
       & (is_write(prog[s]) -> g_ret[s] & (FIX_WRITE_CMC -> s = cmc))
       & (prog[s] != NWR -> !older_write_open(s))
       & (prog[s] = DRD -> !older_read_waiting(s)));
end;

function drained() : boolean;
begin
  return sys_w.count = 0 & sys_r.count = 0 &
    forall s : Acc do !(g_st[s] = HELD & s < cmc) endforall;
end;

function finished() : boolean;
begin
  return phase = RUN & cpc = NACC + 1 & l_count = 0 &
    forall s : Acc do g_st[s] = IDLE | g_st[s] = DONE endforall;
end;

-- ---------------------------------------------------------------------------
-- Start
-- ---------------------------------------------------------------------------

ruleset k0 : Kind; k1 : Kind; k2 : Kind do
startstate "program"
  prog[0] := k0;
  prog[1] := k1;
  prog[2] := k2;

  c0_req := 0;
  c0_ret := 0;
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

  for i : 0..1 do
    stage[i].req := NACC + 1;
    stage[i].ret := NACC + 1;
  endfor;
  res.req := NACC + 1;
  res.ret := NACC + 1;
  res.trap := false;
  res.diff := false;
  mm_event := false;
  cdiff := false;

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
  timer := 0;
  rollbacks := 0;
  faults := 0;

  for j : SIx do
    undefine sys_w.item[j];
    undefine sys_r.item[j];
  endfor;
  sys_w.count := 0;
  sys_r.count := 0;
  mem := 0;
  dev_ops := 0;
endstartstate;
endruleset;

-- ---------------------------------------------------------------------------
-- One clock cycle
-- ---------------------------------------------------------------------------

-- pres/ret: core 0 presents a request or a record; rdy: core 0 RREADY;
-- wr/rr: system responds; up: core 1 differs now, or in restore
ruleset pres : boolean; ret : boolean; rdy : boolean; wr : boolean;
        rr : boolean; rsts : Sts; up : boolean do
rule "cycle"
  !finished() &
  (wr -> sys_w.count > 0) &
  (rr -> sys_r.count > 0 & (rdy | phase != RUN | mm_event)) &
  (!rdy -> phase = RUN) &
  (rsts = SLVERR -> rr & prog[sys_r.item[0]] = DRD) &
  (up -> (phase = RUN & !mm_event & (stage[1].req <= NACC | stage[1].ret <= NACC) &
          (cdiff | (faults < MAXF & (faults = 0 | r_left > 0)))) |
         (phase = RESTORE & faults < MAXF)) &
  (pres -> phase = RUN & !mm_event & c0_req < NACC & c0_req < c0_ret + NOUT &
     (prog[c0_req] != NRD -> hold_count() < HOLD)) &
  (ret -> phase = RUN & !mm_event & c0_ret <= NACC & c0_ret <= c0_req &
     (c0_ret < NACC -> (is_read(prog[c0_ret]) -> c0_have[c0_ret])))
==>
var s : Acc; d : Val; e : Result; nres : Result; freeze_now : boolean;
    wsel : Cnt; rsel : Cnt; tr : boolean;
begin
  e := res;
  freeze_now := mm_event & phase = RUN;

  -- ------------------------------------------------------------ system side
  if wr then
    s := sys_w.item[0];
    fifo_pop(sys_w);
    if prog[s] = NWR then mem := s + 1; else dev_ops := dev_ops + 1; endif;
    wdone[s] := true;
    g_st[s]  := DONE;
  endif;

  if rr then
    s := sys_r.item[0];
    fifo_pop(sys_r);
    if prog[s] = DRD then
      d := dev_ops;
      dev_ops := dev_ops + 1;
      dev_sts[s] := rsts;
      dev_dat[s] := d;
      if !isundefined(g_lix[s]) then
        lg[g_lix[s]].resp := true;
        lg[g_lix[s]].sts  := rsts;
        lg[g_lix[s]].data := d;
      endif;
    elsif isundefined(g_fwd[s]) then
      d := mem;
    else
      d := g_fwd[s];
    endif;
    if phase = RUN & !freeze_now then to_core(s, rsts, d); else g_st[s] := DONE; endif;
  endif;

  -- ------------------------------------------------------- compare results
  -- results registered last cycle are seen by the gate and the shadow now
  if phase = RUN then
    if e.diff then
      cdiff := true;
    else
      if e.req <= NACC then g_cmp[e.req] := true; endif;
      if e.ret <= NACC then
        chk[e.ret]  := true;
        trap[e.ret] := e.trap;
        if e.ret < NACC then
          if is_write(prog[e.ret]) & !e.trap then g_ret[e.ret] := true; endif;
        endif;
      endif;
    endif;
  endif;

  -- ---------------------------------------------------------- shadow commit
  if phase = RUN & !cdiff & !freeze_now & cpc <= NACC then
    if chk[cpc] then
      if cpc = NACC then
        cpc := cpc + 1;
      elsif trap[cpc] then
        if g_err[cmc] then cmc := cmc + 1; endif;
        cpc := cpc + 1;
      elsif chk[cpc + 1] &
            (is_write(prog[cpc]) -> cpc < g_next &
               (FIX_COMMIT_RP -> !replay_blocks(cpc))) then
        cmc := cmc + 1;
        cpc := cpc + 1;
      endif;
    endif;
  endif;

  -- -------------------------------------------------- compare stage 2 now
  nres.req := NACC + 1;
  nres.ret := NACC + 1;
  nres.trap := false;
  nres.diff := false;
  if phase = RUN & !freeze_now then
    nres.req := stage[1].req;
    nres.ret := stage[1].ret;
    if stage[1].ret < NACC then
      nres.trap := is_read(prog[stage[1].ret]) & c0_sts[stage[1].ret] = SLVERR;
    endif;
    nres.diff := up;
  endif;
  if up & !cdiff then faults := faults + 1; endif;

  -- ------------------------------------------------------------- log pop
  if l_count > 0 then
    if lg[l_head].seq < cmc then
      if r_left > 0 & r_ptr = l_head then error "committed entry not yet replayed"; endif;
      undefine lg[l_head];
      l_head  := (l_head + 1) % LOGN;
      l_count := l_count - 1;
    endif;
  endif;

  -- ------------------------------------------------------------ gate
  if phase = RUN & !freeze_now then
    -- replay match, one per cycle
    for a : Acc do
      if r_left > 0 & g_st[a] = HELD & g_cmp[a] & replay_seq_is(a) then
        if lg[r_ptr].kind != prog[a] then
          error "departure without a departure upset";
        elsif prog[a] = DRD then
          if lg[r_ptr].resp then
            g_st[a] := ANSWER;
            g_ans_sts[a] := lg[r_ptr].sts;
            g_ans_dat[a] := lg[r_ptr].data;
            r_ptr  := (r_ptr + 1) % LOGN;
            r_left := r_left - 1;
          endif;
        else
          g_st[a] := DONE;
          r_ptr  := (r_ptr + 1) % LOGN;
          r_left := r_left - 1;
        endif;
        if r_left = 0 then undefine r_ptr; endif;
      endif;
    endfor;

    -- local SLVERR for an agreed illegal read
    for a : Acc do
      if g_st[a] = HELD & prog[a] = BRD & g_cmp[a] & !older_held(a) &
         !replay_blocks(a) then
        g_st[a] := ANSWER;
        g_ans_sts[a] := SLVERR;
        g_ans_dat[a] := 0;
      endif;
    endfor;

    -- one gate answer per free R beat, behind older reads
    tr := false;
    for a : Acc do
      if !tr & rdy & !rr & g_st[a] = ANSWER & !older_read_open(a) then
        to_core(a, g_ans_sts[a], g_ans_dat[a]);
        tr := true;
      endif;
    endfor;
  endif;

  -- one write and one read leave per cycle, oldest first
  wsel := NACC + 1;
  rsel := NACC + 1;
  for a : Acc do
    if !freeze_now then
      if wsel > NACC & is_write(prog[a]) & can_release(a) then wsel := a; endif;
      if rsel > NACC & prog[a] = DRD & can_release(a) then rsel := a; endif;
    endif;
  endfor;
  if wsel <= NACC then release(wsel); endif;
  if rsel <= NACC then release(rsel); endif;

  -- ---------------------------------------------------------- core 0
  stage[1] := stage[0];
  stage[0].req := NACC + 1;
  stage[0].ret := NACC + 1;

  if ret then
    stage[0].ret := c0_ret;
    c0_ret := c0_ret + 1;
  endif;

  if pres then
    s := g_next;
    assert s = c0_req "sequence number out of step with program order";
    g_err[s] := false;
    if prog[s] = NRD then
      if replay_seq_is(s) then
        error "normal read at a replay entry without an upset";
      elsif older_read_waiting(s) then
        g_st[s] := HELD;
      else
        issue_normal(s);
      endif;
    else
      g_st[s] := HELD;
    endif;
    if is_write(prog[s]) then c0_have[s] := true; endif;
    stage[0].req := s;
    g_next := g_next + 1;
    c0_req := c0_req + 1;
  endif;

  -- held normal reads behind an older read
  for a : Acc do
    if phase = RUN & g_st[a] = HELD & prog[a] = NRD & !older_read_waiting(a) &
       !replay_seq_is(a) then
      issue_normal(a);
    endif;
  endfor;

  res := nres;

  -- ------------------------------------------------------------ sequencer
  -- cmp_diff_any now, mismatch event next cycle
  mm_event := phase = RUN & !freeze_now & e.diff;

  if freeze_now then
    rollbacks := rollbacks + 1;
    for a : Acc do
      if (g_st[a] = HELD & (a >= cmc | !KEEP_COMMITTED)) | g_st[a] = ANSWER then
        clear_access(a);
      endif;
    endfor;
    for i : 0..1 do
      stage[i].req := NACC + 1;
      stage[i].ret := NACC + 1;
    endfor;
    res.req := NACC + 1;
    res.ret := NACC + 1;
    res.diff := false;
    res.trap := false;
    mm_event := false;
    phase := RESET;
    timer := RESET_CY;
  elsif phase = RESET then
    timer := timer - 1;
    if timer = 0 then
      phase := RESTORE;
      timer := RESTO_CY;
      cdiff := false;
      undefine c0_req;
      undefine c0_ret;
      for a : Acc do
        c0_have[a] := a < cpc;
        undefine c0_sts[a];
      endfor;
      for r : Rec do
        chk[r] := false;
        undefine trap[r];
      endfor;
    endif;
  elsif phase = RESTORE then
    if up then
      -- restart from the reset step
      rollbacks := rollbacks + 1;
      phase := RESET;
      timer := RESET_CY;
    else
      timer := timer - 1;
      if timer = 0 then phase := WAIT; endif;
    endif;
  elsif phase = WAIT then
    if drained() & (l_count > 0 -> lg[l_head].seq >= cmc) then
      assert cpc = cmc "resume pc and sequence restart disagree";
      for a : Acc do
        if a >= cmc then
          if g_st[a] != IDLE & g_st[a] != DONE then error "live access at resume"; endif;
          clear_access(a);
        endif;
      endfor;
      g_next := cmc;
      c0_req := cpc;
      c0_ret := cpc;
      r_left := l_count;
      if l_count > 0 then r_ptr := l_head; else undefine r_ptr; endif;
      phase := RUN;
    endif;
  endif;
endrule;
endruleset;

rule "idle after the program"
  finished()
==>
begin
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "committed memory count matches committed records"
  cmc = (cpc > NACC ? NACC : cpc);

invariant "exactly once at the end"
  finished() ->
    (mem = expect_final() &
     forall a : Acc do (prog[a] = NWR | prog[a] = DWR | prog[a] = DRD) -> sent[a] = 1 endforall);

-- At most one illegal-shape read.
assume "one illegal read"
  forall a : Acc do forall b : Acc do
    (a < b & prog[a] = BRD) -> prog[b] != BRD
  endforall endforall;

invariant "rollbacks bounded by upsets"
  rollbacks <= faults;

liveness "program completes"
  finished();

cover "replay under way"          r_left > 0;
cover "second rollback"           rollbacks = 2;
cover "log full"                  l_count = LOGN;
cover "committed store held at a freeze"
  phase != RUN & exists s : Acc do g_st[s] = HELD & s < cmc endexists;
cover "logged device read open at a freeze"
  phase != RUN & exists s : Acc do
    g_st[s] = SENT & prog[s] = DRD & !isundefined(g_lix[s])
  endexists;
cover "gate answer waiting for RREADY"
  exists s : Acc do g_st[s] = ANSWER endexists;
