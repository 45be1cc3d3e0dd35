const
  CLUSTERS: 1;
  CORES: 2;
  WAYS: 1;
  DEPTH: 3;
  ACTIVE_LIMIT: 2;

type
  -- a line is named by its home socket
  Socket: scalarset(2);
  Cluster: scalarset(CLUSTERS);
  Core: scalarset(CORES);
  Way: 1..WAYS;
  WayIndex: 0..WAYS;
  Slot: 0..DEPTH-1;
  Count: 0..16;

  CacheState: enum {Invalid, Shared, Exclusive, Modified};
  RequestKind: enum {ReadShared, ReadUnique, WriteBack, Evict};
  SnoopKind: enum {SnpFwdShared, SnpFwdUnique, SnpShared, SnpUnique, SnpInv};
  DownKind: enum {Fill, Comp, WbGo};
  UpKind: enum {SnpResp, SnpRespData, SnpRespFwded};
  SocketState: enum {SocketI, SocketS, SocketO};
  DirState: enum {DirNone, DirShared, DirOwned};
  Channel: enum {VcReq, VcSnp, VcRsp, VcDat};
  LinkKind: enum {RdShared, RdUnique, LinkWriteBack, LinkEvict,
                  LinkSnpShared, LinkSnpUnique, LinkSnpInv,
                  LinkWbGo, LinkCompAck, LinkSnpResp,
                  LinkData, LinkSnpRespData, LinkWbData};
  Phase: enum {Invalidating, Forwarding, Collecting, Acking, Escalated, Granted, WaitingData};
  HomeKind: enum {RemoteRead, RemoteUnique, RemoteWriteBack, LocalRead, LocalUnique,
                  LocalWriteBack, DirectoryEvict};
  HomePhase: enum {HomeSnooping, HomeWaitData, HomeWaitAck, HomeWaitMemory};

  Copy: record
    state: CacheState;
    fresh: boolean;
  end;

  Request: record
    kind: RequestKind;
    line: Socket;
  end;

  SnoopMessage: record
    kind: SnoopKind;
    target: Core;
  end;

  DownMessage: record
    kind: DownKind;
    state: CacheState;
    fresh: boolean;
  end;

  UpMessage: record
    kind: UpKind;
    state: CacheState;
    dirty: boolean;
    fresh: boolean;
  end;

  WbDataMessage: record
    cancelled: boolean;
    fresh: boolean;
  end;

  Entry: record
    tag: Socket;
    present: array[Core] of boolean;
    state: SocketState;
  end;

  Transaction: record
    kind: RequestKind;
    cluster: Cluster;
    core: Core;
    phase: Phase;
    target: Core;
    fill: CacheState;
    dirty: boolean;
    fresh: boolean;
    escalated: boolean;
    live: boolean;
    acked: boolean;
  end;

  SnoopOp: record
    kind: SnoopKind;
    dirty: boolean;
    fresh: boolean;
  end;

  Eviction: record
    cluster: Cluster;
    present: array[Core] of boolean;
    state: SocketState;
    dirty: boolean;
    fresh: boolean;
  end;

  Buffer: record
    fresh: boolean;
    taken: boolean;
  end;

  Message: record
    kind: LinkKind;
    state: SocketState;
    dirty: boolean;
    fresh: boolean;
    cancelled: boolean;
  end;

  HomeOp: record
    kind: HomeKind;
    phase: HomePhase;
  end;


var
  -- cores
  cache: array[Socket] of array[Cluster] of array[Core] of array[Socket] of Copy;
  open: array[Socket] of array[Cluster] of array[Core] of Request;

  -- cluster port channels
  reqChan: array[Socket] of array[Cluster] of array[Core] of Request;
  snpChan: array[Socket] of array[Cluster] of array[Core] of array[Socket] of SnoopMessage;
  downChan: array[Socket] of array[Cluster] of array[Core] of array[Socket] of DownMessage;
  upChan: array[Socket] of array[Cluster] of array[Core] of array[Socket] of UpMessage;
  wbChan: array[Socket] of array[Cluster] of array[Core] of array[Socket] of WbDataMessage;

  -- engine slice
  filter: array[Socket] of array[Cluster] of array[Way] of Entry;
  trans: array[Socket] of array[Socket] of Transaction;
  snoop: array[Socket] of array[Socket] of SnoopOp;
  evict: array[Socket] of array[Socket] of Eviction;
  wbBuf: array[Socket] of array[Socket] of Buffer;

  -- socket link, indexed by sender
  link: array[Socket] of array[Channel] of array[Slot] of Message;

  -- home side, indexed by line
  homeEsc: array[Socket] of RequestKind;
  homeSnp: array[Socket] of SnoopKind;
  home: array[Socket] of HomeOp;
  dir: array[Socket] of DirState;
  memory: array[Socket] of boolean;
  memWrite: array[Socket] of boolean;
  draining: boolean;

-- lookups

function other(s: Socket): Socket;
var r: Socket;
begin
  for t: Socket do
    if t != s then r := t; endif;
  endfor;
  return r;
end;

function wayOf(s: Socket; c: Cluster; l: Socket): WayIndex;
begin
  for w: Way do
    if !isundefined(filter[s][c][w].tag) & filter[s][c][w].tag = l then
      return w;
    endif;
  endfor;
  return 0;
end;

function present(s: Socket; c: Cluster; k: Core; l: Socket): boolean;
var w: WayIndex;
begin
  w := wayOf(s, c, l);
  return w != 0 & filter[s][c][w].present[k];
end;

function clusterHolders(s: Socket; c: Cluster; l: Socket): Count;
var n: Count;
begin
  n := 0;
  for k: Core do
    if present(s, c, k, l) then n := n + 1; endif;
  endfor;
  return n;
end;

function holders(s: Socket; l: Socket): Count;
var n: Count;
begin
  n := 0;
  for c: Cluster do
    n := n + clusterHolders(s, c, l);
  endfor;
  return n;
end;

function socketState(s: Socket; l: Socket): SocketState;
var w: WayIndex;
begin
  for c: Cluster do
    w := wayOf(s, c, l);
    if w != 0 then return filter[s][c][w].state; endif;
  endfor;
  return SocketI;
end;

function pendingSnoops(s: Socket; l: Socket): boolean;
begin
  return exists c: Cluster do exists k: Core do
           !isundefined(snpChan[s][c][k][l].kind) | !isundefined(upChan[s][c][k][l].kind)
         endexists endexists;
end;

function lineIdle(s: Socket; l: Socket): boolean;
begin
  return isundefined(trans[s][l].kind) & isundefined(snoop[s][l].kind)
         & isundefined(evict[s][l].cluster);
end;

function canAllocate(s: Socket; c: Cluster; l: Socket): boolean;
begin
  return wayOf(s, c, l) != 0
         | (exists w: Way do isundefined(filter[s][c][w].tag) endexists)
         | (exists w: Way do lineIdle(s, filter[s][c][w].tag) endexists);
end;

-- the request that owns an empty entry while it waits for its fill
function keeps(s: Socket; c: Cluster; l: Socket): boolean;
begin
  return !isundefined(trans[s][l].kind)
         & (trans[s][l].kind = ReadShared | trans[s][l].kind = ReadUnique)
         & trans[s][l].cluster = c;
end;

function lineOf(sender: Socket; kind: LinkKind): Socket;
begin
  switch kind
  case LinkSnpShared, LinkSnpUnique, LinkSnpInv, LinkWbGo, LinkData:
    return sender;
  else
    return other(sender);
  endswitch;
end;

-- operations in flight anywhere: core requests, the tails of engine transactions
-- after their core has finished, evictions, writebacks, posted socket Evicts and
-- home tracker transactions, which count again beside the request they serve
function active(): Count;
var n: Count;
begin
  n := 0;
  for s: Socket do for c: Cluster do for k: Core do
    if !isundefined(open[s][c][k].kind) then n := n + 1; endif;
  endfor; endfor; endfor;
  for s: Socket do for l: Socket do
    if !isundefined(trans[s][l].kind)
       & (isundefined(open[s][trans[s][l].cluster][trans[s][l].core].kind)
          | open[s][trans[s][l].cluster][trans[s][l].core].line != l) then
      n := n + 1;
    endif;
    if !isundefined(evict[s][l].cluster) then n := n + 1; endif;
    if !isundefined(wbBuf[s][l].taken) then n := n + 1; endif;
  endfor; endfor;
  for l: Socket do
    if !isundefined(home[l].kind) then n := n + 1; endif;
  endfor;
  for a: Socket do for i: Slot do
    if !isundefined(link[a][VcReq][i].kind) & link[a][VcReq][i].kind = LinkEvict then
      n := n + 1;
    endif;
  endfor; endfor;
  return n;
end;

function releasing(s: Socket; c: Cluster; k: Core; l: Socket): boolean;
begin
  return !isundefined(downChan[s][c][k][l].kind)
         & (downChan[s][c][k][l].kind = WbGo
            | (downChan[s][c][k][l].kind = Comp & open[s][c][k].kind = Evict));
end;

function holds(s: Socket; c: Cluster; k: Core; l: Socket): boolean;
begin
  return cache[s][c][k][l].state != Invalid & !releasing(s, c, k, l);
end;

-- channel helpers

procedure enqueue(sender: Socket; v: Channel; m: Message);
var placed: boolean;
begin
  placed := false;
  for i: Slot do
    if !placed & isundefined(link[sender][v][i].kind) then
      link[sender][v][i] := m;
      placed := true;
    endif;
  endfor;
  assert placed "link virtual channel overflow";
end;

procedure dequeue(sender: Socket; v: Channel);
begin
  for i: 0..DEPTH-2 do
    link[sender][v][i] := link[sender][v][i + 1];
  endfor;
  undefine link[sender][v][DEPTH - 1];
end;

procedure send(sender: Socket; v: Channel; kind: LinkKind);
var m: Message;
begin
  undefine m;
  m.kind := kind;
  enqueue(sender, v, m);
end;

procedure sendSnoop(s: Socket; c: Cluster; k: Core; l: Socket; kind: SnoopKind);
begin
  assert isundefined(snpChan[s][c][k][l].kind) "two snoops for one line at one core";
  undefine snpChan[s][c][k][l];
  snpChan[s][c][k][l].kind := kind;
end;

procedure sendForward(s: Socket; c: Cluster; k: Core; l: Socket; kind: SnoopKind; requester: Core);
begin
  sendSnoop(s, c, k, l, kind);
  snpChan[s][c][k][l].target := requester;
end;

procedure sendDown(s: Socket; c: Cluster; k: Core; l: Socket; kind: DownKind);
begin
  assert isundefined(downChan[s][c][k][l].kind) "two responses for one line at one core";
  undefine downChan[s][c][k][l];
  downChan[s][c][k][l].kind := kind;
end;

procedure sendFill(s: Socket; c: Cluster; k: Core; l: Socket; state: CacheState; fresh: boolean);
begin
  sendDown(s, c, k, l, Fill);
  downChan[s][c][k][l].state := state;
  downChan[s][c][k][l].fresh := fresh;
end;

procedure respond(s: Socket; c: Cluster; k: Core; l: Socket; kind: UpKind; state: CacheState);
begin
  assert isundefined(upChan[s][c][k][l].kind) "two snoop responses for one line at one core";
  undefine upChan[s][c][k][l];
  upChan[s][c][k][l].kind := kind;
  upChan[s][c][k][l].state := state;
end;

procedure respondData(s: Socket; c: Cluster; k: Core; l: Socket; state: CacheState);
begin
  respond(s, c, k, l, SnpRespData, state);
  upChan[s][c][k][l].dirty := cache[s][c][k][l].state = Modified;
  upChan[s][c][k][l].fresh := cache[s][c][k][l].fresh;
end;

procedure dropCopy(s: Socket; c: Cluster; k: Core; l: Socket);
begin
  undefine cache[s][c][k][l];
  cache[s][c][k][l].state := Invalid;
end;

-- snoop filter updates

procedure setPresent(s: Socket; c: Cluster; k: Core; l: Socket; value: boolean);
var w: WayIndex;
begin
  w := wayOf(s, c, l);
  assert w != 0 "presence update without an entry";
  filter[s][c][w].present[k] := value;
end;

procedure freeEmpty(s: Socket; l: Socket);
var w: WayIndex;
begin
  for c: Cluster do
    w := wayOf(s, c, l);
    if w != 0 & !keeps(s, c, l)
       & !(exists k: Core do filter[s][c][w].present[k] endexists) then
      undefine filter[s][c][w];
    endif;
  endfor;
end;

procedure setSocketState(s: Socket; l: Socket; state: SocketState);
var w: WayIndex;
begin
  for c: Cluster do
    w := wayOf(s, c, l);
    if w != 0 then filter[s][c][w].state := state; endif;
  endfor;
end;

procedure startEviction(s: Socket; c: Cluster; w: Way);
var v: Socket;
begin
  v := filter[s][c][w].tag;
  assert lineIdle(s, v) "victim with an active transaction";
  undefine evict[s][v];
  evict[s][v].cluster := c;
  evict[s][v].present := filter[s][c][w].present;
  evict[s][v].state := filter[s][c][w].state;
  for k: Core do
    if filter[s][c][w].present[k] then sendSnoop(s, c, k, v, SnpInv); endif;
  endfor;
  assert pendingSnoops(s, v) "victim entry without holders";
end;

procedure finishEviction(s: Socket; v: Socket);
var e: Eviction;
begin
  e := evict[s][v];
  undefine evict[s][v];
  if holders(s, v) = 0 then
    if !isundefined(e.fresh) then
      assert isundefined(wbBuf[s][v].taken) "writeback buffer already holds the line";
      wbBuf[s][v].fresh := e.fresh;
      wbBuf[s][v].taken := false;
      if v != s then send(s, VcReq, LinkWriteBack); endif;
    elsif v != s then
      send(s, VcReq, LinkEvict);
    endif;
  else
    assert isundefined(e.fresh) "evicted dirty copy while other copies remain";
  endif;
end;

procedure allocate(s: Socket; c: Cluster; l: Socket);
var w: WayIndex;
    state: SocketState;
begin
  if wayOf(s, c, l) = 0 then
    state := socketState(s, l);
    w := 0;
    for x: Way do
      if w = 0 & isundefined(filter[s][c][x].tag) then w := x; endif;
    endfor;
    if w = 0 then
      for x: Way do
        if w = 0 & lineIdle(s, filter[s][c][x].tag) then w := x; endif;
      endfor;
      assert w != 0 "allocation without a free or idle way";
      startEviction(s, c, w);
    endif;
    undefine filter[s][c][w];
    filter[s][c][w].tag := l;
    for k: Core do filter[s][c][w].present[k] := false; endfor;
    filter[s][c][w].state := state;
  endif;
end;

-- invalidate every holder except one core
procedure invalidateOthers(s: Socket; l: Socket; c: Cluster; k: Core);
begin
  for x: Cluster do for y: Core do
    if present(s, x, y, l) & !(x = c & y = k) then sendSnoop(s, x, y, l, SnpInv); endif;
  endfor; endfor;
end;

-- engine transactions

procedure deliverFill(s: Socket; l: Socket);
begin
  alias t: trans[s][l] do
    setPresent(s, t.cluster, t.core, l, true);
    sendFill(s, t.cluster, t.core, l, t.fill, t.fresh);
    undefine t.fill;
    undefine t.fresh;
    undefine t.dirty;
    t.phase := Acking;
  endalias;
end;

procedure grantArrived(s: Socket; l: Socket; state: SocketState; fresh: boolean);
begin
  alias t: trans[s][l] do
    assert !isundefined(t.kind) & t.phase = Escalated "grant without an escalated request";
    setSocketState(s, l, state);
    if t.kind = ReadShared then
      if state = SocketO & holders(s, l) = 0 then t.fill := Exclusive; else t.fill := Shared; endif;
    else
      assert state = SocketO "unique request granted shared";
      t.fill := Exclusive;
    endif;
    t.fresh := fresh;
    t.dirty := false;
    if pendingSnoops(s, l) then
      t.phase := Granted;
    else
      deliverFill(s, l);
    endif;
  endalias;
end;

-- home tracker

procedure writeMemory(l: Socket; fresh: boolean);
begin
  assert isundefined(memWrite[l]) "two memory writes of one line";
  memWrite[l] := fresh;
end;

procedure homeFinish(l: Socket);
begin
  if isundefined(memWrite[l]) then
    undefine home[l];
  else
    home[l].phase := HomeWaitMemory;
  endif;
end;

-- a local grant reaches the slice at once
procedure homeLocalGrant(l: Socket; state: SocketState; fresh: boolean);
begin
  home[l].phase := HomeWaitAck;
  grantArrived(l, l, state, fresh);
end;

procedure homeRemoteGrant(l: Socket; state: SocketState; fresh: boolean);
var m: Message;
begin
  undefine m;
  m.kind := LinkData;
  m.state := state;
  m.fresh := fresh;
  enqueue(l, VcDat, m);
  home[l].phase := HomeWaitAck;
end;

-- answer from the remote socket to a home snoop
procedure homeRemoteSnoopDone(l: Socket; state: SocketState; dirty: boolean; fresh: boolean);
var data: boolean;
begin
  assert !isundefined(home[l].kind) & home[l].phase = HomeSnooping
         & (home[l].kind = LocalRead | home[l].kind = LocalUnique | home[l].kind = DirectoryEvict)
         "unexpected snoop response at the home";
  if dirty then
    data := fresh;
    writeMemory(l, fresh);
  else
    data := memory[l];
  endif;
  switch home[l].kind
  case LocalRead:
    if state = SocketS then
      dir[l] := DirShared;
      homeLocalGrant(l, SocketS, data);
    else
      dir[l] := DirNone;
      homeLocalGrant(l, SocketO, data);
    endif;
  case LocalUnique:
    assert state = SocketI "remote copy survived an invalidation";
    dir[l] := DirNone;
    homeLocalGrant(l, SocketO, data);
  case DirectoryEvict:
    assert state = SocketI "remote copy survived a back-invalidation";
    dir[l] := DirNone;
    homeFinish(l);
  endswitch;
end;

-- answer from the home socket's own clusters to a remote request
procedure homeLocalSnoopDone(l: Socket; state: SocketState; dirty: boolean; fresh: boolean);
var data: boolean;
begin
  assert !isundefined(home[l].kind) & home[l].phase = HomeSnooping
         & (home[l].kind = RemoteRead | home[l].kind = RemoteUnique)
         "unexpected local snoop response";
  if dirty then
    data := fresh;
    writeMemory(l, fresh);
  else
    data := memory[l];
  endif;
  if home[l].kind = RemoteRead & state = SocketS then
    dir[l] := DirShared;
    homeRemoteGrant(l, SocketS, data);
  else
    assert home[l].kind = RemoteRead | state = SocketI "local copy survived an invalidation";
    dir[l] := DirOwned;
    homeRemoteGrant(l, SocketO, data);
  endif;
end;

procedure homeAckArrived(l: Socket; remote: boolean);
begin
  assert !isundefined(home[l].kind) & home[l].phase = HomeWaitAck "unexpected CompAck";
  if remote then
    assert home[l].kind = RemoteRead | home[l].kind = RemoteUnique "CompAck from the wrong side";
  else
    assert home[l].kind = LocalRead | home[l].kind = LocalUnique "CompAck from the wrong side";
  endif;
  homeFinish(l);
end;

procedure escalate(s: Socket; l: Socket; kind: RequestKind);
begin
  trans[s][l].phase := Escalated;
  trans[s][l].escalated := true;
  if l = s then
    assert isundefined(homeEsc[l]) "two escalations of one home line";
    homeEsc[l] := kind;
  elsif kind = ReadShared then
    send(s, VcReq, RdShared);
  else
    send(s, VcReq, RdUnique);
  endif;
end;

procedure forwardUnique(s: Socket; l: Socket);
begin
  alias t: trans[s][l] do
    setPresent(s, t.cluster, t.core, l, true);
    sendForward(s, t.cluster, t.target, l, SnpFwdUnique, t.core);
    t.acked := false;
    t.phase := Forwarding;
  endalias;
end;

procedure grantDataless(s: Socket; l: Socket);
begin
  alias t: trans[s][l] do
    sendDown(s, t.cluster, t.core, l, Comp);
    downChan[s][t.cluster][t.core][l].state := Exclusive;
    t.phase := Acking;
  endalias;
end;

procedure endTransaction(s: Socket; l: Socket);
begin
  if trans[s][l].escalated then
    if l = s then
      homeAckArrived(l, false);
    else
      send(s, VcRsp, LinkCompAck);
    endif;
  endif;
  undefine trans[s][l];
  freeEmpty(s, l);
end;

procedure lookup(s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core);
var r: Request;
    l: Socket;
begin
  r := reqChan[s][c][k];
  undefine reqChan[s][c][k];
  l := r.line;

  switch r.kind
  case Evict:
    if present(s, c, k, l) then
      setPresent(s, c, k, l, false);
      freeEmpty(s, l);
      if holders(s, l) = 0 & l != s then send(s, VcReq, LinkEvict); endif;
    endif;
    sendDown(s, c, k, l, Comp);

  case WriteBack:
    undefine trans[s][l];
    trans[s][l].kind := WriteBack;
    trans[s][l].cluster := c;
    trans[s][l].core := k;
    trans[s][l].phase := WaitingData;
    trans[s][l].escalated := false;
    trans[s][l].live := present(s, c, k, l);
    if present(s, c, k, l) then
      setPresent(s, c, k, l, false);
      freeEmpty(s, l);
      assert holders(s, l) = 0 "writeback of a line that other cores hold";
    endif;
    sendDown(s, c, k, l, WbGo);

  case ReadShared, ReadUnique:
    assert r.kind = ReadUnique | !present(s, c, k, l) "read of a line the core holds";
    undefine trans[s][l];
    trans[s][l].kind := r.kind;
    trans[s][l].cluster := c;
    trans[s][l].core := k;
    trans[s][l].escalated := false;

    if r.kind = ReadShared then
      if clusterHolders(s, c, l) > 0 then
        setPresent(s, c, k, l, true);
        sendForward(s, c, hk, l, SnpFwdShared, k);
        trans[s][l].target := hk;
        trans[s][l].acked := false;
        trans[s][l].phase := Forwarding;
      elsif holders(s, l) > 0 then
        allocate(s, c, l);
        sendSnoop(s, hc, hk, l, SnpShared);
        trans[s][l].phase := Collecting;
      else
        allocate(s, c, l);
        escalate(s, l, ReadShared);
      endif;

    elsif socketState(s, l) = SocketO then
      if present(s, c, k, l) then
        invalidateOthers(s, l, c, k);
        trans[s][l].phase := Invalidating;
        if !pendingSnoops(s, l) then grantDataless(s, l); endif;
      elsif clusterHolders(s, c, l) > 0 then
        invalidateOthers(s, l, c, hk);
        trans[s][l].target := hk;
        trans[s][l].phase := Invalidating;
        if !pendingSnoops(s, l) then forwardUnique(s, l); endif;
      else
        allocate(s, c, l);
        invalidateOthers(s, l, hc, hk);
        sendSnoop(s, hc, hk, l, SnpUnique);
        trans[s][l].phase := Collecting;
      endif;

    else
      allocate(s, c, l);
      invalidateOthers(s, l, c, k);
      escalate(s, l, ReadUnique);
    endif;
  endswitch;
end;

-- the holder choice is canonical (the requester itself) where the decision needs none
function acceptable(s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core): boolean;
var l: Socket;
    canonical: boolean;
begin
  l := reqChan[s][c][k].line;
  canonical := hc = c & hk = k;
  switch reqChan[s][c][k].kind
  case Evict, WriteBack:
    return canonical;
  case ReadShared:
    if clusterHolders(s, c, l) > 0 then
      return hc = c & hk != k & present(s, c, hk, l);
    elsif holders(s, l) > 0 then
      return present(s, hc, hk, l) & canAllocate(s, c, l);
    else
      return canonical & canAllocate(s, c, l);
    endif;
  case ReadUnique:
    if socketState(s, l) = SocketO then
      if present(s, c, k, l) then
        return canonical;
      elsif clusterHolders(s, c, l) > 0 then
        return hc = c & present(s, c, hk, l);
      else
        return present(s, hc, hk, l) & canAllocate(s, c, l);
      endif;
    else
      return canonical & canAllocate(s, c, l);
    endif;
  endswitch;
end;

-- home snoops at the socket

function snoopWaiting(s: Socket; l: Socket): boolean;
begin
  if l = s then
    return !isundefined(homeSnp[l]);
  else
    return !isundefined(link[l][VcSnp][0].kind);
  endif;
end;

-- a snoop passes an escalated request, never a local-only phase
function passable(s: Socket; l: Socket): boolean;
begin
  return isundefined(snoop[s][l].kind) & isundefined(evict[s][l].cluster)
         & (isundefined(trans[s][l].kind)
            | (trans[s][l].phase = Escalated & !pendingSnoops(s, l)));
end;

procedure finishSnoop(s: Socket; l: Socket);
var op: SnoopOp;
    state: SocketState;
    m: Message;
begin
  op := snoop[s][l];
  undefine snoop[s][l];
  if holders(s, l) > 0 then
    assert op.kind = SnpShared "copies left after an invalidating snoop";
    state := SocketS;
  else
    state := SocketI;
  endif;
  setSocketState(s, l, state);
  freeEmpty(s, l);

  if l = s then
    if isundefined(op.fresh) then
      homeLocalSnoopDone(l, state, false, false);
    else
      homeLocalSnoopDone(l, state, true, op.fresh);
    endif;
  else
    undefine m;
    m.state := state;
    if !isundefined(op.fresh) then
      m.kind := LinkSnpRespData;
      m.dirty := true;
      m.fresh := op.fresh;
      enqueue(s, VcDat, m);
    else
      m.kind := LinkSnpResp;
      enqueue(s, VcRsp, m);
    endif;
  endif;
end;

procedure startSnoop(s: Socket; l: Socket; kind: SnoopKind);
begin
  undefine snoop[s][l];
  snoop[s][l].kind := kind;
  if !isundefined(wbBuf[s][l].taken) & !wbBuf[s][l].taken then
    assert holders(s, l) = 0 "writeback buffer and cached copies together";
    snoop[s][l].dirty := true;
    snoop[s][l].fresh := wbBuf[s][l].fresh;
    wbBuf[s][l].taken := true;
    undefine wbBuf[s][l].fresh;
  endif;
  if kind = SnpShared then
    if socketState(s, l) = SocketO & holders(s, l) = 1 then
      for c: Cluster do for k: Core do
        if present(s, c, k, l) then sendSnoop(s, c, k, l, SnpShared); endif;
      endfor; endfor;
    endif;
  else
    for c: Cluster do for k: Core do
      if present(s, c, k, l) then sendSnoop(s, c, k, l, kind); endif;
    endfor; endfor;
  endif;
  if !pendingSnoops(s, l) then finishSnoop(s, l); endif;
end;

-- responses from cores

procedure engineResponse(s: Socket; c: Cluster; k: Core; l: Socket);
var m: UpMessage;
begin
  m := upChan[s][c][k][l];
  undefine upChan[s][c][k][l];

  if !isundefined(evict[s][l].cluster) then
    alias e: evict[s][l] do
      assert e.cluster = c & e.present[k] "eviction response from a core it did not snoop";
      assert m.kind != SnpRespFwded & m.state = Invalid "eviction response keeps the line";
      e.present[k] := false;
      if m.kind = SnpRespData & m.dirty then
        assert isundefined(e.fresh) "two dirty copies in an eviction";
        e.dirty := true;
        e.fresh := m.fresh;
      endif;
      if !pendingSnoops(s, l) then finishEviction(s, l); endif;
    endalias;

  elsif !isundefined(snoop[s][l].kind) then
    alias op: snoop[s][l] do
      assert m.kind != SnpRespFwded & present(s, c, k, l) "snoop response from a core not tracked";
      if m.state = Invalid then setPresent(s, c, k, l, false); endif;
      if m.kind = SnpRespData & m.dirty then
        assert isundefined(op.fresh) "two dirty copies in a home snoop";
        op.dirty := true;
        op.fresh := m.fresh;
      endif;
      if !pendingSnoops(s, l) then finishSnoop(s, l); endif;
    endalias;

  else
    alias t: trans[s][l] do
      assert !isundefined(t.kind) "snoop response without an operation";
      switch t.phase
      case Forwarding:
        assert m.kind = SnpRespFwded & c = t.cluster & k = t.target "unexpected forward response";
        if m.state = Invalid then setPresent(s, c, k, l, false); endif;
        if t.acked & !pendingSnoops(s, l) then endTransaction(s, l); endif;

      case Invalidating:
        assert m.kind != SnpRespFwded & m.state = Invalid & !(m.kind = SnpRespData & m.dirty)
               "unexpected invalidation response";
        setPresent(s, c, k, l, false);
        freeEmpty(s, l);
        if !pendingSnoops(s, l) then
          if isundefined(t.target) then grantDataless(s, l); else forwardUnique(s, l); endif;
        endif;

      case Collecting:
        assert m.kind != SnpRespFwded "unexpected forward response";
        if m.state = Invalid then setPresent(s, c, k, l, false); endif;
        if m.kind = SnpRespData then
          if m.dirty then
            assert isundefined(t.dirty) | !t.dirty "two dirty copies for one read";
            t.dirty := true;
            t.fresh := m.fresh;
          elsif isundefined(t.fresh) then
            t.dirty := false;
            t.fresh := m.fresh;
          endif;
        endif;
        freeEmpty(s, l);
        if !pendingSnoops(s, l) then
          assert !isundefined(t.fresh) "read served without data";
          if t.dirty then
            t.fill := Modified;
          elsif t.kind = ReadShared then
            t.fill := Shared;
          else
            t.fill := Exclusive;
          endif;
          deliverFill(s, l);
        endif;

      case Escalated, Granted:
        assert m.kind != SnpRespFwded & m.state = Invalid & !(m.kind = SnpRespData & m.dirty)
               "unexpected invalidation response";
        setPresent(s, c, k, l, false);
        freeEmpty(s, l);
        if t.phase = Granted & !pendingSnoops(s, l) then deliverFill(s, l); endif;

      else
        error "snoop response in a phase that sent no snoop";
      endswitch;
    endalias;
  endif;
end;

-- store bookkeeping

procedure markStale(l: Socket);
begin
  for s: Socket do for c: Cluster do for k: Core do
    if cache[s][c][k][l].state != Invalid then cache[s][c][k][l].fresh := false; endif;
    if !isundefined(downChan[s][c][k][l].fresh) then downChan[s][c][k][l].fresh := false; endif;
    if !isundefined(upChan[s][c][k][l].fresh) then upChan[s][c][k][l].fresh := false; endif;
    if !isundefined(wbChan[s][c][k][l].fresh) then wbChan[s][c][k][l].fresh := false; endif;
  endfor; endfor; endfor;
  for s: Socket do
    if !isundefined(trans[s][l].fresh) then trans[s][l].fresh := false; endif;
    if !isundefined(snoop[s][l].fresh) then snoop[s][l].fresh := false; endif;
    if !isundefined(evict[s][l].fresh) then evict[s][l].fresh := false; endif;
    if !isundefined(wbBuf[s][l].fresh) then wbBuf[s][l].fresh := false; endif;
  endfor;
  for a: Socket do for v: Channel do for i: Slot do
    if !isundefined(link[a][v][i].fresh) & lineOf(a, link[a][v][i].kind) = l then
      link[a][v][i].fresh := false;
    endif;
  endfor; endfor; endfor;
  memory[l] := false;
  if !isundefined(memWrite[l]) then memWrite[l] := false; endif;
end;

-- dirty copies of a line: exactly one, holding the latest value, unless memory has it
function dirtyOk(l: Socket): boolean;
var n: Count;
    stale: Count;
begin
  n := 0;
  stale := 0;
  for s: Socket do for c: Cluster do for k: Core do
    if cache[s][c][k][l].state = Modified then
      n := n + 1;
      if !cache[s][c][k][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(downChan[s][c][k][l].kind) & downChan[s][c][k][l].kind = Fill
       & downChan[s][c][k][l].state = Modified then
      n := n + 1;
      if !downChan[s][c][k][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(upChan[s][c][k][l].dirty) & upChan[s][c][k][l].dirty then
      n := n + 1;
      if !upChan[s][c][k][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(wbChan[s][c][k][l].cancelled) & !wbChan[s][c][k][l].cancelled then
      n := n + 1;
      if !wbChan[s][c][k][l].fresh then stale := stale + 1; endif;
    endif;
  endfor; endfor; endfor;
  for s: Socket do
    if !isundefined(trans[s][l].dirty) & trans[s][l].dirty then
      n := n + 1;
      if !trans[s][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(snoop[s][l].fresh) then
      n := n + 1;
      if !snoop[s][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(evict[s][l].fresh) then
      n := n + 1;
      if !evict[s][l].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(wbBuf[s][l].fresh) then
      n := n + 1;
      if !wbBuf[s][l].fresh then stale := stale + 1; endif;
    endif;
  endfor;
  for a: Socket do for i: Slot do
    if !isundefined(link[a][VcDat][i].kind) & link[a][VcDat][i].kind != LinkData
       & a != l
       & ((link[a][VcDat][i].kind = LinkSnpRespData & link[a][VcDat][i].dirty)
          | (link[a][VcDat][i].kind = LinkWbData & !link[a][VcDat][i].cancelled)) then
      n := n + 1;
      if !link[a][VcDat][i].fresh then stale := stale + 1; endif;
    endif;
  endfor; endfor;
  return stale = 0
         & (n = 1 | (n = 0 & (memory[l] | (!isundefined(memWrite[l]) & memWrite[l]))));
end;

-- core behaviour

procedure coreSnoop(s: Socket; c: Cluster; k: Core; l: Socket);
var m: SnoopMessage;
    state: CacheState;
begin
  m := snpChan[s][c][k][l];
  undefine snpChan[s][c][k][l];
  state := cache[s][c][k][l].state;
  assert state != Invalid "snoop to a core without the line";
  switch m.kind
  case SnpShared:
    if state = Modified then
      respondData(s, c, k, l, Invalid);
      dropCopy(s, c, k, l);
    else
      respondData(s, c, k, l, Shared);
      cache[s][c][k][l].state := Shared;
    endif;
  case SnpUnique:
    respondData(s, c, k, l, Invalid);
    dropCopy(s, c, k, l);
  case SnpInv:
    if state = Modified then
      respondData(s, c, k, l, Invalid);
    else
      respond(s, c, k, l, SnpResp, Invalid);
    endif;
    dropCopy(s, c, k, l);
  case SnpFwdShared:
    if state = Modified then
      sendFill(s, c, m.target, l, Modified, cache[s][c][k][l].fresh);
      respond(s, c, k, l, SnpRespFwded, Invalid);
      dropCopy(s, c, k, l);
    else
      sendFill(s, c, m.target, l, Shared, cache[s][c][k][l].fresh);
      respond(s, c, k, l, SnpRespFwded, Shared);
      cache[s][c][k][l].state := Shared;
    endif;
  case SnpFwdUnique:
    if state = Modified then
      sendFill(s, c, m.target, l, Modified, cache[s][c][k][l].fresh);
    else
      sendFill(s, c, m.target, l, Exclusive, cache[s][c][k][l].fresh);
    endif;
    respond(s, c, k, l, SnpRespFwded, Invalid);
    dropCopy(s, c, k, l);
  endswitch;
end;

-- the core's CompAck reaches the slice at once
procedure engineAck(s: Socket; c: Cluster; k: Core; l: Socket);
begin
  alias t: trans[s][l] do
    assert !isundefined(t.kind) & t.cluster = c & t.core = k
           & (t.phase = Acking | t.phase = Forwarding) "unexpected CompAck";
    if t.phase = Forwarding then
      t.acked := true;
      if !pendingSnoops(s, l) then endTransaction(s, l); endif;
    else
      endTransaction(s, l);
    endif;
  endalias;
end;

procedure coreDown(s: Socket; c: Cluster; k: Core; l: Socket);
var m: DownMessage;
    state: CacheState;
begin
  m := downChan[s][c][k][l];
  undefine downChan[s][c][k][l];
  alias r: open[s][c][k] do
    assert !isundefined(r.kind) & r.line = l "response without a request";
    switch m.kind
    case Fill:
      assert r.kind = ReadShared | r.kind = ReadUnique "fill without a read";
      cache[s][c][k][l].state := m.state;
      cache[s][c][k][l].fresh := m.fresh;
      undefine r;
      engineAck(s, c, k, l);
    case Comp:
      if r.kind = Evict then
        dropCopy(s, c, k, l);
        undefine r;
      else
        assert r.kind = ReadUnique & cache[s][c][k][l].state = Shared
               "dataless grant to a core without the line";
        cache[s][c][k][l].state := Exclusive;
        undefine r;
        engineAck(s, c, k, l);
      endif;
    case WbGo:
      assert r.kind = WriteBack "WbGo without a writeback";
      state := cache[s][c][k][l].state;
      assert state = Modified | state = Invalid "writeback of a line that was downgraded";
      undefine wbChan[s][c][k][l];
      wbChan[s][c][k][l].cancelled := state = Invalid;
      if state = Modified then wbChan[s][c][k][l].fresh := cache[s][c][k][l].fresh; endif;
      dropCopy(s, c, k, l);
      undefine r;
    endswitch;
  endalias;
end;

ruleset s: Socket; c: Cluster; k: Core; l: Socket do

  rule "core ReadShared"
    !draining & isundefined(open[s][c][k].kind) & cache[s][c][k][l].state = Invalid
    & active() < ACTIVE_LIMIT
  ==>
  begin
    open[s][c][k].kind := ReadShared;
    open[s][c][k].line := l;
    reqChan[s][c][k] := open[s][c][k];
  endrule;

  rule "core ReadUnique"
    !draining & isundefined(open[s][c][k].kind)
    & (cache[s][c][k][l].state = Invalid | cache[s][c][k][l].state = Shared)
    & active() < ACTIVE_LIMIT
  ==>
  begin
    open[s][c][k].kind := ReadUnique;
    open[s][c][k].line := l;
    reqChan[s][c][k] := open[s][c][k];
  endrule;

  rule "core WriteBack"
    !draining & isundefined(open[s][c][k].kind) & cache[s][c][k][l].state = Modified
    & active() < ACTIVE_LIMIT
  ==>
  begin
    open[s][c][k].kind := WriteBack;
    open[s][c][k].line := l;
    reqChan[s][c][k] := open[s][c][k];
  endrule;

  rule "core Evict"
    !draining & isundefined(open[s][c][k].kind)
    & (cache[s][c][k][l].state = Shared | cache[s][c][k][l].state = Exclusive)
    & active() < ACTIVE_LIMIT
  ==>
  begin
    open[s][c][k].kind := Evict;
    open[s][c][k].line := l;
    reqChan[s][c][k] := open[s][c][k];
  endrule;

  -- a store is a read-modify-write of part of the line
  rule "core store"
    cache[s][c][k][l].state = Exclusive
    & !(!isundefined(open[s][c][k].kind) & open[s][c][k].line = l)
  ==>
  begin
    assert cache[s][c][k][l].fresh "store merged into stale data";
    markStale(l);
    cache[s][c][k][l].state := Modified;
    cache[s][c][k][l].fresh := true;
  endrule;

  rule "core snoop"
    !isundefined(snpChan[s][c][k][l].kind)
  ==>
  begin
    coreSnoop(s, c, k, l);
  endrule;

  rule "core response"
    !isundefined(downChan[s][c][k][l].kind)
  ==>
  begin
    coreDown(s, c, k, l);
  endrule;

  rule "engine snoop response"
    !isundefined(upChan[s][c][k][l].kind)
  ==>
  begin
    engineResponse(s, c, k, l);
  endrule;

  rule "engine writeback data"
    !isundefined(wbChan[s][c][k][l].cancelled)
  ==>
  var m: WbDataMessage;
  begin
    m := wbChan[s][c][k][l];
    undefine wbChan[s][c][k][l];
    alias t: trans[s][l] do
      assert !isundefined(t.kind) & t.kind = WriteBack & t.cluster = c & t.core = k
             & t.phase = WaitingData "unexpected writeback data";
      if t.live then
        assert !m.cancelled "writeback data cancelled while the core was tracked";
        assert isundefined(wbBuf[s][l].taken) "writeback buffer already holds the line";
        wbBuf[s][l].fresh := m.fresh;
        wbBuf[s][l].taken := false;
        if l != s then send(s, VcReq, LinkWriteBack); endif;
      else
        assert m.cancelled "writeback data after a snoop had taken the line";
      endif;
      undefine t;
    endalias;
  endrule;

endruleset;

ruleset s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core do
  rule "engine lookup"
    !isundefined(reqChan[s][c][k].kind) & lineIdle(s, reqChan[s][c][k].line)
    & acceptable(s, c, k, hc, hk)
  ==>
  begin
    lookup(s, c, k, hc, hk);
  endrule;
endruleset;

ruleset s: Socket; l: Socket do
  rule "engine home snoop"
    snoopWaiting(s, l) & passable(s, l)
  ==>
  var kind: SnoopKind;
  begin
    if l = s then
      kind := homeSnp[l];
      undefine homeSnp[l];
    else
      switch link[l][VcSnp][0].kind
      case LinkSnpShared: kind := SnpShared;
      case LinkSnpUnique: kind := SnpUnique;
      case LinkSnpInv: kind := SnpInv;
      else error "request on the snoop channel";
      endswitch;
      dequeue(l, VcSnp);
    endif;
    startSnoop(s, l, kind);
  endrule;
endruleset;

-- link delivery, by sender

ruleset a: Socket do

  rule "link response"
    !isundefined(link[a][VcRsp][0].kind)
  ==>
  var m: Message;
      b: Socket;
      d: Message;
  begin
    m := link[a][VcRsp][0];
    dequeue(a, VcRsp);
    b := other(a);
    switch m.kind
    case LinkWbGo:
      alias w: wbBuf[b][a] do
        assert !isundefined(w.taken) "WbGo without a socket writeback";
        undefine d;
        d.kind := LinkWbData;
        d.cancelled := w.taken;
        if !w.taken then d.fresh := w.fresh; endif;
        enqueue(b, VcDat, d);
        undefine w;
      endalias;
    case LinkCompAck:
      homeAckArrived(b, true);
    case LinkSnpResp:
      homeRemoteSnoopDone(b, m.state, false, false);
    else
      error "unexpected message on the response channel";
    endswitch;
  endrule;

  rule "link data"
    !isundefined(link[a][VcDat][0].kind)
  ==>
  var m: Message;
      b: Socket;
  begin
    m := link[a][VcDat][0];
    dequeue(a, VcDat);
    b := other(a);
    switch m.kind
    case LinkData:
      grantArrived(b, a, m.state, m.fresh);
    case LinkSnpRespData:
      homeRemoteSnoopDone(b, m.state, true, m.fresh);
    case LinkWbData:
      assert !isundefined(home[b].kind) & home[b].kind = RemoteWriteBack
             & home[b].phase = HomeWaitData "unexpected writeback data at the home";
      if dir[b] = DirOwned then
        assert !m.cancelled "owner's writeback data cancelled";
        writeMemory(b, m.fresh);
        dir[b] := DirNone;
      else
        assert m.cancelled "live writeback data from a socket that is not the owner";
      endif;
      homeFinish(b);
    else
      error "unexpected message on the data channel";
    endswitch;
  endrule;

  rule "home remote request"
    !isundefined(link[a][VcReq][0].kind) & isundefined(home[other(a)].kind)
  ==>
  var m: Message;
      l: Socket;
  begin
    m := link[a][VcReq][0];
    dequeue(a, VcReq);
    l := other(a);
    switch m.kind
    case RdShared:
      assert dir[l] = DirNone "read from a socket the directory lists";
      home[l].kind := RemoteRead;
      home[l].phase := HomeSnooping;
      assert isundefined(homeSnp[l]) "two local snoops";
      homeSnp[l] := SnpShared;
    case RdUnique:
      assert dir[l] != DirOwned "unique read from the owner";
      home[l].kind := RemoteUnique;
      home[l].phase := HomeSnooping;
      assert isundefined(homeSnp[l]) "two local snoops";
      homeSnp[l] := SnpUnique;
    case LinkWriteBack:
      home[l].kind := RemoteWriteBack;
      home[l].phase := HomeWaitData;
      send(l, VcRsp, LinkWbGo);
    case LinkEvict:
      dir[l] := DirNone;
    else
      error "unexpected message on the request channel";
    endswitch;
  endrule;

endruleset;

-- home side, by line

ruleset l: Socket do

  -- a local writeback reached the home before any later local request of its line
  rule "home local request"
    !isundefined(homeEsc[l]) & isundefined(home[l].kind) & isundefined(wbBuf[l][l].taken)
  ==>
  var kind: RequestKind;
  begin
    kind := homeEsc[l];
    undefine homeEsc[l];
    home[l].phase := HomeSnooping;
    if kind = ReadShared then
      home[l].kind := LocalRead;
      switch dir[l]
      case DirOwned: send(l, VcSnp, LinkSnpShared);
      case DirShared: homeLocalGrant(l, SocketS, memory[l]);
      case DirNone: homeLocalGrant(l, SocketO, memory[l]);
      endswitch;
    else
      home[l].kind := LocalUnique;
      switch dir[l]
      case DirOwned: send(l, VcSnp, LinkSnpUnique);
      case DirShared: send(l, VcSnp, LinkSnpInv);
      case DirNone: homeLocalGrant(l, SocketO, memory[l]);
      endswitch;
    endif;
  endrule;

  rule "home local writeback"
    !isundefined(wbBuf[l][l].taken) & isundefined(home[l].kind)
  ==>
  begin
    if !wbBuf[l][l].taken then
      assert dir[l] = DirNone "local writeback while a remote socket holds the line";
      home[l].kind := LocalWriteBack;
      home[l].phase := HomeWaitMemory;
      writeMemory(l, wbBuf[l][l].fresh);
    endif;
    undefine wbBuf[l][l];
  endrule;

  -- a capacity eviction, taken while the other socket works on the line
  rule "home directory eviction"
    !draining & dir[l] != DirNone & isundefined(home[l].kind) & active() < ACTIVE_LIMIT
    & !isundefined(trans[other(l)][l].kind)
  ==>
  begin
    home[l].kind := DirectoryEvict;
    home[l].phase := HomeSnooping;
    send(l, VcSnp, LinkSnpInv);
  endrule;

  -- the write response retires a tracker that waits only for it
  rule "memory write response"
    !isundefined(memWrite[l])
  ==>
  begin
    memory[l] := memWrite[l];
    undefine memWrite[l];
    if !isundefined(home[l].kind) & home[l].phase = HomeWaitMemory then
      undefine home[l];
    endif;
  endrule;

endruleset;

-- startstate

startstate "reset"
begin
  for s: Socket do
    for c: Cluster do
      for k: Core do
        for l: Socket do
          undefine cache[s][c][k][l];
          cache[s][c][k][l].state := Invalid;
        endfor;
      endfor;
    endfor;
    memory[s] := true;
    dir[s] := DirNone;
  endfor;
  undefine open;
  undefine reqChan;
  undefine snpChan;
  undefine downChan;
  undefine upChan;
  undefine wbChan;
  undefine filter;
  undefine trans;
  undefine snoop;
  undefine evict;
  undefine wbBuf;
  undefine link;
  undefine homeEsc;
  undefine homeSnp;
  undefine home;
  undefine memWrite;
  draining := false;
endstartstate;

-- properties

function quiet(): boolean;
begin
  return (forall s: Socket do forall c: Cluster do forall k: Core do
            isundefined(open[s][c][k].kind) & isundefined(reqChan[s][c][k].kind)
            & forall l: Socket do
                isundefined(snpChan[s][c][k][l].kind) & isundefined(downChan[s][c][k][l].kind)
                & isundefined(upChan[s][c][k][l].kind)
                & isundefined(wbChan[s][c][k][l].cancelled)
              endforall
          endforall endforall endforall)
       & (forall s: Socket do forall l: Socket do
            lineIdle(s, l) & isundefined(wbBuf[s][l].taken)
          endforall endforall)
       & (forall a: Socket do forall v: Channel do isundefined(link[a][v][0].kind) endforall endforall)
       & (forall l: Socket do
            isundefined(home[l].kind) & isundefined(homeEsc[l]) & isundefined(homeSnp[l])
            & isundefined(memWrite[l])
          endforall);
end;

function ownsInSocket(s: Socket; l: Socket): boolean;
begin
  return (exists c: Cluster do
            wayOf(s, c, l) != 0 & filter[s][c][wayOf(s, c, l)].state = SocketO
          endexists)
         | (!isundefined(evict[s][l].cluster) & evict[s][l].state = SocketO);
end;

function agrees(s: Socket; l: Socket): boolean;
var seen: boolean;
    state: SocketState;
    w: WayIndex;
begin
  seen := false;
  for c: Cluster do
    w := wayOf(s, c, l);
    if w != 0 then
      if seen & filter[s][c][w].state != state then return false; endif;
      seen := true;
      state := filter[s][c][w].state;
    endif;
  endfor;
  return true;
end;

-- one pass over every copy of each line, with one message per property
function coherent(): boolean;
var readers: Count;
    writers: Count;
    holding: boolean;
    w: WayIndex;
begin
  for l: Socket do
    readers := 0;
    writers := 0;
    for s: Socket do
      holding := false;
      for c: Cluster do
        w := wayOf(s, c, l);
        for k: Core do
          if holds(s, c, k, l) then
            readers := readers + 1;
            holding := true;
            assert cache[s][c][k][l].fresh "every readable copy holds the latest value";
            assert (w != 0 & filter[s][c][w].present[k])
                   | (!isundefined(evict[s][l].cluster) & evict[s][l].cluster = c
                      & evict[s][l].present[k])
                   "every cached copy is covered by its snoop filter";
            if cache[s][c][k][l].state = Exclusive | cache[s][c][k][l].state = Modified then
              writers := writers + 1;
              assert ownsInSocket(s, l) "E and M only in a socket that holds O";
            endif;
          endif;
          if w != 0 & filter[s][c][w].present[k] then
            assert cache[s][c][k][l].state != Invalid
                   | !isundefined(upChan[s][c][k][l].kind)
                   | (!isundefined(trans[s][l].kind) & trans[s][l].cluster = c
                      & trans[s][l].core = k
                      & (trans[s][l].phase = Forwarding | trans[s][l].phase = Acking))
                   "every presence bit names a copy, a response in flight or a fill in progress";
          endif;
        endfor;
      endfor;
      assert agrees(s, l) "socket-level state agrees across the snoop filters";
      if s != l then
        assert !holding | dir[l] != DirNone "every remote socket holding a line is in the directory";
        assert !(ownsInSocket(s, l) | (!isundefined(wbBuf[s][l].taken) & !wbBuf[s][l].taken))
               | dir[l] = DirOwned "a remote owner is the directory's owner";
      else
        assert !ownsInSocket(l, l) | dir[l] = DirNone
               "the home holds O only while no remote socket holds the line";
      endif;
    endfor;
    assert writers = 0 | readers = 1 "single writer or multiple readers";
    assert dirtyOk(l) "dirty data has one holder and the latest value is never lost";
  endfor;
  return true;
end;

invariant "coherence" coherent();

-- requests stop at any time and resume only once nothing is in flight, so a
-- transaction that cannot finish without later requests leaves a state in which
-- no rule is enabled, which the deadlock check reports
rule "requests stop"
  !draining
==>
begin
  draining := true;
endrule;

rule "requests resume"
  draining & quiet()
==>
begin
  draining := false;
endrule;
