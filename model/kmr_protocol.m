const
  CLUSTERS: 2;
  CORES: 2;
  DEPTH: 3;
  ACTIVE_LIMIT: 2;
  HOME: 0;
  REMOTE: 1;

type
  -- one line, homed at socket HOME
  Socket: 0..1;
  Cluster: scalarset(CLUSTERS);
  Core: scalarset(CORES);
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
  Phase: enum {Invalidating, Forwarding, Collecting, Retrying, Acking, Escalated, Granted,
               WaitingData};
  HomeKind: enum {RemoteRead, RemoteUnique, RemoteWriteBack, LocalRead, LocalUnique,
                  LocalWriteBack, DirectoryEvict};
  HomePhase: enum {HomeSnooping, HomeWaitData, HomeWaitAck, HomeWaitMemory};
  KeepKind: enum {KeepLine, KeepPass, KeepDrop};

  -- fresh is the data value: the latest version or an older one
  Copy: record
    state: CacheState;
    fresh: boolean;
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

  -- an undefined state is a free way
  Entry: record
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
    keep: KeepKind;
  end;

  SnoopOp: record
    kind: SnoopKind;
    fresh: boolean;
  end;

  Eviction: record
    cluster: Cluster;
    present: array[Core] of boolean;
    state: SocketState;
    fresh: boolean;
  end;

  Buffer: record
    fresh: boolean;
    taken: boolean;
  end;

  KeptLine: record
    fresh: boolean;
    dirty: boolean;
    owned: boolean;
  end;

  Message: record
    kind: LinkKind;
    state: SocketState;
    fresh: boolean;
    cancelled: boolean;
  end;

  HomeOp: record
    kind: HomeKind;
    phase: HomePhase;
  end;


var
  -- cores
  cache: array[Socket] of array[Cluster] of array[Core] of Copy;
  open: array[Socket] of array[Cluster] of array[Core] of RequestKind;

  -- cluster port channels
  reqChan: array[Socket] of array[Cluster] of array[Core] of RequestKind;
  snpChan: array[Socket] of array[Cluster] of array[Core] of SnoopMessage;
  downChan: array[Socket] of array[Cluster] of array[Core] of DownMessage;
  upChan: array[Socket] of array[Cluster] of array[Core] of UpMessage;
  wbChan: array[Socket] of array[Cluster] of array[Core] of WbDataMessage;

  -- engine slice
  filter: array[Socket] of array[Cluster] of Entry;
  trans: array[Socket] of Transaction;
  snoop: array[Socket] of SnoopOp;
  evict: array[Socket] of Eviction;
  wbBuf: array[Socket] of Buffer;
  kept: array[Socket] of KeptLine;

  -- socket link, indexed by sender
  link: array[Socket] of array[Channel] of array[Slot] of Message;

  -- home
  homeEsc: RequestKind;
  homeSnp: SnoopKind;
  home: HomeOp;
  dir: DirState;
  memory: boolean;
  memWrite: boolean;
  draining: boolean;

-- lookups

function other(s: Socket): Socket;
begin
  if s = HOME then return REMOTE; else return HOME; endif;
end;

function hasEntry(s: Socket; c: Cluster): boolean;
begin
  return !isundefined(filter[s][c].state);
end;

function present(s: Socket; c: Cluster; k: Core): boolean;
begin
  return hasEntry(s, c) & filter[s][c].present[k];
end;

function clusterHolders(s: Socket; c: Cluster): Count;
var n: Count;
begin
  n := 0;
  for k: Core do
    if present(s, c, k) then n := n + 1; endif;
  endfor;
  return n;
end;

function holders(s: Socket): Count;
var n: Count;
begin
  n := 0;
  for c: Cluster do
    n := n + clusterHolders(s, c);
  endfor;
  return n;
end;

function socketState(s: Socket): SocketState;
begin
  for c: Cluster do
    if hasEntry(s, c) then return filter[s][c].state; endif;
  endfor;
  return SocketI;
end;

function pendingSnoops(s: Socket): boolean;
begin
  return exists c: Cluster do exists k: Core do
           !isundefined(snpChan[s][c][k].kind) | !isundefined(upChan[s][c][k].kind)
         endexists endexists;
end;

function lineIdle(s: Socket): boolean;
begin
  return isundefined(trans[s].kind) & isundefined(snoop[s].kind)
         & isundefined(evict[s].cluster);
end;

function queued(s: Socket): boolean;
begin
  return exists c: Cluster do exists k: Core do !isundefined(reqChan[s][c][k]) endexists endexists;
end;

-- the request that owns an empty entry while it waits for its fill
function keeps(s: Socket; c: Cluster): boolean;
begin
  return !isundefined(trans[s].kind)
         & (trans[s].kind = ReadShared | trans[s].kind = ReadUnique)
         & trans[s].cluster = c;
end;

function remoteReadWaiting(): boolean;
begin
  return exists i: Slot do
           !isundefined(link[REMOTE][VcReq][i].kind)
           & (link[REMOTE][VcReq][i].kind = RdShared | link[REMOTE][VcReq][i].kind = RdUnique)
         endexists;
end;

-- operations in flight anywhere: core requests, the tails of engine transactions
-- after their core has finished, evictions, writebacks, posted socket Evicts and
-- home tracker transactions, which count again beside the request they serve
function active(): Count;
var n: Count;
begin
  n := 0;
  for s: Socket do
    for c: Cluster do for k: Core do
      if !isundefined(open[s][c][k]) then n := n + 1; endif;
    endfor; endfor;
    if !isundefined(trans[s].kind)
       & (isundefined(open[s][trans[s].cluster][trans[s].core])
          | !isundefined(reqChan[s][trans[s].cluster][trans[s].core])) then
      n := n + 1;
    endif;
    if !isundefined(evict[s].cluster) then n := n + 1; endif;
    if !isundefined(wbBuf[s].taken) then n := n + 1; endif;
  endfor;
  if !isundefined(home.kind) then n := n + 1; endif;
  for i: Slot do
    if !isundefined(link[REMOTE][VcReq][i].kind) & link[REMOTE][VcReq][i].kind = LinkEvict then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function releasing(s: Socket; c: Cluster; k: Core): boolean;
begin
  return !isundefined(downChan[s][c][k].kind)
         & (downChan[s][c][k].kind = WbGo
            | (downChan[s][c][k].kind = Comp & open[s][c][k] = Evict));
end;

function holds(s: Socket; c: Cluster; k: Core): boolean;
begin
  return cache[s][c][k].state != Invalid & !releasing(s, c, k);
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

procedure sendSnoop(s: Socket; c: Cluster; k: Core; kind: SnoopKind);
begin
  assert isundefined(snpChan[s][c][k].kind) "two snoops for one line at one core";
  undefine snpChan[s][c][k];
  snpChan[s][c][k].kind := kind;
end;

procedure sendForward(s: Socket; c: Cluster; k: Core; kind: SnoopKind; requester: Core);
begin
  sendSnoop(s, c, k, kind);
  snpChan[s][c][k].target := requester;
end;

procedure sendDown(s: Socket; c: Cluster; k: Core; kind: DownKind);
begin
  assert isundefined(downChan[s][c][k].kind) "two responses for one line at one core";
  undefine downChan[s][c][k];
  downChan[s][c][k].kind := kind;
end;

procedure sendFill(s: Socket; c: Cluster; k: Core; state: CacheState; fresh: boolean);
begin
  sendDown(s, c, k, Fill);
  downChan[s][c][k].state := state;
  downChan[s][c][k].fresh := fresh;
end;

procedure respond(s: Socket; c: Cluster; k: Core; kind: UpKind; state: CacheState);
begin
  assert isundefined(upChan[s][c][k].kind) "two snoop responses for one line at one core";
  undefine upChan[s][c][k];
  upChan[s][c][k].kind := kind;
  upChan[s][c][k].state := state;
end;

procedure respondData(s: Socket; c: Cluster; k: Core; state: CacheState);
begin
  respond(s, c, k, SnpRespData, state);
  upChan[s][c][k].dirty := cache[s][c][k].state = Modified;
  upChan[s][c][k].fresh := cache[s][c][k].fresh;
end;

procedure dropCopy(s: Socket; c: Cluster; k: Core);
begin
  undefine cache[s][c][k];
  cache[s][c][k].state := Invalid;
end;

-- snoop filter updates

procedure setPresent(s: Socket; c: Cluster; k: Core; value: boolean);
begin
  assert hasEntry(s, c) "presence update without an entry";
  filter[s][c].present[k] := value;
end;

procedure freeEmpty(s: Socket);
begin
  for c: Cluster do
    if hasEntry(s, c) & !keeps(s, c)
       & !(exists k: Core do filter[s][c].present[k] endexists) then
      undefine filter[s][c];
    endif;
  endfor;
end;

procedure setSocketState(s: Socket; state: SocketState);
begin
  for c: Cluster do
    if hasEntry(s, c) then filter[s][c].state := state; endif;
  endfor;
end;

function keptDirty(s: Socket): boolean;
begin
  return !isundefined(kept[s].fresh) & kept[s].dirty;
end;

-- the kept line after an operation of the line has ended; a dirty one stays until a read or a
-- home snoop takes it
procedure operationEnded(s: Socket);
begin
  if !queued(s) & !keptDirty(s) then undefine kept[s]; endif;
end;

-- the way goes to a line of another set, so the entry is gone at once
procedure startEviction(s: Socket; c: Cluster);
begin
  assert lineIdle(s) "victim with an active transaction";
  undefine evict[s];
  evict[s].cluster := c;
  evict[s].present := filter[s][c].present;
  evict[s].state := filter[s][c].state;
  for k: Core do
    if filter[s][c].present[k] then sendSnoop(s, c, k, SnpInv); endif;
  endfor;
  undefine filter[s][c];
  assert pendingSnoops(s) "victim entry without holders";
end;

procedure finishEviction(s: Socket);
var e: Eviction;
begin
  e := evict[s];
  undefine evict[s];
  if holders(s) = 0 then
    if !isundefined(e.fresh) then
      assert isundefined(wbBuf[s].taken) "writeback buffer already holds the line";
      wbBuf[s].fresh := e.fresh;
      wbBuf[s].taken := false;
      if s != HOME then send(s, VcReq, LinkWriteBack); endif;
    elsif s != HOME then
      send(s, VcReq, LinkEvict);
    endif;
  else
    assert isundefined(e.fresh) "evicted dirty copy while other copies remain";
  endif;
  if !isundefined(e.fresh) then
    assert !keptDirty(s) "dirty kept line beside an evicted dirty copy";
    undefine kept[s];
  endif;
  operationEnded(s);
end;

procedure allocate(s: Socket; c: Cluster);
var state: SocketState;
begin
  if !hasEntry(s, c) then
    state := socketState(s);
    filter[s][c].state := state;
    for k: Core do filter[s][c].present[k] := false; endfor;
  endif;
end;

-- invalidate every holder except one core
procedure invalidateOthers(s: Socket; c: Cluster; k: Core);
begin
  for x: Cluster do for y: Core do
    if present(s, x, y) & !(x = c & y = k) then sendSnoop(s, x, y, SnpInv); endif;
  endfor; endfor;
end;

-- engine transactions

procedure deliverFill(s: Socket);
begin
  alias t: trans[s] do
    if t.dirty then
      t.keep := KeepDrop;
    else
      t.keep := KeepLine;
    endif;
    setPresent(s, t.cluster, t.core, true);
    sendFill(s, t.cluster, t.core, t.fill, t.fresh);
    undefine t.fill;
    undefine t.fresh;
    undefine t.dirty;
    t.phase := Acking;
  endalias;
end;

procedure grantArrived(s: Socket; state: SocketState; fresh: boolean);
begin
  alias t: trans[s] do
    assert !isundefined(t.kind) & t.phase = Escalated "grant without an escalated request";
    setSocketState(s, state);
    if t.kind = ReadShared then
      if state = SocketO then t.fill := Exclusive; else t.fill := Shared; endif;
    else
      assert state = SocketO "unique request granted shared";
      t.fill := Exclusive;
    endif;
    t.fresh := fresh;
    t.dirty := false;
    if pendingSnoops(s) then
      t.phase := Granted;
    else
      deliverFill(s);
    endif;
  endalias;
end;

-- home tracker

procedure writeMemory(fresh: boolean);
begin
  assert isundefined(memWrite) "two memory writes of one line";
  memWrite := fresh;
end;

procedure homeFinish();
begin
  if isundefined(memWrite) then
    undefine home;
  else
    home.phase := HomeWaitMemory;
  endif;
end;

-- a local grant reaches the slice at once
procedure homeLocalGrant(state: SocketState; fresh: boolean);
begin
  home.phase := HomeWaitAck;
  grantArrived(HOME, state, fresh);
end;

procedure homeRemoteGrant(state: SocketState; fresh: boolean);
var m: Message;
begin
  undefine m;
  m.kind := LinkData;
  m.state := state;
  m.fresh := fresh;
  enqueue(HOME, VcDat, m);
  home.phase := HomeWaitAck;
end;

-- answer from the remote socket to a home snoop
procedure homeRemoteSnoopDone(state: SocketState; dirty: boolean; fresh: boolean);
var data: boolean;
begin
  assert !isundefined(home.kind) & home.phase = HomeSnooping
         & (home.kind = LocalRead | home.kind = LocalUnique | home.kind = DirectoryEvict)
         "unexpected snoop response at the home";
  if dirty then
    data := fresh;
    writeMemory(fresh);
  else
    data := memory;
  endif;
  switch home.kind
  case LocalRead:
    if state = SocketS then
      dir := DirShared;
      homeLocalGrant(SocketS, data);
    else
      dir := DirNone;
      homeLocalGrant(SocketO, data);
    endif;
  case LocalUnique:
    assert state = SocketI "remote copy survived an invalidation";
    dir := DirNone;
    homeLocalGrant(SocketO, data);
  case DirectoryEvict:
    assert state = SocketI "remote copy survived a back-invalidation";
    dir := DirNone;
    homeFinish();
  endswitch;
end;

-- answer from the home socket's own clusters to a remote request
procedure homeLocalSnoopDone(state: SocketState; dirty: boolean; fresh: boolean);
var data: boolean;
begin
  assert !isundefined(home.kind) & home.phase = HomeSnooping
         & (home.kind = RemoteRead | home.kind = RemoteUnique)
         "unexpected local snoop response";
  if dirty then
    data := fresh;
    writeMemory(fresh);
  else
    data := memory;
  endif;
  if home.kind = RemoteRead & state = SocketS then
    dir := DirShared;
    homeRemoteGrant(SocketS, data);
  else
    assert home.kind = RemoteRead | state = SocketI "local copy survived an invalidation";
    dir := DirOwned;
    homeRemoteGrant(SocketO, data);
  endif;
end;

procedure homeAckArrived(remote: boolean);
begin
  assert !isundefined(home.kind) & home.phase = HomeWaitAck "unexpected CompAck";
  if remote then
    assert home.kind = RemoteRead | home.kind = RemoteUnique "CompAck from the wrong side";
  else
    assert home.kind = LocalRead | home.kind = LocalUnique "CompAck from the wrong side";
  endif;
  homeFinish();
end;

-- a ReadShared with requests queued behind it asks for ownership
procedure escalate(s: Socket; kind: RequestKind);
var unique: boolean;
begin
  assert kind = ReadUnique
         | !(exists c: Cluster do exists k: Core do holds(s, c, k) endexists endexists)
         "ReadShared escalated while the socket holds a copy";
  trans[s].phase := Escalated;
  trans[s].escalated := true;
  if holders(s) = 0 then setSocketState(s, SocketI); endif;
  unique := kind = ReadUnique | queued(s);
  if s = HOME then
    assert isundefined(homeEsc) "two escalations of one home line";
    if unique then homeEsc := ReadUnique; else homeEsc := ReadShared; endif;
  elsif unique then
    send(s, VcReq, RdUnique);
  else
    send(s, VcReq, RdShared);
  endif;
end;

procedure forwardUnique(s: Socket);
begin
  alias t: trans[s] do
    setPresent(s, t.cluster, t.core, true);
    sendForward(s, t.cluster, t.target, SnpFwdUnique, t.core);
    t.acked := false;
    t.phase := Forwarding;
  endalias;
end;

procedure grantDataless(s: Socket);
begin
  alias t: trans[s] do
    sendDown(s, t.cluster, t.core, Comp);
    downChan[s][t.cluster][t.core].state := Exclusive;
    t.phase := Acking;
  endalias;
end;

procedure endTransaction(s: Socket);
var keep: KeepKind;
    fresh: boolean;
    owned: boolean;
begin
  if trans[s].escalated then
    if s = HOME then
      homeAckArrived(false);
    else
      send(s, VcRsp, LinkCompAck);
    endif;
  endif;
  if isundefined(trans[s].keep) then
    keep := KeepPass;
  else
    keep := trans[s].keep;
  endif;
  if keep = KeepLine then fresh := cache[s][trans[s].cluster][trans[s].core].fresh; endif;
  owned := socketState(s) = SocketO;
  undefine trans[s];
  freeEmpty(s);
  if keep = KeepDrop then
    assert !keptDirty(s) "dirty kept line beside a read of dirty data";
    undefine kept[s];
  elsif keep = KeepLine & queued(s) then
    assert !keptDirty(s) "dirty kept line beside a read that keeps its line";
    undefine kept[s];
    kept[s].fresh := fresh;
    kept[s].dirty := false;
    kept[s].owned := owned;
  else
    operationEnded(s);
  endif;
end;

-- A read of the home's line that finds no holder is filled from the kept line when its right
-- allows, a dirty kept line in M and a clean one in E under O or in S.
function keptServes(s: Socket; r: RequestKind): boolean;
begin
  return s = HOME & !isundefined(kept[s].fresh)
         & (r = ReadShared | kept[s].dirty | kept[s].owned);
end;

procedure takeKept(s: Socket);
begin
  alias t: trans[s] do
    assert holders(s) = 0 "fill from the kept line beside a holder";
    assert kept[s].fresh "a kept line holds the latest value when it fills a read";
    allocate(s, t.cluster);
    if kept[s].dirty | kept[s].owned then
      setSocketState(s, SocketO);
    else
      setSocketState(s, SocketS);
    endif;
    setPresent(s, t.cluster, t.core, true);
    if kept[s].dirty then
      sendFill(s, t.cluster, t.core, Modified, kept[s].fresh);
      undefine kept[s];
    elsif t.kind = ReadUnique | kept[s].owned then
      sendFill(s, t.cluster, t.core, Exclusive, kept[s].fresh);
    else
      sendFill(s, t.cluster, t.core, Shared, kept[s].fresh);
    endif;
    t.keep := KeepPass;
    t.phase := Acking;
  endalias;
end;

-- the read decision, also taken again when a holder answers as a core in I
procedure decideRead(s: Socket; hc: Cluster; hk: Core);
var c: Cluster;
    k: Core;
begin
  c := trans[s].cluster;
  k := trans[s].core;
  if trans[s].kind = ReadShared then
    if clusterHolders(s, c) > 0 then
      setPresent(s, c, k, true);
      sendForward(s, c, hk, SnpFwdShared, k);
      trans[s].target := hk;
      trans[s].acked := false;
      trans[s].phase := Forwarding;
    elsif holders(s) > 0 then
      allocate(s, c);
      sendSnoop(s, hc, hk, SnpShared);
      trans[s].phase := Collecting;
    elsif keptServes(s, ReadShared) then
      takeKept(s);
    else
      allocate(s, c);
      escalate(s, ReadShared);
    endif;

  elsif socketState(s) = SocketO & holders(s) > 0 then
    if present(s, c, k) then
      invalidateOthers(s, c, k);
      trans[s].phase := Invalidating;
      if !pendingSnoops(s) then grantDataless(s); endif;
    elsif clusterHolders(s, c) > 0 then
      invalidateOthers(s, c, hk);
      trans[s].target := hk;
      trans[s].phase := Invalidating;
      if !pendingSnoops(s) then forwardUnique(s); endif;
    else
      allocate(s, c);
      invalidateOthers(s, hc, hk);
      sendSnoop(s, hc, hk, SnpUnique);
      trans[s].phase := Collecting;
    endif;

  elsif holders(s) = 0 & keptServes(s, ReadUnique) then
    takeKept(s);

  else
    allocate(s, c);
    invalidateOthers(s, c, k);
    escalate(s, ReadUnique);
  endif;
end;

-- a forward or data snoop that found no copy, served from the line that an earlier read kept
procedure fillFromKept(s: Socket);
begin
  alias t: trans[s] do
    assert !isundefined(kept[s].fresh) "fill from a kept line that is gone";
    assert !kept[s].dirty "fill after a forward from a dirty kept line";
    assert kept[s].fresh "a kept line holds the latest value when it fills a read";
    setPresent(s, t.cluster, t.core, true);
    if t.kind = ReadShared then
      sendFill(s, t.cluster, t.core, Shared, kept[s].fresh);
    else
      sendFill(s, t.cluster, t.core, Exclusive, kept[s].fresh);
    endif;
    t.phase := Acking;
  endalias;
end;

-- a forward or data snoop that found no copy: the read starts over from the holders left
procedure retryRead(s: Socket);
begin
  alias t: trans[s] do
    if t.phase = Forwarding then setPresent(s, t.cluster, t.core, false); endif;
    undefine t.target;
    undefine t.acked;
    undefine t.dirty;
    undefine t.fresh;
    t.phase := Retrying;
    freeEmpty(s);
  endalias;
end;

procedure lookup(s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core);
var r: RequestKind;
begin
  r := reqChan[s][c][k];
  undefine reqChan[s][c][k];

  switch r
  case Evict:
    if present(s, c, k) then
      setPresent(s, c, k, false);
      freeEmpty(s);
      if holders(s) = 0 & s != HOME then send(s, VcReq, LinkEvict); endif;
    endif;
    sendDown(s, c, k, Comp);
    operationEnded(s);

  case WriteBack:
    undefine trans[s];
    trans[s].kind := WriteBack;
    trans[s].cluster := c;
    trans[s].core := k;
    trans[s].phase := WaitingData;
    trans[s].escalated := false;
    trans[s].live := present(s, c, k);
    if present(s, c, k) then
      setPresent(s, c, k, false);
      freeEmpty(s);
      assert holders(s) = 0 "writeback of a line that other cores hold";
    endif;
    sendDown(s, c, k, WbGo);

  case ReadShared, ReadUnique:
    assert r = ReadUnique | !present(s, c, k) "read of a line the core holds";
    undefine trans[s];
    trans[s].kind := r;
    trans[s].cluster := c;
    trans[s].core := k;
    trans[s].escalated := false;
    decideRead(s, hc, hk);
  endswitch;
end;

-- the holder choice is canonical (the requester itself) where the decision needs none
function readAcceptable(s: Socket; r: RequestKind; c: Cluster; k: Core; hc: Cluster; hk: Core)
  : boolean;
var canonical: boolean;
begin
  canonical := hc = c & hk = k;
  if r = ReadShared then
    if clusterHolders(s, c) > 0 then
      return hc = c & hk != k & present(s, c, hk);
    elsif holders(s) > 0 then
      return present(s, hc, hk);
    else
      return canonical;
    endif;
  elsif socketState(s) = SocketO & holders(s) > 0 then
    if present(s, c, k) then
      return canonical;
    elsif clusterHolders(s, c) > 0 then
      return hc = c & present(s, c, hk);
    else
      return present(s, hc, hk);
    endif;
  else
    return canonical;
  endif;
end;

function acceptable(s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core): boolean;
begin
  switch reqChan[s][c][k]
  case Evict, WriteBack:
    return hc = c & hk = k;
  else
    return readAcceptable(s, reqChan[s][c][k], c, k, hc, hk);
  endswitch;
end;

-- home snoops at the socket

function snoopWaiting(s: Socket): boolean;
begin
  if s = HOME then
    return !isundefined(homeSnp);
  else
    return !isundefined(link[HOME][VcSnp][0].kind);
  endif;
end;

-- a snoop passes an escalated request, never a local-only phase
function passable(s: Socket): boolean;
begin
  return isundefined(snoop[s].kind) & isundefined(evict[s].cluster)
         & (isundefined(trans[s].kind)
            | (trans[s].phase = Escalated & !pendingSnoops(s)));
end;

procedure finishSnoop(s: Socket);
var op: SnoopOp;
    state: SocketState;
    m: Message;
begin
  op := snoop[s];
  undefine snoop[s];
  if holders(s) > 0 then
    assert op.kind = SnpShared "copies left after an invalidating snoop";
    state := SocketS;
  else
    state := SocketI;
  endif;
  setSocketState(s, state);
  freeEmpty(s);

  if s = HOME then
    if isundefined(op.fresh) then
      homeLocalSnoopDone(state, false, false);
    else
      homeLocalSnoopDone(state, true, op.fresh);
    endif;
  else
    undefine m;
    m.state := state;
    if !isundefined(op.fresh) then
      m.kind := LinkSnpRespData;
      m.fresh := op.fresh;
      enqueue(s, VcDat, m);
    else
      m.kind := LinkSnpResp;
      enqueue(s, VcRsp, m);
    endif;
  endif;
end;

procedure startSnoop(s: Socket; kind: SnoopKind);
var lent: boolean;
    fresh: boolean;
begin
  lent := keptDirty(s);
  if lent then fresh := kept[s].fresh; endif;
  undefine kept[s];
  undefine snoop[s];
  snoop[s].kind := kind;
  if lent then
    assert holders(s) = 0 & isundefined(wbBuf[s].taken) "dirty kept line beside another copy";
    snoop[s].fresh := fresh;
  endif;
  if !isundefined(wbBuf[s].taken) & !wbBuf[s].taken then
    assert holders(s) = 0 "writeback buffer and cached copies together";
    snoop[s].fresh := wbBuf[s].fresh;
    wbBuf[s].taken := true;
    undefine wbBuf[s].fresh;
  endif;
  if kind = SnpShared then
    if socketState(s) = SocketO & holders(s) = 1 then
      for c: Cluster do for k: Core do
        if present(s, c, k) then sendSnoop(s, c, k, SnpShared); endif;
      endfor; endfor;
    endif;
  else
    for c: Cluster do for k: Core do
      if present(s, c, k) then sendSnoop(s, c, k, SnpInv); endif;
    endfor; endfor;
  endif;
  if !pendingSnoops(s) then finishSnoop(s); endif;
end;

-- responses from cores

procedure engineResponse(s: Socket; c: Cluster; k: Core);
var m: UpMessage;
begin
  m := upChan[s][c][k];
  undefine upChan[s][c][k];

  if !isundefined(evict[s].cluster) then
    alias e: evict[s] do
      assert e.cluster = c & e.present[k] "eviction response from a core it did not snoop";
      assert m.kind != SnpRespFwded & m.state = Invalid "eviction response keeps the line";
      e.present[k] := false;
      if m.kind = SnpRespData & m.dirty then
        assert isundefined(e.fresh) "two dirty copies in an eviction";
        e.fresh := m.fresh;
      endif;
      if !pendingSnoops(s) then finishEviction(s); endif;
    endalias;

  elsif !isundefined(snoop[s].kind) then
    alias op: snoop[s] do
      assert m.kind != SnpRespFwded & present(s, c, k) "snoop response from a core not tracked";
      if m.state = Invalid then setPresent(s, c, k, false); endif;
      if m.kind = SnpRespData & m.dirty then
        assert isundefined(op.fresh) "two dirty copies in a home snoop";
        op.fresh := m.fresh;
      endif;
      if !pendingSnoops(s) then finishSnoop(s); endif;
    endalias;

  else
    alias t: trans[s] do
      assert !isundefined(t.kind) "snoop response without an operation";
      switch t.phase
      case Forwarding:
        assert c = t.cluster & k = t.target & (m.kind = SnpRespFwded | m.kind = SnpResp)
               "unexpected forward response";
        if m.state = Invalid then setPresent(s, c, k, false); endif;
        if m.kind = SnpResp then
          assert m.state = Invalid & !t.acked "forward target kept a line it did not send";
          retryRead(s);
        elsif t.acked & !pendingSnoops(s) then
          endTransaction(s);
        endif;

      case Invalidating:
        assert m.kind != SnpRespFwded & m.state = Invalid & !(m.kind = SnpRespData & m.dirty)
               "unexpected invalidation response";
        setPresent(s, c, k, false);
        freeEmpty(s);
        if !pendingSnoops(s) then
          if isundefined(t.target) then grantDataless(s); else forwardUnique(s); endif;
        endif;

      case Collecting:
        assert m.kind != SnpRespFwded "unexpected forward response";
        if m.state = Invalid then setPresent(s, c, k, false); endif;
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
        freeEmpty(s);
        if !pendingSnoops(s) & isundefined(t.fresh) then
          retryRead(s);
        elsif !pendingSnoops(s) then
          if t.dirty then
            t.fill := Modified;
          elsif t.kind = ReadShared then
            t.fill := Shared;
          else
            t.fill := Exclusive;
          endif;
          deliverFill(s);
        endif;

      case Escalated, Granted:
        assert m.kind != SnpRespFwded & m.state = Invalid & !(m.kind = SnpRespData & m.dirty)
               "unexpected invalidation response";
        setPresent(s, c, k, false);
        freeEmpty(s);
        if t.phase = Granted & !pendingSnoops(s) then deliverFill(s); endif;

      else
        error "snoop response in a phase that sent no snoop";
      endswitch;
    endalias;
  endif;
end;

-- store bookkeeping

procedure markStale();
begin
  for s: Socket do
    for c: Cluster do for k: Core do
      if cache[s][c][k].state != Invalid then cache[s][c][k].fresh := false; endif;
      if !isundefined(downChan[s][c][k].fresh) then downChan[s][c][k].fresh := false; endif;
      if !isundefined(upChan[s][c][k].fresh) then upChan[s][c][k].fresh := false; endif;
      if !isundefined(wbChan[s][c][k].fresh) then wbChan[s][c][k].fresh := false; endif;
    endfor; endfor;
    if !isundefined(trans[s].fresh) then trans[s].fresh := false; endif;
    if !isundefined(snoop[s].fresh) then snoop[s].fresh := false; endif;
    if !isundefined(evict[s].fresh) then evict[s].fresh := false; endif;
    if !isundefined(wbBuf[s].fresh) then wbBuf[s].fresh := false; endif;
    if !isundefined(kept[s].fresh) then kept[s].fresh := false; endif;
    for v: Channel do for i: Slot do
      if !isundefined(link[s][v][i].fresh) then link[s][v][i].fresh := false; endif;
    endfor; endfor;
  endfor;
  memory := false;
  if !isundefined(memWrite) then memWrite := false; endif;
end;

-- dirty copies: exactly one, holding the latest value, unless memory has it
function dirtyOk(): boolean;
var n: Count;
    stale: Count;
begin
  n := 0;
  stale := 0;
  for s: Socket do
    for c: Cluster do for k: Core do
      if cache[s][c][k].state = Modified then
        n := n + 1;
        if !cache[s][c][k].fresh then stale := stale + 1; endif;
      endif;
      if !isundefined(downChan[s][c][k].kind) & downChan[s][c][k].kind = Fill
         & downChan[s][c][k].state = Modified then
        n := n + 1;
        if !downChan[s][c][k].fresh then stale := stale + 1; endif;
      endif;
      if !isundefined(upChan[s][c][k].dirty) & upChan[s][c][k].dirty then
        n := n + 1;
        if !upChan[s][c][k].fresh then stale := stale + 1; endif;
      endif;
      if !isundefined(wbChan[s][c][k].cancelled) & !wbChan[s][c][k].cancelled then
        n := n + 1;
        if !wbChan[s][c][k].fresh then stale := stale + 1; endif;
      endif;
    endfor; endfor;
    if !isundefined(trans[s].dirty) & trans[s].dirty then
      n := n + 1;
      if !trans[s].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(snoop[s].fresh) then
      n := n + 1;
      if !snoop[s].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(evict[s].fresh) then
      n := n + 1;
      if !evict[s].fresh then stale := stale + 1; endif;
    endif;
    if !isundefined(wbBuf[s].fresh) then
      n := n + 1;
      if !wbBuf[s].fresh then stale := stale + 1; endif;
    endif;
    if keptDirty(s) then
      n := n + 1;
      if !kept[s].fresh then stale := stale + 1; endif;
    endif;
  endfor;
  for i: Slot do
    alias m: link[REMOTE][VcDat][i] do
      if !isundefined(m.kind)
         & (m.kind = LinkSnpRespData | (m.kind = LinkWbData & !m.cancelled)) then
        n := n + 1;
        if !m.fresh then stale := stale + 1; endif;
      endif;
    endalias;
  endfor;
  return stale = 0 & (n = 1 | (n = 0 & (memory | (!isundefined(memWrite) & memWrite))));
end;

-- core behaviour

procedure coreSnoop(s: Socket; c: Cluster; k: Core);
var m: SnoopMessage;
    state: CacheState;
begin
  m := snpChan[s][c][k];
  undefine snpChan[s][c][k];
  state := cache[s][c][k].state;
  if state = Invalid then
    assert !isundefined(open[s][c][k]) & open[s][c][k] = Evict "snoop to a core without the line";
    respond(s, c, k, SnpResp, Invalid);
    return;
  endif;
  switch m.kind
  case SnpShared:
    if state = Modified then
      respondData(s, c, k, Invalid);
      dropCopy(s, c, k);
    else
      respondData(s, c, k, Shared);
      cache[s][c][k].state := Shared;
    endif;
  case SnpUnique:
    respondData(s, c, k, Invalid);
    dropCopy(s, c, k);
  case SnpInv:
    if state = Modified then
      respondData(s, c, k, Invalid);
    else
      respond(s, c, k, SnpResp, Invalid);
    endif;
    dropCopy(s, c, k);
  case SnpFwdShared:
    if state = Modified then
      sendFill(s, c, m.target, Modified, cache[s][c][k].fresh);
      respond(s, c, k, SnpRespFwded, Invalid);
      dropCopy(s, c, k);
    else
      sendFill(s, c, m.target, Shared, cache[s][c][k].fresh);
      respond(s, c, k, SnpRespFwded, Shared);
      cache[s][c][k].state := Shared;
    endif;
  case SnpFwdUnique:
    if state = Modified then
      sendFill(s, c, m.target, Modified, cache[s][c][k].fresh);
    else
      sendFill(s, c, m.target, Exclusive, cache[s][c][k].fresh);
    endif;
    respond(s, c, k, SnpRespFwded, Invalid);
    dropCopy(s, c, k);
  endswitch;
end;

-- the core's CompAck reaches the slice at once
procedure engineAck(s: Socket; c: Cluster; k: Core);
begin
  alias t: trans[s] do
    assert !isundefined(t.kind) & t.cluster = c & t.core = k
           & (t.phase = Acking | t.phase = Forwarding) "unexpected CompAck";
    if t.phase = Forwarding then
      t.acked := true;
      if !pendingSnoops(s) then endTransaction(s); endif;
    else
      endTransaction(s);
    endif;
  endalias;
end;

procedure coreDown(s: Socket; c: Cluster; k: Core);
var m: DownMessage;
    state: CacheState;
begin
  m := downChan[s][c][k];
  undefine downChan[s][c][k];
  alias r: open[s][c][k] do
    assert !isundefined(r) "response without a request";
    switch m.kind
    case Fill:
      assert r = ReadShared | r = ReadUnique "fill without a read";
      cache[s][c][k].state := m.state;
      cache[s][c][k].fresh := m.fresh;
      undefine r;
      engineAck(s, c, k);
    case Comp:
      if r = Evict then
        assert cache[s][c][k].state = Invalid "core kept a line after its Evict";
        undefine r;
      else
        assert r = ReadUnique & cache[s][c][k].state = Shared
               "dataless grant to a core without the line";
        cache[s][c][k].state := Exclusive;
        undefine r;
        engineAck(s, c, k);
      endif;
    case WbGo:
      assert r = WriteBack "WbGo without a writeback";
      state := cache[s][c][k].state;
      assert state = Modified | state = Invalid "writeback of a line that was downgraded";
      undefine wbChan[s][c][k];
      wbChan[s][c][k].cancelled := state = Invalid;
      if state = Modified then wbChan[s][c][k].fresh := cache[s][c][k].fresh; endif;
      dropCopy(s, c, k);
      undefine r;
    endswitch;
  endalias;
end;

procedure issue(s: Socket; c: Cluster; k: Core; kind: RequestKind);
begin
  open[s][c][k] := kind;
  reqChan[s][c][k] := kind;
end;

ruleset s: Socket; c: Cluster; k: Core do

  rule "core ReadShared"
    !draining & isundefined(open[s][c][k]) & cache[s][c][k].state = Invalid
    & active() < ACTIVE_LIMIT
  ==>
  begin
    issue(s, c, k, ReadShared);
  endrule;

  rule "core ReadUnique"
    !draining & isundefined(open[s][c][k])
    & (cache[s][c][k].state = Invalid | cache[s][c][k].state = Shared)
    & active() < ACTIVE_LIMIT
  ==>
  begin
    issue(s, c, k, ReadUnique);
  endrule;

  rule "core WriteBack"
    !draining & isundefined(open[s][c][k]) & cache[s][c][k].state = Modified
    & active() < ACTIVE_LIMIT
  ==>
  begin
    issue(s, c, k, WriteBack);
  endrule;

  -- the core drops the line as it sends Evict and answers later snoops as a core in I
  rule "core Evict"
    !draining & isundefined(open[s][c][k])
    & (cache[s][c][k].state = Shared | cache[s][c][k].state = Exclusive)
    & active() < ACTIVE_LIMIT
  ==>
  begin
    issue(s, c, k, Evict);
    dropCopy(s, c, k);
  endrule;

  -- a store is a read-modify-write of part of the line
  rule "core store"
    cache[s][c][k].state = Exclusive & isundefined(open[s][c][k])
  ==>
  begin
    assert cache[s][c][k].fresh "store merged into stale data";
    markStale();
    cache[s][c][k].state := Modified;
    cache[s][c][k].fresh := true;
  endrule;

  rule "core snoop"
    !isundefined(snpChan[s][c][k].kind)
  ==>
  begin
    coreSnoop(s, c, k);
  endrule;

  -- a snoop that the port sent before the Comp of an Evict reaches the core first
  rule "core response"
    !isundefined(downChan[s][c][k].kind)
    & !(downChan[s][c][k].kind = Comp & open[s][c][k] = Evict
        & !isundefined(snpChan[s][c][k].kind))
  ==>
  begin
    coreDown(s, c, k);
  endrule;

  rule "engine snoop response"
    !isundefined(upChan[s][c][k].kind)
  ==>
  begin
    engineResponse(s, c, k);
  endrule;

  rule "engine writeback data"
    !isundefined(wbChan[s][c][k].cancelled)
  ==>
  var m: WbDataMessage;
  begin
    m := wbChan[s][c][k];
    undefine wbChan[s][c][k];
    alias t: trans[s] do
      assert !isundefined(t.kind) & t.kind = WriteBack & t.cluster = c & t.core = k
             & t.phase = WaitingData "unexpected writeback data";
      if t.live then
        assert !m.cancelled "writeback data cancelled while the core was tracked";
        assert !keptDirty(s) "writeback of a tracked core beside a dirty kept line";
        undefine kept[s];
      else
        assert m.cancelled "writeback data after a snoop had taken the line";
        if !keptDirty(s) then undefine kept[s]; endif;
      endif;
      if t.live & s = HOME & queued(s) then
        -- the dirty line stays in the socket for the request queued behind the WriteBack
        kept[s].fresh := m.fresh;
        kept[s].dirty := true;
        kept[s].owned := true;
      elsif t.live then
        assert isundefined(wbBuf[s].taken) "writeback buffer already holds the line";
        wbBuf[s].fresh := m.fresh;
        wbBuf[s].taken := false;
        if s != HOME then send(s, VcReq, LinkWriteBack); endif;
      endif;
      undefine t;
    endalias;
  endrule;

endruleset;

ruleset s: Socket; c: Cluster; k: Core; hc: Cluster; hk: Core do
  rule "engine lookup"
    !isundefined(reqChan[s][c][k]) & lineIdle(s) & acceptable(s, c, k, hc, hk)
  ==>
  begin
    lookup(s, c, k, hc, hk);
  endrule;
endruleset;

ruleset s: Socket; hc: Cluster; hk: Core do
  rule "engine read retry"
    !isundefined(trans[s].kind) & trans[s].phase = Retrying
    & readAcceptable(s, trans[s].kind, trans[s].cluster, trans[s].core, hc, hk)
  ==>
  begin
    decideRead(s, hc, hk);
  endrule;
endruleset;

-- Only a forward or a read through the bridge retries, so a retrying read recorded the kept
-- line at its decision, and nothing gives the line up while the read is active. Whether the
-- read retries or takes the kept line is free.
ruleset s: Socket do
  rule "engine fill from kept line"
    !isundefined(trans[s].kind) & trans[s].phase = Retrying & !isundefined(kept[s].fresh)
  ==>
  begin
    fillFromKept(s);
  endrule;
endruleset;

ruleset s: Socket; c: Cluster do
  -- the entry is the victim of an allocation for a line of another set
  rule "engine snoop filter eviction"
    !draining & hasEntry(s, c) & lineIdle(s) & active() < ACTIVE_LIMIT
  ==>
  begin
    startEviction(s, c);
  endrule;
endruleset;

ruleset s: Socket do
  rule "engine home snoop"
    snoopWaiting(s) & passable(s)
  ==>
  var kind: SnoopKind;
  begin
    if s = HOME then
      kind := homeSnp;
      undefine homeSnp;
    else
      switch link[HOME][VcSnp][0].kind
      case LinkSnpShared: kind := SnpShared;
      case LinkSnpUnique: kind := SnpUnique;
      case LinkSnpInv: kind := SnpInv;
      else error "request on the snoop channel";
      endswitch;
      dequeue(HOME, VcSnp);
    endif;
    startSnoop(s, kind);
  endrule;
endruleset;

-- link delivery, by sender

ruleset a: Socket do

  rule "link response"
    !isundefined(link[a][VcRsp][0].kind)
  ==>
  var m: Message;
      d: Message;
  begin
    m := link[a][VcRsp][0];
    dequeue(a, VcRsp);
    switch m.kind
    case LinkWbGo:
      assert a = HOME "WbGo from the requester";
      alias w: wbBuf[REMOTE] do
        assert !isundefined(w.taken) "WbGo without a socket writeback";
        undefine d;
        d.kind := LinkWbData;
        d.cancelled := w.taken;
        if !w.taken then d.fresh := w.fresh; endif;
        enqueue(REMOTE, VcDat, d);
        undefine w;
      endalias;
    case LinkCompAck:
      assert a = REMOTE "CompAck from the home";
      homeAckArrived(true);
    case LinkSnpResp:
      assert a = REMOTE "snoop response from the home";
      homeRemoteSnoopDone(m.state, false, false);
    else
      error "unexpected message on the response channel";
    endswitch;
  endrule;

  rule "link data"
    !isundefined(link[a][VcDat][0].kind)
  ==>
  var m: Message;
  begin
    m := link[a][VcDat][0];
    dequeue(a, VcDat);
    switch m.kind
    case LinkData:
      assert a = HOME "grant from the requester";
      grantArrived(REMOTE, m.state, m.fresh);
    case LinkSnpRespData:
      assert a = REMOTE "snoop data from the home";
      homeRemoteSnoopDone(m.state, true, m.fresh);
    case LinkWbData:
      assert a = REMOTE & !isundefined(home.kind) & home.kind = RemoteWriteBack
             & home.phase = HomeWaitData "unexpected writeback data at the home";
      if dir = DirOwned then
        assert !m.cancelled "owner's writeback data cancelled";
        writeMemory(m.fresh);
        dir := DirNone;
      else
        assert m.cancelled "live writeback data from a socket that is not the owner";
      endif;
      homeFinish();
    else
      error "unexpected message on the data channel";
    endswitch;
  endrule;

endruleset;

-- home tracker

-- a RdShared that finds a request of the other socket waiting is served as RdUnique
rule "home remote request"
  !isundefined(link[REMOTE][VcReq][0].kind) & isundefined(home.kind)
==>
var m: Message;
begin
  m := link[REMOTE][VcReq][0];
  dequeue(REMOTE, VcReq);
  switch m.kind
  -- The requester may still be listed, even as owner, when its last copy left without a socket
  -- Evict. It is never snooped for its own read, and the grant rewrites its entry.
  case RdShared, RdUnique:
    home.phase := HomeSnooping;
    assert isundefined(homeSnp) "two local snoops";
    if m.kind = RdShared & isundefined(homeEsc) then
      home.kind := RemoteRead;
      homeSnp := SnpShared;
    else
      home.kind := RemoteUnique;
      homeSnp := SnpUnique;
    endif;
  case LinkWriteBack:
    home.kind := RemoteWriteBack;
    home.phase := HomeWaitData;
    send(HOME, VcRsp, LinkWbGo);
  case LinkEvict:
    dir := DirNone;
  else
    error "unexpected message on the request channel";
  endswitch;
endrule;

-- a local writeback reaches the home before any later local request of its line
rule "home local request"
  !isundefined(homeEsc) & isundefined(home.kind) & isundefined(wbBuf[HOME].taken)
==>
var kind: RequestKind;
begin
  kind := homeEsc;
  undefine homeEsc;
  home.phase := HomeSnooping;
  if kind = ReadShared & !remoteReadWaiting() then
    home.kind := LocalRead;
    switch dir
    case DirOwned: send(HOME, VcSnp, LinkSnpShared);
    case DirShared: homeLocalGrant(SocketS, memory);
    case DirNone: homeLocalGrant(SocketO, memory);
    endswitch;
  else
    home.kind := LocalUnique;
    switch dir
    case DirOwned: send(HOME, VcSnp, LinkSnpUnique);
    case DirShared: send(HOME, VcSnp, LinkSnpInv);
    case DirNone: homeLocalGrant(SocketO, memory);
    endswitch;
  endif;
endrule;

rule "home local writeback"
  !isundefined(wbBuf[HOME].taken) & isundefined(home.kind)
==>
begin
  if !wbBuf[HOME].taken then
    assert dir = DirNone "local writeback while a remote socket holds the line";
    home.kind := LocalWriteBack;
    home.phase := HomeWaitMemory;
    writeMemory(wbBuf[HOME].fresh);
  endif;
  undefine wbBuf[HOME];
endrule;

-- a capacity eviction of the directory entry
rule "home directory eviction"
  !draining & dir != DirNone & isundefined(home.kind) & active() < ACTIVE_LIMIT
==>
begin
  home.kind := DirectoryEvict;
  home.phase := HomeSnooping;
  send(HOME, VcSnp, LinkSnpInv);
endrule;

-- the write response retires a tracker that waits only for it
rule "memory write response"
  !isundefined(memWrite)
==>
begin
  memory := memWrite;
  undefine memWrite;
  if !isundefined(home.kind) & home.phase = HomeWaitMemory then
    undefine home;
  endif;
endrule;

startstate "reset"
begin
  undefine cache;
  for s: Socket do for c: Cluster do for k: Core do
    cache[s][c][k].state := Invalid;
  endfor; endfor; endfor;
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
  undefine kept;
  undefine link;
  undefine homeEsc;
  undefine homeSnp;
  undefine home;
  undefine memWrite;
  memory := true;
  dir := DirNone;
  draining := false;
endstartstate;

-- properties

function quiet(): boolean;
begin
  return (forall s: Socket do
            lineIdle(s) & isundefined(wbBuf[s].taken)
            & (forall v: Channel do isundefined(link[s][v][0].kind) endforall)
            & forall c: Cluster do forall k: Core do
                isundefined(open[s][c][k]) & isundefined(reqChan[s][c][k])
                & isundefined(snpChan[s][c][k].kind) & isundefined(downChan[s][c][k].kind)
                & isundefined(upChan[s][c][k].kind) & isundefined(wbChan[s][c][k].cancelled)
              endforall endforall
          endforall)
       & isundefined(home.kind) & isundefined(homeEsc) & isundefined(homeSnp)
       & isundefined(memWrite);
end;

function ownsInSocket(s: Socket): boolean;
begin
  return (exists c: Cluster do hasEntry(s, c) & filter[s][c].state = SocketO endexists)
         | (!isundefined(evict[s].cluster) & evict[s].state = SocketO);
end;

function agrees(s: Socket): boolean;
begin
  return forall c: Cluster do forall d: Cluster do
           !(hasEntry(s, c) & hasEntry(s, d)) | filter[s][c].state = filter[s][d].state
         endforall endforall;
end;

-- one pass over every copy, with one message per property
function coherent(): boolean;
var readers: Count;
    writers: Count;
    holding: boolean;
begin
  readers := 0;
  writers := 0;
  for s: Socket do
    holding := false;
    for c: Cluster do for k: Core do
      if holds(s, c, k) then
        readers := readers + 1;
        holding := true;
        assert cache[s][c][k].fresh "every readable copy holds the latest value";
        assert present(s, c, k)
               | (!isundefined(evict[s].cluster) & evict[s].cluster = c & evict[s].present[k])
               "every cached copy is covered by its snoop filter";
        if cache[s][c][k].state = Exclusive | cache[s][c][k].state = Modified then
          writers := writers + 1;
          assert ownsInSocket(s) "E and M only in a socket that holds O";
        endif;
      endif;
      if present(s, c, k) then
        assert cache[s][c][k].state != Invalid
               | !isundefined(upChan[s][c][k].kind)
               | (!isundefined(trans[s].kind) & trans[s].cluster = c & trans[s].core = k
                  & (trans[s].phase = Forwarding | trans[s].phase = Acking))
               | (!isundefined(open[s][c][k]) & open[s][c][k] = Evict)
               "every presence bit names a copy, a response in flight, a fill in progress or an Evict";
      endif;
    endfor; endfor;
    assert agrees(s) "socket-level state agrees across the snoop filters";
    if s = REMOTE then
      assert !holding | dir != DirNone "every remote socket holding the line is in the directory";
      assert !(ownsInSocket(s) | (!isundefined(wbBuf[s].taken) & !wbBuf[s].taken))
             | dir = DirOwned "a remote owner is the directory's owner";
    else
      assert !ownsInSocket(s) | dir = DirNone
             "the home holds O only while no remote socket holds the line";
    endif;
  endfor;
  assert writers = 0 | readers = 1 "single writer or multiple readers";
  assert dirtyOk() "dirty data has one holder and the latest value is never lost";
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
