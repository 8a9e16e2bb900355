-- Galago-HA message-level protocol: three caches, two lines, one directory way

const
  NUM_CACHES: 3;
  NUM_LINES: 2;
  NUM_WAYS: 1;
  QUEUE_DEPTH: 5;
  MAX_ACKS: 2;

  -- Requests open at once over all caches. make model also runs one line
  -- with three open requests.
  MAX_OPEN: 2;

type
  Cache: scalarset(NUM_CACHES);
  Line: scalarset(NUM_LINES);
  Way: 0..NUM_WAYS-1;
  WaySearch: 0..NUM_WAYS;
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueCount: 0..QUEUE_DEPTH;
  AckCount: 0..MAX_ACKS;

  -- One modelled byte of the line. A partial write either covers it or not,
  -- so a merge that takes it from the wrong source shows up as a stale read.
  Data: scalarset(2);

  CacheState: enum { I, S, E, O, M };

  ReqOp: enum { NoReq, ReadShared, ReadUnique, Upgrade, WriteBack, Evict,
                WriteUniqueFull, WriteUniquePtl, CleanShared, CleanInvalid };

  SnpOp: enum { NoSnp, SnpFwdShared, SnpFwdUnique, SnpInv, SnpCleanInv,
                SnpCleanShared };

  HomeOp: enum { NoRsp, Comp, CompData };

  -- Fields that the current op does not use are kept undefined.
  CacheLine: record
    st: CacheState;
    val: Data;
    op: ReqOp;
    gotComp: boolean;
    gotData: boolean;
    ackCnt: AckCount;
    acks: AckCount;
    grant: CacheState;
    dval: Data;
    wval: Data;
    strobe: boolean;
    bufVal: Data;
    bufDone: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    toReq: boolean;
    req: Cache;
  end;

  -- SnpResp and its SnpRespData travel as one message.
  RspMsg: record
    valid: boolean;
    kept: CacheState;
    data: boolean;
    val: Data;
    pass: boolean;
  end;

  HomeMsg: record
    op: HomeOp;
    fwd: boolean;
    grant: CacheState;
    ackCnt: AckCount;
    val: Data;
  end;

  FwdMsg: record
    valid: boolean;
    grant: CacheState;
    val: Data;
  end;

  DirEntry: record
    valid: boolean;
    tag: Line;
    pres: array[Cache] of boolean;
    ownerValid: boolean;
    owner: Cache;
    resv: boolean;
  end;

  QueueKind: enum { QReq, QRecall };

  QueueEntry: record
    kind: QueueKind;
    who: Cache;
    op: ReqOp;
    ahead: QueueCount;
    way: Way;
    miss: Line;
  end;

  LineQueue: record
    len: QueueCount;
    e: array[QueueIndex] of QueueEntry;
  end;

  Tracker: record
    busy: boolean;
    recall: boolean;
    op: ReqOp;
    req: Cache;
    way: Way;
    snooped: array[Cache] of boolean;
    rsp: array[Cache] of boolean;
    dGot: boolean;
    dVal: Data;
    x: Cache;
    xKept: CacheState;
    xPass: boolean;
    final: boolean;
    ackWait: boolean;
    wrStrobe: boolean;
    wrVal: Data;
    recWait: boolean;
    held: Data;
  end;

var
  cache: array[Cache] of array[Line] of CacheLine;
  reqCh: array[Cache] of array[Line] of ReqOp;
  snpCh: array[Cache] of array[Line] of SnpMsg;
  rspCh: array[Cache] of array[Line] of RspMsg;
  ackCh: array[Cache] of array[Line] of boolean;
  homeCh: array[Cache] of array[Line] of HomeMsg;
  fwdCh: array[Cache] of array[Line] of FwdMsg;
  invCh: array[Cache] of array[Line] of AckCount;
  dir: array[Way] of DirEntry;
  mem: array[Line] of Data;
  queue: array[Line] of LineQueue;
  trk: array[Line] of Tracker;
  lastWrite: array[Line] of Data;

-- helpers

function CanIssue(): boolean;
var n: 0..NUM_CACHES*NUM_LINES;
begin
  n := 0;
  for c: Cache do
    for a: Line do
      if cache[c][a].op != NoReq then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n < MAX_OPEN;
end;

function IsRead(op: ReqOp): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = Upgrade;
end;

function FindWay(a: Line): WaySearch;
begin
  for w: Way do
    if dir[w].valid then
      if dir[w].tag = a then
        return w;
      endif;
    endif;
  endfor;
  return NUM_WAYS;
end;

function IsOwner(w: Way; c: Cache): boolean;
begin
  if dir[w].ownerValid then
    return dir[w].owner = c;
  endif;
  return false;
end;

function FreeWay(): WaySearch;
begin
  for w: Way do
    if !dir[w].valid & !dir[w].resv then
      return w;
    endif;
  endfor;
  return NUM_WAYS;
end;

-- Victim choice prefers a line with no live tracker.
function VictimWay(): WaySearch;
var pick: WaySearch;
begin
  pick := NUM_WAYS;
  for w: Way do
    if dir[w].valid & !dir[w].resv then
      if queue[dir[w].tag].len = 0 then
        return w;
      endif;
      pick := w;
    endif;
  endfor;
  return pick;
end;

procedure ClearEntry(w: Way);
begin
  dir[w].valid := false;
  undefine dir[w].tag;
  undefine dir[w].pres;
  dir[w].ownerValid := false;
  undefine dir[w].owner;
end;

procedure ClearOwner(w: Way);
begin
  dir[w].ownerValid := false;
  undefine dir[w].owner;
end;

procedure FreeIfEmpty(w: Way);
begin
  if forall c: Cache do !dir[w].pres[c] endforall then
    ClearEntry(w);
  endif;
end;

procedure WriteOwned(w: Way; a: Line; r: Cache);
begin
  dir[w].valid := true;
  dir[w].tag := a;
  for c: Cache do
    dir[w].pres[c] := (c = r);
  endfor;
  dir[w].ownerValid := true;
  dir[w].owner := r;
end;

-- home to cache

procedure SendSnoop(c: Cache; a: Line; op: SnpOp; toReq: boolean; r: Cache);
begin
  assert snpCh[c][a].op = NoSnp "two snoops for one line at one cache";
  snpCh[c][a].op := op;
  snpCh[c][a].toReq := toReq;
  snpCh[c][a].req := r;
end;

procedure HomeSnoop(a: Line; c: Cache; op: SnpOp);
begin
  assert snpCh[c][a].op = NoSnp "two snoops for one line at one cache";
  snpCh[c][a].op := op;
  snpCh[c][a].toReq := false;
  trk[a].snooped[c] := true;
  trk[a].rsp[c] := true;
end;

procedure ForwardSnoop(a: Line; x: Cache; op: SnpOp; r: Cache);
begin
  SendSnoop(x, a, op, false, r);
  trk[a].snooped[x] := true;
  trk[a].rsp[x] := true;
  trk[a].x := x;
end;

procedure SendPlain(r: Cache; a: Line; op: HomeOp);
begin
  assert homeCh[r][a].op = NoRsp "two home responses for one line at one cache";
  homeCh[r][a].op := op;
end;

procedure SendComp(r: Cache; a: Line; fwd: boolean; n: AckCount);
begin
  SendPlain(r, a, Comp);
  homeCh[r][a].fwd := fwd;
  homeCh[r][a].ackCnt := n;
end;

procedure SendCompData(r: Cache; a: Line; g: CacheState; n: AckCount; v: Data);
begin
  SendPlain(r, a, CompData);
  homeCh[r][a].grant := g;
  homeCh[r][a].ackCnt := n;
  homeCh[r][a].val := v;
end;

-- cache to home and cache to cache

procedure SendResp(c: Cache; a: Line; kept: CacheState; pass: boolean);
begin
  assert !rspCh[c][a].valid "two snoop responses for one line from one cache";
  rspCh[c][a].valid := true;
  rspCh[c][a].kept := kept;
  rspCh[c][a].data := false;
  rspCh[c][a].pass := pass;
end;

procedure SendRespData(c: Cache; a: Line; kept: CacheState; v: Data);
begin
  assert !rspCh[c][a].valid "two snoop responses for one line from one cache";
  rspCh[c][a].valid := true;
  rspCh[c][a].kept := kept;
  rspCh[c][a].data := true;
  rspCh[c][a].val := v;
  rspCh[c][a].pass := false;
end;

procedure SendFwd(r: Cache; a: Line; g: CacheState; v: Data);
begin
  assert !fwdCh[r][a].valid "two FwdData messages for one line to one cache";
  fwdCh[r][a].valid := true;
  fwdCh[r][a].grant := g;
  fwdCh[r][a].val := v;
end;

procedure SendInvAck(r: Cache; a: Line);
begin
  assert invCh[r][a] < MAX_ACKS "too many InvAcks in flight";
  invCh[r][a] := invCh[r][a] + 1;
end;

-- cache pending state

procedure ClearPending(c: Cache; a: Line);
begin
  cache[c][a].op := NoReq;
  undefine cache[c][a].gotComp;
  undefine cache[c][a].gotData;
  undefine cache[c][a].ackCnt;
  undefine cache[c][a].acks;
  undefine cache[c][a].grant;
  undefine cache[c][a].dval;
  undefine cache[c][a].wval;
  undefine cache[c][a].strobe;
  undefine cache[c][a].bufVal;
  undefine cache[c][a].bufDone;
end;

procedure Invalidate(c: Cache; a: Line);
begin
  cache[c][a].st := I;
  undefine cache[c][a].val;
end;

procedure IssueRead(c: Cache; a: Line; op: ReqOp);
begin
  cache[c][a].op := op;
  cache[c][a].gotComp := false;
  cache[c][a].gotData := false;
  cache[c][a].acks := 0;
  reqCh[c][a] := op;
end;

procedure IssueEviction(c: Cache; a: Line; op: ReqOp);
begin
  cache[c][a].op := op;
  cache[c][a].bufVal := cache[c][a].val;
  cache[c][a].bufDone := false;
  Invalidate(c, a);
  reqCh[c][a] := op;
end;

-- A read ends when the data, the completion and every InvAck it counts are
-- in. Only then is CompAck sent.
procedure TryComplete(c: Cache; a: Line);
begin
  if cache[c][a].gotComp then
    if cache[c][a].acks > cache[c][a].ackCnt then
      error "more InvAcks than the AckCnt of the completion";
    endif;
    if cache[c][a].gotData & cache[c][a].acks = cache[c][a].ackCnt then
      cover "forwarded read completes with its data" cache[c][a].op = ReadUnique
        & cache[c][a].grant = M;
      switch cache[c][a].op
      case ReadShared:
        if cache[c][a].grant = M then
          error "ReadShared granted M";
        endif;
      case ReadUnique, Upgrade:
        if cache[c][a].grant != M & cache[c][a].grant != E then
          error "ReadUnique or Upgrade granted a shared state";
        endif;
      endswitch;
      cover "Upgrade with AckCnt of zero" cache[c][a].op = Upgrade & cache[c][a].ackCnt = 0
        & cache[c][a].st != I;
      cover "Upgrade completes with two InvAcks" cache[c][a].op = Upgrade & cache[c][a].ackCnt = 2;
      cache[c][a].st := cache[c][a].grant;
      cache[c][a].val := cache[c][a].dval;
      assert !ackCh[c][a] "two CompAcks for one line from one cache";
      ackCh[c][a] := true;
      ClearPending(c, a);
    endif;
  endif;
end;

-- Completions that only close a cache's own request (Comp of an eviction,
-- a clean or a write, CompStale) are taken by the cache at once, and WrData
-- is folded into the DBIDResp. The home has ordered the line by then, so no
-- snoop can meet them.
procedure CloseRequest(r: Cache; a: Line);
begin
  ClearPending(r, a);
end;

-- home queue and tracker

procedure ClearTracker(a: Line);
begin
  undefine trk[a];
  trk[a].busy := false;
end;

procedure InitTracker(a: Line);
begin
  undefine trk[a];
  trk[a].busy := true;
  for c: Cache do
    trk[a].snooped[c] := false;
    trk[a].rsp[c] := false;
  endfor;
  trk[a].dGot := false;
  trk[a].final := false;
  trk[a].ackWait := false;
  trk[a].recWait := false;
end;

-- Same-line requests must start in arrival order. Each queue entry counts
-- the older requests still waiting, and must count none when it starts.
procedure PopHead(a: Line);
var i: QueueCount;
begin
  i := 0;
  while i + 1 < queue[a].len do
    queue[a].e[i] := queue[a].e[i + 1];
    i := i + 1;
  endwhile;
  undefine queue[a].e[queue[a].len - 1];
  queue[a].len := queue[a].len - 1;
  ClearTracker(a);

  if queue[a].len > 0 then
    if queue[a].e[0].kind = QReq then
      assert queue[a].e[0].ahead = 0 "same-line request started ahead of an older one";
      i := 1;
      while i < queue[a].len do
        if queue[a].e[i].kind = QReq then
          queue[a].e[i].ahead := queue[a].e[i].ahead - 1;
        endif;
        i := i + 1;
      endwhile;
    endif;
  endif;
end;

procedure RecallDone(v: Line);
var w: Way; b: Line; r: Cache;
begin
  w := trk[v].way;
  b := queue[v].e[0].miss;
  r := trk[b].req;
  if trk[v].dGot then
    mem[v] := trk[v].dVal;
  endif;
  if dir[w].valid then
    assert dir[w].tag = v "recalled way holds another line";
    ClearEntry(w);
  endif;

  -- entry of the waiting miss
  WriteOwned(w, b, r);
  dir[w].resv := false;
  assert trk[b].busy & trk[b].recWait "recall ends with no miss waiting";
  trk[b].recWait := false;
  SendCompData(r, b, E, 0, trk[b].held);
  undefine trk[b].held;
  PopHead(v);
end;

procedure StartRecall(v: Line);
var w: Way; sent: boolean;
begin
  w := queue[v].e[0].way;
  InitTracker(v);
  trk[v].recall := true;
  trk[v].way := w;
  sent := false;
  if dir[w].valid then
    if dir[w].tag = v then
      for c: Cache do
        if dir[w].pres[c] then
          if IsOwner(w, c) then
            HomeSnoop(v, c, SnpCleanInv);
          else
            HomeSnoop(v, c, SnpInv);
          endif;
          sent := true;
        endif;
      endfor;
    endif;
  endif;
  if !sent then
    cover "recall finds its victim gone" true;
    RecallDone(v);
  endif;
end;

-- A miss takes a free way or reserves a victim. A victim line with no live
-- tracker is recalled at once. Otherwise the recall is linked directly behind
-- the current head of the victim's chain, ahead of its waiting requests.
procedure Miss(a: Line);
var w: WaySearch; v: Line; r: Cache; i: QueueCount;
begin
  r := trk[a].req;
  trk[a].ackWait := true;
  w := FreeWay();
  if w != NUM_WAYS then
    trk[a].way := w;
    WriteOwned(w, a, r);
    SendCompData(r, a, E, 0, mem[a]);
  else
    w := VictimWay();
    if w = NUM_WAYS then
      error "miss finds no victim way";
    endif;
    dir[w].resv := true;
    v := dir[w].tag;
    trk[a].way := w;
    trk[a].recWait := true;
    trk[a].held := mem[a];
    if queue[v].len = 0 then
      queue[v].len := 1;
      queue[v].e[0].kind := QRecall;
      queue[v].e[0].way := w;
      queue[v].e[0].miss := a;
      StartRecall(v);
      assert trk[v].busy "recall of a present victim sent no snoop";
    else
      cover "recall linked behind a busy victim chain" queue[v].len > 1;
      assert queue[v].len < QUEUE_DEPTH "line queue overflow";
      i := queue[v].len;
      while i > 1 do
        queue[v].e[i] := queue[v].e[i - 1];
        i := i - 1;
      endwhile;
      undefine queue[v].e[1];
      queue[v].e[1].kind := QRecall;
      queue[v].e[1].way := w;
      queue[v].e[1].miss := a;
      queue[v].len := queue[v].len + 1;
    endif;
  endif;
end;

-- The later op of a transaction: final entry, memory write, completion.
procedure FinishRequest(a: Line);
var r: Cache; w: Way; x: Cache; v: Data;
begin
  r := trk[a].req;
  switch trk[a].op
  case ReadShared:
    if trk[a].final then
      w := trk[a].way;
      x := trk[a].x;
      if trk[a].xKept = I then
        dir[w].pres[x] := false;
        if trk[a].xPass then
          dir[w].ownerValid := true;
          dir[w].owner := r;
        else
          ClearOwner(w);
        endif;
      endif;
    endif;

  case ReadUnique, Upgrade:
    if trk[a].final then
      w := trk[a].way;
      assert dir[w].valid & dir[w].tag = a "final entry of a line that left its way";
      WriteOwned(w, a, r);
    endif;

  case WriteBack:

  case WriteUniqueFull, WriteUniquePtl:
    if trk[a].wrStrobe then
      v := trk[a].wrVal;
    elsif trk[a].dGot then
      cover "partial write keeps the owner's dirty byte" trk[a].op = WriteUniquePtl;
      v := trk[a].dVal;
    else
      v := mem[a];
    endif;
    mem[a] := v;
    if trk[a].final then
      ClearEntry(trk[a].way);
    endif;
    lastWrite[a] := v;
    CloseRequest(r, a);

  case CleanShared:
    w := trk[a].way;
    if trk[a].dGot then
      mem[a] := trk[a].dVal;
    endif;
    ClearOwner(w);
    if trk[a].xKept = I then
      dir[w].pres[trk[a].x] := false;
      FreeIfEmpty(w);
    endif;
    CloseRequest(r, a);

  case CleanInvalid:
    if trk[a].dGot then
      mem[a] := trk[a].dVal;
    endif;
    ClearEntry(trk[a].way);
    CloseRequest(r, a);

  else
    error "finish of a request that ends at once";
  endswitch;
  PopHead(a);
end;

procedure StartRequest(a: Line);
var r: Cache; op: ReqOp; w: WaySearch; n: AckCount; x: Cache; done: boolean;
begin
  r := queue[a].e[0].who;
  op := queue[a].e[0].op;
  w := FindWay(a);
  InitTracker(a);
  trk[a].recall := false;
  trk[a].req := r;
  done := false;

  -- upgrade whose copy was invalidated meanwhile
  if op = Upgrade then
    if w = NUM_WAYS then
      op := ReadUnique;
    elsif !dir[w].pres[r] then
      cover "Upgrade after its copy was invalidated" cache[r][a].st = I;
      op := ReadUnique;
    endif;
  endif;
  trk[a].op := op;
  if w != NUM_WAYS then
    trk[a].way := w;
  endif;

  switch op
  case ReadShared:
    trk[a].ackWait := true;
    if w = NUM_WAYS then
      Miss(a);
    elsif dir[w].ownerValid then
      x := dir[w].owner;
      if x = r then
        error "ReadShared from the recorded owner";
      endif;
      ForwardSnoop(a, x, SnpFwdShared, r);
      SendComp(r, a, true, 0);
      dir[w].pres[r] := true;
      trk[a].final := true;
    else
      dir[w].pres[r] := true;
      SendCompData(r, a, S, 0, mem[a]);
    endif;

  case ReadUnique:
    trk[a].ackWait := true;
    if w = NUM_WAYS then
      Miss(a);
    else
      n := 0;
      if dir[w].ownerValid then
        x := dir[w].owner;
        if x = r then
          error "ReadUnique from the recorded owner";
        endif;
        ForwardSnoop(a, x, SnpFwdUnique, r);
      endif;
      for c: Cache do
        if dir[w].pres[c] & c != r & !IsOwner(w, c) then
          SendSnoop(c, a, SnpInv, true, r);
          n := n + 1;
        endif;
      endfor;
      if dir[w].ownerValid then
        SendComp(r, a, true, n);
      else
        SendCompData(r, a, E, n, mem[a]);
      endif;
      if dir[w].ownerValid | n > 0 then
        dir[w].pres[r] := true;
        trk[a].final := true;
      else
        WriteOwned(w, a, r);
      endif;
    endif;

  -- The grant is M, because an O holder may be among the invalidated and
  -- its dirty data then lives on only in the requester's copy.
  case Upgrade:
    trk[a].ackWait := true;
    n := 0;
    for c: Cache do
      if dir[w].pres[c] & c != r then
        SendSnoop(c, a, SnpInv, true, r);
        n := n + 1;
      endif;
    endfor;
    SendComp(r, a, false, n);
    if n > 0 then
      trk[a].final := true;
    else
      WriteOwned(w, a, r);
    endif;

  case WriteBack:
    if w != NUM_WAYS & IsOwner(w, r) then
      dir[w].pres[r] := false;
      ClearOwner(w);
      FreeIfEmpty(w);

      -- DBIDResp and WrData
      if cache[r][a].bufDone then
        error "DBIDResp for a WriteBack whose buffer answered a snoop";
      endif;
      mem[a] := cache[r][a].bufVal;
    else
      -- CompStale
      cover "stale WriteBack" cache[r][a].bufDone;
      if w != NUM_WAYS then
        dir[w].pres[r] := false;
        FreeIfEmpty(w);
      endif;
    endif;
    CloseRequest(r, a);
    done := true;

  case Evict:
    if w != NUM_WAYS then
      dir[w].pres[r] := false;
      if IsOwner(w, r) then
        ClearOwner(w);
      endif;
      FreeIfEmpty(w);
    endif;
    CloseRequest(r, a);
    done := true;

  case WriteUniqueFull, WriteUniquePtl:
    if w != NUM_WAYS then
      for c: Cache do
        if dir[w].pres[c] then
          if op = WriteUniquePtl & IsOwner(w, c) then
            HomeSnoop(a, c, SnpCleanInv);
          else
            HomeSnoop(a, c, SnpInv);
          endif;
        endif;
      endfor;
      trk[a].final := true;
    endif;

    -- DBIDResp and WrData
    trk[a].wrStrobe := cache[r][a].strobe;
    if cache[r][a].strobe then
      trk[a].wrVal := cache[r][a].wval;
    endif;
    if !trk[a].final then
      FinishRequest(a);
    endif;

  case CleanShared:
    if w != NUM_WAYS & dir[w].ownerValid then
      x := dir[w].owner;
      HomeSnoop(a, x, SnpCleanShared);
      trk[a].x := x;
      trk[a].final := true;
    else
      CloseRequest(r, a);
      done := true;
    endif;

  case CleanInvalid:
    if w != NUM_WAYS then
      for c: Cache do
        if dir[w].pres[c] then
          if IsOwner(w, c) then
            HomeSnoop(a, c, SnpCleanInv);
          else
            HomeSnoop(a, c, SnpInv);
          endif;
        endif;
      endfor;
      trk[a].final := true;
    else
      CloseRequest(r, a);
      done := true;
    endif;

  else
    error "unknown request";
  endswitch;

  if done then
    PopHead(a);
  endif;
end;

procedure RunQueue(a: Line);
begin
  while queue[a].len > 0 & !trk[a].busy do
    if queue[a].e[0].kind = QRecall then
      StartRecall(a);
    else
      StartRequest(a);
    endif;
  endwhile;
end;

procedure Progress(a: Line);
begin
  if forall c: Cache do !trk[a].rsp[c] endforall then
    if !trk[a].ackWait & !trk[a].recWait then
      if trk[a].recall then
        RecallDone(a);
      else
        FinishRequest(a);
      endif;
      RunQueue(a);
    endif;
  endif;
end;

ruleset v: Data do
startstate
begin
  for c: Cache do
    for a: Line do
      cache[c][a].st := I;
      undefine cache[c][a].val;
      ClearPending(c, a);
      reqCh[c][a] := NoReq;
      snpCh[c][a].op := NoSnp;
      undefine snpCh[c][a].toReq;
      undefine snpCh[c][a].req;
      rspCh[c][a].valid := false;
      ackCh[c][a] := false;
      homeCh[c][a].op := NoRsp;
      fwdCh[c][a].valid := false;
      invCh[c][a] := 0;
    endfor;
  endfor;
  for w: Way do
    undefine dir[w];
    dir[w].valid := false;
    dir[w].ownerValid := false;
    dir[w].resv := false;
  endfor;
  for a: Line do
    mem[a] := v;
    lastWrite[a] := v;
    undefine queue[a];
    queue[a].len := 0;
    ClearTracker(a);
  endfor;
end;
endruleset;

-- cache actions

ruleset c: Cache; a: Line do

  ruleset v: Data do
    rule "store"
      cache[c][a].op = NoReq & (cache[c][a].st = E | cache[c][a].st = M)
      & (cache[c][a].st = E | cache[c][a].val != v)
    ==>
    begin
      cache[c][a].val := v;
      cache[c][a].st := M;
      lastWrite[a] := v;
    end;
  endruleset;

  rule "ReadShared"
    CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
  ==>
  begin
    IssueRead(c, a, ReadShared);
  end;

  rule "ReadUnique"
    CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
  ==>
  begin
    IssueRead(c, a, ReadUnique);
  end;

  rule "Upgrade"
    CanIssue() & cache[c][a].op = NoReq & (cache[c][a].st = S | cache[c][a].st = O)
  ==>
  begin
    IssueRead(c, a, Upgrade);
  end;

  rule "silent drop"
    cache[c][a].op = NoReq & cache[c][a].st = S
  ==>
  begin
    Invalidate(c, a);
  end;

  rule "Evict"
    CanIssue() & cache[c][a].op = NoReq & (cache[c][a].st = S | cache[c][a].st = E)
  ==>
  begin
    IssueEviction(c, a, Evict);
  end;

  rule "WriteBack"
    CanIssue() & cache[c][a].op = NoReq & (cache[c][a].st = M | cache[c][a].st = O)
  ==>
  begin
    IssueEviction(c, a, WriteBack);
  end;

  ruleset v: Data do
    rule "WriteUniqueFull"
      CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
    ==>
    begin
      cache[c][a].op := WriteUniqueFull;
      cache[c][a].strobe := true;
      cache[c][a].wval := v;
      reqCh[c][a] := WriteUniqueFull;
    end;

    rule "WriteUniquePtl"
      CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
    ==>
    begin
      cache[c][a].op := WriteUniquePtl;
      cache[c][a].strobe := true;
      cache[c][a].wval := v;
      reqCh[c][a] := WriteUniquePtl;
    end;
  endruleset;

  rule "WriteUniquePtl missing the byte"
    CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
  ==>
  begin
    cache[c][a].op := WriteUniquePtl;
    cache[c][a].strobe := false;
    reqCh[c][a] := WriteUniquePtl;
  end;

  rule "CleanShared"
    CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
  ==>
  begin
    cache[c][a].op := CleanShared;
    reqCh[c][a] := CleanShared;
  end;

  rule "CleanInvalid"
    CanIssue() & cache[c][a].op = NoReq & cache[c][a].st = I
  ==>
  begin
    cache[c][a].op := CleanInvalid;
    reqCh[c][a] := CleanInvalid;
  end;

endruleset;

-- cache receives

ruleset c: Cache; a: Line do

  rule "cache takes snoop"
    snpCh[c][a].op != NoSnp
  ==>
  var m: SnpMsg; st: CacheState; buf: ReqOp; v: Data;
  begin
    m := snpCh[c][a];
    snpCh[c][a].op := NoSnp;
    undefine snpCh[c][a].toReq;
    undefine snpCh[c][a].req;

    if IsRead(cache[c][a].op) then
      if cache[c][a].gotComp | cache[c][a].gotData then
        error "snoop meets a read that the home has already answered";
      endif;
    endif;

    -- answering copy: the line, else an eviction buffer that has not answered
    st := cache[c][a].st;
    buf := NoReq;
    if st = I & (cache[c][a].op = WriteBack | cache[c][a].op = Evict) then
      if !cache[c][a].bufDone then
        buf := cache[c][a].op;
        v := cache[c][a].bufVal;
      endif;
    endif;

    switch m.op
    case SnpFwdShared:
      if st = M | st = O | st = E then
        SendFwd(m.req, a, S, cache[c][a].val);
        cache[c][a].st := O;
        SendResp(c, a, O, false);
      elsif buf = WriteBack then
        cover "WriteBack buffer answers SnpFwdShared" true;
        SendFwd(m.req, a, O, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, true);
      elsif buf = Evict then
        SendFwd(m.req, a, S, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, false);
      else
        error "SnpFwdShared finds no owner copy";
      endif;

    case SnpFwdUnique:
      if st = M | st = O then
        SendFwd(m.req, a, M, cache[c][a].val);
        Invalidate(c, a);
        SendResp(c, a, I, false);
      elsif st = E then
        SendFwd(m.req, a, E, cache[c][a].val);
        Invalidate(c, a);
        SendResp(c, a, I, false);
      elsif buf = WriteBack then
        SendFwd(m.req, a, M, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, true);
      elsif buf = Evict then
        cover "Evict buffer answers SnpFwdUnique" true;
        SendFwd(m.req, a, E, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, false);
      else
        error "SnpFwdUnique finds no owner copy";
      endif;

    case SnpInv:
      if st != I then
        Invalidate(c, a);
      elsif buf != NoReq then
        cache[c][a].bufDone := true;
      endif;
      if m.toReq then
        SendInvAck(m.req, a);
      else
        SendResp(c, a, I, false);
      endif;

    case SnpCleanInv:
      if st = M | st = O then
        SendRespData(c, a, I, cache[c][a].val);
        Invalidate(c, a);
      elsif buf = WriteBack then
        SendRespData(c, a, I, v);
        cache[c][a].bufDone := true;
      else
        if st != I then
          Invalidate(c, a);
        elsif buf = Evict then
          cache[c][a].bufDone := true;
        endif;
        SendResp(c, a, I, false);
      endif;

    case SnpCleanShared:
      if st = M | st = O then
        SendRespData(c, a, S, cache[c][a].val);
        cache[c][a].st := S;
      elsif st = E then
        cache[c][a].st := S;
        SendResp(c, a, S, false);
      elsif buf = WriteBack then
        SendRespData(c, a, I, v);
        cache[c][a].bufDone := true;
      elsif buf = Evict then
        cache[c][a].bufDone := true;
        SendResp(c, a, I, false);
      else
        error "SnpCleanShared finds no owner copy";
      endif;
    endswitch;
  end;

  rule "cache takes home response"
    homeCh[c][a].op != NoRsp
  ==>
  var m: HomeMsg;
  begin
    m := homeCh[c][a];
    undefine homeCh[c][a];
    homeCh[c][a].op := NoRsp;

    switch m.op
    case Comp:
      switch cache[c][a].op
      case ReadShared, ReadUnique:
        if !m.fwd | cache[c][a].gotComp then
          error "unexpected Comp for a read";
        endif;
        cache[c][a].gotComp := true;
        cache[c][a].ackCnt := m.ackCnt;
        TryComplete(c, a);
      case Upgrade:
        if cache[c][a].gotComp then
          error "second Comp for an Upgrade";
        endif;
        cache[c][a].gotComp := true;
        cache[c][a].ackCnt := m.ackCnt;
        if !m.fwd then
          if cache[c][a].st != S & cache[c][a].st != O then
            error "dataless Upgrade Comp for a copy that is gone";
          endif;
          cache[c][a].gotData := true;
          cache[c][a].grant := M;
          cache[c][a].dval := cache[c][a].val;
        endif;
        TryComplete(c, a);
      else
        error "unexpected Comp";
      endswitch;

    case CompData:
      if !IsRead(cache[c][a].op) then
        error "CompData without a read";
      endif;
      if cache[c][a].gotComp | cache[c][a].gotData then
        error "CompData for a read that has its data or completion";
      endif;
      cache[c][a].gotComp := true;
      cache[c][a].gotData := true;
      cache[c][a].grant := m.grant;
      cache[c][a].dval := m.val;
      cache[c][a].ackCnt := m.ackCnt;
      TryComplete(c, a);

    endswitch;
  end;

  rule "cache takes FwdData"
    fwdCh[c][a].valid
  ==>
  begin
    if !IsRead(cache[c][a].op) then
      error "FwdData without a read";
    endif;
    if cache[c][a].gotData then
      error "second data for one read";
    endif;
    cache[c][a].gotData := true;
    cache[c][a].grant := fwdCh[c][a].grant;
    cache[c][a].dval := fwdCh[c][a].val;
    undefine fwdCh[c][a];
    fwdCh[c][a].valid := false;
    TryComplete(c, a);
  end;

  rule "cache takes InvAck"
    invCh[c][a] > 0
  ==>
  begin
    invCh[c][a] := invCh[c][a] - 1;
    if cache[c][a].op != ReadUnique & cache[c][a].op != Upgrade then
      error "InvAck without an exclusive read";
    endif;
    cache[c][a].acks := cache[c][a].acks + 1;
    cover "InvAck ahead of the completion" !cache[c][a].gotComp;
    TryComplete(c, a);
  end;

endruleset;

-- home receives

ruleset c: Cache; a: Line do

  rule "home takes request"
    reqCh[c][a] != NoReq
  ==>
  var n: QueueCount; i: QueueCount;
  begin
    assert queue[a].len < QUEUE_DEPTH "line queue overflow";
    n := 0;
    i := 1;
    while i < queue[a].len do
      if queue[a].e[i].kind = QReq then
        n := n + 1;
      endif;
      i := i + 1;
    endwhile;
    i := queue[a].len;
    queue[a].e[i].kind := QReq;
    queue[a].e[i].who := c;
    queue[a].e[i].op := reqCh[c][a];
    queue[a].e[i].ahead := n;
    queue[a].len := i + 1;
    reqCh[c][a] := NoReq;
    RunQueue(a);
  end;

  rule "home takes SnpResp"
    rspCh[c][a].valid
  ==>
  var m: RspMsg;
  begin
    m := rspCh[c][a];
    undefine rspCh[c][a];
    rspCh[c][a].valid := false;
    if !trk[a].busy then
      error "SnpResp for an idle line";
    endif;
    if !trk[a].rsp[c] then
      error "SnpResp that the tracker does not expect";
    endif;
    trk[a].rsp[c] := false;
    if m.data then
      if trk[a].dGot then
        error "dirty data from two caches";
      endif;
      trk[a].dGot := true;
      trk[a].dVal := m.val;
    endif;
    if !isundefined(trk[a].x) then
      if trk[a].x = c then
        trk[a].xKept := m.kept;
        trk[a].xPass := m.pass;
      endif;
    endif;
    Progress(a);
  end;

  rule "home takes CompAck"
    ackCh[c][a]
  ==>
  begin
    ackCh[c][a] := false;
    if !trk[a].busy then
      error "CompAck for an idle line";
    endif;
    if trk[a].recall | !trk[a].ackWait | trk[a].recWait then
      error "CompAck that the tracker does not expect";
    endif;
    if trk[a].req != c then
      error "CompAck from a cache that is not the requester";
    endif;
    trk[a].ackWait := false;
    Progress(a);
  end;

endruleset;

-- properties

invariant "single writer"
  forall a: Line do
    forall c: Cache do
      (cache[c][a].st = M | cache[c][a].st = E) ->
        forall d: Cache do d = c | cache[d][a].st = I endforall
    endforall
    &
    forall c: Cache do
      forall d: Cache do
        (cache[c][a].st = O & cache[d][a].st = O) -> c = d
      endforall
    endforall
  endforall;

invariant "every copy holds the last write"
  forall a: Line do
    forall c: Cache do
      cache[c][a].st != I -> cache[c][a].val = lastWrite[a]
    endforall
  endforall;

invariant "inclusion"
  forall a: Line do
    forall c: Cache do
      cache[c][a].st != I ->
        exists w: Way do
          dir[w].valid & dir[w].tag = a & dir[w].pres[c]
        endexists
    endforall
  endforall;

invariant "owner has its presence bit"
  forall w: Way do
    (dir[w].valid & dir[w].ownerValid) -> dir[w].pres[dir[w].owner]
  endforall;

-- Every message can always be taken, so while a transaction is open some
-- message must be in flight, or nothing could ever finish it.
invariant "a message is in flight while a transaction is open"
  (exists c: Cache do exists a: Line do cache[c][a].op != NoReq endexists endexists
   | exists a: Line do queue[a].len > 0 endexists)
  ->
  exists c: Cache do exists a: Line do
    reqCh[c][a] != NoReq | snpCh[c][a].op != NoSnp | rspCh[c][a].valid
    | ackCh[c][a]
    | homeCh[c][a].op != NoRsp | fwdCh[c][a].valid | invCh[c][a] > 0
  endexists endexists;

cover "three requests wait on one line"
  exists a: Line do
    queue[a].len = 3 & forall i: QueueIndex do i >= 3 | queue[a].e[i].kind = QReq endforall
  endexists;
