-- ===========================================================================
-- ksl_pipeline.m
-- Gate, log and shadow pipeline, cycle by cycle
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Size and timing
-- ---------------------------------------------------------------------------

-- Left out: core 0 request upsets and departures (in the message model), a
-- second AXI ID, fetches outside the windows or of an illegal shape, the
-- fetch response throttle, interrupts, write errors, the sequence window, a
-- second upset and a W presented before its AW. Restore is cut to two
-- cycles and the fetch-ahead bound to two records. Every write overlaps the
-- fetch, and the core fetches before it must only while a write entry is
-- open. Only a device load retires before its data, and the W of a store
-- behind a load waits for the load's data. Held reads leave in the cycle of
-- their release decision.

const
  NACC     : 3;      -- data accesses before the closing WFI
  HOLD     : 4;      -- hold-buffer entries
  LOGN     : 3;      -- I/O-log entries
  LOG_BP   : true;   -- release waits while the log is full
  NOUT     : 4;      -- outstanding data requests per core
  MAXF     : 1;      -- upsets
  RESET_CY : 2;      -- cores held in reset
  RESTO_CY : 2;      -- restore read-out, shortened
  AHEAD    : 2;      -- records retired after the last fetch beat
  FETCH_AGE: 5;      -- cycle after acceptance from which only checked stores hold a fetch

  -- Rule switches, true is the corrected rule set.
  FIX_ANS_ORDER  : true;   -- read answers reach the core in acceptance order
  FIX_WRITE_CMC  : true;   -- uncommitted write leaves only as the oldest uncommitted access
  FIX_COMMIT_RP  : true;   -- an access at a replay entry commits after its match
  KEEP_COMMITTED : true;   -- committed held stores survive a freeze
  KEEP_HELD_READ : true;   -- committed held reads survive a freeze
  LOAD_BEHIND_ST : true;   -- no load while an older store half waits or an entry is incomplete
  STORE_BEHIND_LD: true;   -- no store half while an older load waits
  FETCH_CHECKED  : true;   -- from FETCH_AGE on only checked stores hold a fetch
  DROP_LATE_RESP : true;   -- the log takes no response of a read that has committed

type
  Acc   : 0..NACC-1;
  Rec   : 0..NACC;
  Cnt   : 0..NACC+1;
  Val   : 0..7;
  Kind  : enum { NRD, NWR, DRD, DWR, BRD };
  Sts   : enum { OKAY, SLVERR };
  Gst   : enum { IDLE, HELD, SENT, ANSWER, DONE };
  Half  : enum { H_OFF, H_WAIT, H_TAKEN };
  Fst   : enum { F_NONE, F_PRES, F_HELD, F_SENT };
  Phase : enum { RUN, RESET, RESTORE, WAIT };
  SIx   : 0..NACC-1;
  SCnt  : 0..NACC;
  LIx   : 0..LOGN-1;
  LCnt  : 0..LOGN;

  -- one completed request and one record per cycle from each core
  Slot : record
    req  : Cnt;       -- NACC+1 when empty
    ret  : Cnt;
    trap : boolean;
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
  c0_pres   : Cnt;                     -- accesses with a valid raised
  c0_ret    : Cnt;
  c0_have   : array [Acc] of boolean;
  c0_sts    : array [Acc] of Sts;
  h_a       : array [Acc] of Half;     -- AR of a load, AW of a store
  h_w       : array [Acc] of Half;     -- W of a store
  ahead     : 0..AHEAD;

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
  ck_pipe   : array [0..1] of Cnt;     -- store check pulse, credit, entry flag
  g_fwd     : array [Acc] of Val;
  g_ans_sts : array [Acc] of Sts;
  g_ans_dat : array [Acc] of Val;
  g_lix     : array [Acc] of LIx;
  g_err     : array [Acc] of boolean;

  -- instruction port, one fetch at a time
  f_st      : Fst;
  f_age     : 0..FETCH_AGE;
  f_need    : Val;

  -- I/O log
  lg        : array [LIx] of LogEntry;
  l_head    : LIx;
  l_count   : LCnt;
  r_ptr     : LIx;
  r_left    : LCnt;

  -- shadow state
  chk       : array [Rec] of boolean;
  trap      : array [Rec] of boolean;
  trap_wait : boolean;
  cpc       : Cnt;
  cmc       : SCnt;

  -- sequencer
  phase     : Phase;
  timer     : 0..3;
  rollbacks : 0..MAXF;
  faults    : 0..MAXF;
  moved     : boolean;                 -- the last cycle raised the progress measure

  -- memory and device
  sys_w     : Fifo;
  sys_r     : Fifo;
  mem       : Val;
  dev_ops   : Val;
  sent      : array [Acc] of 0..2;
  wdone     : array [Acc] of boolean;
  dev_sts   : array [Acc] of Sts;
  dev_dat   : array [Acc] of Val;
  idle      : boolean;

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

-- memory value after every normal write older than s
function expect_mem(s : Cnt) : Val;
var v : Val;
begin
  v := 0;
  for j : Acc do
    if j < s & prog[j] = NWR then v := j + 1; endif;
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

-- entry t is in the log and belongs to access s
function log_entry_of(t : LIx; s : Acc) : boolean;
begin
  return (t + LOGN - l_head) % LOGN < l_count & lg[t].seq = s;
end;

function complete(s : Acc) : boolean;
begin
  return h_a[s] = H_TAKEN & (is_write(prog[s]) -> h_w[s] = H_TAKEN);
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
  return exists j : Acc do j < s & g_st[j] = HELD endexists;
end;

function older_write_open(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & (g_st[j] = HELD | g_st[j] = SENT) & is_write(prog[j])
  endexists;
end;

-- one AXI ID: a read is not sent while an older read is held
function older_read_held(s : Cnt) : boolean;
begin
  return exists j : Acc do j < s & g_st[j] = HELD & is_read(prog[j]) endexists;
end;

-- the oldest read whose answer has not reached the core
function head_read() : Cnt;
var h : Cnt;
begin
  h := NACC + 1;
  for j : Acc do
    if h > NACC & (g_st[j] = HELD | g_st[j] = SENT | g_st[j] = ANSWER) &
       is_read(prog[j]) then
      h := j;
    endif;
  endfor;
  return h;
end;

-- data-port order from registered state
function store_half_waits(s : Acc) : boolean;
begin
  return exists j : Acc do
    j < s & is_write(prog[j]) & (h_a[j] = H_WAIT | h_w[j] = H_WAIT)
  endexists;
end;

function entry_incomplete() : boolean;
begin
  return exists j : Acc do
    is_write(prog[j]) & g_st[j] = HELD & !complete(j)
  endexists;
end;

function started_before(s : Acc) : boolean;
begin
  return forall j : Acc do j < s -> (h_a[j] = H_TAKEN | h_w[j] = H_TAKEN) endforall;
end;

function load_waits(s : Acc) : boolean;
begin
  return exists j : Acc do j < s & is_read(prog[j]) & h_a[j] = H_WAIT endexists;
end;

function first_half_ok(s : Acc; hc : 0..NACC) : boolean;
begin
  return (STORE_BEHIND_LD -> !load_waits(s)) & hc < HOLD;
end;

-- a write without its system response holds the fetch
function fetch_blocked() : boolean;
begin
  return exists j : Acc do
    is_write(prog[j]) & (g_st[j] = HELD | g_st[j] = SENT) &
    (f_age < FETCH_AGE | !FETCH_CHECKED | g_ret[j])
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

procedure to_core(s : Acc);
begin
  assert !exists j : Acc do
    j < s & j < c0_pres & is_read(prog[j]) & !c0_have[j]
  endexists "same-ID response order broken";
  assert !c0_have[s] "read answered twice";
  c0_have[s] := true;
  c0_sts[s]  := g_ans_sts[s];
  g_err[s]   := g_ans_sts[s] = SLVERR;
  g_st[s]    := DONE;
  if prog[s] = NRD then
    assert g_ans_dat[s] = expect_mem(s) "normal read returned wrong data";
  elsif prog[s] = BRD then
    assert g_ans_sts[s] = SLVERR "illegal read not answered with SLVERR";
  else
    assert g_ans_sts[s] = dev_sts[s] & g_ans_dat[s] = dev_dat[s]
      "device read answer differs from the device";
  endif;
  undefine g_ans_sts[s];
  undefine g_ans_dat[s];
  undefine g_fwd[s];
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

procedure release(s : Acc; cm : SCnt);
var t : LIx;
begin
  assert s < cm | g_cmp[s] "access left before both copies agreed";
  assert sent[s] = 0 "access released twice";
  if prog[s] = DRD | prog[s] = DWR then
    assert forall j : Acc do (j < s & is_write(prog[j])) -> wdone[j] endforall
      "device access passed an older write";
  endif;

  sent[s] := sent[s] + 1;
  g_st[s] := SENT;
  if s >= cm & prog[s] != NRD then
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

-- release rules of the hold buffer, with the registered commit count cm
function can_release(s : Acc; cm : SCnt; frozen : boolean) : boolean;
begin
  return g_st[s] = HELD & prog[s] != BRD & !older_held(s) &
    (s < cm -> (prog[s] != NWR -> !older_write_open(s))) &
    (s >= cm
      -> !frozen & g_cmp[s] & !replay_blocks(s)
       & (prog[s] != NRD -> (LOG_BP -> l_count < LOGN))
       & (is_write(prog[s]) -> g_ret[s] & (FIX_WRITE_CMC -> s = cm))
       & (prog[s] = DRD | prog[s] = DWR -> !older_write_open(s))
       & (is_read(prog[s]) -> !older_read_held(s)));
end;

-- Fields that no later cycle reads are cleared, so that states with the
-- same future are stored once.
procedure tidy();
begin
  for a : Acc do
    if g_st[a] != HELD then g_cmp[a] := false; endif;
    if g_st[a] != HELD & g_st[a] != SENT then g_ret[a] := false; endif;
    if g_st[a] != SENT then undefine g_lix[a]; endif;
    if g_st[a] = IDLE | g_st[a] = DONE then undefine g_fwd[a]; endif;
    if a < cmc then
      g_err[a] := false;
      if g_st[a] = DONE then
        undefine dev_sts[a];
        undefine dev_dat[a];
      endif;
    endif;
    if phase = RUN then
      if a < c0_ret then undefine c0_sts[a]; endif;
    endif;
  endfor;
  for r : Rec do
    if r < cpc then
      chk[r] := false;
      undefine trap[r];
    endif;
  endfor;
end;

-- Rollbacks, then the steps of the restart, then a sum of counts that only
-- grow within a step. Every cycle must keep or raise it.
function progress() : 0..(MAXF + 1) * 512 - 1;
var step : 0..3; n : 0..31;
begin
  switch phase
    case RESET:   step := 0;
    case RESTORE: step := 1;
    case WAIT:    step := 2;
    case RUN:     step := 3;
  endswitch;
  n := cpc + cmc;
  for a : Acc do
    n := n + sent[a] + (wdone[a] ? 1 : 0);
    if phase = RUN & c0_have[a] then n := n + 1; endif;
  endfor;
  if phase = RUN then n := n + c0_pres + c0_ret + g_next; endif;
  return ((rollbacks * 4 + step) * 4 + 3 - timer) * 32 + n;
end;

function drained() : boolean;
begin
  return sys_w.count = 0 & sys_r.count = 0 & f_st = F_NONE &
    forall s : Acc do !(g_st[s] = HELD & s < cmc) endforall;
end;

function finished() : boolean;
begin
  return phase = RUN & cpc = NACC + 1 & l_count = 0 & f_st = F_NONE &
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

  c0_pres := 0;
  c0_ret := 0;
  ahead := 0;
  for a : Acc do
    c0_have[a] := false;
    undefine c0_sts[a];
    h_a[a] := H_OFF;
    h_w[a] := H_OFF;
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
    stage[i].trap := false;
    ck_pipe[i] := NACC + 1;
  endfor;
  res.req := NACC + 1;
  res.ret := NACC + 1;
  res.trap := false;
  res.diff := false;
  mm_event := false;
  cdiff := false;

  g_next := 0;
  f_st := F_NONE;
  f_age := 0;
  undefine f_need;

  for l : LIx do undefine lg[l]; endfor;
  l_head := 0;
  l_count := 0;
  undefine r_ptr;
  r_left := 0;

  for r : Rec do
    chk[r] := false;
    undefine trap[r];
  endfor;
  trap_wait := false;
  cpc := 0;
  cmc := 0;

  phase := RUN;
  timer := 0;
  rollbacks := 0;
  faults := 0;
  moved := false;

  for j : SIx do
    undefine sys_w.item[j];
    undefine sys_r.item[j];
  endfor;
  sys_w.count := 0;
  sys_r.count := 0;
  mem := 0;
  dev_ops := 0;
  idle := false;
endstartstate;
endruleset;

-- ---------------------------------------------------------------------------
-- One clock cycle
-- ---------------------------------------------------------------------------

-- pa: core 0 raises 0 nothing, 1 AR or AW of the next access, 2 its AW
--     and W, 3 the W of a waiting store;
-- ret: core 0 retires a record; rdy: core 0 RREADY;
-- fp: 1 core 0 fetches, 2 the system answers the fetch;
-- wr: the system answers a write; rr: 1 it answers a read, 2 with SLVERR;
-- up: core 1 differs now, or in restore
ruleset pa : 0..3; ret : boolean; rdy : boolean; fp : 0..2; wr : boolean;
        rr : 0..2; up : boolean do
rule "cycle"
  (wr -> sys_w.count > 0) &
  (rr > 0 -> sys_r.count > 0) &
  (fp = 2 -> f_st = F_SENT) &
  (rr = 2 -> prog[sys_r.item[0]] = DRD) &
  (!rdy -> phase = RUN & exists j : Acc do g_st[j] = ANSWER endexists) &
  (fp = 1 -> phase = RUN & !mm_event & f_st = F_NONE & c0_ret <= NACC &
     (ahead = AHEAD |
      (ahead + 1 = AHEAD &
       exists j : Acc do is_write(prog[j]) & (g_st[j] = HELD | g_st[j] = SENT) endexists))) &
  (ret -> phase = RUN & !mm_event & c0_ret <= NACC & ahead < AHEAD &
     (c0_ret < NACC -> c0_ret < c0_pres & complete(c0_ret) &
        (is_read(prog[c0_ret]) -> c0_have[c0_ret] | prog[c0_ret] = DRD)) &
     (c0_ret = NACC -> c0_pres = NACC)) &
  (up -> (phase = RUN & !mm_event & (stage[1].req <= NACC | stage[1].ret <= NACC) &
          (cdiff | (faults < MAXF & (faults = 0 | r_left > 0)))) |
         (phase = RESTORE & faults < MAXF)) &
  (pa > 0 -> phase = RUN & !mm_event) &
  (pa = 1 | pa = 2 ->
     c0_pres < NACC & c0_pres < c0_ret + NOUT &
     (is_read(prog[c0_pres]) ->
        pa = 1 & !exists j : Acc do is_read(prog[j]) & h_a[j] = H_WAIT endexists) &
     (is_write(prog[c0_pres]) ->
        !exists j : Acc do is_write(prog[j]) & j < c0_pres & h_a[j] != H_TAKEN endexists) &
     (is_write(prog[c0_pres]) & pa = 2 ->
        !exists j : Acc do is_write(prog[j]) & j < c0_pres & h_w[j] != H_TAKEN endexists &
        (c0_pres > 0 -> (is_read(prog[c0_pres - 1]) -> c0_have[c0_pres - 1])))) &
  (pa = 3 ->
     exists j : Acc do
       j < c0_pres & is_write(prog[j]) & h_w[j] = H_OFF &
       !exists i : Acc do is_write(prog[i]) & i < j & h_w[i] != H_TAKEN endexists &
       (j > 0 -> (is_read(prog[j - 1]) -> c0_have[j - 1]))
     endexists) &
  !finished()
==>
var s : Acc; d : Val; e : Result; nres : Result; freeze_now : boolean;
    frozen : boolean; cm : SCnt; n0 : Cnt; sel : Cnt; done : boolean;
    beat : boolean; hc : 0..NACC; replay0 : boolean; rsts : Sts;
    took_a : Cnt; took_w : Cnt; took_ar : Cnt; fin : Cnt; credit : Cnt;
    t : LIx; kept : boolean; before : 0..(MAXF + 1) * 512 - 1;
begin
  before := progress();
  rsts := (rr = 2 ? SLVERR : OKAY);
  e := res;
  cm := cmc;
  n0 := g_next;
  freeze_now := mm_event & phase = RUN;
  frozen := phase != RUN | freeze_now;
  beat := false;

  -- ---------------------------------------------------- data-port readies
  -- Decided from the valids and entries of the cycle before.
  hc := hold_count();
  replay0 := r_left > 0;
  took_a := NACC + 1;
  took_w := NACC + 1;
  took_ar := NACC + 1;
  if !frozen then
    for a : Acc do
      if h_a[a] = H_WAIT & is_read(prog[a]) & started_before(a) &
         (LOAD_BEHIND_ST -> !store_half_waits(a) & !entry_incomplete()) &
         (prog[a] = NRD & r_left = 0 -> !older_read_held(a) & sys_r.count < NACC) &
         (prog[a] != NRD | r_left > 0 -> hc < HOLD) then
        took_ar := a;
      endif;
      if took_a > NACC & h_a[a] = H_WAIT & is_write(prog[a]) &
         (h_w[a] = H_TAKEN | first_half_ok(a, hc)) then
        took_a := a;
      endif;
      if took_w > NACC & h_w[a] = H_WAIT &
         (h_a[a] = H_TAKEN | first_half_ok(a, hc)) then
        took_w := a;
      endif;
    endfor;
  endif;

  -- ------------------------------------------------- store check flags
  -- The check pulse in t+3 is credited in t+4 and flags the entry in t+5,
  -- so the flag is set at the end of this cycle and read from the next.
  credit := NACC + 1;
  if phase = RUN & !freeze_now then credit := ck_pipe[1]; endif;
  ck_pipe[1] := ck_pipe[0];
  ck_pipe[0] := NACC + 1;

  -- ------------------------------------------------------- compare results
  -- results registered last cycle are seen by the gate and the shadow now
  if phase = RUN then
    if e.diff then
      cdiff := true;
    else
      if e.req <= NACC then
        if g_st[e.req] = IDLE then error "compare result for an unknown request"; endif;
        g_cmp[e.req] := true;
      endif;
      if e.ret <= NACC then
        chk[e.ret]  := true;
        trap[e.ret] := e.trap;
        if e.ret < NACC then
          if is_write(prog[e.ret]) & !e.trap then ck_pipe[0] := e.ret; endif;
        endif;
      endif;
    endif;
  endif;

  -- ---------------------------------------------------------- shadow seal
  -- The gate and the log see the count one cycle after the seal.
  if phase = RUN & !cdiff & !freeze_now & cpc <= NACC then
    if chk[cpc] then
      if cpc = NACC then
        cpc := cpc + 1;
      elsif trap[cpc] then
        if trap_wait then
          trap_wait := false;
          if g_err[cmc] then cmc := cmc + 1; endif;
          cpc := cpc + 1;
        else
          trap_wait := true;
        endif;
      elsif chk[cpc + 1] & (is_write(prog[cpc]) -> cpc < n0) &
            (FIX_COMMIT_RP -> !replay_blocks(cpc)) then
        cmc := cmc + 1;
        cpc := cpc + 1;
      endif;
    endif;
  endif;

  -- ------------------------------------------------------------ system side
  if wr then
    s := sys_w.item[0];
    fifo_pop(sys_w);
    if prog[s] = NWR then mem := s + 1; else dev_ops := dev_ops + 1; endif;
    wdone[s] := true;
    g_st[s]  := DONE;
  endif;

  if rr > 0 then
    kept := false;
    s := sys_r.item[0];
    fifo_pop(sys_r);
    if prog[s] = DRD then
      d := dev_ops;
      dev_ops := dev_ops + 1;
      dev_sts[s] := rsts;
      dev_dat[s] := d;
      if !isundefined(g_lix[s]) & (DROP_LATE_RESP -> s >= cm) then
        t := g_lix[s];
        assert log_entry_of(t, s) "log response for an entry that has left";
        lg[t].resp := true;
        lg[t].sts  := rsts;
        lg[t].data := d;
        kept := true;
      endif;
    elsif isundefined(g_fwd[s]) then
      d := mem;
    else
      d := g_fwd[s];
    endif;
    if frozen then
      cover s < cm & !isundefined(g_lix[s]) "committed logged read answered in a freeze";
      assert s < cm | prog[s] != DRD | kept "device read data lost in a freeze";
      g_st[s] := DONE;
      undefine g_fwd[s];
    else
      g_st[s] := ANSWER;
      g_ans_sts[s] := rsts;
      g_ans_dat[s] := d;
      -- without the tracker order a system beat goes straight to the core
      if !FIX_ANS_ORDER & rdy then to_core(s); endif;
    endif;
  endif;

  if fp = 2 then
    if !frozen then
      assert mem >= f_need "fetch missed a retired store";
      beat := true;
    endif;
    f_st := F_NONE;
    f_age := 0;
    undefine f_need;
  endif;

  -- ------------------------------------------------------------- log pop
  if l_count > 0 then
    if lg[l_head].seq < cm then
      if r_left > 0 & r_ptr = l_head then error "committed entry not yet replayed"; endif;
      undefine lg[l_head];
      l_head  := (l_head + 1) % LOGN;
      l_count := l_count - 1;
    endif;
  endif;

  -- ------------------------------------------------------------ gate
  if !frozen then
    -- replay match of the oldest held request, one per cycle
    done := false;
    for a : Acc do
      if !done & r_left > 0 & g_st[a] = HELD & g_cmp[a] & replay_seq_is(a) &
         !older_held(a) then
        done := true;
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

    -- one answer per cycle toward the core
    if rdy then
      if FIX_ANS_ORDER then
        sel := head_read();
        if sel <= NACC then
          if g_st[sel] = ANSWER then to_core(sel); endif;
        endif;
      elsif rr = 0 then
        done := false;
        for a : Acc do
          if !done & g_st[a] = ANSWER then to_core(a); done := true; endif;
        endfor;
      endif;
    endif;
  endif;

  -- one write and one read leave per cycle, oldest first
  sel := NACC + 1;
  for a : Acc do
    if sel > NACC & is_write(prog[a]) & can_release(a, cm, frozen) then sel := a; endif;
  endfor;
  if sel <= NACC then release(sel, cm); endif;
  sel := NACC + 1;
  for a : Acc do
    if sel > NACC & is_read(prog[a]) & can_release(a, cm, frozen) then sel := a; endif;
  endfor;
  if sel <= NACC then release(sel, cm); endif;

  -- ---------------------------------------------------- data-port handshakes
  fin := NACC + 1;
  if !frozen then
    if took_ar <= NACC then
      -- forwarding from complete entries of the cycle before
      s := took_ar;
      h_a[s] := H_TAKEN;
      g_err[s] := false;
      undefine g_fwd[s];
      for j : Acc do
        if j < s & (g_st[j] = HELD | g_st[j] = SENT) & prog[j] = NWR & complete(j) then
          g_fwd[s] := j + 1;
        endif;
      endfor;
      if prog[s] = NRD & !replay0 then
        g_st[s] := SENT;
        fifo_push(sys_r, s);
      else
        g_st[s] := HELD;
      endif;
      g_next := g_next + 1;
      fin := s;
    else
      -- the first half of a store allocates its entry, the second completes it
      if took_a <= NACC then
        s := took_a;
        if h_w[s] = H_TAKEN | took_w = s then
          fin := s;
        endif;
        if h_w[s] != H_TAKEN then
          g_st[s] := HELD;
          g_next := g_next + 1;
        endif;
        h_a[s] := H_TAKEN;
      endif;
      if took_w <= NACC & took_w != took_a then
        s := took_w;
        if h_a[s] = H_TAKEN then
          fin := s;
        else
          g_st[s] := HELD;
          g_next := g_next + 1;
        endif;
      endif;
      if took_w <= NACC then h_w[took_w] := H_TAKEN; endif;
    endif;

    -- posted write response
    if fin <= NACC then
      if is_write(prog[fin]) then c0_have[fin] := true; endif;
    endif;
  endif;

  -- ------------------------------------------------------ instruction port
  if !frozen then
    if f_st = F_PRES then
      f_st := F_HELD;
      f_age := 0;
      f_need := expect_mem(c0_ret + (ret ? 1 : 0));
    elsif f_st = F_HELD & f_age < FETCH_AGE then
      f_age := f_age + 1;
    endif;
    if f_st = F_HELD & !fetch_blocked() then
      f_st := F_SENT;
      f_age := 0;
    endif;
  elsif f_st = F_PRES | f_st = F_HELD then
    f_st := F_NONE;
    f_age := 0;
    undefine f_need;
  endif;

  -- ---------------------------------------------------------- core 0
  stage[1] := stage[0];
  stage[0].req := fin;
  stage[0].ret := NACC + 1;
  stage[0].trap := false;

  if ret then
    stage[0].ret := c0_ret;
    if c0_ret < NACC then
      if is_read(prog[c0_ret]) & c0_have[c0_ret] then
        stage[0].trap := c0_sts[c0_ret] = SLVERR;
      endif;
    endif;
    c0_ret := c0_ret + 1;
  endif;
  if beat then
    ahead := 0;
  elsif ret then
    ahead := ahead + 1;
  endif;

  if fp = 1 then f_st := F_PRES; endif;

  if pa = 1 | pa = 2 then
    s := c0_pres;
    h_a[s] := H_WAIT;
    if pa = 2 then h_w[s] := H_WAIT; endif;
    c0_pres := c0_pres + 1;
  elsif pa = 3 then
    done := false;
    for a : Acc do
      if !done & a < c0_pres & is_write(prog[a]) then
        if h_w[a] = H_OFF &
              (a > 0 -> (is_read(prog[a - 1]) -> c0_have[a - 1])) then
          h_w[a] := H_WAIT;
          done := true;
        endif;
      endif;
    endfor;
  endif;

  -- -------------------------------------------------- compare stage 2 now
  nres.req := NACC + 1;
  nres.ret := NACC + 1;
  nres.trap := false;
  nres.diff := false;
  if phase = RUN & !freeze_now then
    nres.req := stage[1].req;
    nres.ret := stage[1].ret;
    nres.trap := stage[1].trap;
    nres.diff := up;
  endif;
  if up & !cdiff then faults := faults + 1; endif;
  res := nres;

  -- ------------------------------------------------------------ sequencer
  -- cmp_diff_any now, mismatch event next cycle
  mm_event := phase = RUN & !freeze_now & e.diff;

  if freeze_now then
    rollbacks := rollbacks + 1;
    for a : Acc do
      if g_st[a] = ANSWER then clear_access(a); endif;
    endfor;
    for i : 0..1 do
      stage[i].req := NACC + 1;
      stage[i].ret := NACC + 1;
      stage[i].trap := false;
    endfor;
    res.req := NACC + 1;
    res.ret := NACC + 1;
    res.diff := false;
    res.trap := false;
    mm_event := false;
    phase := RESET;
    timer := RESET_CY;
  elsif phase = RESET then
    -- the second frozen cycle discards what has not committed
    if timer = RESET_CY then
      for a : Acc do
        if (g_st[a] = HELD &
            (a >= cmc | (is_write(prog[a]) & !KEEP_COMMITTED) |
             (is_read(prog[a]) & !KEEP_HELD_READ))) |
           g_st[a] = ANSWER then
          clear_access(a);
        endif;
      endfor;
    endif;
    timer := timer - 1;
    if timer = 0 then
      phase := RESTORE;
      timer := RESTO_CY;
      cdiff := false;
      trap_wait := false;
      undefine c0_pres;
      undefine c0_ret;
      ahead := 0;
      for a : Acc do
        c0_have[a] := a < cpc;
        undefine c0_sts[a];
        if a < cpc then
          h_a[a] := H_TAKEN;
          h_w[a] := (is_write(prog[a]) ? H_TAKEN : H_OFF);
        else
          h_a[a] := H_OFF;
          h_w[a] := H_OFF;
        endif;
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
      assert cmc = (cpc > NACC ? NACC : cpc) "resume pc and sequence restart disagree";
      for a : Acc do
        if a >= cmc then
          if g_st[a] != IDLE & g_st[a] != DONE then error "live access at resume"; endif;
          clear_access(a);
        endif;
      endfor;
      g_next := cmc;
      c0_pres := cpc;
      c0_ret := cpc;
      r_left := l_count;
      if l_count > 0 then r_ptr := l_head; else undefine r_ptr; endif;
      phase := RUN;
    endif;
  endif;

  if credit < NACC then
    if g_st[credit] = HELD | g_st[credit] = SENT then g_ret[credit] := true; endif;
  endif;

  tidy();

  assert progress() >= before "progress measure fell";
  moved := progress() > before;
endrule;
endruleset;

-- A finished program toggles a spare bit, so that the stuttering check does
-- not report its final state.
rule "idle after the program"
  finished()
==>
begin
  idle := !idle;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "committed memory count matches committed records"
  cmc = (cpc > NACC ? NACC : cpc);

invariant "exactly once at the end"
  finished() ->
    (mem = expect_mem(NACC) &
     forall a : Acc do (prog[a] = NWR | prog[a] = DWR | prog[a] = DRD) -> sent[a] = 1 endforall);

-- At most one illegal-shape read.
assume "one illegal read"
  forall a : Acc do forall b : Acc do
    (a < b & prog[a] = BRD) -> prog[b] != BRD
  endforall endforall;

invariant "log entry holds the system's answer"
  forall l : LIx do
    ((l + LOGN - l_head) % LOGN < l_count & lg[l].resp & lg[l].seq >= cmc)
      -> (lg[l].data = dev_dat[lg[l].seq] & lg[l].sts = dev_sts[lg[l].seq])
  endforall;

invariant "rollbacks bounded by upsets"
  rollbacks <= faults;

-- With the measure bounded and never falling, this gives a path to the
-- end of the program from every state.
liveness "program completes or the progress measure rises"
  moved | finished();

cover "replay under way"          r_left > 0;
cover "log full"                  l_count = LOGN;
cover "committed store held at a freeze"
  phase != RUN & exists s : Acc do g_st[s] = HELD & s < cmc & is_write(prog[s]) endexists;
cover "committed read held at a freeze"
  phase != RUN & exists s : Acc do g_st[s] = HELD & s < cmc & is_read(prog[s]) endexists;
cover "logged device read open at a freeze"
  phase != RUN & exists s : Acc do
    g_st[s] = SENT & prog[s] = DRD & !isundefined(g_lix[s])
  endexists;
cover "gate answer waiting for RREADY"
  exists s : Acc do g_st[s] = ANSWER endexists;
cover "store entry incomplete"
  exists s : Acc do is_write(prog[s]) & g_st[s] = HELD & !complete(s) endexists;
cover "fetch held past the check age"
  f_st = F_HELD & f_age = FETCH_AGE;
cover "fetch held for a checked store"
  f_st = F_HELD & f_age = FETCH_AGE & fetch_blocked();
