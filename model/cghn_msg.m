-- ============================================================================
-- cghn_msg.m
-- Home node message protocol model
-- ============================================================================

const
  CLUSTERS               : 3;
  ADDRS                  : 2;
  FENCE_CL               : 2;
  VALUES                 : 3;
  -- stores per line, 3 for no limit
  WRITES                 : 3;
  WAYS                   : 1;
  INTERNAL               : 2;

  FENCE_ON               : true;
  SCRUB_ON               : true;
  ROGUE_ON               : true;
  RU_ON                  : true;
  UP_ON                  : true;
  EVICT_ON               : true;
  CS_ON                  : true;
  CI_ON                  : true;
  MI_ON                  : true;
  LIVE_ON                : true;
  CMO_ALL                : false;

  -- decided rules, false restores the protocol without them
  REPLAY_CHECK           : true;
  FENCED_REQUESTER_KEEPS : true;
  UPGRADE_SNPUNIQUE      : true;
  OWNED_VICTIM_WAITS     : true;
  POISON_STICKY          : true;
  OWNER_UPGRADE_POISONS  : true;

type
  Cluster : 0 .. CLUSTERS - 1;
  Addr    : scalarset(ADDRS);
  Value   : 0 .. VALUES - 1;
  Depth   : 0 .. CLUSTERS;

  CState  : enum { C_I, C_S, C_E, C_M, C_O };
  BState  : enum { B_NONE, B_DIRTY, B_CLEAN, B_INV };
  ReqKind : enum { R_NONE, R_RS, R_RU, R_UP, R_WB, R_EV, R_CS, R_CI, R_MI };
  SnpKind : enum { S_SHARED, S_UNIQUE, S_INVALID, S_CLEANSHARED, S_CLEANINVALID, S_QUERY };
  SnpSrc  : enum { SRC_REQ, SRC_BINV, SRC_SCRUB };
  Grant   : enum { G_SC, G_UC, G_UD };
  DState  : enum { D_NONE, D_CLEAN, D_DIRTY };
  MType   : enum { M_REQ, M_SRSP, M_ACK, M_WDATA, M_SNP, M_COMP, M_GRANT, M_ERR, M_DATA };

  Msg : record
    mt  : MType;
    c   : Cluster;
    a   : Addr;
    rk  : ReqKind;
    sk  : SnpKind;
    src : SnpSrc;
    g   : Grant;
    v   : Value;
    ds  : DState;
    hit : boolean;
  end;

  FState : enum { F_INV, F_SC, F_UQ, F_OW };
  Entry : record
    st   : FState;
    pres : array [Cluster] of boolean;
    own  : Cluster;
  end;

  TState : enum { T_IDLE, T_READY, T_PARK, T_SNOOP, T_ACK, T_WBDATA };
  Plan : enum {
    P_RS_MEM_UC, P_RS_MEM_SC, P_RS_UQ, P_RS_OW,
    P_RU_MEM, P_RU_UQ, P_RU_OW,
    P_UP_SC, P_UP_OW,
    P_WB_OWN, P_WB_NON,
    P_CS_UQ, P_CS_OW, P_CI_SC, P_CI_UQ, P_CI_OW, P_MI,
    P_COMP, P_ERR
  };

  Tx : record
    st     : TState;
    c      : Cluster;
    k      : ReqKind;
    replay : boolean;
    plan   : Plan;
    way    : boolean;
    pend   : array [Cluster] of boolean;
    own    : Cluster;
    hd     : boolean;
    dd     : boolean;
    dv     : Value;
    omiss  : boolean;
    ofence : boolean;
    gsent  : boolean;
    wasown : boolean;
  end;

  Binv : record
    live     : boolean;
    deferred : boolean;
    pend     : array [Cluster] of boolean;
    own      : Cluster;
    ofence   : boolean;
  end;

  Scrub : record
    live : boolean;
    q    : array [Addr] of boolean;
    pend : array [Addr] of array [Cluster] of boolean;
    inv  : array [Addr] of array [Cluster] of boolean;
  end;

  Waiter : record
    c : Cluster;
    k : ReqKind;
  end;

  AllocKind : enum { AL_NONE, AL_FREE, AL_VICTIM, AL_PARK, AL_ERR };

var
  -- clusters
  cst    : array [Cluster] of array [Addr] of CState;
  cval   : array [Cluster] of array [Addr] of Value;
  wbs    : array [Cluster] of array [Addr] of BState;
  wbv    : array [Cluster] of array [Addr] of Value;
  creq   : array [Cluster] of array [Addr] of ReqKind;
  bogus  : array [Addr] of boolean;
  fenced : boolean;

  -- home
  sf   : array [Addr] of Entry;
  tx   : array [Addr] of Tx;
  wq   : array [Addr] of array [0 .. CLUSTERS - 1] of Waiter;
  wn   : array [Addr] of Depth;
  bi   : array [Addr] of Binv;
  scr  : Scrub;
  mem  : array [Addr] of Value;

  -- last written value
  ghost  : array [Addr] of Value;
  writes : array [Addr] of 0 .. WRITES;

  -- channels, one slot per cluster, line and source, with no order between slots
  reqs  : array [Cluster] of array [Addr] of Msg;
  snps  : array [Cluster] of array [Addr] of array [SnpSrc] of Msg;
  srsps : array [Cluster] of array [Addr] of array [SnpSrc] of Msg;
  acks  : array [Cluster] of array [Addr] of Msg;
  wdats : array [Cluster] of array [Addr] of Msg;
  rsps  : array [Cluster] of array [Addr] of Msg;

-- ============================================================================
-- Helpers
-- ============================================================================

function Healthy(c : Cluster) : boolean;
begin
  return !(fenced & c = FENCE_CL);
end;

function Poisoned(e : Entry) : boolean;
begin
  return (e.st = F_UQ | e.st = F_OW) & !e.pres[e.own];
end;

function AnyPres(e : Entry) : boolean;
begin
  return exists c : Cluster do e.pres[c] end;
end;

function PastLookup(a : Addr) : boolean;
begin
  return tx[a].st = T_SNOOP | tx[a].st = T_ACK | tx[a].st = T_WBDATA;
end;

function Pinned(a : Addr) : boolean;
begin
  return (PastLookup(a) & tx[a].way) | (bi[a].live & bi[a].deferred);
end;

function Occupied(a : Addr) : boolean;
begin
  return sf[a].st != F_INV | Pinned(a);
end;

function Locked(a : Addr) : boolean;
begin
  return bi[a].live | scr.live;
end;

function InternalUsed() : 0 .. 3;
var n : 0 .. 3;
begin
  n := 0;
  for a : Addr do
    if bi[a].live then n := n + 1; endif;
  endfor;
  if scr.live then n := n + 1; endif;
  return n;
end;

function UsedWays() : 0 .. 2;
var n : 0 .. 2;
begin
  n := 0;
  for a : Addr do
    if Occupied(a) then n := n + 1; endif;
  endfor;
  return n;
end;

function Victim(a : Addr; b : Addr) : boolean;
begin
  return b != a & sf[b].st != F_INV & !Pinned(b) & !Poisoned(sf[b]) & !bi[b].live;
end;

function AllocCheck(a : Addr) : AllocKind;
begin
  if UsedWays() < WAYS then
    return AL_FREE;
  endif;
  if exists b : Addr do Victim(a, b) end then
    if InternalUsed() < INTERNAL then
      return AL_VICTIM;
    endif;
    return AL_PARK;
  endif;
  if exists b : Addr do b != a & Pinned(b) end then
    return AL_PARK;
  endif;
  return AL_ERR;
end;

-- presence clear outside fencing: losing a UQ owner or the last bit gives INV
procedure Normalize(var e : Entry; waspoisoned : boolean);
begin
  if e.st = F_INV then
    return;
  endif;
  if waspoisoned & POISON_STICKY then
    return;
  endif;
  if (e.st = F_UQ & !e.pres[e.own]) | !AnyPres(e) then
    undefine e;
    e.st := F_INV;
    for c : Cluster do e.pres[c] := false; endfor;
  endif;
end;

procedure SetInv(var e : Entry);
begin
  undefine e;
  e.st := F_INV;
  for c : Cluster do e.pres[c] := false; endfor;
end;

procedure SetUq(var e : Entry; o : Cluster);
begin
  undefine e;
  e.st := F_UQ;
  for c : Cluster do e.pres[c] := (c = o); endfor;
  e.own := o;
end;

procedure SetPoisonUq(var e : Entry; o : Cluster);
begin
  undefine e;
  e.st := F_UQ;
  for c : Cluster do e.pres[c] := false; endfor;
  e.own := o;
end;

-- ============================================================================
-- Message send
-- ============================================================================

procedure Enqueue(m : Msg);
begin
  -- the home sends a fenced cluster nothing
  if !Healthy(m.c) & (m.mt = M_SNP | m.mt = M_COMP | m.mt = M_GRANT | m.mt = M_ERR | m.mt = M_DATA) then
    return;
  endif;
  switch m.mt
  case M_REQ:
    assert isundefined(reqs[m.c][m.a].mt) "request slot busy";
    reqs[m.c][m.a] := m;
  case M_SNP:
    assert isundefined(snps[m.c][m.a][m.src].mt) "snoop slot busy";
    snps[m.c][m.a][m.src] := m;
  case M_SRSP:
    assert isundefined(srsps[m.c][m.a][m.src].mt) "snoop response slot busy";
    srsps[m.c][m.a][m.src] := m;
  case M_ACK:
    assert isundefined(acks[m.c][m.a].mt) "CompAck slot busy";
    acks[m.c][m.a] := m;
  case M_WDATA:
    assert isundefined(wdats[m.c][m.a].mt) "write data slot busy";
    wdats[m.c][m.a] := m;
  else
    assert isundefined(rsps[m.c][m.a].mt) "response slot busy";
    rsps[m.c][m.a] := m;
  endswitch;
end;

procedure SendReq(c : Cluster; a : Addr; k : ReqKind);
var m : Msg;
begin
  undefine m;
  m.mt := M_REQ; m.c := c; m.a := a; m.rk := k;
  Enqueue(m);
end;

procedure SendSnp(c : Cluster; a : Addr; k : SnpKind; s : SnpSrc);
var m : Msg;
begin
  undefine m;
  m.mt := M_SNP; m.c := c; m.a := a; m.sk := k; m.src := s;
  Enqueue(m);
end;

procedure SendSrsp(c : Cluster; a : Addr; s : SnpSrc; h : boolean; d : DState; v : Value);
var m : Msg;
begin
  undefine m;
  m.mt := M_SRSP; m.c := c; m.a := a; m.src := s; m.hit := h; m.ds := d;
  if d != D_NONE then m.v := v; endif;
  Enqueue(m);
end;

procedure SendAck(c : Cluster; a : Addr);
var m : Msg;
begin
  undefine m;
  m.mt := M_ACK; m.c := c; m.a := a;
  Enqueue(m);
end;

procedure SendWdata(c : Cluster; a : Addr; d : DState; v : Value);
var m : Msg;
begin
  undefine m;
  m.mt := M_WDATA; m.c := c; m.a := a; m.ds := d;
  if d != D_NONE then m.v := v; endif;
  Enqueue(m);
end;

procedure SendComp(c : Cluster; a : Addr; g : Grant; hasg : boolean);
var m : Msg;
begin
  undefine m;
  m.mt := M_COMP; m.c := c; m.a := a;
  if hasg then m.g := g; endif;
  Enqueue(m);
end;

procedure SendGrant(c : Cluster; a : Addr);
var m : Msg;
begin
  undefine m;
  m.mt := M_GRANT; m.c := c; m.a := a;
  Enqueue(m);
end;

procedure SendErr(c : Cluster; a : Addr);
var m : Msg;
begin
  undefine m;
  m.mt := M_ERR; m.c := c; m.a := a;
  Enqueue(m);
end;

procedure SendData(c : Cluster; a : Addr; g : Grant; v : Value);
var m : Msg;
begin
  undefine m;
  m.mt := M_DATA; m.c := c; m.a := a; m.g := g; m.v := v;
  Enqueue(m);
end;

-- ============================================================================
-- Home transactions
-- ============================================================================

procedure Retire(a : Addr);
begin
  undefine tx[a];
  tx[a].st := T_IDLE;
end;

procedure Snoop(a : Addr; c : Cluster; k : SnpKind);
begin
  tx[a].pend[c] := true;
  SendSnp(c, a, k, SRC_REQ);
end;

procedure SpawnBinv(b : Addr);
var e : Entry;
begin
  e := sf[b];
  undefine bi[b];
  bi[b].live := true;
  bi[b].ofence := false;
  for c : Cluster do
    bi[b].pend[c] := e.pres[c];
    if e.pres[c] then SendSnp(c, b, S_CLEANINVALID, SRC_BINV); endif;
  endfor;
  if e.st = F_UQ | e.st = F_OW then
    bi[b].own := e.own;
  endif;
  -- an owned victim keeps its way until its data is safe
  bi[b].deferred := OWNED_VICTIM_WAITS & (e.st = F_UQ | e.st = F_OW);
  if !bi[b].deferred then
    SetInv(sf[b]);
  endif;
end;

-- returns false when the request parks
function Allocate(a : Addr) : boolean;
var k : AllocKind;
begin
  k := AllocCheck(a);
  if k = AL_FREE then
    return true;
  endif;
  if k = AL_VICTIM then
    for b : Addr do
      if Victim(a, b) then
        SpawnBinv(b);
        return !bi[b].deferred;
      endif;
    endfor;
  endif;
  return false;
end;

procedure Lookup(a : Addr);
var r : Cluster; k : ReqKind; e : Entry; x : Cluster; p : Plan; alloc : boolean;
begin
  r := tx[a].c;
  k := tx[a].k;
  e := sf[a];
  alloc := false;

  -- stale bit of the requester
  if (k = R_RS | k = R_RU) & e.pres[r] & !((e.st = F_UQ | e.st = F_OW) & e.own = r) then
    e.pres[r] := false;
    if e.st = F_SC & !AnyPres(e) then SetInv(e); endif;
  endif;
  if e.st = F_UQ | e.st = F_OW then x := e.own; endif;

  -- protocol table
  if Poisoned(e) & (k = R_RS | k = R_RU | k = R_UP | k = R_CS | k = R_CI) then
    p := P_ERR;
  elsif k = R_RS then
    if e.st = F_INV | (e.st = F_UQ & x = r) then p := P_RS_MEM_UC;
    elsif e.st = F_SC then p := P_RS_MEM_SC;
    elsif e.st = F_UQ then p := P_RS_UQ;
    elsif x = r then p := P_ERR;
    else p := P_RS_OW;
    endif;
  elsif k = R_RU | (k = R_UP & !e.pres[r]) | (k = R_UP & e.st = F_UQ) then
    if e.st = F_INV | e.st = F_SC | (e.st = F_UQ & x = r) then p := P_RU_MEM;
    elsif e.st = F_UQ then p := P_RU_UQ;
    elsif x = r then p := P_ERR;
    else p := P_RU_OW;
    endif;
  elsif k = R_UP then
    if e.st = F_SC then p := P_UP_SC; else p := P_UP_OW; endif;
  elsif k = R_WB then
    if (e.st = F_UQ | e.st = F_OW) & x = r & e.pres[r] then p := P_WB_OWN; else p := P_WB_NON; endif;
  elsif k = R_EV then
    if e.st = F_OW & x = r & e.pres[r] then p := P_ERR; else p := P_COMP; endif;
  elsif k = R_CS then
    if e.st = F_UQ then p := P_CS_UQ;
    elsif e.st = F_OW then p := P_CS_OW;
    else p := P_COMP;
    endif;
  elsif k = R_CI then
    if e.st = F_UQ then p := P_CI_UQ;
    elsif e.st = F_OW then p := P_CI_OW;
    elsif e.st = F_SC then p := P_CI_SC;
    else p := P_COMP;
    endif;
  else
    if e.st = F_INV then p := P_COMP; else p := P_MI; endif;
  endif;

  -- way allocation
  if sf[a].st = F_INV & (p = P_RS_MEM_UC | p = P_RU_MEM) then
    if AllocCheck(a) = AL_ERR then
      p := P_ERR;
    elsif !Allocate(a) then
      tx[a].st := T_PARK;
      return;
    else
      alloc := true;
    endif;
  endif;

  tx[a].plan := p;
  tx[a].way := sf[a].st != F_INV | alloc;
  for c : Cluster do tx[a].pend[c] := false; endfor;
  tx[a].hd := false;
  tx[a].omiss := false;
  tx[a].ofence := false;
  tx[a].gsent := false;
  tx[a].wasown := (e.st = F_UQ | e.st = F_OW) & x = r & e.pres[r];

  -- immediate answers
  if p = P_ERR then
    SendErr(r, a);
    Retire(a);
    return;
  endif;
  if p = P_COMP then
    if k = R_EV then
      if e.st = F_UQ & x = r then
        SetInv(sf[a]);
      elsif e.pres[r] & (e.st = F_SC | e.st = F_OW) then
        sf[a].pres[r] := false;
        Normalize(sf[a], Poisoned(e));
      endif;
    endif;
    if k = R_MI then
      ghost[a] := mem[a];
    endif;
    SendComp(r, a, G_SC, false);
    Retire(a);
    return;
  endif;

  -- snoops and the expected outcome
  switch p
  case P_RS_MEM_UC, P_RU_MEM:
    for c : Cluster do
      if c != r & e.pres[c] & !(e.st = F_UQ & x = c) then Snoop(a, c, S_INVALID); endif;
    endfor;
    SetUq(sf[a], r);
  case P_RS_MEM_SC:
    sf[a] := e;
    sf[a].pres[r] := true;
  case P_RS_UQ:
    tx[a].own := x;
    Snoop(a, x, S_SHARED);
    sf[a] := e;
    sf[a].st := F_OW;
    sf[a].pres[r] := true;
  case P_RS_OW:
    tx[a].own := x;
    Snoop(a, x, S_SHARED);
    sf[a] := e;
    sf[a].pres[r] := true;
  case P_RU_UQ:
    tx[a].own := x;
    Snoop(a, x, S_UNIQUE);
    SetUq(sf[a], r);
  case P_RU_OW:
    tx[a].own := x;
    for c : Cluster do
      if c = x then Snoop(a, c, S_UNIQUE);
      elsif c != r & e.pres[c] then Snoop(a, c, S_INVALID);
      endif;
    endfor;
    SetUq(sf[a], r);
  case P_UP_SC:
    for c : Cluster do
      if c != r & e.pres[c] then Snoop(a, c, S_INVALID); endif;
    endfor;
    SetUq(sf[a], r);
  case P_UP_OW:
    for c : Cluster do
      if c != r & e.pres[c] then
        if c = x & UPGRADE_SNPUNIQUE then
          tx[a].own := x;
          Snoop(a, c, S_UNIQUE);
        else
          Snoop(a, c, S_INVALID);
        endif;
      endif;
    endfor;
    SetUq(sf[a], r);
  case P_WB_OWN:
    sf[a] := e;
    sf[a].pres[r] := false;
    if e.st = F_UQ | !AnyPres(sf[a]) then
      SetInv(sf[a]);
    else
      sf[a].st := F_SC;
      undefine sf[a].own;
    endif;
  case P_WB_NON:
  case P_CS_UQ:
    tx[a].own := x;
    Snoop(a, x, S_CLEANSHARED);
  case P_CS_OW:
    tx[a].own := x;
    Snoop(a, x, S_CLEANSHARED);
    sf[a] := e;
    sf[a].st := F_SC;
    undefine sf[a].own;
  case P_CI_SC:
    for c : Cluster do
      if e.pres[c] then Snoop(a, c, S_INVALID); endif;
    endfor;
    SetInv(sf[a]);
  case P_CI_UQ:
    tx[a].own := x;
    Snoop(a, x, S_CLEANINVALID);
    SetInv(sf[a]);
  case P_CI_OW:
    tx[a].own := x;
    for c : Cluster do
      if e.pres[c] then Snoop(a, c, S_CLEANINVALID); endif;
    endfor;
    SetInv(sf[a]);
  case P_MI:
    for c : Cluster do
      if e.pres[c] then Snoop(a, c, S_INVALID); endif;
    endfor;
    SetInv(sf[a]);
  endswitch;

  if p = P_WB_OWN | p = P_WB_NON then
    SendGrant(r, a);
    tx[a].gsent := true;
    tx[a].st := T_WBDATA;
  else
    tx[a].st := T_SNOOP;
  endif;
end;

-- final outcome once every snoop response is in
procedure Finish(a : Addr);
var r : Cluster; x : Cluster; p : Plan; err : boolean; rf : boolean;
    g : Grant; v : Value; data : boolean; comp : boolean; e : Entry;
begin
  r := tx[a].c;
  p := tx[a].plan;
  rf := !Healthy(r);
  if !isundefined(tx[a].own) then x := tx[a].own; endif;
  err := false;
  data := false;
  comp := false;
  e := sf[a];

  switch p
  case P_RS_MEM_UC:
    data := true; g := G_UC; v := mem[a];
  case P_RS_MEM_SC:
    data := true; g := G_SC; v := mem[a];
  case P_RS_UQ:
    if tx[a].ofence then
      err := true;
      SetPoisonUq(e, x);
    elsif tx[a].omiss then
      data := true; g := G_UC; v := mem[a];
      SetUq(e, r);
    elsif tx[a].dd then
      data := true; g := G_SC; v := tx[a].dv;
    else
      data := true; g := G_SC; v := tx[a].dv;
      e.st := F_SC;
      undefine e.own;
    endif;
  case P_RS_OW:
    if tx[a].ofence | tx[a].omiss then
      err := true;
      e.pres[x] := false;
      e.pres[r] := false;
    else
      assert tx[a].hd & tx[a].dd "OW owner gave no dirty data";
      data := true; g := G_SC; v := tx[a].dv;
    endif;
  case P_RU_MEM:
    data := true; g := G_UC; v := mem[a];
  case P_RU_UQ:
    if tx[a].ofence then
      err := true;
      SetPoisonUq(e, x);
    elsif tx[a].omiss then
      data := true; g := G_UC; v := mem[a];
    else
      data := true; v := tx[a].dv;
      if tx[a].dd then g := G_UD; else g := G_UC; endif;
    endif;
  case P_RU_OW:
    if tx[a].ofence | tx[a].omiss then
      err := true;
      SetPoisonUq(e, x);
    else
      data := true; g := G_UD; v := tx[a].dv;
    endif;
  case P_UP_SC:
    comp := true; g := G_UC;
  case P_UP_OW:
    comp := true; g := G_UD;
  case P_CS_UQ:
    if tx[a].ofence then
      err := true;
      SetPoisonUq(e, x);
    elsif tx[a].omiss then
      comp := true;
      SetInv(e);
    else
      comp := true;
      if tx[a].hd & tx[a].dd then mem[a] := tx[a].dv; endif;
    endif;
  case P_CS_OW:
    if tx[a].ofence | tx[a].omiss then
      err := true;
      e.st := F_OW;
      e.own := x;
      e.pres[x] := false;
    else
      comp := true;
      if tx[a].hd & tx[a].dd then mem[a] := tx[a].dv; endif;
    endif;
  case P_CI_SC:
    comp := true;
  case P_CI_UQ, P_CI_OW:
    if tx[a].ofence | (tx[a].omiss & p = P_CI_OW) then
      err := true;
      SetPoisonUq(e, x);
    else
      comp := true;
      if tx[a].hd & tx[a].dd then mem[a] := tx[a].dv; endif;
    endif;
  case P_MI:
    comp := true;
    ghost[a] := mem[a];
  endswitch;

  -- requester fenced before its answer
  if rf then
    if tx[a].hd & tx[a].dd then mem[a] := tx[a].dv; endif;
    if FENCED_REQUESTER_KEEPS then
      if tx[a].wasown & OWNER_UPGRADE_POISONS then
        -- the requester held the only dirty copy before its upgrade
        SetPoisonUq(e, r);
      elsif e.st = F_UQ & e.own = r then
        SetInv(e);
      elsif e.st != F_INV then
        e.pres[r] := false;
        Normalize(e, Poisoned(e));
      endif;
    else
      SetInv(e);
    endif;
    sf[a] := e;
    Retire(a);
    return;
  endif;

  sf[a] := e;
  if err then
    SendErr(r, a);
    Retire(a);
  elsif data then
    SendData(r, a, g, v);
    tx[a].gsent := true;
    tx[a].st := T_ACK;
  elsif comp & (p = P_UP_SC | p = P_UP_OW) then
    SendComp(r, a, g, true);
    tx[a].gsent := true;
    tx[a].st := T_ACK;
  else
    SendComp(r, a, G_SC, false);
    Retire(a);
  endif;
end;

-- ============================================================================
-- Cluster snoop answer
-- ============================================================================

procedure Answer(c : Cluster; a : Addr; k : SnpKind; s : SnpSrc);
var st : CState; d : DState; v : Value; h : boolean;
begin
  d := D_NONE;
  v := 0;
  st := cst[c][a];
  if st != C_I then
    h := true;
    switch k
    case S_SHARED:
      v := cval[c][a];
      if st = C_M | st = C_O then d := D_DIRTY; cst[c][a] := C_O;
      else d := D_CLEAN; cst[c][a] := C_S;
      endif;
    case S_UNIQUE:
      v := cval[c][a];
      if st = C_M | st = C_O then d := D_DIRTY; else d := D_CLEAN; endif;
      cst[c][a] := C_I;
    case S_INVALID:
      cst[c][a] := C_I;
    case S_CLEANSHARED:
      if st = C_M then d := D_DIRTY; v := cval[c][a]; cst[c][a] := C_E;
      elsif st = C_O then d := D_DIRTY; v := cval[c][a]; cst[c][a] := C_S;
      endif;
    case S_CLEANINVALID:
      if st = C_M | st = C_O then d := D_DIRTY; v := cval[c][a]; endif;
      cst[c][a] := C_I;
    case S_QUERY:
    endswitch;
    if cst[c][a] = C_I then undefine cval[c][a]; endif;
  elsif wbs[c][a] = B_DIRTY | wbs[c][a] = B_CLEAN then
    -- answered from the write-back buffer
    h := true;
    switch k
    case S_SHARED:
      v := wbv[c][a];
      if wbs[c][a] = B_DIRTY then d := D_DIRTY; else d := D_CLEAN; endif;
    case S_UNIQUE:
      v := wbv[c][a];
      if wbs[c][a] = B_DIRTY then d := D_DIRTY; else d := D_CLEAN; endif;
      wbs[c][a] := B_INV;
    case S_INVALID:
      wbs[c][a] := B_INV;
    case S_CLEANSHARED:
      if wbs[c][a] = B_DIRTY then d := D_DIRTY; v := wbv[c][a]; wbs[c][a] := B_CLEAN; endif;
    case S_CLEANINVALID:
      if wbs[c][a] = B_DIRTY then d := D_DIRTY; v := wbv[c][a]; endif;
      wbs[c][a] := B_INV;
    case S_QUERY:
    endswitch;
  else
    h := false;
  endif;
  SendSrsp(c, a, s, h, d, v);
end;

-- ============================================================================
-- Fencing
-- ============================================================================

function WaitsOnFenceCluster() : boolean;
begin
  return exists a : Addr do
       (tx[a].st = T_SNOOP & tx[a].pend[FENCE_CL])
     | ((tx[a].st = T_ACK | tx[a].st = T_WBDATA) & tx[a].c = FENCE_CL)
     | (bi[a].live & bi[a].pend[FENCE_CL])
     | (scr.live & scr.pend[a][FENCE_CL])
  end;
end;

procedure Fence();
var f : Cluster; wasp : boolean;
begin
  f := FENCE_CL;
  fenced := true;

  -- flits from and to the fenced cluster
  for a : Addr do
    undefine reqs[f][a];
    undefine snps[f][a];
    undefine srsps[f][a];
    undefine acks[f][a];
    undefine wdats[f][a];
    undefine rsps[f][a];
  endfor;

  for a : Addr do
    -- fence walk
    if sf[a].pres[f] then
      wasp := Poisoned(sf[a]);
      sf[a].pres[f] := false;
      if !((sf[a].st = F_UQ | sf[a].st = F_OW) & sf[a].own = f) then
        Normalize(sf[a], wasp);
      endif;
    endif;

    -- outstanding snoops complete as misses
    if tx[a].st = T_SNOOP & tx[a].pend[f] then
      tx[a].pend[f] := false;
      if !isundefined(tx[a].own) then
        if tx[a].own = f then tx[a].ofence := true; endif;
      endif;
    endif;
    if bi[a].live & bi[a].pend[f] then
      bi[a].pend[f] := false;
      if !isundefined(bi[a].own) then
        if bi[a].own = f then bi[a].ofence := true; endif;
      endif;
    endif;
    if scr.live & scr.pend[a][f] then
      scr.pend[a][f] := false;
    endif;

    -- the fenced cluster's own transactions
    if tx[a].st != T_IDLE & tx[a].c = f then
      if tx[a].st = T_ACK then
        if tx[a].hd & tx[a].dd then mem[a] := tx[a].dv; endif;
        if !FENCED_REQUESTER_KEEPS then SetInv(sf[a]); endif;
        Retire(a);
      elsif tx[a].st = T_WBDATA then
        if tx[a].plan = P_WB_OWN then
          -- update op poisons the line
          sf[a].st := F_OW;
          sf[a].own := f;
          if !AnyPres(sf[a]) then sf[a].st := F_UQ; endif;
        endif;
        Retire(a);
      elsif tx[a].st = T_READY | tx[a].st = T_PARK then
        Retire(a);
      endif;
    endif;

    -- the fenced cluster keeps nothing the model needs
    undefine cval[f][a];
    undefine wbv[f][a];
    cst[f][a] := C_I;
    wbs[f][a] := B_NONE;
    creq[f][a] := R_NONE;
    bogus[a] := false;
  endfor;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  undefine cval;
  undefine wbv;
  undefine sf;
  undefine tx;
  undefine wq;
  undefine bi;
  undefine scr;
  undefine reqs;
  undefine snps;
  undefine srsps;
  undefine acks;
  undefine wdats;
  undefine rsps;
  for a : Addr do
    for c : Cluster do
      cst[c][a] := C_I;
      wbs[c][a] := B_NONE;
      creq[c][a] := R_NONE;
    endfor;
    bogus[a] := false;
    SetInv(sf[a]);
    tx[a].st := T_IDLE;
    wn[a] := 0;
    bi[a].live := false;
    mem[a] := 0;
    ghost[a] := 0;
    writes[a] := 0;
  endfor;
  scr.live := false;
  fenced := false;
end;

-- ============================================================================
-- Cluster rules
-- ============================================================================

ruleset c : Cluster; a : Addr do

  rule "issue ReadShared"
    Healthy(c) & creq[c][a] = R_NONE & cst[c][a] = C_I & wbs[c][a] = B_NONE
  ==>
  begin
    creq[c][a] := R_RS;
    SendReq(c, a, R_RS);
  end;

  rule "issue ReadUnique"
    RU_ON & Healthy(c) & creq[c][a] = R_NONE & cst[c][a] = C_I & wbs[c][a] = B_NONE
  ==>
  begin
    creq[c][a] := R_RU;
    SendReq(c, a, R_RU);
  end;

  rule "issue Upgrade"
    UP_ON & Healthy(c) & creq[c][a] = R_NONE & (cst[c][a] = C_S | cst[c][a] = C_O)
  ==>
  begin
    creq[c][a] := R_UP;
    SendReq(c, a, R_UP);
  end;

  rule "issue WriteBackFull"
    Healthy(c) & creq[c][a] = R_NONE & (cst[c][a] = C_M | cst[c][a] = C_O)
  ==>
  begin
    creq[c][a] := R_WB;
    wbs[c][a] := B_DIRTY;
    wbv[c][a] := cval[c][a];
    cst[c][a] := C_I;
    undefine cval[c][a];
    SendReq(c, a, R_WB);
  end;

  rule "issue Evict"
    EVICT_ON & Healthy(c) & creq[c][a] = R_NONE & (cst[c][a] = C_S | cst[c][a] = C_E)
  ==>
  begin
    creq[c][a] := R_EV;
    cst[c][a] := C_I;
    undefine cval[c][a];
    SendReq(c, a, R_EV);
  end;

  rule "silent eviction"
    Healthy(c) & creq[c][a] = R_NONE & (cst[c][a] = C_S | cst[c][a] = C_E)
  ==>
  begin
    cst[c][a] := C_I;
    undefine cval[c][a];
  end;

  rule "store"
    Healthy(c) & (cst[c][a] = C_E | cst[c][a] = C_M) & writes[a] < WRITES
  ==>
  begin
    if WRITES < 3 then writes[a] := writes[a] + 1; endif;
    cval[c][a] := (cval[c][a] + 1) % VALUES;
    ghost[a] := cval[c][a];
    cst[c][a] := C_M;
  end;

  rule "issue CleanShared"
    CS_ON & (CMO_ALL | c = 0) & Healthy(c) & creq[c][a] = R_NONE & cst[c][a] = C_I & wbs[c][a] = B_NONE
  ==>
  begin
    creq[c][a] := R_CS;
    SendReq(c, a, R_CS);
  end;

  rule "issue CleanInvalid"
    CI_ON & (CMO_ALL | c = 0) & Healthy(c) & creq[c][a] = R_NONE & cst[c][a] = C_I & wbs[c][a] = B_NONE
  ==>
  begin
    creq[c][a] := R_CI;
    SendReq(c, a, R_CI);
  end;

  rule "issue MakeInvalid"
    MI_ON & (CMO_ALL | c = 0) & Healthy(c) & creq[c][a] = R_NONE & cst[c][a] = C_I & wbs[c][a] = B_NONE
  ==>
  begin
    creq[c][a] := R_MI;
    SendReq(c, a, R_MI);
  end;

end;

-- illegal requests from the cluster that may be fenced
ruleset k : ReqKind; a : Addr do
  rule "issue illegal request while owner"
    ROGUE_ON & Healthy(FENCE_CL) & (k = R_RS | k = R_RU)
    & creq[FENCE_CL][a] = R_NONE & cst[FENCE_CL][a] = C_O
  ==>
  begin
    creq[FENCE_CL][a] := k;
    bogus[a] := true;
    SendReq(FENCE_CL, a, k);
  end;
end;

rule "fence after timeout"
  FENCE_ON & !fenced & WaitsOnFenceCluster()
==>
begin
  Fence();
end;

-- ============================================================================
-- Downstream messages at the clusters
-- ============================================================================

ruleset c : Cluster; a : Addr; src : SnpSrc do
  rule "cluster takes snoop"
    !isundefined(snps[c][a][src].mt)
  ==>
  var m : Msg;
  begin
    m := snps[c][a][src];
    undefine snps[c][a][src];
    assert Healthy(c) "snoop to fenced cluster";
    Answer(c, a, m.sk, src);
  end;

  rule "home takes snoop response"
    !isundefined(srsps[c][a][src].mt)
  ==>
  var m : Msg;
  begin
    m := srsps[c][a][src];
    undefine srsps[c][a][src];
    switch src
    case SRC_REQ:
      assert tx[a].st = T_SNOOP & tx[a].pend[c] "unexpected snoop response";
      tx[a].pend[c] := false;
      if m.ds != D_NONE then
        if tx[a].hd then
          assert !(tx[a].dd & m.ds = D_DIRTY) "two dirty copies";
          assert tx[a].dv = m.v "two data values";
        endif;
        if !tx[a].hd | m.ds = D_DIRTY then
          tx[a].hd := true;
          tx[a].dd := m.ds = D_DIRTY;
          tx[a].dv := m.v;
        endif;
      endif;
      if !isundefined(tx[a].own) then
        if tx[a].own = c & !m.hit then tx[a].omiss := true; endif;
      endif;
    case SRC_BINV:
      assert bi[a].live & bi[a].pend[c] "unexpected back-invalidation response";
      bi[a].pend[c] := false;
      if m.ds = D_DIRTY then mem[a] := m.v; endif;
    case SRC_SCRUB:
      assert scr.live & scr.pend[a][c] "unexpected query response";
      scr.pend[a][c] := false;
      if !m.hit then scr.inv[a][c] := true; endif;
    endswitch;
  end;
end;

ruleset c : Cluster; a : Addr do

  rule "cluster takes data"
    !isundefined(rsps[c][a].mt) & rsps[c][a].mt = M_DATA
  ==>
  var m : Msg;
  begin
    m := rsps[c][a];
    undefine rsps[c][a];
    assert creq[c][a] = R_RS | creq[c][a] = R_RU | creq[c][a] = R_UP "data without read";
    assert m.v = ghost[a] "read returned a stale value";
    assert creq[c][a] != R_RS | m.g != G_UD "shared read granted dirty";
    assert creq[c][a] = R_RS | m.g != G_SC "unique read granted shared";
    if m.g = G_SC then cst[c][a] := C_S;
    elsif m.g = G_UC then cst[c][a] := C_E;
    else cst[c][a] := C_M;
    endif;
    cval[c][a] := m.v;
    if c = FENCE_CL then bogus[a] := false; endif;
    creq[c][a] := R_NONE;
    SendAck(c, a);
  end;

  rule "cluster takes completion"
    !isundefined(rsps[c][a].mt) & rsps[c][a].mt = M_COMP
  ==>
  var m : Msg;
  begin
    m := rsps[c][a];
    undefine rsps[c][a];
    if bogus[a] & c = FENCE_CL then
      -- an illegal evict that the home took as legal
      assert creq[c][a] = R_EV "completion for an illegal read";
      bogus[a] := false;
      cst[c][a] := C_I;
      undefine cval[c][a];
    elsif creq[c][a] = R_UP then
      assert !isundefined(m.g) "upgrade completion without state";
      assert cst[c][a] = C_S | cst[c][a] = C_O "dataless upgrade without a copy";
      if m.g = G_UC then
        assert cst[c][a] = C_S "clean grant to an owner";
        cst[c][a] := C_E;
      else
        cst[c][a] := C_M;
      endif;
      SendAck(c, a);
    else
      assert creq[c][a] = R_EV | creq[c][a] = R_CS | creq[c][a] = R_CI | creq[c][a] = R_MI
        "completion without request";
    endif;
    creq[c][a] := R_NONE;
  end;

  rule "cluster takes error"
    !isundefined(rsps[c][a].mt) & rsps[c][a].mt = M_ERR
  ==>
  begin
    undefine rsps[c][a];
    assert creq[c][a] != R_NONE & creq[c][a] != R_WB "error without request";
    if c = FENCE_CL then bogus[a] := false; endif;
    creq[c][a] := R_NONE;
  end;

  rule "cluster takes write grant"
    !isundefined(rsps[c][a].mt) & rsps[c][a].mt = M_GRANT
  ==>
  begin
    undefine rsps[c][a];
    assert creq[c][a] = R_WB & wbs[c][a] != B_NONE "grant without write-back";
    if wbs[c][a] = B_DIRTY then SendWdata(c, a, D_DIRTY, wbv[c][a]);
    elsif wbs[c][a] = B_CLEAN then SendWdata(c, a, D_CLEAN, wbv[c][a]);
    else SendWdata(c, a, D_NONE, 0);
    endif;
    wbs[c][a] := B_NONE;
    undefine wbv[c][a];
    creq[c][a] := R_NONE;
  end;

  rule "illegal dirty write data"
    ROGUE_ON & c = FENCE_CL & !isundefined(rsps[c][a].mt) & rsps[c][a].mt = M_GRANT
    & wbs[c][a] = B_INV
  ==>
  begin
    undefine rsps[c][a];
    SendWdata(c, a, D_DIRTY, (ghost[a] + 1) % VALUES);
    wbs[c][a] := B_NONE;
    undefine wbv[c][a];
    creq[c][a] := R_NONE;
  end;

-- ============================================================================
-- Upstream messages at the home
-- ============================================================================

  rule "home admits request"
    !isundefined(reqs[c][a].mt)
  ==>
  var m : Msg;
  begin
    m := reqs[c][a];
    undefine reqs[c][a];
    if tx[a].st = T_IDLE & wn[a] = 0 & !Locked(a) then
      tx[a].st := T_READY;
      tx[a].c := c;
      tx[a].k := m.rk;
      tx[a].replay := false;
    else
      assert wn[a] < CLUSTERS "wait chain overflow";
      wq[a][wn[a]].c := c;
      wq[a][wn[a]].k := m.rk;
      wn[a] := wn[a] + 1;
    endif;
  end;

  rule "home takes CompAck"
    !isundefined(acks[c][a].mt)
  ==>
  begin
    undefine acks[c][a];
    assert tx[a].st = T_ACK & tx[a].c = c "unexpected CompAck";
    Retire(a);
  end;

  rule "home takes write data"
    !isundefined(wdats[c][a].mt)
  ==>
  var m : Msg;
  begin
    m := wdats[c][a];
    undefine wdats[c][a];
    assert tx[a].st = T_WBDATA & tx[a].c = c "unexpected write data";
    if tx[a].plan = P_WB_OWN then
      assert m.ds != D_NONE "owner write data marked invalid";
      if m.ds = D_DIRTY then mem[a] := m.v; endif;
    else
      -- dirty data from a non-owner is dropped and logged
      assert m.ds != D_DIRTY | (ROGUE_ON & c = FENCE_CL) "dirty write data from a non-owner";
    endif;
    Retire(a);
  end;

end;

-- ============================================================================
-- Home pipeline rules
-- ============================================================================

ruleset a : Addr do

  rule "replay wakes"
    tx[a].st = T_IDLE & wn[a] > 0 & !Locked(a)
  ==>
  begin
    tx[a].st := T_READY;
    tx[a].c := wq[a][0].c;
    tx[a].k := wq[a][0].k;
    tx[a].replay := true;
    for j : 0 .. CLUSTERS - 2 do
      wq[a][j] := wq[a][j + 1];
    endfor;
    undefine wq[a][CLUSTERS - 1];
    wn[a] := wn[a] - 1;
  end;

  rule "lookup"
    tx[a].st = T_READY & (!Locked(a) | (tx[a].replay & !REPLAY_CHECK))
  ==>
  begin
    if !Healthy(tx[a].c) then
      Retire(a);
    else
      Lookup(a);
    endif;
  end;

  rule "parked request wakes"
    tx[a].st = T_PARK & AllocCheck(a) != AL_PARK
  ==>
  begin
    tx[a].st := T_READY;
    tx[a].replay := true;
  end;

  rule "finish"
    tx[a].st = T_SNOOP & !(exists c : Cluster do tx[a].pend[c] end)
  ==>
  begin
    Finish(a);
  end;

  rule "back-invalidation retires"
    bi[a].live & !(exists c : Cluster do bi[a].pend[c] end)
  ==>
  begin
    if bi[a].deferred then
      if bi[a].ofence then
        SetPoisonUq(sf[a], bi[a].own);
      else
        SetInv(sf[a]);
      endif;
    endif;
    undefine bi[a];
    bi[a].live := false;
  end;

end;

rule "scrub probe"
  SCRUB_ON & !scr.live & InternalUsed() < INTERNAL
  & (exists a : Addr do sf[a].st != F_INV & !Pinned(a) & !bi[a].live & AnyPres(sf[a]) end)
==>
begin
  undefine scr;
  scr.live := true;
  for a : Addr do
    scr.q[a] := sf[a].st != F_INV & !Pinned(a) & !bi[a].live;
    for c : Cluster do
      scr.pend[a][c] := scr.q[a] & sf[a].pres[c];
      scr.inv[a][c] := false;
      if scr.pend[a][c] then SendSnp(c, a, S_QUERY, SRC_SCRUB); endif;
    endfor;
  endfor;
end;

rule "scrub update"
  scr.live & !(exists a : Addr do exists c : Cluster do scr.pend[a][c] end end)
==>
var wasp : boolean;
begin
  for a : Addr do
    if scr.q[a] & sf[a].st != F_INV then
      wasp := Poisoned(sf[a]);
      assert !(sf[a].st = F_OW & scr.inv[a][sf[a].own] & sf[a].pres[sf[a].own]) "OW owner answered invalid";
      for c : Cluster do
        if scr.inv[a][c] then sf[a].pres[c] := false; endif;
      endfor;
      Normalize(sf[a], wasp);
    endif;
  endfor;
  undefine scr;
  scr.live := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================

function Holds(c : Cluster; a : Addr) : boolean;
begin
  return cst[c][a] != C_I | wbs[c][a] = B_DIRTY | wbs[c][a] = B_CLEAN;
end;

function Exempt(c : Cluster; a : Addr) : boolean;
begin
  return (tx[a].st = T_SNOOP & tx[a].pend[c])
       | (tx[a].st = T_WBDATA & tx[a].c = c)
       | (bi[a].live & bi[a].pend[c]);
end;

invariant "single writer or many readers"
  forall a : Addr do
    forall c : Cluster do
      forall d : Cluster do
        (c != d & Healthy(c) & Healthy(d) & (cst[c][a] = C_E | cst[c][a] = C_M))
        -> cst[d][a] = C_I
      end
    end
  end;

invariant "single owner"
  forall a : Addr do
    forall c : Cluster do
      forall d : Cluster do
        (c != d & Healthy(c) & Healthy(d) & cst[c][a] = C_O) -> cst[d][a] != C_O
      end
    end
  end;

invariant "held copies carry the last written value"
  forall a : Addr do
    forall c : Cluster do
      Healthy(c) ->
        ((cst[c][a] != C_I -> cval[c][a] = ghost[a])
       & ((wbs[c][a] = B_DIRTY | wbs[c][a] = B_CLEAN) -> wbv[c][a] = ghost[a]))
    end
  end;

invariant "presence covers every holder"
  forall a : Addr do
    forall c : Cluster do
      (Healthy(c) & Holds(c, a) & !Exempt(c, a)) -> sf[a].pres[c]
    end
  end;

invariant "owner recorded for every unique or dirty holder"
  forall a : Addr do
    forall c : Cluster do
      (Healthy(c) & !Exempt(c, a)
       & (cst[c][a] = C_E | cst[c][a] = C_M | cst[c][a] = C_O | wbs[c][a] = B_DIRTY))
      -> ((sf[a].st = F_UQ | sf[a].st = F_OW) & sf[a].own = c)
    end
  end;

invariant "one live transaction per line"
  forall a : Addr do
    !(PastLookup(a) & (bi[a].live | (scr.live & scr.q[a])))
  end;

liveness "every request of a healthy cluster completes"
  !LIVE_ON | forall a : Addr do forall c : Cluster do c = FENCE_CL | creq[c][a] = R_NONE end end;
