-- ============================================================================
-- cghn_slc_line.m
-- System cache slice per-line order model
-- ============================================================================

const
  LINES            : 2;
  WAYS             : 2;
  ENTRIES          : 3;
  IDS              : 2;
  OWT_DEPTH        : 2;
  QUEUE_DEPTH      : 7;
  WRITES_ON        : true;
  PARTIAL_ON       : true;
  FAIL_ON          : true;
  WALK_ON          : true;
  LIVE_ON          : true;

  -- decided rules, false leaves the rule out
  FILL_FAIL_HOLDS  : true;
  WALK_LOCK        : true;
  WALK_ORDER       : true;
  WRITE_ORDER      : true;

type
  Line    : scalarset(LINES);
  Way     : 0 .. WAYS - 1;
  Ent     : scalarset(ENTRIES);
  Rank    : 0 .. ENTRIES - 1;
  Count   : 0 .. ENTRIES;
  Id      : scalarset(IDS);
  Owt     : 0 .. OWT_DEPTH - 1;
  OwtRank : 0 .. OWT_DEPTH - 1;
  OwtCnt  : 0 .. OWT_DEPTH;
  Slot    : 0 .. QUEUE_DEPTH - 1;
  SlotCnt : 0 .. QUEUE_DEPTH;

  -- Two values per half, the line's last written value (true) and an older
  -- one. Half 0 is written by every write, half 1 by full writes only.
  Data : record
    h0 : boolean;
    h1 : boolean;
  end;
  Copy : record
    line : Line;
    d    : Data;
  end;

  TagWay : record
    valid : boolean;
    dirty : boolean;
    tag   : Line;
  end;
  TagSet  : array [Way] of TagWay;
  WayMask : array [Way] of boolean;

  OpKind  : enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_FILL_FAIL, OP_WALK };
  ReqKind : enum { K_READ, K_FULL, K_PART };
  ResKind : enum { RES_HIT, RES_ALLOC, RES_MISS, RES_FAILED, RES_WALK };

  Op : record
    full    : boolean;
    kind    : OpKind;
    ent     : Ent;
    line    : Line;
    way     : Way;
    first   : boolean;
    mask    : WayMask;
    -- read stage
    readv   : TagSet;
    locks   : WayMask;
    -- decide stage
    newv    : TagSet;
    res     : ResKind;
    rway    : Way;
    victim  : boolean;
    vline   : Line;
    remain  : WayMask;
  end;

  TState : enum { T_FREE, T_READY, T_PIPE, T_DAT, T_MEMR, T_MEMW, T_FAIL,
                  T_FAILPIPE, T_END };
  RState : enum { RS_WAIT, RS_READY, RS_SENT };

  Entry : record
    st     : TState;
    kind   : ReqKind;
    line   : Line;
    id     : Id;
    alloc  : boolean;
    rank   : Rank;
    lock   : boolean;
    way    : Way;
    rsp    : RState;
    err    : boolean;
    buf    : Data;
  end;

  QKind : enum { Q_VICTIM, Q_READ, Q_MERGE, Q_WRITE };
  QOp : record
    kind : QKind;
    way  : Way;
    ent  : Ent;
  end;

  WState : enum { WB_FREE, WB_WAIT, WB_FULL };
  OState : enum { OW_FREE, OW_WAIT, OW_READY, OW_SENT };
  OwtEntry : record
    st    : OState;
    line  : Line;
    slot  : boolean;
    ent   : Ent;
    walk  : boolean;
    order : boolean;
    rank  : OwtRank;
    data  : Data;
    whole : boolean;
  end;

  WalkState : enum { M_IDLE, M_VISIT, M_PIPE, M_DRAIN };

var
  -- tag and data arrays of the set
  arr   : TagSet;
  darr  : array [Way] of Copy;

  -- tag pipeline, read, decide and write stages
  s1    : Op;
  s2    : Op;
  s3    : Op;

  -- tag pipeline credits
  wb_credit   : 0 .. 1;
  owt_credit  : OwtCnt;
  walk_credit : 0 .. 1;

  ent   : array [Ent] of Entry;

  -- walk entry
  wlk   : record
    busy : boolean;
    way  : Way;
  end;

  -- data bank op queue
  q     : array [Slot] of QOp;
  qn    : SlotCnt;

  -- write-back slot
  wb    : record
    st   : WState;
    walk : boolean;
    line : Line;
    d    : Data;
  end;

  owt   : array [Owt] of OwtEntry;
  mem   : array [Line] of Data;

  mnt   : record
    st    : WalkState;
    first : boolean;
    mask  : WayMask;
  end;

-- ============================================================================
-- Helpers
-- ============================================================================

function Live(e : Ent) : boolean;
begin
  return ent[e].st != T_FREE;
end;

function IsRead(e : Ent) : boolean;
begin
  return ent[e].kind = K_READ;
end;

-- Without the rule a failed read gives up its lock and chain place at once.
function HoldsChain(e : Ent) : boolean;
begin
  return Live(e)
         & (FILL_FAIL_HOLDS | !IsRead(e) | ent[e].rsp = RS_WAIT | !ent[e].err);
end;

function LiveCount() : Count;
var n : Count;
begin
  n := 0;
  for e : Ent do
    if Live(e) then n := n + 1; endif;
  endfor;
  return n;
end;

function Older(f : Ent; e : Ent) : boolean;
begin
  return f != e & Live(f) & ent[f].rank < ent[e].rank;
end;

-- line chain, the entry waits for every older live entry of its line
function LineWait(e : Ent) : boolean;
begin
  return exists f : Ent do
           Older(f, e) & HoldsChain(f) & ent[f].line = ent[e].line
         end;
end;

-- ID chain, per direction
function IdWait(e : Ent) : boolean;
begin
  return exists f : Ent do
           Older(f, e) & ent[f].id = ent[e].id & IsRead(f) = IsRead(e)
           & ent[f].rsp != RS_SENT
         end;
end;

-- ways held locked by live entries, as the lock CAM gives them
function TrackerLocks(w : Way) : boolean;
begin
  return (exists e : Ent do
            HoldsChain(e) & ent[e].lock & ent[e].way = w
          end)
         | (WALK_LOCK & wlk.busy & wlk.way = w);
end;

function OwtUsed() : OwtCnt;
var n : OwtCnt;
begin
  n := 0;
  for j : Owt do
    if owt[j].st != OW_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- an ordered write of the line without its B
function LinePending(l : Line) : boolean;
begin
  return exists j : Owt do
           owt[j].st != OW_FREE & owt[j].order & owt[j].line = l
         end;
end;

function OlderWritePending(k : Owt) : boolean;
begin
  return exists j : Owt do
           j != k & owt[j].st != OW_FREE & owt[j].order
           & owt[j].line = owt[k].line & owt[j].rank < owt[k].rank
         end;
end;

function OpLocks(o : Op) : boolean;
begin
  return o.full & (o.res = RES_HIT | o.res = RES_ALLOC
                   | (o.res = RES_WALK & o.victim & WALK_LOCK));
end;

function ArrayCopy(w : Way; l : Line) : Data;
var d : Data;
begin
  if !isundefined(darr[w].line) & darr[w].line = l then
    return darr[w].d;
  endif;
  d.h0 := false;
  d.h1 := false;
  return d;
end;

-- ============================================================================
-- Data values
-- ============================================================================

-- The data of an invalid way that no queued op reads is never read again,
-- so it is dropped to keep such states equal.
procedure DropDeadData();
begin
  for w : Way do
    if !arr[w].valid & !(s3.full & s3.newv[w].valid)
       & !(exists i : Slot do i < qn & q[i].way = w end) then
      undefine darr[w];
    endif;
  endfor;
end;

-- A write takes effect on its line in its decide cycle, so every other copy
-- of the line then holds an older value.
procedure Overwrite(l : Line; e : Ent; whole : boolean);
begin
  for w : Way do
    if !isundefined(darr[w].line) & darr[w].line = l then
      darr[w].d.h0 := false;
      if whole then darr[w].d.h1 := false; endif;
    endif;
  endfor;
  mem[l].h0 := false;
  if whole then mem[l].h1 := false; endif;
  if wb.st = WB_FULL & wb.line = l then
    wb.d.h0 := false;
    if whole then wb.d.h1 := false; endif;
  endif;
  for j : Owt do
    if owt[j].st = OW_SENT & owt[j].line = l then
      owt[j].data.h0 := false;
      if whole & owt[j].whole then owt[j].data.h1 := false; endif;
    endif;
  endfor;
  ent[e].buf.h0 := true;
  if whole then
    ent[e].buf.h1 := true;
  else
    undefine ent[e].buf.h1;
  endif;
end;

-- ============================================================================
-- Tracker
-- ============================================================================

procedure Retire(e : Ent);
var r : Rank;
begin
  r := ent[e].rank;
  for f : Ent do
    if f != e & Live(f) & ent[f].rank > r then ent[f].rank := ent[f].rank - 1; endif;
  endfor;
  undefine ent[e];
  ent[e].st := T_FREE;
end;

procedure TryRetire(e : Ent);
begin
  if ent[e].st = T_END & ent[e].rsp = RS_SENT then
    Retire(e);
  endif;
end;

procedure Ready(e : Ent; err : boolean);
begin
  ent[e].rsp := RS_READY;
  ent[e].err := err;
end;

-- ============================================================================
-- Data bank queue
-- ============================================================================

procedure Enqueue(k : QKind; w : Way; e : Ent);
begin
  assert qn < QUEUE_DEPTH "data bank queue overflow";
  q[qn].kind := k;
  q[qn].way := w;
  q[qn].ent := e;
  qn := qn + 1;
end;

procedure EnqueueVictim(w : Way);
begin
  assert qn < QUEUE_DEPTH "data bank queue overflow";
  q[qn].kind := Q_VICTIM;
  q[qn].way := w;
  qn := qn + 1;
end;

procedure Dequeue();
begin
  for i : Slot do
    if i + 1 < qn then
      q[i] := q[i + 1];
    endif;
  endfor;
  qn := qn - 1;
  undefine q[qn];
end;

-- ============================================================================
-- Memory port
-- ============================================================================

function OwtFreeIndex() : Owt;
begin
  for j : Owt do
    if owt[j].st = OW_FREE then return j; endif;
  endfor;
  error "outstanding-write table overflow";
end;

procedure OwtSlot(l : Line; walk : boolean; ordered : boolean);
var j : Owt;
begin
  j := OwtFreeIndex();
  owt[j].rank := OwtUsed();
  owt[j].st := OW_WAIT;
  owt[j].line := l;
  owt[j].slot := true;
  owt[j].walk := walk;
  owt[j].order := ordered;
end;

procedure OwtFromEntry(l : Line; e : Ent);
var j : Owt;
begin
  j := OwtFreeIndex();
  owt[j].rank := OwtUsed();
  owt[j].st := OW_READY;
  owt[j].line := l;
  owt[j].slot := false;
  owt[j].ent := e;
  owt[j].walk := false;
  owt[j].order := true;
end;

procedure OwtFree(k : Owt);
var r : OwtRank;
begin
  r := owt[k].rank;
  for j : Owt do
    if j != k & owt[j].st != OW_FREE & owt[j].rank > r then
      owt[j].rank := owt[j].rank - 1;
    endif;
  endfor;
  undefine owt[k];
  owt[k].st := OW_FREE;
end;

-- ============================================================================
-- Decide stage
-- ============================================================================

procedure Decide(var o : Op; pick : Way; narrow : boolean);
var v : TagSet; lk : WayMask; e : Ent; hit : boolean; hw : Way;
    cand : boolean; cw : Way; inv : boolean; iw : Way;
    rec : WayMask; done : WayMask; wrote_back : boolean;
begin
  -- bypass from the write stage
  if s3.full then
    v := s3.newv;
  else
    v := o.readv;
  endif;
  for w : Way do
    lk[w] := o.locks[w] | (OpLocks(s3) & s3.rway = w);
  endfor;
  o.victim := false;
  undefine o.vline;
  undefine o.remain;

  switch o.kind
  case OP_READ, OP_WRITE_FULL, OP_WRITE_PART:
    e := o.ent;
    assert !LineWait(e) "request decides ahead of an older request of its line";
    hit := false;
    for w : Way do
      if v[w].valid & v[w].tag = o.line then
        assert !hit "line held twice in the set";
        hit := true;
        hw := w;
      endif;
    endfor;
    if hit then
      assert !lk[hw] "hit on a way that another entry holds";
      o.res := RES_HIT;
      o.rway := hw;
      if o.kind != OP_READ then v[hw].dirty := true; endif;
    elsif o.kind != OP_WRITE_PART & ent[e].alloc then
      -- an invalid way of the mask first, else any unlocked valid way of it
      inv := false;
      cand := false;
      for w : Way do
        if !lk[w] & (w = pick | !narrow) then
          if !v[w].valid & !inv then inv := true; iw := w; endif;
          if v[w].valid & (!cand | w = pick) then cand := true; cw := w; endif;
        endif;
      endfor;
      if inv then
        o.res := RES_ALLOC;
        o.rway := iw;
      elsif cand then
        o.res := RES_ALLOC;
        o.rway := cw;
        if v[cw].dirty then
          o.victim := true;
          o.vline := v[cw].tag;
        endif;
      else
        o.res := RES_MISS;
      endif;
      if o.res = RES_ALLOC then
        v[o.rway].valid := true;
        v[o.rway].dirty := o.kind = OP_WRITE_FULL;
        v[o.rway].tag := o.line;
      endif;
    else
      o.res := RES_MISS;
    endif;
    if o.res = RES_MISS then undefine o.rway; endif;
    if o.kind != OP_READ then
      Overwrite(o.line, e, o.kind = OP_WRITE_FULL);
    endif;

  case OP_FILL_FAIL:
    assert v[o.way].valid & v[o.way].tag = o.line "fill-fail op finds another line in its way";
    undefine v[o.way];
    v[o.way].valid := false;
    o.res := RES_FAILED;
    undefine o.rway;

  case OP_WALK:
    o.res := RES_WALK;
    undefine o.rway;
    wrote_back := false;
    for w : Way do
      rec[w] := v[w].valid & (o.first | o.mask[w]);
      done[w] := false;
      if rec[w] & !lk[w] then
        if !v[w].dirty then
          done[w] := true;
        elsif !wrote_back then
          wrote_back := true;
          done[w] := true;
          o.victim := true;
          o.vline := v[w].tag;
          o.rway := w;
        endif;
      endif;
      o.remain[w] := rec[w] & !done[w];
      if done[w] then
        undefine v[w];
        v[w].valid := false;
      endif;
    endfor;
  endswitch;

  for w : Way do
    for x : Way do
      if w < x & v[w].valid & v[x].valid then
        assert v[w].tag != v[x].tag "line held twice in the set";
      endif;
    endfor;
  endfor;
  o.newv := v;
  undefine o.readv;
  undefine o.locks;
end;

-- ============================================================================
-- Write stage, result broadcast
-- ============================================================================

procedure Apply(o : Op);
var e : Ent;
begin
  arr := o.newv;

  -- credits not used
  if (o.kind = OP_READ | o.kind = OP_WRITE_FULL | o.kind = OP_WALK) & !o.victim then
    wb_credit := wb_credit + 1;
  endif;
  if o.kind = OP_WALK & !(o.victim & WALK_LOCK) then
    walk_credit := walk_credit + 1;
  endif;
  if o.kind != OP_FILL_FAIL
     & !o.victim
     & !(o.res = RES_MISS & (o.kind = OP_WRITE_FULL | o.kind = OP_WRITE_PART)) then
    owt_credit := owt_credit + 1;
  endif;

  -- victim read first, into the slot, and its line into the table
  if o.victim then
    assert wb.st = WB_FREE "write-back slot taken twice";
    EnqueueVictim(o.rway);
    wb.st := WB_WAIT;
    wb.walk := o.kind = OP_WALK;
    wb.line := o.vline;
    OwtSlot(o.vline, o.kind = OP_WALK, WALK_ORDER | o.kind != OP_WALK);
  endif;

  switch o.kind
  case OP_READ, OP_WRITE_FULL, OP_WRITE_PART:
    e := o.ent;
    assert ent[e].st = T_PIPE "result for an entry not in the pipeline";
    undefine ent[e].alloc;
    if o.res = RES_HIT | o.res = RES_ALLOC then
      ent[e].lock := true;
      ent[e].way := o.rway;
    endif;
    switch o.kind
    case OP_READ:
      if o.res = RES_HIT then
        Enqueue(Q_READ, o.rway, e);
        ent[e].st := T_DAT;
      else
        ent[e].st := T_MEMR;
      endif;
    case OP_WRITE_FULL:
      if o.res = RES_MISS then
        OwtFromEntry(o.line, e);
        ent[e].st := T_MEMW;
      else
        Enqueue(Q_WRITE, o.rway, e);
        ent[e].st := T_DAT;
      endif;
    case OP_WRITE_PART:
      if o.res = RES_MISS then
        OwtFromEntry(o.line, e);
        ent[e].st := T_MEMW;
      else
        Enqueue(Q_MERGE, o.rway, e);
        Enqueue(Q_WRITE, o.rway, e);
        ent[e].st := T_DAT;
      endif;
    endswitch;

  case OP_FILL_FAIL:
    e := o.ent;
    assert ent[e].st = T_FAILPIPE "fill-fail result for an entry not in the pipeline";
    ent[e].st := T_END;
    TryRetire(e);

  case OP_WALK:
    if o.victim & WALK_LOCK then
      assert !wlk.busy "walk entry taken twice";
      wlk.busy := true;
      wlk.way := o.rway;
    endif;
    if exists w : Way do o.remain[w] end then
      mnt.st := M_VISIT;
      mnt.first := false;
      mnt.mask := o.remain;
    else
      mnt.st := M_DRAIN;
      undefine mnt.mask;
      undefine mnt.first;
    endif;
  endswitch;
end;

-- ============================================================================
-- Clock
-- ============================================================================

function EntryEligible(e : Ent) : boolean;
begin
  if ent[e].st = T_READY & !LineWait(e) then
    switch ent[e].kind
    case K_READ, K_FULL:
      return wb_credit > 0 & owt_credit > 0;
    else
      return owt_credit > 0;
    endswitch;
  endif;
  return ent[e].st = T_FAIL;
end;

function WalkEligible() : boolean;
begin
  return mnt.st = M_VISIT & wb_credit > 0 & owt_credit > 0 & walk_credit > 0;
end;

procedure IssueEntry(var o : Op; e : Ent);
begin
  o.full := true;
  o.ent := e;
  o.line := ent[e].line;
  if ent[e].st = T_FAIL then
    o.kind := OP_FILL_FAIL;
    o.way := ent[e].way;
    ent[e].st := T_FAILPIPE;
  else
    switch ent[e].kind
    case K_READ:
      o.kind := OP_READ;
      wb_credit := wb_credit - 1;
    case K_FULL:
      o.kind := OP_WRITE_FULL;
      wb_credit := wb_credit - 1;
    case K_PART:
      o.kind := OP_WRITE_PART;
    endswitch;
    owt_credit := owt_credit - 1;
    ent[e].st := T_PIPE;
  endif;
end;

procedure IssueWalk(var o : Op);
begin
  o.full := true;
  o.kind := OP_WALK;
  o.first := mnt.first;
  if !mnt.first then o.mask := mnt.mask; endif;
  wb_credit := wb_credit - 1;
  owt_credit := owt_credit - 1;
  walk_credit := walk_credit - 1;
  mnt.st := M_PIPE;
end;

-- The issued op n is chosen on the state at the start of the cycle. The
-- read stage never meets a write, because an op is not issued while the op
-- ahead of it is in the decide stage.
procedure Clock(var n : Op; pick : Way; narrow : boolean);
begin
  -- read stage
  if s1.full then
    assert !s3.full "tag bank read and written in one cycle";
    s1.readv := arr;
    for w : Way do s1.locks[w] := TrackerLocks(w); endfor;
  endif;

  -- decide stage
  if s2.full then
    Decide(s2, pick, narrow);
  endif;

  -- write stage
  if s3.full then
    Apply(s3);
  endif;

  s3 := s2;
  s2 := s1;
  s1 := n;
  DropDeadData();
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for w : Way do
    undefine arr[w];
    arr[w].valid := false;
    undefine darr[w];
  endfor;
  undefine s1; s1.full := false;
  undefine s2; s2.full := false;
  undefine s3; s3.full := false;
  wb_credit := 1;
  owt_credit := OWT_DEPTH;
  walk_credit := 1;
  for e : Ent do
    undefine ent[e];
    ent[e].st := T_FREE;
  endfor;
  undefine wlk;
  wlk.busy := false;
  undefine q;
  qn := 0;
  undefine wb;
  wb.st := WB_FREE;
  for j : Owt do
    undefine owt[j];
    owt[j].st := OW_FREE;
  endfor;
  undefine mnt;
  mnt.st := M_IDLE;
  for l : Line do
    mem[l].h0 := true;
    mem[l].h1 := true;
  endfor;
end;

-- ============================================================================
-- Rules
-- ============================================================================

function Allocating() : boolean;
begin
  return s2.full & (s2.kind = OP_READ | s2.kind = OP_WRITE_FULL) & ent[s2.ent].alloc;
end;

-- Any eligible op may be issued, and any cycle may issue none. An allocation
-- takes its way mask and victim from pick and narrow, which stand for the
-- partition's mask and the re-reference values.
ruleset pick : Way; narrow : boolean do
  rule "clock, no issue"
    (pick = 0 & !narrow) | Allocating()
  ==>
  var n : Op;
  begin
    undefine n;
    n.full := false;
    Clock(n, pick, narrow);
  end;

  rule "clock, walk step issued"
    WalkEligible() & !s2.full & ((pick = 0 & !narrow) | Allocating())
  ==>
  var n : Op;
  begin
    undefine n;
    IssueWalk(n);
    Clock(n, pick, narrow);
  end;

  ruleset e : Ent do
    rule "clock, entry op issued"
      EntryEligible(e) & !s2.full & ((pick = 0 & !narrow) | Allocating())
    ==>
    var n : Op;
    begin
      undefine n;
      IssueEntry(n, e);
      Clock(n, pick, narrow);
    end;
  end;
end;

ruleset e : Ent; l : Line; k : ReqKind; i : Id; a : boolean do
  rule "request admitted"
    !Live(e)
    & (k = K_READ | WRITES_ON)
    & (k != K_PART | (PARTIAL_ON & !a))
  ==>
  begin
    ent[e].rank := LiveCount();
    ent[e].st := T_READY;
    ent[e].kind := k;
    ent[e].line := l;
    ent[e].id := i;
    ent[e].alloc := a;
    ent[e].lock := false;
    ent[e].rsp := RS_WAIT;
  end;
end;

ruleset e : Ent do
  rule "response sent"
    Live(e) & ent[e].rsp = RS_READY & !IdWait(e)
  ==>
  begin
    if IsRead(e) & !ent[e].err then
      assert !isundefined(ent[e].buf.h0) & !isundefined(ent[e].buf.h1)
             & ent[e].buf.h0 & ent[e].buf.h1
        "read returns a value other than the last written";
    endif;
    ent[e].rsp := RS_SENT;
    TryRetire(e);
  end;

  ruleset ok : boolean do
    -- A read is held while a write of its line has no B, and no write of
    -- the line can start while it is out, so it is issued and returns in one
    -- step.
    rule "memory read returns"
      ent[e].st = T_MEMR & !LinePending(ent[e].line) & (ok | FAIL_ON)
    ==>
    begin
      if !ok then
        Ready(e, true);
        if ent[e].lock then
          ent[e].st := T_FAIL;
          if !FILL_FAIL_HOLDS then ent[e].lock := false; endif;
        else
          ent[e].st := T_END;
        endif;
      else
        ent[e].buf := mem[ent[e].line];
        Ready(e, false);
        if ent[e].lock then
          -- fill write of the allocated way
          Enqueue(Q_WRITE, ent[e].way, e);
          ent[e].st := T_DAT;
        else
          ent[e].st := T_END;
        endif;
      endif;
      TryRetire(e);
    end;
  end;
end;

rule "data bank serves its queue head"
  qn > 0
==>
var h : QOp; e : Ent; d : Data;
begin
  h := q[0];
  Dequeue();
  switch h.kind
  case Q_VICTIM:
    assert wb.st = WB_WAIT "victim data without a waiting slot";
    wb.d := ArrayCopy(h.way, wb.line);
    wb.st := WB_FULL;
    if wb.walk & WALK_LOCK then
      assert wlk.busy & wlk.way = h.way "walk write-back without its entry";
      undefine wlk;
      wlk.busy := false;
      walk_credit := walk_credit + 1;
    endif;
    for j : Owt do
      if owt[j].st = OW_WAIT then owt[j].st := OW_READY; endif;
    endfor;
  case Q_READ:
    e := h.ent;
    ent[e].buf := ArrayCopy(h.way, ent[e].line);
    Ready(e, false);
    ent[e].st := T_END;
    TryRetire(e);
  case Q_MERGE:
    e := h.ent;
    d := ArrayCopy(h.way, ent[e].line);
    ent[e].buf.h1 := d.h1;
  case Q_WRITE:
    e := h.ent;
    darr[h.way].line := ent[e].line;
    darr[h.way].d := ent[e].buf;
    -- a write gets its B, a fill leaves the read waiting only for its R
    if !IsRead(e) then
      Ready(e, false);
      undefine ent[e].buf;
    endif;
    ent[e].st := T_END;
    TryRetire(e);
  endswitch;
  DropDeadData();
end;

ruleset j : Owt do
  rule "memory write issued"
    owt[j].st = OW_READY & !(WRITE_ORDER & OlderWritePending(j))
  ==>
  begin
    if owt[j].slot then
      assert wb.st = WB_FULL & wb.line = owt[j].line "slot data of another line";
      owt[j].data := wb.d;
      owt[j].whole := true;
      -- the slot is free once its W beats have left
      undefine wb;
      wb.st := WB_FREE;
      wb_credit := wb_credit + 1;
    else
      owt[j].whole := ent[owt[j].ent].kind = K_FULL;
      owt[j].data.h0 := ent[owt[j].ent].buf.h0;
      if owt[j].whole then owt[j].data.h1 := ent[owt[j].ent].buf.h1; endif;
      undefine ent[owt[j].ent].buf;
    endif;
    owt[j].st := OW_SENT;
  end;

  rule "memory write completes with B"
    owt[j].st = OW_SENT
  ==>
  var e : Ent;
  begin
    mem[owt[j].line].h0 := owt[j].data.h0;
    if owt[j].whole then
      mem[owt[j].line].h1 := owt[j].data.h1;
    endif;
    if !owt[j].slot then
      e := owt[j].ent;
      assert ent[e].st = T_MEMW "B for an entry that waits for none";
      Ready(e, false);
      ent[e].st := T_END;
      TryRetire(e);
    endif;
    OwtFree(j);
    owt_credit := owt_credit + 1;
  end;
end;

rule "clean-invalidate walk starts"
  WALK_ON & mnt.st = M_IDLE
==>
begin
  mnt.st := M_VISIT;
  mnt.first := true;
  undefine mnt.mask;
end;

rule "walk ends"
  mnt.st = M_DRAIN & !(exists j : Owt do owt[j].st != OW_FREE & owt[j].walk end)
==>
begin
  undefine mnt;
  mnt.st := M_IDLE;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "line never held twice in the set"
  forall w : Way do forall x : Way do
    (w != x & arr[w].valid & arr[x].valid) -> arr[w].tag != arr[x].tag
  end end;

invariant "one live request past admission per line"
  forall e : Ent do forall f : Ent do
    (e != f & HoldsChain(e) & HoldsChain(f) & ent[e].line = ent[f].line)
      -> (ent[e].st = T_READY | ent[f].st = T_READY)
  end end;

invariant "credits match the resources"
  owt_credit + OwtUsed() <= OWT_DEPTH
  & (wb_credit = 1 -> wb.st = WB_FREE)
  & (walk_credit = 1 -> !wlk.busy);

liveness "every request completes"
  !LIVE_ON | (forall e : Ent do !Live(e) end & mnt.st = M_IDLE);
