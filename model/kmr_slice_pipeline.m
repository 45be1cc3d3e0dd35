const
  STAGES: 6;
  CHAIN: 4;
  UPDATES: 2;
  ERRORS: 2;

type
  Line: scalarset(3);
  Core: scalarset(2);
  Way: scalarset(2);
  Stage: 1..STAGES;
  Position: 0..CHAIN-1;
  Depth: 0..UPDATES;
  Lost: 0..ERRORS;

  RequestKind: enum {Read, Evict};
  -- Queued: in the port's request table, Waiting: chained, Ready: woken
  RequestState: enum {Queued, Waiting, Ready, Looking, Local, Escalated, Parked, Sweeping};
  SnoopState: enum {SnoopQueued, SnoopWaiting, SnoopReady, SnoopLooking, SnoopActive};
  ItemKind: enum {ItemRequest, ItemSnoop, ItemEviction};

  Request: record
    kind: RequestKind;
    line: Line;
    state: RequestState;
    swept: boolean;
  end;

  Snoop: record
    line: Line;
    state: SnoopState;
    sweep: boolean;
  end;

  Item: record
    kind: ItemKind;
    core: Core;
  end;

  Operation: record
    snoop: boolean;
    core: Core;
    writes: boolean;
  end;

  -- a way whose entry had an uncorrectable error keeps only its broadcast mark
  Entry: record
    tag: Line;
    present: array[Core] of boolean;
    broadcast: boolean;
  end;

  Eviction: record
    present: array[Core] of boolean;
    pending: boolean;
  end;

var
  pipe: array[Stage] of Operation;
  request: array[Core] of Request;
  snoop: Snoop;
  evict: array[Line] of Eviction;
  chain: array[Line] of array[Position] of Item;
  set: array[Way] of Entry;
  updates: Depth;
  holds: array[Core] of array[Line] of boolean;
  -- lost lines counted by the broadcast way, zero when the set has none
  lostCount: Lost;
  draining: boolean;
  -- set within one cycle when an operation that holds a way ends, clear between cycles
  released: boolean;

-- chains

function chainLength(x: Line): 0..CHAIN;
var n: 0..CHAIN;
begin
  n := 0;
  for i: Position do
    if !isundefined(chain[x][i].kind) then n := n + 1; endif;
  endfor;
  return n;
end;

function isRequest(x: Line; i: Position; k: Core): boolean;
begin
  return !isundefined(chain[x][i].kind) & chain[x][i].kind = ItemRequest & chain[x][i].core = k;
end;

function isSnoop(x: Line; i: Position): boolean;
begin
  return !isundefined(chain[x][i].kind) & chain[x][i].kind = ItemSnoop;
end;

-- a snoop waits only for requests in their lookup or local-only phase, so it
-- passes escalated, parked and chained requests, which hold nothing it needs
function passable(x: Line; i: Position): boolean;
begin
  return chain[x][i].kind = ItemRequest
         & request[chain[x][i].core].state != Looking
         & request[chain[x][i].core].state != Local
         & request[chain[x][i].core].state != Sweeping;
end;

-- every operation ahead of the snoop, or every one in the chain for a new snoop
function snoopMayGo(x: Line): boolean;
begin
  for i: Position do
    if isSnoop(x, i) then return true; endif;
    if !isundefined(chain[x][i].kind) & !passable(x, i) then return false; endif;
  endfor;
  return true;
end;

procedure removeAt(x: Line; p: Position);
begin
  for i: Position do
    if i >= p & i < CHAIN - 1 then chain[x][i] := chain[x][i + 1]; endif;
  endfor;
  undefine chain[x][CHAIN - 1];
end;

procedure append(x: Line; item: Item);
var placed: boolean;
begin
  placed := false;
  for i: Position do
    if !placed & isundefined(chain[x][i].kind) then
      chain[x][i] := item;
      placed := true;
    endif;
  endfor;
  assert placed "chain overflow";
end;

procedure appendRequest(x: Line; k: Core);
var item: Item;
begin
  item.kind := ItemRequest;
  item.core := k;
  append(x, item);
end;

procedure appendOther(x: Line; kind: ItemKind);
var item: Item;
begin
  undefine item;
  item.kind := kind;
  append(x, item);
end;

-- a snoop that passes requests goes ahead of them, so a passed request that
-- looks up again waits for the snoop
procedure putSnoopAhead(x: Line);
var p: 0..CHAIN;
    q: 0..CHAIN;
begin
  p := CHAIN;
  q := 0;
  for i: Position do
    if p = CHAIN & isSnoop(x, i) then p := i; endif;
    if p = CHAIN & !isundefined(chain[x][i].kind) & !isSnoop(x, i) & !passable(x, i) then
      q := i + 1;
    endif;
  endfor;
  assert p != CHAIN "snoop missing from its chain";
  for i: Position do
    if i > q & i <= p then chain[x][q + p - i + 1] := chain[x][q + p - i]; endif;
  endfor;
  undefine chain[x][q];
  chain[x][q].kind := ItemSnoop;
end;

procedure removeRequest(x: Line; k: Core);
var p: 0..CHAIN;
begin
  p := CHAIN;
  for i: Position do
    if p = CHAIN & isRequest(x, i, k) then p := i; endif;
  endfor;
  assert p != CHAIN "request missing from its chain";
  removeAt(x, p);
end;

procedure removeEviction(x: Line);
var p: 0..CHAIN;
begin
  p := CHAIN;
  for i: Position do
    if p = CHAIN & !isundefined(chain[x][i].kind) & chain[x][i].kind = ItemEviction then
      p := i;
    endif;
  endfor;
  assert p != CHAIN "eviction missing from its chain";
  removeAt(x, p);
end;

-- the snoop filter set

function wayOf(x: Line): boolean;
begin
  return exists w: Way do !isundefined(set[w].tag) & set[w].tag = x endexists;
end;

function present(k: Core; x: Line): boolean;
begin
  return exists w: Way do
           !isundefined(set[w].tag) & set[w].tag = x & set[w].present[k]
         endexists;
end;

function holders(x: Line): boolean;
begin
  return exists k: Core do present(k, x) endexists;
end;

function freeWay(w: Way): boolean;
begin
  return isundefined(set[w].tag) & isundefined(set[w].broadcast);
end;

function broadcastWay(): boolean;
begin
  return exists w: Way do !isundefined(set[w].broadcast) endexists;
end;

-- a broadcast that finds a lost line lowers the count, and the way is freed at zero
procedure lowerBroadcast();
begin
  assert lostCount > 0 "broadcast count below zero";
  lostCount := lostCount - 1;
  if lostCount = 0 then
    for w: Way do
      if !isundefined(set[w].broadcast) then undefine set[w]; endif;
    endfor;
  endif;
end;

-- a victim line must have no operation, nor be under CAM search this cycle
function victim(w: Way; searched: Line; searching: boolean): boolean;
begin
  return !isundefined(set[w].tag) & chainLength(set[w].tag) = 0
         & !(searching & set[w].tag = searched);
end;

function wayAvailable(searched: Line; searching: boolean): boolean;
begin
  return exists w: Way do freeWay(w) | victim(w, searched, searching) endexists;
end;

procedure setPresent(k: Core; x: Line; value: boolean);
begin
  for w: Way do
    if !isundefined(set[w].tag) & set[w].tag = x then set[w].present[k] := value; endif;
  endfor;
end;

procedure freeIfEmpty(x: Line);
begin
  for w: Way do
    if !isundefined(set[w].tag) & set[w].tag = x
       & !(exists k: Core do set[w].present[k] endexists) then
      undefine set[w];
    endif;
  endfor;
end;

function escalatedOn(x: Line): boolean;
begin
  return exists k: Core do
           !isundefined(request[k].kind) & request[k].line = x & request[k].state = Escalated
         endexists;
end;

-- decisions

procedure decideRequest(k: Core; searched: Line; searching: boolean; choice: Way);
var x: Line;
    taken: boolean;
begin
  x := request[k].line;
  assert isRequest(x, 0, k) "request decided out of arrival order";
  pipe[5].writes := false;

  if request[k].kind = Evict then
    if present(k, x) then
      setPresent(k, x, false);
      freeIfEmpty(x);
      pipe[5].writes := true;
    elsif !wayOf(x) & broadcastWay() then
      -- the slice cannot tell the lost line from one a snoop has removed, so it
      -- broadcasts the line and releases the broadcast way only if a core has it
      request[k].state := Sweeping;
      return;
    endif;
    holds[k][x] := false;
    removeAt(x, 0);
    undefine request[k];
    released := true;

  elsif wayOf(x) then
    assert holders(x) "hit on an entry that no core holds";
    request[k].state := Local;

  elsif broadcastWay() & isundefined(request[k].swept) then
    request[k].state := Sweeping;

  elsif wayAvailable(searched, searching) then
    taken := false;
    for w: Way do
      if !taken & freeWay(w) then
        set[w].tag := x;
        for j: Core do set[w].present[j] := false; endfor;
        taken := true;
      endif;
    endfor;
    if !taken then
      -- any idle way may be the victim
      assert victim(choice, searched, searching) "victim choice";
      evict[set[choice].tag].present := set[choice].present;
      evict[set[choice].tag].pending := true;
      appendOther(set[choice].tag, ItemEviction);
      set[choice].tag := x;
      for j: Core do set[choice].present[j] := false; endfor;
    endif;
    request[k].state := Escalated;
    pipe[5].writes := true;

  else
    request[k].state := Parked;
  endif;
end;

procedure decideSnoop();
var x: Line;
begin
  x := snoop.line;
  assert isSnoop(x, 0) "snoop decided behind another operation";
  assert !(exists i: Position do
             !isundefined(chain[x][i].kind) & chain[x][i].kind = ItemRequest
             & (request[chain[x][i].core].state = Local
                | request[chain[x][i].core].state = Looking)
           endexists) "snoop decided beside a local-only request";
  pipe[5].writes := false;
  if holders(x) then
    snoop.state := SnoopActive;
  elsif !wayOf(x) & broadcastWay() then
    snoop.state := SnoopActive;
    snoop.sweep := true;
  else
    assert !(exists k: Core do holds[k][x] endexists) & isundefined(evict[x].pending)
           "snoop missed a line that a core holds";
    removeAt(x, 0);
    undefine snoop;
  endif;
end;

-- environment events, after the decision of the cycle

procedure completeRequest(k: Core);
var x: Line;
begin
  released := true;
  x := request[k].line;
  assert wayOf(x) "fill without an entry";
  holds[k][x] := true;
  setPresent(k, x, true);
  removeRequest(x, k);
  undefine request[k];
  assert updates < UPDATES "update path overflow";
  updates := updates + 1;
end;

procedure completeSnoop();
var x: Line;
begin
  released := true;
  x := snoop.line;
  if !isundefined(snoop.sweep) then
    if exists k: Core do holds[k][x] endexists then lowerBroadcast(); endif;
    for k: Core do holds[k][x] := false; endfor;
  endif;
  for k: Core do
    if present(k, x) then
      holds[k][x] := false;
      setPresent(k, x, false);
    endif;
  endfor;
  if !escalatedOn(x) then freeIfEmpty(x); endif;
  removeAt(x, 0);
  undefine snoop;
  assert updates < UPDATES "update path overflow";
  updates := updates + 1;
end;

-- a broadcast for one line releases the broadcast way when it finds a holder
procedure completeSweep(k: Core);
var x: Line;
begin
  released := true;
  x := request[k].line;
  if exists j: Core do holds[j][x] endexists then lowerBroadcast(); endif;
  for j: Core do holds[j][x] := false; endfor;
  if request[k].kind = Evict then
    removeAt(x, 0);
    undefine request[k];
  else
    request[k].swept := true;
    request[k].state := Ready;
  endif;
end;

procedure completeEviction(x: Line);
begin
  released := true;
  for k: Core do
    if evict[x].present[k] then holds[k][x] := false; endif;
  endfor;
  undefine evict[x];
  removeEviction(x);
end;

-- one clock cycle: CAM search and decision both see the state at the start of
-- the cycle, and the CAM entry written here is seen by the next search

procedure clock(choice: Way);
var searched: Line;
    searching: boolean;
    goes: boolean;
    op: Operation;
    bankBusy: boolean;
begin
  released := false;
  op := pipe[1];
  for x: Line do searched := x; endfor;
  searching := !isundefined(op.snoop);
  goes := false;
  if searching then
    if op.snoop then
      searched := snoop.line;
      goes := snoopMayGo(searched);
    else
      searched := request[op.core].line;
      if request[op.core].state = Queued then
        goes := chainLength(searched) = 0;
      else
        goes := isRequest(searched, 0, op.core);
      endif;
    endif;
  endif;

  bankBusy := !isundefined(pipe[2].snoop);
  if !isundefined(pipe[6].snoop) & pipe[6].writes then
    assert updates < UPDATES "update path overflow";
    updates := updates + 1;
  endif;

  if !isundefined(pipe[5].snoop) then
    if pipe[5].snoop then
      decideSnoop();
    else
      decideRequest(pipe[5].core, searched, searching, choice);
    endif;
  endif;

  if searching then
    if op.snoop then
      if snoop.state = SnoopQueued then appendOther(searched, ItemSnoop); endif;
      if goes then
        putSnoopAhead(searched);
        snoop.state := SnoopLooking;
      else
        snoop.state := SnoopWaiting;
        undefine pipe[1];
      endif;
    else
      if request[op.core].state = Queued then
        appendRequest(searched, op.core);
      endif;
      if goes then
        request[op.core].state := Looking;
      else
        request[op.core].state := Waiting;
        undefine pipe[1];
      endif;
    endif;
  endif;

  if updates > 0 & !bankBusy then updates := updates - 1; endif;
end;

function eligible(k: Core): boolean;
begin
  return !isundefined(request[k].kind)
         & (request[k].state = Queued | request[k].state = Ready);
end;

function chaining(k: Core): boolean;
begin
  return !isundefined(request[k].kind) & request[k].state = Queued
         & chainLength(request[k].line) > 0;
end;

procedure advance(pick: Core);
var chosen: boolean;
begin
  for i: Stage do
    if i < STAGES then pipe[STAGES + 1 - i] := pipe[STAGES - i]; endif;
  endfor;
  undefine pipe[1];

  -- wake-ups
  for k: Core do
    if !isundefined(request[k].kind) then
      if request[k].state = Waiting & isRequest(request[k].line, 0, k) then
        request[k].state := Ready;
      endif;
      if request[k].state = Parked & released then
        request[k].state := Ready;
      endif;
    endif;
  endfor;
  if !isundefined(snoop.state) & snoop.state = SnoopWaiting & snoopMayGo(snoop.line) then
    snoop.state := SnoopReady;
  endif;

  undefine released;

  -- a lookup enters only when no other lookup of the set is past its CAM search and no write
  -- of the set waits in the update path
  chosen := exists i: Stage do !isundefined(pipe[i].snoop) endexists | updates > 0;
  if !isundefined(snoop.state) & (snoop.state = SnoopQueued | snoop.state = SnoopReady) then
    pipe[1].snoop := true;
    pipe[1].writes := false;
    chosen := true;
  endif;
  for k: Core do
    if !chosen & eligible(k) & (k = pick | !eligible(pick)) then
      pipe[1].snoop := false;
      pipe[1].core := k;
      pipe[1].writes := false;
      chosen := true;
    endif;
  endfor;

  -- a new request whose line is in the CAM is only chained by its search, so it enters past the
  -- hold
  for k: Core do
    if isundefined(pipe[1].snoop) & chaining(k) & (k = pick | !chaining(pick)) then
      pipe[1].snoop := false;
      pipe[1].core := k;
      pipe[1].writes := false;
    endif;
  endfor;
end;

function busy(): boolean;
begin
  return (exists k: Core do !isundefined(request[k].kind) endexists)
         | !isundefined(snoop.state)
         | (exists i: Stage do !isundefined(pipe[i].snoop) endexists)
         | updates > 0
         | (exists x: Line do !isundefined(evict[x].pending) endexists);
end;

-- a completion write is taken only while a slot stays free for the lookup in flight, as the
-- update path reserves one per lookup between issue and write back
function room(): boolean;
begin
  if exists i: Stage do !isundefined(pipe[i].snoop) endexists then
    return updates + 1 < UPDATES;
  endif;
  return updates < UPDATES;
end;

-- the victim choice ranges over the idle ways only
function choiceValid(choice: Way): boolean;
var searched: Line;
    searching: boolean;
begin
  for x: Line do searched := x; endfor;
  searching := !isundefined(pipe[1].snoop);
  if searching then
    if pipe[1].snoop then
      searched := snoop.line;
    else
      searched := request[pipe[1].core].line;
    endif;
  endif;
  if exists w: Way do victim(w, searched, searching) endexists then
    return victim(choice, searched, searching);
  endif;
  return true;
end;

startstate "reset"
begin
  undefine pipe;
  undefine request;
  undefine snoop;
  undefine evict;
  undefine chain;
  undefine set;
  updates := 0;
  lostCount := 0;
  for k: Core do for x: Line do holds[k][x] := false; endfor; endfor;
  draining := false;
  undefine released;
endstartstate;

ruleset pick: Core; choice: Way do

  rule "cycle"
    busy() & choiceValid(choice)
  ==>
  begin
    clock(choice);
    advance(pick);
  endrule;

  ruleset k: Core; x: Line do
    rule "cycle, core reads"
      !draining & isundefined(request[k].kind) & !holds[k][x] & choiceValid(choice)
    ==>
    begin
      clock(choice);
      request[k].kind := Read;
      request[k].line := x;
      request[k].state := Queued;
      advance(pick);
    endrule;

    rule "cycle, core evicts"
      !draining & isundefined(request[k].kind) & holds[k][x] & choiceValid(choice)
    ==>
    begin
      clock(choice);
      request[k].kind := Evict;
      request[k].line := x;
      request[k].state := Queued;
      advance(pick);
    endrule;
  endruleset;

  ruleset x: Line do
    rule "cycle, home snoop arrives"
      !draining & isundefined(snoop.state) & choiceValid(choice)
    ==>
    begin
      clock(choice);
      snoop.line := x;
      snoop.state := SnoopQueued;
      advance(pick);
    endrule;

    rule "cycle, eviction completes"
      !isundefined(evict[x].pending) & choiceValid(choice)
    ==>
    begin
      clock(choice);
      if !isundefined(evict[x].pending) then completeEviction(x); endif;
      advance(pick);
    endrule;
  endruleset;

  -- a grant cannot pass a home snoop of its line, which the home sent first
  ruleset k: Core do
    rule "cycle, request completes"
      room() & !isundefined(request[k].kind)
      & (request[k].state = Local
         | (request[k].state = Escalated
            & !(!isundefined(snoop.state) & snoop.line = request[k].line)))
      & choiceValid(choice)
    ==>
    begin
      clock(choice);
      if !isundefined(request[k].kind)
         & (request[k].state = Local | request[k].state = Escalated) then
        completeRequest(k);
      endif;
      advance(pick);
    endrule;
  endruleset;

  ruleset k: Core do
    rule "cycle, broadcast completes"
      !isundefined(request[k].kind)
      & request[k].state = Sweeping & choiceValid(choice)
    ==>
    begin
      clock(choice);
      if request[k].state = Sweeping then completeSweep(k); endif;
      advance(pick);
    endrule;
  endruleset;

  -- uncorrectable errors while fewer than two lines are lost, in entries of lines with no
  -- operation; a lost entry becomes the broadcast way, or is freed and counted by the one the set
  -- has
  ruleset w: Way do
    rule "cycle, uncorrectable error"
      lostCount < ERRORS & !isundefined(set[w].tag) & chainLength(set[w].tag) = 0
      & choiceValid(choice)
    ==>
    begin
      clock(choice);
      if !isundefined(set[w].tag) & chainLength(set[w].tag) = 0 then
        undefine set[w];
        if !broadcastWay() then set[w].broadcast := true; endif;
        lostCount := lostCount + 1;
      endif;
      advance(pick);
    endrule;
  endruleset;

  rule "cycle, snoop completes"
    room() & !isundefined(snoop.state) & snoop.state = SnoopActive & choiceValid(choice)
  ==>
  begin
    clock(choice);
    if !isundefined(snoop.state) then completeSnoop(); endif;
    advance(pick);
  endrule;

endruleset;

invariant "no two ways hold one tag"
  forall v: Way do forall w: Way do
    (v != w & !isundefined(set[v].tag) & !isundefined(set[w].tag)) -> set[v].tag != set[w].tag
  endforall endforall;

invariant "every held line is tracked by the set or an eviction"
  forall k: Core do forall x: Line do
    holds[k][x] -> (present(k, x) | (!isundefined(evict[x].pending) & evict[x].present[k])
                    | (broadcastWay() & !wayOf(x)))
  endforall endforall;

-- every line that only the broadcast way covers is one of its count
function untracked(): 0..3;
var n: 0..3;
begin
  n := 0;
  for x: Line do
    if exists k: Core do
         holds[k][x] & !present(k, x) & !(!isundefined(evict[x].pending) & evict[x].present[k])
       endexists then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "lost lines within the broadcast count"
  untracked() <= lostCount & (broadcastWay() = (lostCount > 0));

-- a line has at most one way, so this also keeps two active requests off one way
invariant "an active request keeps the way of its own line"
  forall k: Core do
    (!isundefined(request[k].kind)
     & (request[k].state = Local | request[k].state = Escalated))
    -> wayOf(request[k].line)
  endforall;

-- arrivals stop at any time and resume only once everything has finished, so an
-- operation that cannot finish without later arrivals leaves a state whose only
-- enabled rule changes nothing, which the deadlock check reports
rule "arrivals stop"
  !draining
==>
begin
  draining := true;
endrule;

rule "arrivals resume"
  draining & !busy()
==>
begin
  draining := false;
endrule;
