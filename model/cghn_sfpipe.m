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

  -- decided rules, false restores the pipeline without them
  BYPASS_LAST_WRITE : true;
  PIN_AT_DECIDE     : true;
  CLAIM_AT_DECIDE   : true;
  REPLAY_CHECK      : true;

type
  Line  : 0 .. LINES - 1;
  Way   : 0 .. WAYS - 1;
  Token : 0 .. TOKENS - 1;

  Entry : record
    valid : boolean;
    tag   : Line;
    tok   : Token;
  end;
  Set : array [Way] of Entry;

  OpKind : enum { OP_LOOKUP, OP_REPLAY, OP_UPDATE, OP_SCRUB, OP_SCRUBUPD };
  ReqKind : enum { K_READ, K_INVAL };

  Op : record
    kind   : OpKind;
    line   : Line;
    way    : Way;
    upinv  : boolean;
    readv  : Set;
    pinned : array [Way] of boolean;
    newv   : Set;
    claim  : array [Line] of boolean;
    hold   : array [Way] of boolean;
    wrote  : boolean;
  end;
  Stage : record
    full : boolean;
    op   : Op;
  end;

  RState : enum { Q_NONE, Q_FIFO, Q_WAIT, Q_REPLAY, Q_PARK, Q_PIPE, Q_ACTIVE, Q_UPDQ, Q_UPPIPE };
  Req : record
    st    : RState;
    k     : ReqKind;
    way   : Way;
    upinv : boolean;
  end;

  Gold : record
    present : boolean;
    tok     : Token;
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
  binv  : array [Line] of boolean;
  scr   : record
    live : boolean;
    done : boolean;
    q    : array [Line] of boolean;
    qway : array [Line] of Way;
    ppipe : boolean;
  end;
  gold  : array [Line] of Gold;

-- ============================================================================
-- Helpers
-- ============================================================================

function InternalUsed() : 0 .. LINES + 1;
var n : 0 .. LINES + 1;
begin
  n := 0;
  for l : Line do
    if binv[l] then n := n + 1; endif;
  endfor;
  if scr.live then n := n + 1; endif;
  return n;
end;

-- ways recorded by live transactions, as the tracker CAM gives them
function TrackerPinned(w : Way) : boolean;
begin
  return exists l : Line do
    (req[l].st = Q_ACTIVE | req[l].st = Q_UPDQ | req[l].st = Q_UPPIPE) & req[l].way = w
  end;
end;

function LineLocked(l : Line) : boolean;
begin
  return binv[l] | scr.live;
end;

function NoLive(l : Line) : boolean;
begin
  return req[l].st = Q_NONE | req[l].st = Q_FIFO | req[l].st = Q_WAIT | req[l].st = Q_REPLAY | req[l].st = Q_PARK;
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
      endif;
    endfor;
    assert found | !gold[l].present "decide misses a live entry";
  endfor;
end;

-- ============================================================================
-- Decide stage
-- ============================================================================

procedure Decide(var o : Op);
var v : Set; l : Line; hit : boolean; hw : Way; free : boolean; fw : Way;
    vic : boolean; vw : Way; pin : array [Way] of boolean; claimed : boolean;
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
  for x : Line do o.claim[x] := false; endfor;
  for w : Way do o.hold[w] := false; endfor;

  -- pinned ways and in-pipe claims
  for w : Way do
    pin[w] := o.pinned[w] | (sw.full & sw.op.hold[w]);
    if PIN_AT_DECIDE then pin[w] := pin[w] | TrackerPinned(w); endif;
  endfor;
  claimed := sw.full & sw.op.claim[l];
  if CLAIM_AT_DECIDE & o.kind = OP_LOOKUP then
    claimed := claimed | LineLocked(l);
  endif;
  if REPLAY_CHECK & o.kind = OP_REPLAY then
    claimed := claimed | LineLocked(l);
  endif;

  switch o.kind
  case OP_LOOKUP, OP_REPLAY:
    assert req[l].st = Q_PIPE "lookup without request";
    if claimed then
      req[l].st := Q_WAIT;
      return;
    endif;
    hit := false;
    for w : Way do
      if v[w].valid & v[w].tag = l then hit := true; hw := w; endif;
    endfor;
    if hit then
      if req[l].k = K_READ then
        v[hw].tok := (v[hw].tok + 1) % TOKENS;
        gold[l].tok := v[hw].tok;
      else
        v[hw].valid := false;
        gold[l].present := false;
        undefine gold[l].tok;
      endif;
      req[l].st := Q_ACTIVE;
      req[l].way := hw;
      o.hold[hw] := true;
      o.wrote := true;
    elsif req[l].k = K_INVAL then
      -- a miss that installs nothing completes at once
      req[l].st := Q_NONE;
      undefine req[l].k;
    else
      free := false;
      vic := false;
      for w : Way do
        if !v[w].valid & !pin[w] & !free then free := true; fw := w; endif;
        if v[w].valid & !pin[w] & !vic & !(sw.full & sw.op.claim[v[w].tag]) then vic := true; vw := w; endif;
      endfor;
      if !free & vic & InternalUsed() < INTERNAL then
        -- back-invalidation takes the victim and the new line moves in at once
        free := true;
        fw := vw;
        binv[v[vw].tag] := true;
        o.claim[v[vw].tag] := true;
        gold[v[vw].tag].present := false;
        undefine gold[v[vw].tag].tok;
      endif;
      if free then
        v[fw].valid := true;
        v[fw].tag := l;
        v[fw].tok := 0;
        gold[l].present := true;
        gold[l].tok := 0;
        req[l].st := Q_ACTIVE;
        req[l].way := fw;
        o.hold[fw] := true;
        o.wrote := true;
      else
        req[l].st := Q_PARK;
      endif;
    endif;

  case OP_UPDATE:
    assert req[l].st = Q_UPPIPE "update without transaction";
    assert v[o.way].tag = l "update op tag mismatch";
    if o.upinv then
      v[o.way].valid := false;
      gold[l].present := false;
      undefine gold[l].tok;
    else
      if v[o.way].valid then
        v[o.way].tok := (v[o.way].tok + 1) % TOKENS;
      else
        v[o.way].valid := true;
        v[o.way].tok := 0;
      endif;
      gold[l].present := true;
      gold[l].tok := v[o.way].tok;
    endif;
    o.wrote := true;
    undefine req[l];
    req[l].st := Q_NONE;
    WakeParked();

  case OP_SCRUB:
    scr.ppipe := false;
    if InternalUsed() < INTERNAL then
      for x : Line do scr.q[x] := false; endfor;
      for w : Way do
        if v[w].valid & !pin[w] & !binv[v[w].tag] then
          scr.q[v[w].tag] := true;
          scr.qway[v[w].tag] := w;
        endif;
      endfor;
      if exists x : Line do scr.q[x] end then
        scr.live := true;
        scr.done := false;
        for x : Line do o.claim[x] := true; endfor;
      else
        undefine scr;
        scr.live := false;
        scr.ppipe := false;
      endif;
    endif;

  case OP_SCRUBUPD:
    -- clears every bit whose holder answered invalid
    for x : Line do
      if scr.q[x] then
        assert v[scr.qway[x]].valid & v[scr.qway[x]].tag = x "scrub update on a moved entry";
        v[scr.qway[x]].tok := (v[scr.qway[x]].tok + 1) % TOKENS;
        gold[x].tok := v[scr.qway[x]].tok;
      endif;
    endfor;
    o.wrote := true;
    undefine scr;
    scr.live := false;
    scr.ppipe := false;
    for x : Line do WakeLine(x); endfor;
    WakeParked();
  endswitch;

  if o.wrote then
    o.newv := v;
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

procedure Clock();
var na : Stage; now : Stage; got : boolean;
begin
  -- write slot
  undefine now;
  now.full := false;
  if sw.full & sw.op.wrote then
    arr := sw.op.newv;
    now := sw;
  endif;

  -- decide
  if sd.full then
    Decide(sd.op);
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
        na.op.upinv := req[x].upinv;
        req[x].st := Q_UPPIPE;
      endif;
    endfor;
    if !got & scr.live & scr.done & !scr.ppipe then
      got := true;
      Admit(na.op, OP_SCRUBUPD, 0);
      scr.ppipe := true;
    endif;
    for x : Line do
      if !got & req[x].st = Q_REPLAY then
        got := true;
        Admit(na.op, OP_REPLAY, x);
        req[x].st := Q_PIPE;
      endif;
    endfor;
    for x : Line do
      if !got & req[x].st = Q_FIFO then
        got := true;
        if LineLocked(x) then
          req[x].st := Q_WAIT;
        else
          Admit(na.op, OP_LOOKUP, x);
          req[x].st := Q_PIPE;
        endif;
      endif;
    endfor;
    if !got & SCRUB_ON & !scr.live & !scr.ppipe & InternalUsed() < INTERNAL then
      got := true;
      Admit(na.op, OP_SCRUB, 0);
      scr.ppipe := true;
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
  scr.live := false;
  scr.ppipe := false;
  for l : Line do
    undefine req[l];
    req[l].st := Q_NONE;
    binv[l] := false;
    undefine gold[l];
    gold[l].present := false;
  endfor;
end;

-- ============================================================================
-- Rules
-- ============================================================================

rule "clock"
  true
==>
begin
  Clock();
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
    undefine req[l];
    req[l].st := Q_NONE;
    WakeParked();
  end;

  rule "transaction sends update"
    req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upinv := false;
  end;

  rule "transaction sends clearing update"
    req[l].st = Q_ACTIVE
  ==>
  begin
    req[l].st := Q_UPDQ;
    req[l].upinv := true;
  end;

  rule "back-invalidation retires"
    binv[l]
  ==>
  begin
    binv[l] := false;
    WakeLine(l);
    WakeParked();
  end;
end;

rule "scrub answers in"
  scr.live & !scr.done
==>
begin
  scr.done := true;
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
        exists w : Way do arr[w].valid & arr[w].tag = l & arr[w].tok = gold[l].tok end)
      & (!gold[l].present -> !exists w : Way do arr[w].valid & arr[w].tag = l end)
    end;

invariant "one live transaction per line"
  forall l : Line do
    !((req[l].st = Q_ACTIVE | req[l].st = Q_UPDQ | req[l].st = Q_UPPIPE) & binv[l])
    & !((req[l].st = Q_ACTIVE | req[l].st = Q_UPDQ | req[l].st = Q_UPPIPE) & scr.live & scr.q[l])
    & !(binv[l] & scr.live & scr.q[l])
  end;

liveness "requests complete"
  forall l : Line do req[l].st = Q_NONE end;
