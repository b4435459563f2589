-- ============================================================================
-- cghn_sfpipe.m
-- Snoop filter pipeline model, cycle by cycle
-- ============================================================================

const
  LINES             : 2;
  WAYS              : 1;
  TOKENS            : 3;
  INTERNAL          : 2;
  SCRUB_ON          : true;
  POISON_ON         : false;
  SHARERS_ON        : false;
  LOST_ENTRIES      : 1;
  LOST_CLEAR_ON     : false;
  LIVE_ON           : true;

  -- decided rules, false restores the pipeline without them
  BYPASS_LAST_WRITE : true;
  HELD_MERGE        : true;
  CLAIM_AT_DECIDE   : true;
  REPLAY_CHECK      : true;
  RETIRE_NOTE       : true;
  OFFER_HELD        : true;
  MOVE_CLAIM        : true;

type
  Line  : 0 .. LINES - 1;
  Way   : 0 .. WAYS - 1;
  Token : 0 .. TOKENS - 1;
  Count : 0 .. LINES + 1;
  Pick  : 0 .. 2 * LINES;

  Entry : record
    valid   : boolean;
    tag     : Line;
    tok     : Token;
    poison  : boolean;
    sharers : boolean;
  end;
  Set : array [Way] of Entry;

  OpKind  : enum { OP_LOOKUP, OP_REPLAY, OP_UPDATE, OP_SCRUB, OP_SCRUBUPD };
  ReqKind : enum { K_READ, K_INVAL };
  UpKind  : enum { U_KEEP, U_INV, U_POISON, U_POISON_SHARED };

  -- decision register contents, applied by the tracker in the write stage
  DecKind : enum { D_NONE, D_ACTIVE, D_PARK, D_RETRY, D_DONE, D_UPDATED,
                   D_SCRUB, D_NO_SCRUB, D_SCRUB_UPDATED };

  Op : record
    kind     : OpKind;
    line     : Line;
    way      : Way;
    upk      : UpKind;
    readv    : Set;
    pinned   : array [Way] of boolean;
    lost_hit : boolean;
    newv     : Set;
    claim    : array [Line] of boolean;
    hold     : array [Way] of boolean;
    wrote    : boolean;
    dec      : DecKind;
    dec_way  : Way;
    spawn    : boolean;
    binv     : Line;
  end;
  Stage : record
    full : boolean;
    op   : Op;
  end;

  RState : enum { Q_NONE, Q_FIFO, Q_WAIT, Q_REPLAY, Q_PARK, Q_PIPE, Q_ACTIVE,
                  Q_UPDQ, Q_UPPIPE, Q_FIN, Q_PICK };
  Req : record
    st   : RState;
    k    : ReqKind;
    held : boolean;
    way  : Way;
    upk  : UpKind;
    seen : boolean;
  end;

  BState : enum { B_NONE, B_LIVE, B_FIN, B_PICK };
  SState : enum { S_IDLE, S_PROBE, S_LIVE, S_DONE, S_UPD, S_FIN, S_PICK };

  Gold : record
    present : boolean;
    tok     : Token;
    poison  : boolean;
    lost    : boolean;
  end;

var
  arr   : Set;
  sa    : Stage;
  sr    : Stage;
  sd    : Stage;
  sw    : Stage;
  -- set value written in the previous cycle
  lastw : Stage;
  req   : array [Line] of Req;
  binv  : array [Line] of BState;
  scr   : record
    st   : SState;
    q    : array [Line] of boolean;
    qway : array [Line] of Way;
  end;
  lost  : array [Line] of boolean;
  gold  : array [Line] of Gold;

-- ============================================================================
-- Tracker view
-- ============================================================================

function InternalUsed() : Count;
var n : Count;
begin
  n := 0;
  for l : Line do
    if binv[l] != B_NONE then n := n + 1; endif;
  endfor;
  if !(scr.st = S_IDLE | scr.st = S_PROBE) then n := n + 1; endif;
  return n;
end;

function HoldsWay(l : Line) : boolean;
begin
  return (req[l].st = Q_ACTIVE | req[l].st = Q_UPDQ | req[l].st = Q_UPPIPE
          | req[l].st = Q_FIN | req[l].st = Q_PICK) & req[l].held;
end;

-- ways recorded by live transactions, as the tracker gives them
function TrackerPinned(w : Way) : boolean;
begin
  return exists l : Line do HoldsWay(l) & req[l].way = w end;
end;

function ScrubLock() : boolean;
begin
  return !(scr.st = S_IDLE | scr.st = S_PROBE);
end;

function LineLocked(l : Line) : boolean;
begin
  return binv[l] != B_NONE | ScrubLock();
end;

function LostCount() : Count;
var n : Count;
begin
  n := 0;
  for l : Line do
    if lost[l] then n := n + 1; endif;
  endfor;
  return n;
end;

function Finished(p : Pick) : boolean;
begin
  if p < LINES then
    return req[p].st = Q_FIN;
  elsif p < 2 * LINES then
    return binv[p - LINES] = B_FIN;
  else
    return scr.st = S_FIN;
  endif;
end;

function AnyFinished() : boolean;
begin
  return exists p : Pick do Finished(p) end;
end;

procedure WakeLine(l : Line);
begin
  if req[l].st = Q_WAIT then req[l].st := Q_REPLAY; endif;
end;

procedure WakeParked();
begin
  for l : Line do
    if req[l].st = Q_PARK then req[l].st := Q_REPLAY; endif;
  endfor;
end;

procedure EndRequest(l : Line);
begin
  undefine req[l];
  req[l].st := Q_NONE;
end;

-- ============================================================================
-- Ghost checks
-- ============================================================================

procedure CheckView(v : Set);
var found : boolean;
begin
  for l : Line do
    found := false;
    for w : Way do
      if v[w].valid & v[w].tag = l then
        assert !found "line in two ways";
        found := true;
        assert gold[l].present & v[w].tok = gold[l].tok "decide sees a stale entry";
        assert v[w].poison = gold[l].poison "decide sees a wrong poison mark";
      endif;
    endfor;
    assert found | !gold[l].present "decide misses a live entry";
    assert !(found & gold[l].lost) "lost line also in the set";
    assert lost[l] = gold[l].lost "lost-line table differs from the protocol state";
  endfor;
end;

procedure GoldTouch(l : Line; v : Entry);
begin
  gold[l].present := true;
  gold[l].tok := v.tok;
  gold[l].poison := v.poison;
end;

procedure GoldDrop(l : Line);
begin
  gold[l].present := false;
  undefine gold[l].tok;
  if !gold[l].lost then gold[l].poison := false; endif;
end;

-- ============================================================================
-- Decide stage
-- ============================================================================

procedure Decide(var o : Op);
var v : Set; l : Line; hit : boolean; hw : Way; free : boolean; fw : Way;
    vic : boolean; vw : Way; mov : boolean; mw : Way; pin : array [Way] of boolean;
    claimed : boolean; offer : boolean; lost_hit : boolean; waitable : boolean;
    movable : boolean;
    ml : Line;
begin
  l := o.line;

  -- bypass
  if sw.full & sw.op.wrote then
    v := sw.op.newv;
  elsif BYPASS_LAST_WRITE & lastw.full & lastw.op.wrote then
    v := lastw.op.newv;
  else
    v := o.readv;
  endif;
  CheckView(v);

  o.wrote := false;
  o.dec := D_NONE;
  o.spawn := false;
  for x : Line do o.claim[x] := false; endfor;
  for w : Way do o.hold[w] := false; endfor;

  -- pinned ways, in-pipe claims and the offered internal entry
  for w : Way do
    pin[w] := o.pinned[w] | (HELD_MERGE & sw.full & sw.op.hold[w]);
  endfor;
  claimed := sw.full & sw.op.claim[l];
  if CLAIM_AT_DECIDE & o.kind = OP_LOOKUP then
    claimed := claimed | LineLocked(l);
  endif;
  if REPLAY_CHECK & o.kind = OP_REPLAY then
    claimed := claimed | LineLocked(l);
  endif;
  offer := InternalUsed() < INTERNAL;
  if OFFER_HELD & sw.full & sw.op.spawn then offer := false; endif;
  lost_hit := o.lost_hit & lost[l];

  -- lowest poisoned way that no live transaction uses
  mov := false;
  for w : Way do
    if !mov & v[w].valid & v[w].poison & !pin[w] & !(sw.full & sw.op.claim[v[w].tag]) then
      mov := true;
      mw := w;
    endif;
  endfor;

  switch o.kind
  case OP_LOOKUP, OP_REPLAY:
    assert req[l].st = Q_PIPE "lookup without request";
    if claimed then
      o.dec := D_RETRY;
      return;
    endif;
    assert lost_hit = gold[l].lost "decide misses a lost line";
    hit := false;
    for w : Way do
      if v[w].valid & v[w].tag = l then hit := true; hw := w; endif;
    endfor;
    if lost_hit then
      if req[l].k = K_INVAL then
        -- the entry clears at the end of the decide cycle
        lost[l] := false;
        gold[l].lost := false;
        gold[l].poison := false;
      endif;
      o.dec := D_DONE;
    elsif hit then
      if req[l].k = K_READ & v[hw].poison then
        -- error 8, nothing changes
        o.dec := D_DONE;
      elsif req[l].k = K_READ then
        v[hw].tok := (v[hw].tok + 1) % TOKENS;
        GoldTouch(l, v[hw]);
        o.dec := D_ACTIVE;
        o.dec_way := hw;
        o.hold[hw] := true;
        o.wrote := true;
      else
        v[hw].valid := false;
        undefine v[hw].poison;
        undefine v[hw].sharers;
        undefine v[hw].tok;
        gold[l].poison := false;
        GoldDrop(l);
        o.dec := D_ACTIVE;
        o.dec_way := hw;
        o.hold[hw] := true;
        o.wrote := true;
      endif;
    elsif req[l].k = K_INVAL then
      -- a miss that installs nothing completes at once
      o.dec := D_DONE;
    else
      free := false;
      vic := false;
      waitable := false;
      movable := false;
      if mov & LostCount() < LOST_ENTRIES then
        movable := !v[mw].sharers | offer;
      endif;
      for w : Way do
        if pin[w] | (v[w].valid & sw.full & sw.op.claim[v[w].tag]) then waitable := true; endif;
        if !v[w].valid & !pin[w] & !free then free := true; fw := w; endif;
        if v[w].valid & !v[w].poison & !pin[w] & !vic & !(sw.full & sw.op.claim[v[w].tag]) then
          vic := true;
          vw := w;
        endif;
      endfor;
      if !free & vic & offer then
        -- back-invalidation takes the victim and the new line moves in at once
        free := true;
        fw := vw;
        o.spawn := true;
        o.binv := v[vw].tag;
        o.claim[v[vw].tag] := true;
        GoldDrop(v[vw].tag);
      elsif !free & !vic & movable then
        -- the poisoned line moves into the lost-line table
        ml := v[mw].tag;
        free := true;
        fw := mw;
        lost[ml] := true;
        gold[ml].lost := true;
        GoldDrop(ml);
        if MOVE_CLAIM then o.claim[ml] := true; endif;
        if v[mw].sharers then
          o.spawn := true;
          o.binv := ml;
          o.claim[ml] := true;
        endif;
      endif;
      if free then
        v[fw].valid := true;
        v[fw].tag := l;
        v[fw].tok := 0;
        v[fw].poison := false;
        undefine v[fw].sharers;
        GoldTouch(l, v[fw]);
        o.dec := D_ACTIVE;
        o.dec_way := fw;
        o.hold[fw] := true;
        o.wrote := true;
      elsif vic | waitable | (mov & LostCount() < LOST_ENTRIES) then
        -- a victim or a move waits for an internal entry, or a way is in use
        o.dec := D_PARK;
      else
        -- error 10, the table is full and no way is in use
        o.dec := D_DONE;
      endif;
    endif;

  case OP_UPDATE:
    assert req[l].st = Q_UPPIPE "update without transaction";
    assert v[o.way].tag = l "update op tag mismatch";
    switch o.upk
    case U_INV:
      v[o.way].valid := false;
      undefine v[o.way].tok;
      undefine v[o.way].poison;
      undefine v[o.way].sharers;
      gold[l].poison := false;
      GoldDrop(l);
    case U_KEEP:
      if v[o.way].valid then
        v[o.way].tok := (v[o.way].tok + 1) % TOKENS;
      else
        v[o.way].valid := true;
        v[o.way].tok := 0;
        v[o.way].poison := false;
        undefine v[o.way].sharers;
      endif;
      GoldTouch(l, v[o.way]);
    else
      -- the owner was lost, the entry stays poisoned in its way
      if v[o.way].valid then
        v[o.way].tok := (v[o.way].tok + 1) % TOKENS;
      else
        v[o.way].valid := true;
        v[o.way].tok := 0;
      endif;
      v[o.way].poison := true;
      v[o.way].sharers := o.upk = U_POISON_SHARED;
      GoldTouch(l, v[o.way]);
    endswitch;
    o.wrote := true;
    o.dec := D_UPDATED;

  case OP_SCRUB:
    o.dec := D_NO_SCRUB;
    if mov & LostCount() < LOST_ENTRIES - LOST_ENTRIES / 4 then
      ml := v[mw].tag;
      if !v[mw].sharers then
        -- the poisoned way is written INV and its line moves into the table
        lost[ml] := true;
        gold[ml].lost := true;
        GoldDrop(ml);
        v[mw].valid := false;
        undefine v[mw].tok;
        undefine v[mw].poison;
        undefine v[mw].sharers;
        if MOVE_CLAIM then o.claim[ml] := true; endif;
        o.wrote := true;
      elsif offer then
        -- the move back-invalidates the sharers and the probe is deferred
        lost[ml] := true;
        gold[ml].lost := true;
        GoldDrop(ml);
        v[mw].valid := false;
        undefine v[mw].tok;
        undefine v[mw].poison;
        undefine v[mw].sharers;
        o.claim[ml] := true;
        o.spawn := true;
        o.binv := ml;
        o.wrote := true;
        offer := false;
      endif;
    endif;
    if offer then
      for x : Line do scr.q[x] := false; endfor;
      for w : Way do
        if v[w].valid & !pin[w] & binv[v[w].tag] = B_NONE then
          scr.q[v[w].tag] := true;
          scr.qway[v[w].tag] := w;
        endif;
      endfor;
      if exists x : Line do scr.q[x] end then
        o.dec := D_SCRUB;
        o.spawn := true;
        for x : Line do o.claim[x] := true; endfor;
      else
        undefine scr.q;
        undefine scr.qway;
      endif;
    endif;

  case OP_SCRUBUPD:
    -- clears every bit whose holder answered invalid
    for x : Line do
      if scr.q[x] then
        assert v[scr.qway[x]].valid & v[scr.qway[x]].tag = x "scrub update on a moved entry";
        v[scr.qway[x]].tok := (v[scr.qway[x]].tok + 1) % TOKENS;
        GoldTouch(x, v[scr.qway[x]]);
      endif;
    endfor;
    o.wrote := true;
    o.dec := D_SCRUB_UPDATED;
  endswitch;

  if o.wrote then
    o.newv := v;
  endif;
end;

-- ============================================================================
-- Tracker side of the decision register
-- ============================================================================

procedure ApplyDecision(var o : Op);
var l : Line;
begin
  l := o.line;
  if o.spawn then
    assert InternalUsed() < INTERNAL "spawn without a free internal entry";
    if o.dec != D_SCRUB then
      assert binv[o.binv] = B_NONE "two back-invalidations of one line";
    endif;
  endif;
  switch o.dec
  case D_ACTIVE:
    req[l].st := Q_ACTIVE;
    req[l].held := true;
    req[l].way := o.dec_way;
    undefine req[l].seen;
  case D_PARK:
    if RETIRE_NOTE & req[l].seen then
      req[l].st := Q_REPLAY;
    else
      req[l].st := Q_PARK;
    endif;
    undefine req[l].seen;
  case D_RETRY:
    -- retry resolution looks for the claimer, which may have retired
    if LineLocked(l) then
      req[l].st := Q_WAIT;
    else
      req[l].st := Q_REPLAY;
    endif;
    undefine req[l].seen;
  case D_DONE:
    req[l].st := Q_FIN;
    req[l].held := false;
    undefine req[l].seen;
  case D_UPDATED:
    req[l].st := Q_FIN;
  case D_SCRUB:
    scr.st := S_LIVE;
  case D_NO_SCRUB:
    undefine scr;
    scr.st := S_IDLE;
  case D_SCRUB_UPDATED:
    scr.st := S_FIN;
  endswitch;
  if o.spawn & o.dec != D_SCRUB then
    binv[o.binv] := B_LIVE;
  endif;
end;

-- ============================================================================
-- Retirement
-- ============================================================================

procedure RetireBroadcast();
begin
  WakeParked();
  for l : Line do
    if RETIRE_NOTE & req[l].st = Q_PIPE then req[l].seen := true; endif;
  endfor;
end;

procedure Retire();
begin
  for l : Line do
    if req[l].st = Q_PICK then
      EndRequest(l);
      RetireBroadcast();
    endif;
    if binv[l] = B_PICK then
      binv[l] := B_NONE;
      WakeLine(l);
      RetireBroadcast();
    endif;
  endfor;
  if scr.st = S_PICK then
    undefine scr;
    scr.st := S_IDLE;
    for x : Line do WakeLine(x); endfor;
    RetireBroadcast();
  endif;
end;

procedure PickOne(p : Pick);
begin
  if Finished(p) then
    if p < LINES then
      req[p].st := Q_PICK;
    elsif p < 2 * LINES then
      binv[p - LINES] := B_PICK;
    else
      scr.st := S_PICK;
    endif;
  endif;
end;

-- ============================================================================
-- Clock
-- ============================================================================

procedure Admit(var o : Op; k : OpKind; l : Line);
begin
  undefine o;
  o.kind := k;
  o.line := l;
  o.readv := arr;
  for w : Way do o.pinned[w] := TrackerPinned(w); endfor;
end;

procedure StartLookup(var o : Op; k : OpKind; l : Line);
begin
  Admit(o, k, l);
  req[l].st := Q_PIPE;
  req[l].seen := false;
end;

procedure Clock(p : Pick);
var na : Stage; now : Stage; got : boolean;
begin
  -- read stage compares its line with the lost-line table
  if sr.full then
    sr.op.lost_hit := lost[sr.op.line];
  endif;

  -- write slot
  undefine now;
  now.full := false;
  if sw.full & sw.op.wrote then
    arr := sw.op.newv;
    now := sw;
  endif;

  -- decide, on the tracker state of this cycle
  if sd.full then
    Decide(sd.op);
  endif;

  -- held ways of the write stage reach the op in the read stage
  if HELD_MERGE & sr.full & sw.full then
    for w : Way do
      sr.op.pinned[w] := sr.op.pinned[w] | sw.op.hold[w];
    endfor;
  endif;

  -- retire cycle, then pick cycle
  Retire();
  PickOne(p);

  -- decision register reaches the tracker
  if sw.full then
    ApplyDecision(sw.op);
  endif;

  -- admission for the next cycle, skipped while the bank writes
  undefine na;
  na.full := false;
  if !sd.full | !sd.op.wrote then
    got := false;
    for x : Line do
      if !got & req[x].st = Q_UPDQ then
        got := true;
        Admit(na.op, OP_UPDATE, x);
        na.op.way := req[x].way;
        na.op.upk := req[x].upk;
        req[x].st := Q_UPPIPE;
      endif;
    endfor;
    if !got & scr.st = S_DONE then
      got := true;
      Admit(na.op, OP_SCRUBUPD, 0);
      scr.st := S_UPD;
    endif;
    for x : Line do
      if !got & req[x].st = Q_REPLAY then
        got := true;
        StartLookup(na.op, OP_REPLAY, x);
      endif;
    endfor;
    for x : Line do
      if !got & req[x].st = Q_FIFO then
        got := true;
        if LineLocked(x) then
          req[x].st := Q_WAIT;
        else
          StartLookup(na.op, OP_LOOKUP, x);
        endif;
      endif;
    endfor;
    if !got & SCRUB_ON & scr.st = S_IDLE & InternalUsed() < INTERNAL then
      got := true;
      Admit(na.op, OP_SCRUB, 0);
      scr.st := S_PROBE;
    endif;
    na.full := got & !isundefined(na.op.kind);
  endif;

  lastw := now;
  sw := sd;
  sd := sr;
  sr := sa;
  -- the admitted op reads the array in a cycle without a write
  sa := na;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for w : Way do
    undefine arr[w];
    arr[w].valid := false;
  endfor;
  undefine sa; sa.full := false;
  undefine sr; sr.full := false;
  undefine sd; sd.full := false;
  undefine sw; sw.full := false;
  undefine lastw; lastw.full := false;
  undefine scr;
  scr.st := S_IDLE;
  for l : Line do
    undefine req[l];
    req[l].st := Q_NONE;
    binv[l] := B_NONE;
    lost[l] := false;
    undefine gold[l];
    gold[l].present := false;
    gold[l].poison := false;
    gold[l].lost := false;
  endfor;
end;

-- ============================================================================
-- Rules
-- ============================================================================

-- The retirement arbiter may pick any finished entry.
ruleset p : Pick do
  rule "clock"
    Finished(p) | (p = 0 & !AnyFinished())
  ==>
  begin
    Clock(p);
  end;
end;

ruleset l : Line; k : ReqKind do
  rule "request arrives"
    req[l].st = Q_NONE
  ==>
  begin
    req[l].st := Q_FIFO;
    req[l].k := k;
  end;
end;

ruleset l : Line do
  rule "transaction ends without update"
    req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_FIN;
  end;

  rule "transaction sends update"
    req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upk := U_KEEP;
  end;

  rule "transaction sends clearing update"
    req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upk := U_INV;
  end;

  rule "owner lost, transaction poisons its way"
    POISON_ON & req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upk := U_POISON;
  end;

  rule "owner lost, poisoned way keeps sharers"
    POISON_ON & SHARERS_ON & req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upk := U_POISON_SHARED;
  end;

  rule "back-invalidation ends"
    binv[l] = B_LIVE
  ==>
  begin
    binv[l] := B_FIN;
  end;

  rule "software clears a lost line"
    LOST_CLEAR_ON & lost[l]
  ==>
  begin
    lost[l] := false;
    gold[l].lost := false;
    gold[l].poison := false;
  end;
end;

rule "scrub answers in"
  scr.st = S_LIVE
==>
begin
  scr.st := S_DONE;
end;

-- ============================================================================
-- Properties
-- ============================================================================

function PipeIdle() : boolean;
begin
  return !sa.full & !sr.full & !sd.full & !sw.full;
end;

invariant "stored entry matches the protocol state"
  PipeIdle() ->
    forall l : Line do
      (gold[l].present ->
        exists w : Way do arr[w].valid & arr[w].tag = l & arr[w].tok = gold[l].tok
                          & arr[w].poison = gold[l].poison end)
      & (!gold[l].present -> !exists w : Way do arr[w].valid & arr[w].tag = l end)
    end;

invariant "a poisoned line is held in exactly one place"
  PipeIdle() ->
    forall l : Line do
      gold[l].poison -> (gold[l].lost != gold[l].present)
    end;

invariant "lost-line table within its size"
  LostCount() <= LOST_ENTRIES;

invariant "one live transaction per line"
  forall l : Line do
    !(HoldsWay(l) & binv[l] != B_NONE)
    & !(HoldsWay(l) & ScrubLock() & scr.q[l])
    & !(binv[l] != B_NONE & ScrubLock() & scr.q[l])
  end;

invariant "internal entries within their count"
  InternalUsed() <= INTERNAL;

-- A wake-up that is lost shows here before any later request hides it.
function WillRetire() : boolean;
begin
  return ScrubLock()
         | exists l : Line do
             binv[l] != B_NONE
             | req[l].st = Q_PIPE | req[l].st = Q_ACTIVE | req[l].st = Q_UPDQ
             | req[l].st = Q_UPPIPE | req[l].st = Q_FIN | req[l].st = Q_PICK
           end;
end;

invariant "a parked lookup has an entry whose retirement wakes it"
  forall l : Line do req[l].st = Q_PARK -> WillRetire() end;

invariant "a waiting request has the entry that it waits behind"
  forall l : Line do req[l].st = Q_WAIT -> LineLocked(l) end;

liveness "requests complete"
  !LIVE_ON | forall l : Line do req[l].st = Q_NONE end;
